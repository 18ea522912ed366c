==========================================
Idstein-AVCD Implementation
==========================================

1. Flow
=======

The design is synthesized on the ASAP7 platform of the OpenROAD flow, one unit
at a time, for the large build (``SMALL = 0``) and the small build
(``SMALL = 1``). Each unit goes through the flow's own synthesis step, which
reads the SystemVerilog through the slang frontend, flattens the unit and maps
it with ABC for a 3,000 ps clock onto the RVT standard cells at the slow corner
(SS). The configuration and the SDC are those of ``syn/orfs``, so the synthesis
of ``make synth`` is the first step of the layout flow.

The unit netlists are then timed with OpenSTA at the slow corner. The clock is
ideal and the nets carry only the pin loads, because nothing is placed yet. A
second OpenSTA run times the whole design: ``ids_top`` is elaborated with every
unit turned into a blackbox of the same name, and this top-level netlist is
linked with the unit netlists, so paths that cross units are timed as well. A
unit without a netlist stays a blackbox in that run, and the run is then
reported as incomplete.

The constraints are listed below. They apply to the ports of each unit in the
unit runs and to the ports of ``ids_top`` in the whole-design run.

======================  ========  =========================================
Constraint              Value     Applies to
======================  ========  =========================================
Clock period            3,000 ps  ``clk``
Clock uncertainty       50 ps     setup and hold
Input delay, maximum    600 ps    every input except ``clk``
Input delay, minimum    50 ps     every input except ``clk``
Output delay, maximum   600 ps    every output
Output delay, minimum   50 ps     every output
======================  ========  =========================================

Note that the unit runs give every unit port the same 600 ps budget outside
the unit. A path that leaves one unit late and enters the next one late can
pass both unit runs and still fail, so only the whole-design run covers it.

2. RAM mapping
==============

Every array over 4,096 bits sits behind ``ids_ram_1r1w`` or ``ids_ram_1rw``.
With ``IDS_ASAP7_MACROS`` defined, as ``syn/orfs/config.mk`` does, the wrapper
builds such an array from a grid of macro tiles. Arrays up to 4,096 bits stay
in flip-flops. Without the define, simulation, lint and the elaboration checks
see the behavioural model.

The 1R1W wrapper uses the fakeregfile macros and the 1RW wrapper the fakeram
macros. For each instance the wrapper picks the macro whose tiles cost the
least floorplan area, counting each tile as its LEF outline grown by the 2 um
placement halo, and the fewer tiles on a tie. Depth is split on the upper
address bits. Each row of tiles is enabled only when addressed, and a register
of the last row read selects the output. The fakeregfile write mask is tied
high and the padding bits of the last column are tied low.

The fakeregfile macros are listed below.

====================  =====  =====  ============  ===============
Macro                 Depth  Width  Area (um2)    Outline (um)
====================  =====  =====  ============  ===============
fakeregfile_32x46     32     46     82.4          6.08 x 16.80
fakeregfile_64x64     64     64     229.3         8.36 x 28.00
fakeregfile_128x64    128    64     275.2         8.36 x 33.60
====================  =====  =====  ============  ===============

The wrapper is correct only if the macro holds its read data in a cycle
without a read and returns the old word when one address is read and written
in the same cycle, as the behavioural model does. The liberty files carry
timing only, so ``syn/ids_ram_macros.v`` defines these two properties in its
simulation models, and a production memory that replaces a macro must have
them.

The 1RW wrapper chooses among the fifteen fakeram shapes of the platform in
the same way. No instance uses it yet.

3. Memories
===========

The wrapper instances over 4,096 bits and the tiles they map to are listed
below. The tile grid is given as rows by columns.

=====  ==================================  ===========  ==================  =======  =====
Build  Instance                            Depth x      Macro               Grid     Tiles
                                           width
