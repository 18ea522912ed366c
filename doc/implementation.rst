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

A run can be limited to some units and one build, for example
``make synth SYN_UNITS="axi mbp" BUILDS=small``. Only the units named are
synthesized again, and the whole design is timed over their new netlists and
the netlists that the other units left in the build folder. Every run records
the source revision (``git describe``) beside its figures, and the summary
lists it for each unit, so figures of an older revision can be told apart.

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

The figures below come from the unit runs and the whole-design runs of
``make synth``. Cell counts and areas exclude the macros, which are counted
separately with their liberty area. WNS is the worst setup slack, TNS the total
negative slack, and the last column counts endpoints with negative slack. The
``ids_top`` row is the whole-design run, whose cells include every synthesized
unit. The ``ids_cabac`` and ``ids_dbf`` figures were taken before the
macroblock-layer context selection moved into ``ids_cabac_mbctx`` and the edge
filter pipeline into ``ids_dbf_edge``. The ``ids_cavlc`` rows and both
whole-design runs predate the CAVLC changes of section 4, whose own figures are
given there. Every other unit was synthesized from the RTL as it stands.

The large build is listed below.

===========  ============  =========  =========  ======  ==========  ======  ======  =========
Unit         Cells         Flops      Cell area  Macros  Macro area  WNS     TNS     Failing
                                      (um2)              (um2)       (ps)    (ps)    endpoints
===========  ============  =========  =========  ======  ==========  ======  ======  =========
ids_cmd      58,216        13,247     9,142      0       0           1612.1  0       0
ids_bsr      70,865        10,371     9,464      0       0           1264.7  0       0
ids_cavlc    31,447        4,445      4,153      0       0           -73.3   -407.0  7
ids_cabac    113,364       10,641     13,325     0       0           125.6   0       0
ids_mbp      186,154       24,705     23,835     36      9,815       588.8   0       0
ids_itq      171,516       11,181     19,693     4       1,101       1106.0  0       0
ids_ref      213,746       22,671     26,817     33      9,081       692.1   0       0
ids_mci      253,785       26,820     32,024     0       0           1302.4  0       0
ids_ipr      58,576        5,620      7,219      16      4,403       1279.8  0       0
ids_dbf      287,379       22,016     32,480     70      19,171      520.5   0       0
ids_axi      75,503        12,163     10,001     6       1,651       261.7   0       0
ids_ent_mux  7,253         0          668        0       0           1565.6  0       0
ids_top      1,527,804     163,880    188,821    165     45,223      91.1    0       0
===========  ============  =========  =========  ======  ==========  ======  ======  =========

The small build is listed below.

===========  ============  =========  =========  ======  ==========  ======  ======  =========
Unit         Cells         Flops      Cell area  Macros  Macro area  WNS     TNS     Failing
                                      (um2)              (um2)       (ps)    (ps)    endpoints
===========  ============  =========  =========  ======  ==========  ======  ======  =========
ids_cmd      58,862        13,247     9,223      0       0           1654.8  0       0
ids_bsr      70,865        10,371     9,464      0       0           1264.7  0       0
ids_cavlc    31,447        4,445      4,153      0       0           -73.3   -407.0  7
ids_cabac    92,113        10,111     11,118     0       0           541.4   0       0
ids_mbp      214,209       29,928     27,731     24      1,978       680.9   0       0
ids_itq      126,098       10,931     15,038     4       1,101       1030.5  0       0
ids_ref      464,356       78,041     63,237     0       0           1365.9  0       0
ids_mci      160,649       24,070     21,514     0       0           1313.2  0       0
ids_ipr      71,517        8,236      9,074      12      989         1232.1  0       0
ids_dbf      308,229       26,057     35,292     49      4,332       405.9   0       0
ids_axi      75,276        12,137     9,986      6       1,651       277.6   0       0
ids_ent_mux  7,253         0          668        0       0           1565.6  0       0
ids_top      1,680,874     227,574    216,498    95      10,051      342.1   0       0
===========  ============  =========  =========  ======  ==========  ======  ======  =========

