==========================================
Idstein-AVCD Implementation
==========================================

1. Flow
=======

The design is synthesized on the ASAP7 platform of the OpenROAD flow, one unit
at a time, for the large build (``SMALL = 0``) and the small build
(``SMALL = 1``). Each unit goes through the flow's own synthesis step, which
reads the SystemVerilog through the slang frontend with ``IDS_ASAP7_MACROS``
defined, flattens the unit and maps it with ABC onto the RVT standard cells of
the slow corner. The configuration and the SDC are those of ``syn/orfs``, so
the synthesis of ``make synth`` is the first step of the layout flow. ABC runs
its area script to shorten the run time of the large flattened units. Its
netlists are slower than those of the speed script, so the slack figures below
are pessimistic in that respect.

The unit netlists are timed with OpenSTA at the slow corner. The clock is ideal
and the nets carry only pin loads, because nothing is placed yet. A second
OpenSTA run times the whole design. ``ids_top`` is elaborated with every unit
turned into a blackbox of the same name, and this top-level netlist is linked
with the unit netlists, so the paths between units are timed as well. A unit
without a netlist stays a blackbox in that run, which is then reported as
incomplete and fails ``make synth``.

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
False path              --        from ``rst_n``, through ``core_rst_n``
======================  ========  =========================================

The two resets are synchronous and each is one net of several thousand loads,
which the flow buffers only during placement. Their paths are therefore cut
before placement, so synthesis timing covers data pins only.

Note that the unit runs give every unit port the same 600 ps budget outside
the unit. A path that leaves one unit late and enters the next one late can
pass both unit runs and still fail, so only the whole-design run covers it.

2. RAM mapping
==============

Every array over 4,096 bits sits behind ``ids_ram_1r1w`` or ``ids_ram_1rw``.
With ``IDS_ASAP7_MACROS`` defined, the wrapper builds such an array from a grid
of macro tiles, and arrays up to 4,096 bits stay in flip-flops. Without the
define, simulation, lint and the elaboration checks see the behavioural model.
The flow stops on any inferred memory over 4,096 bits, so a unit that
synthesizes has none outside the wrappers.

The 1R1W wrapper uses the fakeregfile macros and the 1RW wrapper the fakeram
macros. For each instance the wrapper picks the macro whose tiles cost the
least floorplan area, counting each tile as its LEF outline grown by the 2 um
placement halo, and the fewer tiles on a tie. Depth is split on the upper
address bits. A row of tiles is enabled only when addressed, and a register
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
them. The platform's own Verilog models are not used, because their
fakeregfile pins do not match the liberty files and their fakeram write ORs
the data into the array.

Every array instance and its macros are listed in the architecture document,
section 6.6. Every instance uses the 1R1W wrapper on a 1R1W macro, so no unit
needs to arbitrate between a fill or a line store write and a read. The 1RW
wrapper chooses among the fifteen fakeram shapes of the platform in the same
way and has no instance yet.

The macro path is simulated and linted with the project's macro models.
``make lint`` runs Verilator and slang on both builds with and without the
define, and ``make test-top-macros`` runs the top-level default set on
harnesses built with it.

3. Results
==========

The figures below come from the unit runs and the whole-design run of
``make synth``. Cell counts and areas exclude the macros, which are counted
separately with their liberty area. WNS is the worst setup slack, TNS the total
negative slack, and the last column counts endpoints with negative slack. The
``ids_top`` row is the whole-design run, whose cells include every synthesized
unit. ``ids_dbf`` was synthesized before the restructured deblocking filter,
and the whole-design run before that and the CAVLC changes of section 4. The
``ids_cavlc`` rows come from unit runs of this revision.

The large build is listed below. ``ids_axi`` has no netlist (section 4), so it
is a blackbox in the whole-design run, and its own paths and those through it
are not timed.

===========  ============  =======  =========  ======  ==========  ====  =======  =========
Unit         Cells         Flops    Cell area  Macros  Macro area  WNS   TNS      Failing
                                    (um2)              (um2)       (ps)  (ps)     endpoints
===========  ============  =======  =========  ======  ==========  ====  =======  =========
ids_cmd      62,516        13,231   9,401      0       0           1647  0        0
ids_bsr      70,865        10,371   9,464      0       0           1265  0        0
ids_cavlc    37,123        4,436    4,680      0       0           294   0        0
ids_cabac    112,431       10,640   13,293     0       0           124   0        0
ids_mbp      183,942       24,696   23,566     36      9,815       650   0        0
ids_itq      171,516       11,181   19,693     4       1,101       1106  0        0
ids_ref      213,746       22,671   26,817     33      9,081       692   0        0
ids_mci      253,785       26,820   32,024     0       0           1302  0        0
ids_ipr      58,185        5,624    7,191      16      4,403       1292  0        0
ids_dbf      97,627        12,754   12,596     36      9,815       1084  0        0
ids_axi      synth-failed
ids_ent_mux  7,253         0        668        0       0           1566  0        0
ids_top      1,259,855     141,995  158,454    125     34,215      -192  -24049   148
===========  ============  =======  =========  ======  ==========  ====  =======  =========

The small build is listed below. Its unit runs were not all complete, so its
whole design has not been timed. A unit marked "not run" has no figures.

===========  =======  ======  =========  ======  ==========  ====  =======  =========
Unit         Cells    Flops   Cell area  Macros  Macro area  WNS   TNS      Failing
                              (um2)              (um2)       (ps)  (ps)     endpoints