=====  ==================================  ===========  ==================  =======  =====
large  ``u_mbp.u_nbctx.u_line``            256 x 370    fakeregfile_128x64  2 x 6    12
large  ``u_mbp.u_mvp.u_nbr.u_line``        256 x 646    fakeregfile_128x64  2 x 11   22
large  ``u_mbp.u_colr.u_ram``              64 x 128     fakeregfile_64x64   1 x 2    2
large  ``u_itq.u_buf.u_ram``               108 x 256    fakeregfile_128x64  1 x 4    4
large  ``u_ref.u_data`` word banks (16)    128 x 128    fakeregfile_128x64  1 x 2    32
large  ``u_ref.u_data.u_queue.u_ram``      128 x 61     fakeregfile_128x64  1 x 1    1
large  ``u_ipr.u_line``                    512 x 256    fakeregfile_128x64  4 x 4    16
large  ``u_dbf.u_line``                    256 x 1079   fakeregfile_128x64  2 x 17   34
large  ``u_dbf.u_rx``                      64 x 128     fakeregfile_64x64   1 x 2    2
large  ``u_axi.u_wb.u_rows``               384 x 128    fakeregfile_128x64  3 x 2    6
small  ``u_mbp.u_nbctx.u_line``            16 x 370     fakeregfile_32x46   1 x 9    9
small  ``u_mbp.u_mvp.u_nbr.u_line``        16 x 646     fakeregfile_32x46   1 x 15   15
small  ``u_itq.u_buf.u_ram``               108 x 256    fakeregfile_128x64  1 x 4    4
small  ``u_ipr.u_line``                    32 x 256     fakeregfile_32x46   1 x 6    6
small  ``u_dbf.u_line``                    16 x 1079    fakeregfile_32x46   1 x 24   24
small  ``u_dbf.u_rx``                      64 x 128     fakeregfile_64x64   1 x 2    2
small  ``u_axi.u_wb.u_rows``               384 x 128    fakeregfile_128x64  3 x 2    6
=====  ==================================  ===========  ==================  =======  =====

Three shapes fit the macros poorly. The 1,079-bit word of the deblocking line
store needs 17 tiles side by side, and in the small build its 16 words fill
only half of each 32-word tile, as do the 16-word neighbour line stores of
``ids_mbp``. In the small build the 16 reference cache word banks of
``ids_ref`` hold exactly 4,096 bits each, so they stay in flip-flops (65,536
bits in all), which makes that unit larger than its large-build version.

The intra line store of the large build keeps only its lower two rows of
tiles, because the upper half of the array is meant for MBAFF pair rows and
the RTL does not address it yet. Synthesis removes tiles that are never read.

4. Results
==========

The figures below come from one run of ``make synth`` on the RTL as it stood,
with ``ids_cabac`` and ``ids_cavlc`` still in development. Cell counts and
areas exclude the macros, which are counted separately with their liberty
area. Slack is the worst setup slack (WNS), TNS is the total negative slack,
and the last column counts the endpoints with negative slack.

The large build is listed below.

=========  =======  ======  ===========  ======  ===========  =======  ======  =====
Unit       Cells    Flops   Cell area    Macros  Macro area   WNS      TNS     Fails
                            (um2)                (um2)        (ps)     (ps)
=========  =======  ======  ===========  ======  ===========  =======  ======  =====
cmd        55672    13231   8558.3       0       0.0          1456.9   0.0     0
bsr        72895    10371   9578.2       0       0.0          981.6    0.0     0
cavlc      27243    4007    3702.1       0       0.0          -63.5    -299.4  6
cabac      112594   10626   13599.9      0       0.0          427.8    0.0     0
mbp        170408   23375   22011.4      36      9815.0       259.8    0.0     0
itq        136543   11181   16696.8      4       1100.8       568.7    0.0     0
ref        203446   22671   24911.8      33      9081.2       679.8    0.0     0
mci        246661   26820   31897.4      0       0.0          1181.1   0.0     0
ipr        50398    4258    6181.0       8       2201.5       1214.8   0.0     0
dbf        100753   12754   12934.5      36      9815.0       1145.1   0.0     0
axi        failed
ent_mux    5393     0       473.2        0       0.0          1585.4   0.0     0
ids_top    1182006  139294  150544.5     117     32013.5      328.2    0.0     0
=========  =======  ======  ===========  ======  ===========  =======  ======  =====

The small build is listed below.

=========  =======  ======  ===========  ======  ===========  =======  ======  =====
Unit       Cells    Flops   Cell area    Macros  Macro area   WNS      TNS     Fails
                            (um2)                (um2)        (ps)     (ps)