The small build's ``ids_ref`` holds its 8 KB cache in flip-flops, because each
of its sixteen data banks is 4,096 bits and stays below the macro threshold of
the RAM wrappers. It is the largest unit of the small build for that reason.

4. Failing paths
================

In the runs of section 3 the only unit with negative slack is
``ids_cavlc``. Its seven failing endpoints are the ports ``bits.advance_len`` and ``bits.advance``,
reached from ``bits.window`` through the CAVLC residual pipeline, and the worst
misses by 73.3 ps. The unit run gives each of these ports 600 ps outside the
unit, on both sides, so the path is a failure of the port budget. The same loop
runs from the bit window register of ``ids_bsr`` through ``ids_cavlc`` and
``ids_ent_mux`` back to the bit window, and in the small build's whole design
this is the worst path, with 342.1 ps of slack and 51 of its cells in
``ids_cavlc``. In the large build's whole design the loop is not among the
twenty worst paths.

The worst path of the large build's whole design is the CABAC loop, from the
engine's result register (``u_engine.rsp_bin1``) through ``ids_ent_mux`` to the
bit window of ``ids_bsr``, with 91.1 ps of slack and 61 of its 80 cells in
``ids_cabac``. The twenty worst paths of the large build all take this loop.
In the unit run of ``ids_cabac`` the same path ends at ``bits.advance`` with
125.6 ps against the port budget. It is the first path to watch once wires are
placed. In the small build, with one bin per cycle, the worst path of
``ids_cabac`` has 541.4 ps.

``ids_cavlc`` now asserts ``advance`` from the state of the parser that owns the
window and forms the element length without validity checks (architecture
document, section 4.8). On this revision the unit runs of the loop's units and
a timing run of the loop across them gave the figures below. The loop run is
the whole-design run of ``make synth`` restricted to those units. The top level
was stitched by ``syn/stitch.tcl``, and ``syn/sta.tcl`` linked it with the
netlists of ``ids_bsr``, ``ids_ent_mux``, ``ids_cavlc`` and ``ids_cabac`` from
their unit runs and left the other units as blackboxes. The whole-design runs
of section 3 predate these changes.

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
registers, has 165.4 ps of slack with the same unit netlists, against 91.1 ps
in the large build's whole-design run of section 3, which predates these
changes.

The shift and saturation stage of ``ids_itq``, the tag compare and miss
allocation of ``ids_ref``, the read arbitration of ``ids_axi`` and the token
FIFO of ``ids_mbp`` are not among the worst paths of their unit runs, so the
unit's WNS bounds their slack from below in both builds.

``ids_axi`` synthesizes with its hierarchy kept, in both builds, and meets
3.0 ns with 261.7 ps (large) and 277.6 ps (small). Its worst paths run from the
spill record sizes (``rec_beats``) to the burst address registers of the row
spill engine, against the 600 ps input budget.

5. Make targets
===============

The targets are listed below. ``lint-macros`` is part of ``make lint``. The
others run outside the per-landing checks.

=========================  ======================================================
Target                     Function
=========================  ======================================================
``make synth``             synthesis of the units of ``SYN_UNITS`` (default
                           all) in the builds of ``BUILDS`` (default both),
                           OpenSTA of each unit and of the whole design, summary
                           in ``build/syn/summary.txt``, nonzero exit on a
                           failed or missing unit, an incomplete whole-design
                           run, a report line it cannot parse or a negative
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
synthesized at once. The summary gives cells, flip-flops, areas, macros, WNS,
TNS and failing endpoints per unit, the three worst paths of each unit run and
the twenty worst of the whole design.

6. Limitations
==============

The following are not done or not covered.

* Timing is taken before placement, with an ideal clock and pin loads only.
  Hold and the fast corner are checked by the layout flow only.
* The whole-design run joins separately synthesized units, with no
  optimization across unit boundaries.
* ``make synth`` fails while the ``ids_cavlc`` unit run misses its port
  budget, even where the whole design meets 3.0 ns, because the summary counts
  negative slack in every run.
* No synthesized netlist has been simulated. ``syn/ids_ram_macros.v`` holds
  the macro models that a gate-level simulation needs.