===========  =======  ======  =========  ======  ==========  ====  =======  =========
ids_cmd      60,567   13,231  9,236      0       0           1630  0        0
ids_bsr      71,374   10,371  9,497      0       0           1236  0        0
ids_cavlc    37,123   4,436   4,680      0       0           294   0        0
ids_cabac    92,004   10,092  11,118     0       0           460   0        0
ids_mbp      not run
ids_itq      126,098  10,931  15,038     4       1,101       1030  0        0
ids_ref      464,356  78,041  63,237     0       0           1366  0        0
ids_mci      160,649  24,070  21,514     0       0           1313  0        0
ids_ipr      not run
ids_dbf      not run
ids_axi      not run
ids_ent_mux  7,253    0       668        0       0           1566  0        0
ids_top      not run
===========  =======  ======  =========  ======  ==========  ====  =======  =========

4. Failing paths
================

In the large build's whole-design run of section 3 every path with negative
slack lay on the loop from the CAVLC decoder back to the bit window of
``ids_bsr``, with a worst slack of -192.3 ps at 148 window registers
(``buffer_q``, ``fill_q``, ``dist_q``, ``byte_phase``). On the worst path 77 of
95 cells lay in ``ids_cavlc``, whose output arrived after 2.56 ns. A later unit
run of ``ids_cavlc`` with the residual pipeline still missed its port budgets
by 66.8 ps (``bits.window[59]`` to ``bits.advance_len[0]``).

``ids_cavlc`` now asserts ``advance`` from the state of the parser that owns the
window and forms the element length without validity checks (architecture
document, section 4.8). On this revision the unit runs of the loop's units and
a timing run of the loop across them gave the figures below. The loop run is
the whole-design run of ``make synth`` restricted to those units. The top level
was stitched by ``syn/stitch.tcl``, and ``syn/sta.tcl`` linked it with the
netlists of ``ids_bsr``, ``ids_ent_mux``, ``ids_cavlc`` and ``ids_cabac`` from
their unit runs and left the other units as blackboxes. ``make synth`` itself
was not run on this revision.

===================================  ======================================  ========
Run                                  Make target                             WNS (ps)
===================================  ======================================  ========
``ids_cavlc`` unit, large build      ``build/syn/large/cavlc/status``        293.9
``ids_cavlc`` unit, small build      ``build/syn/small/cavlc/status``        293.9
``ids_bsr`` unit                     ``build/syn/large/bsr/status``          1264.7
``ids_ent_mux`` unit                 ``build/syn/large/ent_mux/status``      1565.6
``ids_cabac`` unit                   ``build/syn/large/cabac/status``        190.2
CAVLC loop, window to window         the unit runs above, then ``sta.tcl``   754.5
CABAC loop, engine result to window  the unit runs above, then ``sta.tcl``   165.4
===================================  ======================================  ========

The worst path of the ``ids_cavlc`` unit run goes from ``bits.window[63]`` to
``bits.advance_len[3]`` and stays within the 600 ps port budgets on both sides.
``bits.advance`` no longer depends on the window. On the worst path of the CAVLC
loop the window leaves its register after 109.0 ps and passes ``ids_ent_mux``
by 174.2 ps. The length leaves ``ids_ent_mux`` after 1,615.9 ps, 37 cells
later, and reaches the window register after 2,172.1 ps, 22 cells later in
``ids_bsr``.

The CABAC loop, from the engine's result register ``rsp_bin1`` to the window
registers, has 165.4 ps of slack with the same unit netlists, against 134.5 ps
in the whole-design run of section 3 on an earlier revision of ``ids_cabac``.
The window logic that it passes is unchanged. It is the first path to watch
once wires are placed.

In the large build no path in ``ids_cmd``, ``ids_itq``, ``ids_ref``,
``ids_mci``, ``ids_ent_mux`` or the CABAC engine misses 3.0 ns, in the unit
runs or in the whole design. In the small build the unit runs of the same
units pass as well.

``ids_axi`` does not synthesize. Its write-back submodule ``u_wb``
(``ids_axi_wb``) receives the picture interface through the modport whose
outputs ``axi_err``, ``idle`` and ``wb_done`` are driven by ``ids_axi`` itself.
With the hierarchy kept, the flow finds the submodule output ``pic.axi_err``
tied to constants and stops. The write-back submodule needs a modport without
those outputs.

5. Make targets
===============

The targets are listed below. ``lint-macros`` is part of ``make lint``. The
others run outside the per-landing checks.

=========================  ======================================================
Target                     Function
=========================  ======================================================
``make synth``             synthesis of every unit of both builds, OpenSTA of each
                           unit and of the whole design, summary in
                           ``build/syn/summary.txt``, nonzero exit on a failed
                           unit, an incomplete whole-design run or a negative
                           setup slack
``make lint-macros``       Verilator and slang on both builds with the macro
                           composition and models
``make test-top-macros``   top-level default set on harnesses with the macro
                           composition and models
``make synth-unit``        the whole layout flow for one block (``SYN_UNIT``,
                           ``SYN_FILES``, ``SYN_TARGET``)
=========================  ======================================================

Each unit is built in ``build/syn/<build>/<unit>``, where ``paths_full.txt``
holds the five worst paths in full. ``JOBS`` sets how many units are
synthesized at once.

6. Limitations
==============

The following are not done or not covered.

* Timing is taken before placement, with an ideal clock and pin loads only.
  Hold and the fast corner are checked by the layout flow only.
* The whole-design run joins separately synthesized units, with no
  optimization across unit boundaries.
* No synthesized netlist has been simulated. ``syn/ids_ram_macros.v`` holds
  the macro models that a gate-level simulation needs.