=========  =======  ======  ===========  ======  ===========  =======  ======  =====
cmd        55513    13231   8553.9       0       0.0          1473.2   0.0     0
bsr        72895    10371   9578.2       0       0.0          981.6    0.0     0
cavlc      27243    4007    3702.1       0       0.0          -63.5    -299.4  6
cabac      89129    10082   11079.6      0       0.0          425.9    0.0     0
mbp        171348   24673   22469.6      24      1977.9       157.5    0.0     0
itq        112782   10931   13895.5      4       1100.8       574.3    0.0     0
ref        472605   78041   63526.2      0       0.0          1129.7   0.0     0
mci        160812   24062   21422.8      0       0.0          1187.5   0.0     0
ipr        49418    4253    6099.1       6       494.5        1229.4   0.0     0
dbf        94912    12477   12153.6      26      2436.6       1114.1   0.0     0
axi        failed
ent_mux    5393     0       473.2        0       0.0          1585.4   0.0     0
ids_top    1312050  192128  172953.6     60      6009.7       335.9    0.0     0
=========  =======  ======  ===========  ======  ===========  =======  ======  =====

The ``ids_top`` rows are the whole-design runs, in which ``ids_axi`` is a
blackbox. ``ids_axi`` does not synthesize in either build, because its write-back
submodule ``ids_axi_wb`` receives the picture interface through a modport with
the output ``axi_err``, which only ``ids_axi`` drives. Once the unit is kept as
its own module, the undriven submodule output conflicts with the parent's
driver and the flow stops.

5. Failing paths
================

The paths with negative slack are listed below. They are the same in both
builds.

=====  =======================  ===========================  ===========
Unit   Startpoint               Endpoint                     Slack (ps)
=====  =======================  ===========================  ===========
cavlc  ``bits.window[63]``      ``bits.advance_len[1]``      -63.5
cavlc  ``bits.window[63]``      ``bits.advance_len[2]``      -63.5
cavlc  ``bits.window[63]``      ``bits.advance_len[4]``      -63.0
cavlc  ``bits.window[63]``      ``bits.advance_len[5]``      -49.1
cavlc  ``bits.window[63]``      ``bits.advance_len[0]``      -30.2
cavlc  ``bits.window[63]``      ``bits.advance_len[3]``      -30.2
=====  =======================  ===========================  ===========

These paths run from an input of ``ids_cavlc`` to one of its outputs through
about 1.8 ns of logic, which exceeds the 1,750 ps that the two port budgets
leave. In the whole design the same loop starts at the bit window register of
``ids_bsr``, passes ``ids_ent_mux`` and ``ids_cavlc`` and returns to the window
register, and it is the worst path of the small build with 335.9 ps of slack.
In the large build the worst path is the same loop through the CABAC engine
(``u_cabac/u_engine.rsp_bin1`` to ``u_bsr/u_window.fill_q[6]``) with 328.2 ps.
Both loops cross three units in about 2.6 ns before any wire is placed, so
they are the paths most likely to fail after placement.

6. Make targets
===============

The targets are listed below. Both run outside the per-landing checks.

===================  ==========================================================
Target               Function
===================  ==========================================================
``make synth``       synthesis of every unit of both builds, OpenSTA of each
                     unit and of the whole design, summary in
                     ``build/syn/summary.txt``, nonzero exit on a failed unit
                     or a negative setup slack
``make synth-unit``  the whole layout flow for one block (``SYN_UNIT``,
                     ``SYN_FILES``, ``SYN_TARGET``)
===================  ==========================================================

Each unit is built in ``build/syn/<build>/<unit>``, where ``paths_full.txt``
holds the five worst paths in full. ``JOBS`` (3 by default) sets how many units
are synthesized at once.

7. Limitations
==============

The following are not done or not covered.

* ``ids_axi`` has no netlist in either build, so its own paths and the paths
  through it are not timed, and its six write-back tiles are not counted.
* Timing is taken before placement, with an ideal clock and pin loads only.
  Hold and the fast corner are checked by the layout flow only.
* The whole-design run joins separately synthesized units. It carries no
  optimization across unit boundaries.
* No synthesized netlist has been simulated. ``syn/ids_ram_macros.v`` holds
  the macro models that a gate-level simulation needs.
* The synthesis of the large build's ``ids_ref`` took 1 h 43 min, most of it
  in ABC, so a full ``make synth`` takes about two hours on three cores.
