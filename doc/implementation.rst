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
unit runs, to the ports of ``ids_top`` in the whole-design run and to the ports
of each layout block (section 5).

======================  ========  =========================================
Constraint              Value     Applies to
======================  ========  =========================================
Clock period            3,000 ps  ``clk``
Clock uncertainty       50 ps     setup and hold
Input delay, maximum    600 ps    every input except ``clk``
Input delay, minimum    50 ps     every input except ``clk``
Output delay, maximum   600 ps    every output
Output delay, minimum   50 ps     every output
Input drive             BUFx2     every input except ``clk``
                                  (``BUFx2_ASAP7_75t_R``, output ``Y``)
Output load             3.898 fF  every output
False path              --        from ``rst_n``, through ``core_rst_n``,
                                  before placement only
======================  ========  =========================================

The two resets are synchronous and each is one net of several thousand loads,
which the flow buffers only during placement. Their paths are therefore cut in
the timing of ``make synth``, so that it covers data pins only. The SDC applies
the cut only when the variable ``ids_unplaced`` is set, which ``syn/sta.tcl``
does for a netlist without parasitics. The layout flow leaves it unset, so from
the floorplan on the resets are timed like any other input, and so is the
post-route timing of section 5. This is the only timing exception.

The drive and load are the flow's own synthesis assumptions (its smallest
buffer and 3.898 fF), so that every port is timed with a real input transition
and a real output load. Figures measured before they were added, with ideal
input edges and unloaded outputs, are marked as such in the results.

No run times the reset nets between units. The register that drives
``core_rst_n`` sits in ``ids_cmd_seq``, and its net reaches the synchronous
resets of every decoding unit and of the client side of ``ids_axi``, and the
``rst_n`` port reaches ``ids_cmd`` and ``ids_axi``. ``make synth`` cuts both
nets, and each layout run times only the part inside its block, against the
600 ps budget at the block's reset port. The part between blocks would be
buffered and timed only in a layout of the whole design, which does not exist
(section 5.5). A unit whose branch arrived an edge late would leave reset a
cycle after the others, and after a one-edge hardware reset it could report a
stale event after the event mask has reopened. This is listed as a known issue
in the Top-Level Verification document, section 8.

Note that the unit runs give every unit port the same 600 ps budget outside
the unit. A path that leaves one unit late and enters the next one late can
pass both unit runs and still fail, so only the whole-design run covers it.

2. RAM mapping
==============

Every RAM over 4,096 bits sits behind ``ids_ram_1r1w`` or ``ids_ram_1rw``.
With ``IDS_ASAP7_MACROS`` defined, the 1R1W wrapper builds an array of 4,096
bits or more from a grid of macro tiles, and smaller arrays stay in
flip-flops. The 1RW wrapper keeps arrays of up to 4,096 bits in flip-flops.
Without the define, simulation, lint and the elaboration checks see the
behavioural model. The flow stops on any inferred memory over 4,096 bits, so a
unit that synthesizes has none outside the wrappers. The register arrays held
in flip-flops outside them are listed with their reasons in the architecture
document, section 6.7.

The 1R1W threshold includes 4,096 bits because the small build's sixteen
reference cache banks and the stream buffer of ``ids_bsr`` in both builds are
exactly 32 words of 128 bits. With its cache banks in flip-flops, the small
build's ``ids_ref`` synthesized to 78,041 flip-flops and 464,356 cells
(``make synth``), more than any other unit. Each of these arrays is three
fakeregfile_32x46 tiles, with ten padding bits. No other wrapper instance of
either build is exactly 4,096 bits, so no other instance changed its mapping.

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
section 6.7, together with the arrays over 2,048 bits that are held in
flip-flops. Every instance uses the 1R1W wrapper on a 1R1W macro, so no unit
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
``make synth``. Every one of them was measured before the constraints gave
the ports a drive and a load (section 1), and before the changes of the
picture close, the co-located reader, the pair and row positions of
``ids_mbp_nbctx`` and the ``next_mb`` width. Cell counts and areas exclude the macros, which are counted
separately with their liberty area. WNS is the worst setup slack, TNS the total
negative slack, and the last column counts endpoints with negative slack. The
``ids_top`` row is the whole-design run, whose cells include every synthesized
unit. ``build/syn/summary.txt`` lists the source revision of each unit
netlist. The large build was synthesized again after the changes of
``ids_cmd`` (the gate on the unit error events, section 3 of the Architecture
document), ``ids_mbp`` (the concealment QP), ``ids_mci_seq`` (the partition
hand-over), ``ids_bsr_nal`` (the end of a NAL unit at 0x000000) and
``ids_itq_idct8`` (its buffers in modules of their own). Its unit netlists
were made on revisions ``2d48877`` to ``1c0e7f7``, each from sources equal to
those of revision ``1c0e7f7`` (section 7.3), and its ``ids_top`` row is the
whole design stitched again from them on revision ``1c0e7f7``. The small
build was made on revision ``02117a5`` and has not been synthesized since
these changes.

The rebuilt storage and lanes of sections 4.9 to 4.11 and 6.6 of the
Architecture document changed the five units below, large build first, then
small build (cells, flops, macros).

=========  ===========================  ===========================
Unit       Before                       After
=========  ===========================  ===========================
ids_dbf    287,379 / 22,016 / 70        87,706 / 9,392 / 84
           308,229 / 26,057 / 49        109,118 / 13,667 / 63
ids_mci    253,785 / 26,820 / 0         196,493 / 26,834 / 0
           160,649 / 24,070 / 0         148,562 / 24,122 / 0
ids_ref    213,746 / 22,671 / 33        180,297 / 21,863 / 33
           121,580 / 10,457 / 48        103,721 / 9,665 / 48
ids_itq    171,516 / 11,181 / 4         167,745 / 11,181 / 4
           126,098 / 10,931 / 4         121,304 / 10,931 / 4
ids_top    1,533,141 / 163,913 / 165    1,223,319 / 146,273 / 182
           1,687,334 / 227,604 / 95     1,094,626 / 142,666 / 160
=========  ===========================  ===========================

The "before" figures of ``ids_top`` and of the large build's ``ids_ref``
predate the 1R1W threshold of 4,096 bits (section 2), so they also hold the
stream buffer of ``ids_bsr`` and, in the small build, the cache banks of
``ids_ref`` in flip-flops. ``ids_itq`` changes little in total, because its
lanes replace logic of the same size. The gain is that each lane is laid out
once.

The large build is listed below.

===========  ============  =========  =========  ======  ==========  ======  ======  =========
Unit         Cells         Flops      Cell area  Macros  Macro area  WNS     TNS     Failing
                                      (um2)              (um2)       (ps)    (ps)    endpoints
===========  ============  =========  =========  ======  ==========  ======  ======  =========
ids_cmd      53,231        13,248     8,814      0       0           1594.3  0       0
ids_bsr      53,569        6,150      6,693      3       247         1252.7  0       0
ids_cavlc    37,549        4,436      4,714      0       0           323.4   0       0
ids_cabac    111,323       10,642     13,214     0       0           167.0   0       0
ids_mbp      186,301       24,744     23,789     36      9,815       637.4   0       0
ids_itq      166,680       11,181     19,419     4       1,101       1083.2  0       0
ids_ref      180,297       21,863     23,064     33      9,081       541.7   0       0
ids_mci      195,850       26,834     25,850     0       0           1327.3  0       0
ids_ipr      58,576        5,620      7,219      16      4,403       1279.8  0       0
ids_dbf      87,706        9,392      10,687     84      23,116      560.1   0       0
ids_axi      75,503        12,163     10,001     6       1,651       261.7   0       0
ids_ent_mux  7,258         0          722        0       0           1565.0  0       0
ids_top      1,213,843     146,273    154,186    182     49,414      191.5   0       0
===========  ============  =========  =========  ======  ==========  ======  ======  =========

The small build is listed below.

===========  ============  =========  =========  ======  ==========  ======  ======  =========
Unit         Cells         Flops      Cell area  Macros  Macro area  WNS     TNS     Failing
                                      (um2)              (um2)       (ps)    (ps)    endpoints
===========  ============  =========  =========  ======  ==========  ======  ======  =========
ids_cmd      61,248        13,247     9,500      0       0           1681.5  0       0
ids_bsr      53,240        6,150      6,630      3       247         1251.4  0       0
ids_cavlc    37,549        4,436      4,714      0       0           323.4   0       0
ids_cabac    92,106        10,112     11,120     0       0           574.9   0       0
ids_mbp      213,727       29,963     27,684     24      1,978       723.6   0       0
ids_itq      121,304       10,931     14,590     4       1,101       1073.4  0       0
ids_ref      103,721       9,665      12,154     48      3,956       264.8   0       0
ids_mci      148,562       24,122     20,331     0       0           1321.9  0       0
ids_ipr      71,517        8,236      9,074      12      989         1232.1  0       0
ids_dbf      109,118       13,667     13,549     63      8,276       362.5   0       0
ids_axi      75,276        12,137     9,986      6       1,651       277.6   0       0
ids_ent_mux  7,258         0          722        0       0           1565.0  0       0
ids_top      1,094,626     142,666    140,052    160     18,198      264.8   0       0
===========  ============  =========  =========  ======  ==========  ======  ======  =========

The small build's ``ids_ref`` holds its 8 KB cache in 48 fakeregfile_32x46
tiles, three for each of its sixteen banks. With the banks in flip-flops it
had 464,356 cells and 78,041 flip-flops. Its worst path in the unit run runs
from the miss table (``u_miss.r1_tag``) through the fill address to the line
presence bits of the tag stage. The fill address drives the write address pins
of all 48 tiles, and before placement that net is a single unbuffered inverter
with a large load, which leaves 264.8 ps of slack in the banked tag stage
(186.4 ps before it). The layout flow buffers such nets during placement.

4. Worst paths
==============

No path of either build misses 3.0 ns before placement. The worst path of the
large build's whole design is the CABAC loop, from the engine's result
register (``u_engine.rsp_bin1``) through ``ids_ent_mux`` to the bit window
registers of ``ids_bsr``, with 191.5 ps of slack. The twenty worst paths of
the large build all take this loop, which is the first path to watch once
wires are placed. In the unit run of ``ids_cabac`` the same path ends at
``bits.advance`` with 167.0 ps against the port budget. The netlists before
the decoding position rule of the Interface Specification, section 10.2,
changed ``ids_cabac_ctl`` gave 236.5 and 252.7 ps.

The worst path of the small build's whole design runs from the miss table of
``ids_ref`` (``u_miss.r1_tag``) through the fill address to the line presence
bits of the tag banks, with 264.8 ps, as in its unit run. The small build's CABAC engine
decodes one bin per cycle, and its loop to the bit window is not among the
twenty worst paths.

``ids_cavlc`` asserts ``advance`` from the state of the parser that owns the
window and forms the element length without validity checks (architecture
document, section 4.8). Its unit run has 323.4 ps (``bits.window[63]`` to
``bits.advance_len[2]``, within the 600 ps port budgets on both sides), and the
CAVLC loop from the window register back to it is not among the twenty worst
paths of either whole design. Before this change the unit run missed its port
budget by 73.3 ps.

The shift and saturation stage of ``ids_itq``, the tag compare and miss
allocation of ``ids_ref``, the read arbitration of ``ids_axi`` and the token
FIFO of ``ids_mbp`` are not among the worst paths of their unit runs, so the
unit's WNS bounds their slack from below in both builds.

``ids_axi`` synthesizes with its hierarchy kept, in both builds, and meets
3.0 ns with 261.7 ps (large) and 277.6 ps (small). Its worst paths run from the
spill record sizes (``rec_beats``) to the burst address registers of the row
spill engine, against the 600 ps input budget.

5. Layout
=========

5.1 Flow
--------

``make pnr`` lays out the design block by block with the stock OpenROAD flow
on ASAP7, from the RTL to the routed and filled layout, with the configuration
and the SDC of ``make synth`` (``syn/orfs``). The flow reads the libraries of
both corners of the platform (``CORNERS = WC BC``). Pins may sit on
every track of the die edge (``PLACE_PINS_ARGS``), because the unit interfaces
are wide. Clock tree synthesis builds the tree without a special routing
rule for the root net (``CTS_ARGS``), because the flow's default rule gives
that net double spacing, which the pins on the neighbouring tracks of the
``clk`` pin cannot leave (section 5.4). The blocks are listed in ``syn/blocks.txt``. ``PNR_BLOCKS`` names the
blocks of a run (default all of the list), ``PNR_CORES`` the cores of each
flow, and each block is laid out in ``build/pnr/<block>``. The source revision
(``git describe``), a hash of the block's source files and a hash of the flow
files (``syn/orfs/config.mk``, ``syn/orfs/constraints.sdc``,
``syn/pnr_elab.tcl`` and the block's line of ``syn/blocks.txt``) are recorded
there before the flow starts.

After routing, OpenSTA times the routed netlist once per corner, with that
corner's libraries, the parasitics that OpenRCX extracted and a propagated
clock (``syn/sta.tcl``). ``syn/pnr_summary.py`` then prints one row per block
with its cells, cell area, utilization, setup and hold WNS and TNS at both
corners, the worst slack of the reset paths, the unrouted nets and the router's
DRC violations. It fails on a block that has not run, a missing report, a line
it cannot parse, a cell without a liberty model, a reset port without a timed
path, any negative slack, unrouted net or DRC violation, and on a block whose
source files or flow files have changed since its run, which it marks as
stale. A run made before the flow hash was recorded is compared with the flow
files of its own revision.

5.2 Constraints
---------------

The layout runs use the constraints of section 1 at every port of the block:
the 3,000 ps clock with 50 ps of uncertainty for setup and hold, and at every
port but ``clk`` a maximum delay of 600 ps and a minimum delay of 50 ps outside
the block, kept apart for setup and hold. The choices below apply once the
block is placed. Each is written with its reason in the SDC, and the hold
margin in the flow configuration (``syn/orfs/config.mk``).

The port delays count from the clock at a register of the block. A port delay
is the time outside the block from a register of the neighbouring block, or to
one, and the clock tree of the whole design clocks those registers together
with the registers of this block, which see the clock only after this block's
own tree. The SDC therefore gives each port delay the clock pin of one
flip-flop of the block as its reference (``-reference_pin``): the first
flip-flop by name, which keeps its name through the flow, never a RAM macro.
Before the clock tree is built, and in every run of ``make synth``, that clock
is ideal and arrives with the clock at ``clk``, so the constraints of section 1
mean what they did. The pre-placement timing (``syn/sta.tcl``) of the
synthesized ``cabac_init`` gives the same figures and the same worst paths
with the reference as with the delays taken at ``clk``. After clock tree
synthesis the reference moves with the block's insertion delay, at each
corner. A block without flip-flops keeps its port delays at ``clk``, and its
port-to-port paths do not depend on the reference. The post-route timing
records the reference pin and the block's clock latencies in its reports.

Counted from the ideal clock at ``clk``, as they were before, the port delays
made every input that reaches a register within a few gates fail hold by about
the insertion delay of the tree, and every register that drives an output pass
hold by that delay too easily. In ``cabac_loop_large`` the hold repair after
clock tree synthesis found 707 endpoints at down to -177.8 ps, among them the
candidate registers of ``ids_cabac_ctx`` behind the cut context store reads,
inserted 3,891 buffers (13 % of the cell area) and stopped at the flow's buffer
limit (RSZ-0060). Those buffers would only have delayed data that the
neighbouring block's tree delays already.

The flow repairs hold after clock tree synthesis and after global routing
with parasitics estimated from the placement and the global route, and
detailed routing then moves hold slack by up to about a picosecond. Repaired
to exactly zero, two registers of ``cabac_init`` that feed back to their own
inputs through an enable mux ended at -0.08 and -0.05 ps at the fast corner
after routing. The repair therefore aims 5 ps above zero
(``HOLD_SLACK_MARGIN``). This margin applies to the repair only: a block
passes at zero slack, as before. It has a cost: the 50 ps hold uncertainty
leaves many register-to-register paths a few picoseconds above zero at the
fast corner, and in ``cabac_coef`` the repair after clock tree synthesis found
1,929 endpoints below the margin, all of them above zero (the worst at
+1.2 ps), and inserted 1,926 hold buffers, 7.7 % of the cell area. Whether a
smaller margin holds after routing has not been measured.

The resets are timed like any other input from the floorplan on, against the
same reference. The reset false paths of ``make synth`` do not apply, and no
timing exception remains. Each block must end with every net routed, no router
DRC violation and no negative setup or hold slack at either corner. A failing
path is fixed in the RTL, never by relaxing the clock or a port budget.

The model has two limits. The reference is one register, so a register that
the tree clocks earlier or later than it sees its port delays moved by that
skew. And the neighbouring block's registers are assumed to be clocked with
this block's, which only a layout of the whole design could check
(section 5.5).

5.3 Blocks
----------

A block holds at most about 40,000 cells, which the flow lays out in about an
hour within the memory of the machines used. A unit that fits is laid out
whole. A larger unit is divided along its module hierarchy. Each large child
becomes a block, and the unit's own logic is laid out with those children
removed. A block that a build changes is listed once per build, and a block
that ``SMALL`` leaves unchanged is listed once.

Slang cannot blackbox a child with interface ports, and the flow cannot place
a blackbox, so such a block is first elaborated by ``syn/pnr_elab.tcl``. It
removes every instance of the modules named, turns the nets that connected
them into ports of the block, drops the new ports that only pass a block input
through and the input bits that drive nothing, and writes the flattened block
for the flow to read. A block below its unit (``ids_mbp.u_mvp.u_direct``) is
elaborated within the unit, so that it gets the parameters of that instance,
and is laid out under the block's name. A cut turns an internal net into an
input of the block, or drops the output ports that a pattern names together
with the logic that only they use. RAM macros are always kept, so a cut never
removes the end of a path into a macro.

The units are divided as listed below, from a hierarchical synthesis of each
unit. A module not named stays inside its parent's block, so every module that
holds logic is in one block of each build that changes it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Blocks, each build
     - Blocks, both builds
   * - ``ids_cmd``
     - ``cmd`` (own logic, ``u_seq``), ``cmd_regs``, ``cmd_fetch``
     - --
   * - ``ids_bsr``
     - --
     - ``bsr`` (own logic and every child but two), ``bsr_dma``, ``bsr_list``
   * - ``ids_cavlc``
     - --
     - ``cavlc`` (whole)
   * - ``ids_cabac``
     - ``cabac`` (own logic, ``u_engine``), ``cabac_ctx``, ``cabac_mb``,
       ``cabac_resid``
     - ``cabac_ctl``, ``cabac_init``, ``cabac_coef``
   * - ``ids_ent_mux``
     - --
     - ``ent_mux`` (whole)
   * - ``ids_mbp``
     - ``mbp`` (own logic, ``u_slice``, ``u_ctl``, ``u_colw``, FIFO),
       ``mbp_colr``, ``mbp_nbctx``, ``mbp_nbr``
     - ``mbp_mvp`` (own logic, ``u_intra``), ``mbp_out``, ``mbp_direct``,
       ``mbp_mvpred``
   * - ``ids_itq``
     - ``itq_seq``, ``itq_scale`` (own logic), ``itq_idct8`` (own logic),
       ``itq_lane``, ``itq_coll``, ``itq_rowbuf``, ``itq_outbuf``
     - ``itq`` (own logic, FIFOs), ``itq_buf``, ``itq_idct4``,
       ``itq_idct8_1d``
   * - ``ids_ref``
     - ``ref`` (own logic, ``u_win``, ``u_miss``), ``ref_tag``, ``ref_data``
     - --
   * - ``ids_mci``
     - ``mci_seq``, ``mci_filt`` (own logic), ``mci_wp``
     - ``mci`` (own logic), ``mci_wgt``, ``mci_rows``, ``mci_filt_lane``,
       ``mci_buf``
   * - ``ids_ipr``
     - ``ipr`` (own logic, ``u_setup``, ``u_gather``, line store, FIFOs)
     - ``ipr_nxn``, ``ipr_mbpred``
   * - ``ids_dbf``
     - ``dbf_store``, ``dbf_edge``
     - ``dbf`` (own logic), ``dbf_buf``, ``dbf_emit``
   * - ``ids_axi``
     - ``axi`` (own logic, ``u_rd``, ``u_wb``), ``axi_spill``
     - ``axi_wr``

The own logic of a unit is shared by both builds when ``SMALL`` reaches only
the children that its block removes. In ``ids_mci`` it sets the lane count of
the nets from ``u_filt`` to ``u_wp``, which the elaboration drops with both
children, and in ``ids_dbf`` the line segments of ``u_edge``. ``ids_itq`` and
``ids_mbp_mvp`` only pass it on to their removed children. The four blocks
were elaborated and synthesized in each build on revision ``8103cf3``, which
lists them once for each build (``make build/pnr/<block>/status
PNR_TARGET=1_synth PNR_CORES=1``). The elaborated sources were compared
without comments, and the netlists as written by synthesis
(``1_2_yosys.v``), with the module name of ``mbp_mvp`` set aside because it
is the block name. The results are listed below. Where the lines are the same
in another order, only continuous assignments of a net to another net or to a
constant are ordered differently, which does not change the design.

===============  ======  ======  =========================  ==========
Block            Cells   Pins    Elaborated source          Netlist
===============  ======  ======  =========================  ==========
``mci``          154     309     same lines, another order  identical
``itq``          10,533  778     same lines, another order  identical
``mbp_mvp``      35,541  8,165   identical                  identical
``dbf``          23,868  10,523  same lines, another order  identical
===============  ======  ======  =========================  ==========

Two blocks hold the worst paths of the whole-design runs of section 4 from end
to end. ``cabac_loop_large`` (``syn/ids_cabac_loop.sv``) holds ``ids_bsr``,
``ids_cabac`` and ``ids_ent_mux`` of the large build, so the bit window loop
runs inside it from the engine's result registers through the context cache
selection of ``ids_cabac_ctx``, the sequencers of ``ids_cabac_mb`` and
``ids_cabac_resid``, ``ids_cabac_ctl``, the mux and the window control of
``ids_bsr`` to the window registers. The block stays within size because the
children off the loop are removed, the context store's reads into the cache
registers are cut (they are laid out in ``cabac_ctx_large``), and every output
port but the error vector is cut. ``spill_path_small``
(``syn/ids_spill_path.sv``) holds ``ids_axi`` and ``ids_dbf`` of the small
build without their write-back, write, buffer, edge and emit parts, so the path
from the read response ID of ``ids_axi_rd`` to the write enables of the
deblocking line store macros runs inside it.

A module that its parent instantiates once per lane is laid out once, in a
block of its own whose top is one instance (``mci_filt_lane``,
``mci_wp_lane``, ``ref_tag_bank_large`` and ``ref_tag_bank_small``) or the
module itself (``itq_lane_large``, ``itq_lane_small`` and ``itq_idct8_1d``),
and its parent's block is laid out with the lanes removed. The two collect,
row and output buffers of ``ids_itq_idct8`` are laid out in the same way, one
block per module and build (``itq_coll``, ``itq_rowbuf`` and
``itq_outbuf``). The removed lanes'
connections become pins of the parent block, about 7,400 for
``mci_filt_large`` and 4,200 for ``mci_filt_small``, so these two blocks are
laid out at 6 % and 12 %, figures scaled from ``spill_path_small`` by pins and
cells that no layout run has checked yet.

The modules that were larger than one block, before the rebuild of their
storage and lanes, are listed below with the gates of their own logic in a
hierarchical Yosys synthesis to generic gates (``read_slang
--keep-hierarchy``, ``synth -noabc``), whose count differs from the ASAP7
cell count by a factor of about 0.8 to 1.5 from unit to unit. A lane or bank
module is counted once, and the last column gives its instances in the large
and the small build. Figures marked -- were not measured.

==========================  ==================  ==================  =========
Module                      Before, large       After, large        Instances
                            / small             / small
==========================  ==================  ==================  =========
``ids_dbf_buf``             229,011 / 229,011   22,435 / 22,435     1, 1
``ids_mci_wp``              152,347 / 45,867    1,163 / 303         1, 1
``ids_mci_wp_lane``         --                  1,533 / 1,533       16, 4
``ids_mci_buf``             49,248 / 49,248     1,110 / 1,110       1, 1
``ids_mci_filt``            82,221 / 35,751     5,472 / 3,984       1, 1
``ids_mci_filt_lane``       --                  3,155 / 3,155       16, 4
``ids_ref_tag``             74,630 / 35,632     9,227 / 8,731       1, 1
``ids_ref_tag_bank``        --                  3,409 / 1,223       8, 8
``ids_itq_scale``           60,859 / --         21,975 / 22,342     1, 1
``ids_itq_scale_lane``      --                  2,199 / 3,879       16, 4
``ids_itq_idct8``           43,743 / --         1,624 / 1,080       1, 1
``ids_itq_idct8_1d``        --                  5,539 / 5,539       4, 2
``ids_itq_idct8_coll``      --                  8,074 / 8,202       2, 2
``ids_itq_idct8_rowbuf``    --                  1,866 / 2,071       2, 2
``ids_itq_idct8_outbuf``    --                  1,286 / 1,343       2, 2
==========================  ==================  ==================  =========

The sixteen sample banks of ``ids_dbf_buf`` are 1R1W wrappers of one
``fakeregfile_128x64`` macro each, and the banks of ``ids_mci_wp`` and
``ids_mci_buf`` and the tag RAMs of ``ids_ref_tag_bank`` (3,116 gates each in
the large build, 778 in the small build) are wrappers below the macro
threshold, held in flip-flops. In a flat ASAP7 synthesis of the module alone
(``make synth-unit``, cells only, no timing) ``ids_mci_buf`` has 38,743 cells,
the small build's ``ids_mci_wp`` 25,155, and the large build's ``ids_mci_wp``
46,606 with its lanes and 19,534 without them, plus 1,921 for one lane.
``ids_cabac_ctx`` (38,186 ASAP7 cells) and the own logic of ``ids_mbp_mvp``
(29,184 gates) are the blocks nearest the limit. The before figures of
``ids_mci_filt`` and ``ids_mci_buf`` were measured again for this table and
differ slightly from earlier runs (82,485 and 49,247). The after figures of
the ``ids_itq_idct8`` modules were measured on revision ``b585b14``, once its
collect, row and output buffers had become modules of their own. Before that
its own logic held the buffers, at 22,013 and 22,247 gates.

The configuration sizes the die for 45 % utilization by standard cells. A
block whose pins or macros need more room has its own utilization in the list.
``spill_path_small`` has about 8,000 pins, mostly the line store write data
from the removed buffer, and 49 macros around 11,000 cells, so it is laid out
at 12 %. ``ref_small`` has 4,799 pins around 6,555 cells, the connections of
its removed tag and data stages, and stopped in pin placement at 45 %
(PPL-0024, a perimeter of 230 um needed for 188 um) on revision ``9663903``.
``ref_small`` and ``ref_large`` are therefore laid out at 28 %.
``ref_tag_small`` ended its first run at 45 % with two spacing violations
beside the clock net on M5 after the router's last iteration, and is laid out
again at 40 %, which moves its placement. ``itq_idct8_large`` and
``itq_idct8_small`` have few cells and many pins once their buffers and
8-point transforms are removed, and are laid out at 16 % and 20 %.

The blocks whose size or pins were not known were run as far as pin placement
(``make build/pnr/<block>/status PNR_TARGET=3_2_place_iop``) on revision
``2de2d6b``, whose RTL is that of this revision for every block below but
``mbp_large`` and ``mbp_small``, whose concealment QP has changed since.
``mbp_mvp``, whose concealment QP has changed too, was run again on revision
``7ea25d0``. The table gives the cells after synthesis, the I/O pins and the
result of pin placement at the utilization used. The rows of ``mci``, ``itq``
and ``dbf`` are the large build's runs, because revision ``2de2d6b`` lists
them once for each build. ``mbp``, ``cabac`` and ``dbf`` failed pin
placement at 45 % (PPL-0024) and passed at the utilization their lines now
give. ``ipr_large`` is 4 % above the block size. ``ipr_small`` and
the blocks not listed were not run.

On that revision ``itq_idct8_large`` and ``itq_idct8_small`` held 50,178 and
50,889 cells with their lanes removed, mostly the flip-flops and multiplexers
of the double-buffered collect and transpose arrays. These buffers are now
modules of their own (``ids_itq_idct8_coll``, ``ids_itq_idct8_rowbuf`` and
``ids_itq_idct8_outbuf``, two instances of each), and the itq rows from
``itq_idct8_large`` to ``itq_outbuf_small`` were run on revision ``b585b14``
(``itq_idct8_small`` on ``87672b9``, whose RTL is the same). The logic of the
other itq blocks is unchanged, but their source list now holds the new files,
so their rows count as runs of older RTL. The collect buffer is the largest
of the new blocks, at 15,952 cells in the large build. The transform block
keeps the pass control, the selection between the two buffers of each pair
and the rounding. Its pins are mostly the read data of the removed buffers
and the connections of the removed 8-point transforms, so
``itq_idct8_large`` failed pin placement at 45 % (PPL-0024, 3,493 pins for
2,300 positions) and at 20 % (3,428 positions) and is laid out at 16 %.
``itq_idct8_small`` was run at 20 % only. The transform block and its six
buffer blocks hold 58,662 cells in the large build, 8,484 more than the
undivided block, and 49,860 in the small build, 1,029 fewer.

====================  ======  ======  ============  ==========================
Block                 Cells   Pins    Utilization   Pin placement
====================  ======  ======  ============  ==========================
``mci_filt_large``    15,680  7,378   6 %           ok
``mci_filt_small``    10,080  4,162   12 %          ok
``mci``               154     309     45 %          ok
``ref_large``         15,332  4,809   28 %          ok
``ref_tag_large``     11,726  4,245   45 %          ok, 94 % of the slots
``mbp_large``         39,132  13,527  15 %          ok (failed at 45 %)
``mbp_small``         39,454  13,527  15 %          ok (failed at 45 %)
``mbp_mvp``           35,541  8,165   45 %          ok, 95 % of the slots
``itq``               10,533  778     45 %          ok
``itq_scale_large``   29,606  3,237   45 %          ok
``itq_scale_small``   29,592  2,773   45 %          ok
``itq_idct8_large``   3,808   3,493   16 %          ok, 91 % of the slots
``itq_idct8_small``   2,298   1,653   20 %          ok, 61 % of the slots
``itq_coll_large``    15,952  525     45 %          ok
``itq_coll_small``    14,010  398     45 %          ok
``itq_rowbuf_large``  6,851   518     45 %          ok
``itq_rowbuf_small``  6,031   264     45 %          ok
``itq_outbuf_large``  4,624   358     45 %          ok
``itq_outbuf_small``  3,740   271     45 %          ok
``cabac_large``       5,981   4,034   18 %          ok (failed at 45 %)
``cabac_small``       4,822   4,034   14 %          ok (failed at 45 %)
``dbf``               23,868  10,523  17 %          ok (failed at 45 %)
``ipr_large``         41,560  1,988   45 %          ok, above the block size
====================  ======  ======  ============  ==========================

5.4 Results
-----------

``make pnr`` does not pass. The blocks below were laid out with the
constraints of section 5.2, each with ``make build/pnr/<block>/status
PNR_CORES=3`` (``PNR_CORES=2`` from revision ``2de2d6b`` on) in a clone of the
revision given, up to four at once. The figures are those of ``make
pnr-summary``. Slacks are in ps, the reset column is the worst slack of the
paths from ``rst_n`` at either corner, setup or hold, "open" counts unrouted
nets and "DRC" the router's violations.

Every run in the first table used the flow configuration from before the
clock tree setting of section 5.1 (no ``CTS_ARGS``). The summary of this
revision therefore reports each of them as ``stale flow``, and the passes must
be run again with the present configuration before they count towards
``make pnr``.

======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======
Block                   Build  Revision  Cells   WC setup  WC hold  BC setup  BC hold  Reset  Open  DRC  Result
======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======
``cabac_loop_large``    large  9663903   18,871  +107.4    +15.5    +1,258.5  +4.8     +44    0     0    pass
``ref_tag_bank_small``  small  9663903   4,110   +983.9    +44.3    +1,382.0  +4.9     +33    0     0    pass
``cabac_init``          both   9663903   9,763   +1,582.3  +27.3    +2,232.4  +4.5     +36    0     0    pass
``ent_mux``             both   9663903   11,352  +504.8    +50.0    +1,083.2  +50.0    --     0     0    pass
``cabac_coef``          both   9663903   14,576  +1,179.6  +22.7    +1,655.7  +5.5     +39    0     0    pass
``ref_tag_bank_large``  large  2de2d6b   13,868  +747.0    +46.8    +1,273.7  +4.6     +27    0     0    pass
``ref_tag_small``       small  9663903   12,607  +547.1    +37.9    +1,180.7  +4.3     +23    0     2    fail
======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======

``ref_tag_small`` ended its first run (45 %) after the router's last iteration
with two spacing violations on M5 between the clock net and the two signal
nets whose pins sit on the neighbouring tracks of the ``clk`` pin. Its second
run (40 %, revision ``2de2d6b``) had the same two violations on M4 at
another edge after 25 iterations, and ``ref_small`` (28 %) and
``spill_path_small`` (12 %) of revision ``2de2d6b`` had them after 41 and 25
iterations. These three runs were stopped there and have no figures. The
flow's clock tree synthesis gives the root net, from the ``clk`` pin to the
first clock buffer, a routing rule of double width and spacing
(``CTS_NDR_0`` in the routed DEF), and the pins placed on every track of the
die edge leave no room for that spacing beside the ``clk`` pin, so the router
cannot clear them. The configuration now builds the tree without that rule
(``CTS_ARGS`` with ``-apply_ndr none``, section 5.1). The root net is a few
micrometres long, from the pin to a 24-drive root buffer.

The CABAC bit window loop, from the engine's result register
(``u_cabac.rsp_bin1``) through about 70 cells to the window buffer of
``ids_bsr`` (``u_bsr.u_window.buffer_q``), has +131.5 ps at the slow corner
after routing. The worst setup path of ``cabac_loop_large`` (+107.4 ps) starts
at ``u_cabac.u_mb.u_rec.res_start``, the residual start that the removed
``ids_cabac_mbrec`` forms from its state, and ends at the candidate registers
of ``ids_cabac_resid``, so its margin is against the 600 ps input budget.
After global routing the parasitics estimated from the route gave -142.0 ps,
the repair at that stage left +0.01 ps, and detailed routing then gave
+107.4 ps. The hold repair after clock tree synthesis found 124 endpoints and
inserted 125 buffers, where the port delays counted from ``clk`` had given
707 endpoints and 3,891 buffers.

The hold margin of section 5.2 lifted the two registers of ``cabac_init`` that
feed back through their enable mux to +4.5 ps at the fast corner. In each
block above that has registers the worst hold path is such a register, at
+4.5 to +4.9 ps.
In ``ref_tag_bank_small`` the repair after clock tree synthesis found 496
endpoints below the margin, all above zero (the worst at +1.1 ps), and
inserted 496 buffers, 6.7 % of the cell area.

``ent_mux`` has 7,258 cells after synthesis and 11,352 with the buffers the
flow puts on each of its 7,763 port bits. At 8 % utilization global placement
took 4,975 iterations to reach its density target, and its routability mode
stopped without reaching its own. Global routing found no overflow. The worst
setup path runs from the entropy mode select (``pic.params[115]``) to the
syntax element outputs (``syn.mb``).

Detailed routing of each passing block ended with no violation after three
or four iterations (3,916 violations after the first in ``cabac_init``, 3,263
in ``cabac_loop_large``). The runs of revision ``9663903`` took 27 minutes
(``ref_tag_bank_small``) to two hours (``cabac_loop_large``) beside other
work, and ``ref_tag_bank_large`` 2 hours 26 minutes with four blocks at once.

The runs below used the present configuration and the constraints of
section 1 with the port drive and load, each in a clone of the revision given.
Runs made before the drive and load were added no longer count. The RTL
changed after revision ``7a38cd8`` in ``ids_cmd``, ``ids_mbp``, the slice
control of both entropy decoders and two interfaces, and every block is
elaborated with every interface and common file, so the summary reports the
runs of ``7a38cd8`` as stale sources. For each of them the flow's synthesized
netlist (``1_2_yosys.v``) was made again at revision ``f7ecdfc``, the last RTL
change (``make pnr PNR_TARGET=synth``), and is byte for byte the netlist of
its run, so its layout stands for the present RTL. The runs of revision
``c8478f1`` are current in the summary.

======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======
Block                   Build  Revision  Cells   WC setup  WC hold  BC setup  BC hold  Reset  Open  DRC  Result
======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======
``bsr_dma``             both   7a38cd8   4,439   +1,616.1  +20.9    +1,992.5  +4.2     +36    0     0    pass
``cabac_coef``          both   7a38cd8   14,579  +1,164.2  +29.6    +1,645.5  +5.6     +54    0     0    pass
``cabac_ctl``           both   c8478f1   18,138  +1,001.5  +34.4    +1,514.2  +4.9     +44    0     0    pass
``cabac_init``          both   7a38cd8   9,763   +1,585.6  +32.6    +2,229.5  +4.7     +37    0     0    pass
``cabac_large``         large  c8478f1   4,217   +72.6     +36.5    +932.4    +7.0     +29    0     0    pass
``cabac_loop_large``    large  c8478f1   19,277  +126.4    +23.3    +1,284.6  +4.7     +42    0     0    pass
``cabac_small``         small  c8478f1   3,095   +300.4    +44.9    +1,057.7  +4.5     +33    0     0    pass
``ent_mux``             both   c8478f1   11,362  +788.8    +72.6    +1,231.9  +60.9    --     0     0    pass
``itq_idct8_large``     large  7a38cd8   5,681   +1,334.0  +60.4    +1,553.9  +5.3     +40    0     0    pass
``itq_idct8_small``     small  7a38cd8   3,759   +1,339.7  +52.9    +1,556.4  +5.1     +37    0     0    pass
``itq_lane_large``      large  7a38cd8   3,787   +604.9    +59.2    +1,191.0  +4.8     --     0     0    pass
``itq_rowbuf_large``    large  7a38cd8   7,835   +1,011.1  +33.9    +1,362.7  +7.5     --     0     0    pass
``itq_rowbuf_small``    small  7a38cd8   7,148   +967.0    +60.2    +1,346.5  +5.0     --     0     0    pass
``mci``                 both   7a38cd8   0       +1,733.2  +62.3    +1,742.5  +55.9    --     0     0    pass
``mci_filt_small``      small  7a38cd8   13,501  +716.7    +44.8    +1,188.8  +4.4     +21    0     0    pass
``mci_wp_lane``         both   7a38cd8   1,963   +1,132.6  +28.8    +1,760.5  +4.6     +14    0     0    pass
``ref_large``           large  7a38cd8   17,232  +1,249.1  +21.9    +1,680.9  +4.3     +33    0     0    pass
``ref_small``           small  7a38cd8   7,482   +1,223.0  +33.4    +1,702.6  +4.4     +62    0     0    pass
``ref_tag_bank_large``  large  7a38cd8   13,852  +806.7    +59.4    +1,273.9  +4.8     +30    0     0    pass
``ref_tag_bank_small``  small  7a38cd8   4,118   +978.8    +50.4    +1,374.6  +4.8     +27    0     0    pass
``ref_tag_large``       large  7a38cd8   13,636  +635.3    +44.5    +1,212.9  +3.5     +24    0     0    pass
``ref_tag_small``       small  7a38cd8   12,601  +594.0    +33.5    +1,206.7  +4.0     +14    0     0    pass
``spill_path_small``    small  7a38cd8   11,318  +114.0    +25.4    +1,257.9  +4.7     +67    0     0    pass
======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======

Each routed with no violation left, the ``clk`` pin included. With up to three
blocks at once beside other work, a run took 2 minutes for ``mci_wp_lane`` and
up to 45 minutes for ``ref_large``.

``cabac_loop_large`` holds the large build's worst path from end to end. Its
worst setup path (+126.4 ps at the slow corner) is that loop, from the
engine's result register (``u_cabac.rsp_bin1``) to a window register of
``ids_bsr`` whose name the flow did not keep. ``spill_path_small`` holds the path from the read
response of ``ids_axi_rd`` to the write enables of the deblocking line store
macros of the small build. The lowest setup slack of the table, that of
``cabac_large`` (+72.6 ps), runs from the context state read of the removed
``ids_cabac_ctx`` (``u_ctx.req_state1``) through the engine to its advance
output towards the removed ``ids_cabac_ctl`` (``u_ctl.eng_advance``), against
the port budgets at both ends.

``mci`` holds no cell after the flow. The own logic of ``ids_mci`` is the
connections between its children, and the flow's repair removes the 154
buffers of its synthesis. A first run of the small build's line, before the
two lines were merged (section 5.3), stopped in the flow's metrics report
after placement, whose slew-limit ratio is undefined in a design without a
slew-checked net.

The co-located read completion changed ``ids_mbp_colr``, ``ids_mbp``,
``ids_cmd_seq`` and the picture interface at revision ``5e4925b``. For each
block of the table above the flow's synthesized netlist was made again at
that revision and is byte for byte the netlist of its run, so the results
stand. The blocks below were run on that RTL, each in a clone whose source
and flow hashes in ``make pnr-summary`` are those of revision ``5e4925b``, one
or two at a time with ``PNR_CORES`` of 3 or 6.

======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======
Block                   Build  Revision  Cells   WC setup  WC hold  BC setup  BC hold  Reset  Open  DRC  Result
======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======
``mbp_colr_small``      small  5e4925b   30,601  +474.1    +30.4    +1,093.6  +5.0     +27    0     0    pass
``mbp_large``           large  5e4925b   46,485  +466.5    +32.9    +1,053.7  +4.6     +57    0     0    pass
======================  =====  ========  ======  ========  =======  ========  =======  =====  ====  ===  ======

``mbp_colr_large`` fails in global routing. At 45 % utilization the router
ended with 3,516 overflows (1,999 on M6, 782 on M4), and a second run at
25 % with 3,668, so a larger die does not help. The congested cells lie along
the die edge, among the pins of the two staged records (``rec``, 2,048 output
bits) and the read data input, beside the two 64x64 register file macros of
the record RAM. The small build, whose record RAM has no macro, routes at
45 %. The cause was not analysed further, and the line of ``syn/blocks.txt``
keeps the default utilization. ``cmd_large`` stopped at pin placement at
45 %, with 12,911 pins for 8,564 positions, because removing ``ids_cmd_regs``
and ``ids_cmd_fetch`` turns the picture context between them into ports. Its
line now asks for 18 %. That run was stopped unfinished in clock tree
synthesis, and ``cmd_small`` was not run.

The other 64 blocks of ``syn/blocks.txt`` have not been laid out, so
``make pnr`` fails on each of them.

5.5 What block layout leaves out
--------------------------------

A block is timed against the port delays of section 1 at each of its ports, so
a path that leaves one block and enters another is timed only by ``make synth``,
before placement. The ports of a removed child or a cut take the same delays,
so a path into or out of a removed child is split into two halves, each timed
against its port budget. The clock tree of each block starts at its own clock
pin, and the port delays assume that the registers of the neighbouring block
are clocked together with the reference register of this block (section 5.2),
so skew between blocks is not covered. No layout of the whole design exists,
so the reset nets between units are not timed (section 1).

6. Make targets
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
``make pnr``               layout of the blocks of ``PNR_BLOCKS`` (default all
                           of ``syn/blocks.txt``), post-route timing at both
                           corners, summary in ``build/pnr/summary.txt``,
                           nonzero exit as given in section 5.1
``make pnr-sta``           post-route timing and summary of blocks already
                           laid out
``make gls``               gate-level runs of the large build's netlist from
                           ``make synth`` (section 7.1)
``make gls-unit``          top-level test with some units as netlists
                           (section 7.2)
``make gls-cost``          compile time and memory of one unit netlist
                           (section 7.2)
=========================  ======================================================

Each unit is built in ``build/syn/<build>/<unit>``, where ``paths_full.txt``
holds the five worst paths in full. ``JOBS`` sets how many units are
synthesized at once. The summary gives cells, flip-flops, areas, macros, WNS,
TNS and failing endpoints per unit, the three worst paths of each unit run and
the twenty worst of the whole design.

7. Gate-level simulation
========================

7.1 Whole netlist
-----------------

``make gls`` simulates the large build's synthesized netlist. It does not
synthesize. The netlist is the one ``make synth`` leaves in the build folder:
the top-level netlist of the whole-design run (``build/syn/large/top/ids_top.v``)
and the unit netlists it instantiates
(``build/syn/large/<unit>/results/asap7/ids_<unit>/base/1_2_yosys.v``).

The target first checks (``dv/gls/netlists.sh``) the top-level netlist and
every unit netlist it names. Each must exist and come from a run whose status
is ``ok``, and none may be stale. ``make synth`` records the source revision
of each run beside its netlist (``git describe --always --dirty``). A netlist
is stale when that revision has uncommitted changes (``-dirty``), whose
sources cannot be known, when the revision is not in the repository, or when
a file of the netlist's input set differs between that revision and the tree
the check runs in, committed or not. A file of the set that is not committed
also makes it stale. A file of the set that is missing from the tree, or that
git cannot compare, fails the check. A change outside a netlist's input set
leaves it current, so only the units whose inputs changed are synthesized
again. The check fails, naming each stale netlist and its changed files.
Note that an uncommitted change of any file, a document included, makes the
recorded revision dirty, so ``make synth`` is run on a clean tree and the
tree is left unchanged until it ends.

The input sets are the files the rules of ``make synth`` read. They are taken
from the variables of ``syn/syn.mk`` and the source lists when the check runs,
so a file added to a list joins the set of every netlist made from that list.
The sets are listed below.

===========  =================================================================
Netlist      Input set
===========  =================================================================
Unit         The unit's source list (``rtl/<unit>/<unit>.f``) and the files it
             names, or ``rtl/top/ids_ent_mux.sv`` alone for ``ids_ent_mux``.
             The common files that ``syn/syn.mk`` adds to every unit, which are
             the lines of ``rtl/ids.f`` other than its ``-f`` lines and
             ``rtl/top/``, and ``rtl/ids.f`` itself.
``ids_top``  ``rtl/ids.f``, every list it names and every file of those lists,
             which ``syn/stitch.tcl`` elaborates, and ``syn/stitch.tcl``.
Both         The flow folder that the rules hand to the flow (``syn/orfs/``,
             which holds ``config.mk`` and ``constraints.sdc``),
             ``syn/syn.mk``, ``syn/sta.tcl`` and the ``Makefile``, which
             defines the source list. Every file that a Verilog source of the
             set names in an ```include``, wherever it is in the tree.
===========  =================================================================

``syn/sta.tcl`` does not change a netlist, but it times the netlist and
decides the status that the check requires, so it is in every set. The
register header ``include/ids_regs.h`` is in no set, because no RTL file
includes it. The check writes each set to ``build/gls/inputs/`` and a table to
``build/gls/revisions.txt``, printed at the end of the run, which gives for
each netlist its revision, its status and the rule it passed
(``unit inputs, 34 unchanged`` or ``glue inputs, 148 unchanged``) or the
reason it is stale, with the revision of the run itself.

The first run builds the top-level testbench with Verilator around the
netlist's ``ids_top``, whose flat ports are those of the RTL. It does not read
the platform's Verilog cell models. ``dv/gls/cell_functions.py`` writes one
module per standard cell from the five liberty files that synthesis maps to
(``asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS``): an assignment of the
liberty function to each output and, for a flip-flop, a register loaded with
its ``next_state`` on its ``clocked_on`` edge. A cell whose liberty
description it does not model (the clock gating cells, latches, flip-flops
with asynchronous set or clear) gets no module, so a netlist holding one does
not elaborate. Before the build, ``dv/gls/cell_check.py`` proves with Yosys
(a miter and SAT) that each combinational cell the netlists use gives the
outputs of the platform's Verilog model of that cell, and compares each
flip-flop the netlists use with its model in Icarus Verilog over 200 random
clock cycles, because that model is a user-defined primitive, which Yosys does
not read. The netlists' instances, nets and macros are simulated as
synthesized; only the description of each cell changes. On the unit netlists
measured this needs 60 to 70 percent of the memory of the cell models
(section 7.3).

Each unit netlist with flip-flops is verilated and compiled as a
hierarchical block of Verilator (``--hierarchical``), so that the memory of
each step is that of one unit. The units without flip-flops (``ids_ent_mux``)
stay in the top level. Verilator's block wrappers do not escape the netlists'
flattened port names (``pic.start``), so ``dv/gls/plain_ports.py`` renames each
escaped port of a unit to a plain identifier (``pic__start``) in the unit
netlist and in the top-level pin connections, and changes nothing else.
Verilator plans the build from the top level and a module of each unit's
ports alone, and the build then verilates each block from its own netlist and
the top level from the blocks' wrappers, so that no Verilator run reads the
whole netlist. The target fails if a block's run did not read its netlist.
``GLS_JOBS`` blocks are verilated and compiled at once.

The bound checkers name internal signals of the RTL that a netlist does not
have, so they are left out of this build. Every flip-flop and macro word
starts from a random value (``--x-initial unique``, with the testbench
seeding Verilator's random reset). The top-level runner then decodes one test
of the default set (``GLS_TEST``, by default ``ippp-ref1``, CAVLC I and P
pictures of 64x64, six frames) with the stream and golden decode it makes
from ffmpeg, and compares every frame byte for byte as in ``make test-top``.

The second run compiles the same netlist, as synthesized, with Icarus Verilog,
the platform's Verilog cell models where the flow installs them (the
``*RVT*`` files and ``empty.v`` of ``platforms/asap7/verilog/stdcell``), the
macro models of ``syn/ids_ram_macros.v`` and the testbench
``dv/gls/ids_gls_reset_tb.sv``, so every net, flip-flop and macro word starts
unknown. The cell models carry zero delays, and their ``specify`` blocks are
ignored, so both runs are functional. The testbench holds ``rst_n`` low for
16 cycles with the APB and AXI inputs idle, releases it, and samples the
control outputs (``pready``, ``pslverr``, ``irq`` and every AXI valid and
ready) half a cycle after each rising edge. From the second reset cycle on,
each must be 0 as section 3.1 of the interface specification requires. In
the 64 cycles after reset each must be 0 or 1. Any other value fails the
run.

``make gls`` runs both and fails if either fails.

7.2 Unit netlists in the RTL design
-----------------------------------

``make gls-unit GLS_UNITS="cmd bsr"`` runs the same top-level test on a design
in which the units named are replaced by their netlists and every other unit
stays RTL. ``dv/gls/unit_wrapper.py`` renames each unit netlist and wraps it
in a module with the RTL unit's name and ports, which connects each flattened
netlist port (``pic.start``) to the interface member of that name. The RTL
units are built with ``IDS_ASAP7_MACROS`` defined, as they are synthesized.
The bound checkers are left out, and each unit's netlist must pass the check
of section 7.1. The build needs the memory of the units chosen, not of the
whole design.

``make gls-cost GLS_UNIT=<unit>`` checks the unit's netlist as in section 7.1
and compiles it alone with each tool of ``GLS_COST_TOOLS``: ``verilator``
verilates it with the cell functions of ``make gls``, ``verilator-models``
with the platform's cell models, and ``icarus`` elaborates it in Icarus
Verilog with the cell models (``-tnull``).
It prints the wall time and peak resident memory of each, so that the cost of
the whole-netlist runs can be judged before they are started.

The settings of the three targets are listed below.

==============  ============================  ===================================
Variable        Default                       Function
==============  ============================  ===================================
GLS_SYN_DIR     ``build/syn/large``           netlists of ``make synth``
GLS_TEST        ``ippp-ref1``                 row of the top-level test list
GLS_LIMIT       36000                         time limit of the test in seconds
GLS_UNITS       ``cavlc``                     units of ``make gls-unit``
GLS_UNIT        ``cmd``                       unit of ``make gls-cost``
GLS_COST_TOOLS  ``verilator icarus``          tools of ``make gls-cost``
GLS_JOBS        2                             blocks verilated and compiled
                                              at once by ``make gls``
GLS_OPT         ``-O0``                       C++ optimization of the model
                                              of ``make gls``
GLS_UNIT_OPT    ``-O1``                       C++ optimization of the model
                                              of ``make gls-unit``
GLS_VFLAGS      none                          further Verilator options
GLS_MEMORY      none                          virtual memory cap of each
                                              build step and of the Icarus
                                              run in KiB
==============  ============================  ===================================

7.3 Results
-----------

The netlists were made by ``make synth BUILDS=large`` on a clean tree that
was moved forward to newer revisions during the run, so each unit's revision
is the one checked out when its synthesis started. The netlists of revision ``0419c04``
were all stale, because ``Makefile`` and ``syn/orfs/config.mk`` are in every
input set and had changed (the register header lint and the clock tree
setting of the layout), and the RTL of ``ids_cmd``, ``ids_mbp`` and
``ids_mci_seq`` had changed as well. Every unit was therefore synthesized
again, and ``ids_bsr`` and ``ids_itq`` once more on revision ``1c0e7f7``
after the changes of ``ids_bsr_nal`` and ``ids_itq_idct8``. ``ids_top`` was
stitched again on that revision. The whole netlist has 1,213,843 cells,
146,273 flip-flops and 182 macros. The check of section 7.1
(``make gls-netlists``), run on revision ``1c0e7f7``, passed every netlist
by the rule listed below, with every file of its input set equal to that of
revision ``1c0e7f7``.

===========  ========  ======  =========  ===========
Netlist      Revision  Status  Input set  Files
===========  ========  ======  =========  ===========
ids_top      1c0e7f7   ok      glue       148
ids_axi      0145b36   ok      unit       34
ids_bsr      1c0e7f7   ok      unit       39
ids_cabac    2d48877   ok      unit       43
ids_cavlc    a321baf   ok      unit       41
ids_cmd      2d48877   ok      unit       34
ids_dbf      a321baf   ok      unit       40
ids_ent_mux  0145b36   ok      unit       29
ids_ipr      0145b36   ok      unit       34
ids_itq      1c0e7f7   ok      unit       41
ids_mbp      2d48877   ok      unit       43
ids_mci      2d48877   ok      unit       39
ids_ref      2d48877   ok      unit       37
===========  ========  ======  =========  ===========

Revision ``734b577`` changed the grouping of ``make test`` in ``Makefile``,
which is in every input set, so the check calls every netlist stale there.
It changed no file under ``rtl/`` or ``syn/``, and the netlists were not
made again for it.

The runs on these netlists are listed below. Each was run on revision
``1c0e7f7`` with Verilator 5.052 and Icarus Verilog 13, under ``nice`` beside
layout runs and other builds, and its time is the wall time of the make
target.

=============  ==========================  ======  ==============================
Make target    Run                         Result  Wall time
=============  ==========================  ======  ==============================
``gls-top``    ``ippp-ref1`` in Verilator  pass    52 min 17 s, 35 min 46 s build
``gls-reset``  reset from X in Icarus      pass    24 min 11 s, 19 min 23 s build
=============  ==========================  ======  ==============================

The two targets were run on their own rather than by ``make gls``, so that
the layout runs were held back only for the Icarus run, which started while
the Verilator model was simulating. ``make gls-top`` built the model with
``GLS_JOBS=2`` at ``-O0``. Its cell check proved the 65 combinational
cell types of the netlists equal to their models and compared the flip-flop
``DFFHQx4`` with its model, and the port renaming changed 617 ports of the
twelve units. The largest Verilator or compiler process peaked at 2.9 GiB
(3,044,160 KiB). The model then decoded ``ippp-ref1`` (six CAVLC pictures of
64x64, one I and five P, 96 macroblocks) in 23,151 cycles and 907 s of
simulation, with about 73 MiB resident, and every picture was equal to ffmpeg's
decode byte for byte. It took 240.3 cycles per macroblock (I 280.8, P 231.7),
192.0 reference bytes per inter macroblock and a mean read occupancy of 4.04.
The RTL harness was not run on this revision for comparison. On revision
``f447c9f`` it took the same 23,151 cycles on this row.

``make gls-reset`` was started with 21 GiB available, and no new layout run
was started until it ended. Icarus Verilog compiled the whole netlist with the cell models in
19 min 23 s with a peak of 12.1 GiB (12,663,220 KiB), and the simulation took
2 min 13 s and 4.4 GiB, nearly all of it to load the design. Every control
output was 0 at every sample of the reset from the first one, and 0 or 1 in
the 64 cycles after it. In the four cycles after reset that the testbench
prints, ``m_axi_bready`` and ``m_axi_rready`` were 1 and the others 0.

Both runs had passed before on netlists of the RTL of revision ``9663903``,
where Icarus compiled the netlist in 3 min 29 s on a quieter machine.

The compile cost of single unit netlists, measured by ``make gls-cost`` with
``GLS_COST_TOOLS="verilator verilator-models icarus"`` on the netlists of
revision ``9663903`` with Verilator 5.052 and Icarus Verilog 13 on a loaded
machine, is listed below. The ``ids_bsr`` row was run by hand with the commands of the target,
its Icarus figure from a full compile instead of ``-tnull``. Memory is the
peak resident size of the tool in MiB, and the times are wall times.

===========  =======  ==========  ===============  ===============  =======
Unit         Cells    Flip-flops  Verilator,       Verilator,       Icarus
                                  cell functions   cell models
===========  =======  ==========  ===============  ===============  =======
ids_cavlc    37,549   4,436       597, 2 min 19    878, 3 min 25    388
ids_bsr      53,240   6,150       814, 2 min 26    1,199, 3 min 49  545
ids_cmd      58,216   13,247      947, 2 min 42    1,594, 3 min 10  634
===========  =======  ==========  ===============  ===============  =======

The cell functions need 16 to 17 KiB per cell in Verilator against 23 to 28
KiB with the cell models, because each cell becomes one assignment instead of
the model's primitives and internal nets. Icarus needs 10.5 to 11 KiB per
cell. Flattening each cell into the gates Yosys reads from its liberty
function (``read_liberty`` without ``-lib``, ``flatten``, ``write_verilog``)
was tried by hand on ``ids_bsr`` and needed 1,156 MiB, no better than the cell
models, because each cell then becomes about five gates with a net each.
Without hierarchical blocks, the whole netlist would need about 19 GiB to
verilate with the cell functions and 27 to 33 GiB with the cell models.
Verilator's own options did not help on the ``ids_cmd`` netlist with the cell
models on an earlier revision: ``-fno-dfg`` raised the peak from 1.6 to
2.2 GiB, and ``-O0`` and ``-fno-inline`` had used more than twice the
processor time of the plain run when they were stopped.

``make gls-unit`` passed ``ippp-ref1`` on an earlier revision with the
``ids_cavlc`` netlist inside the RTL design, and again with the ``ids_cmd``
netlist. In both runs the six pictures (96 macroblocks, 22,554 cycles) were
equal to ffmpeg's decode byte for byte, in under a minute of simulation after
a build of about 28 minutes that peaked at 1.7 GiB. It was not run on this
revision.

7.4 Not covered
---------------

The runs leave the following out.

* Inputs of a netlist that are not files of the tree. The check does not
  see the flow installation (the flow's scripts and the ASAP7 liberty, LEF
  and macro files), the versions of Yosys, its slang front end, ABC and
  OpenSTA, variables given to ``make synth`` on its command line or in the
  environment (``RTL_F`` or a setting of the flow), or a file changed while
  a synthesis ran, after its revision was recorded. Each can change a
  netlist whose input set is unchanged. Tool versions are outside the scope
  of the check.
* Timing. The netlists are taken before placement, without a clock tree,
  reset buffering or hold repair, and simulated with zero delays.
* The small build, whose netlist is not simulated.
* Every top-level test other than ``GLS_TEST``.
* The bound checkers, which the RTL runs keep.
* Unknown values in the Verilator runs, which have two states. Only the
  Icarus run starts from unknown values, and it checks the control outputs
  only.
* In ``make gls-unit``, the paths between a unit netlist and the RTL around
  it, which are the RTL's and not the whole netlist's.
* The platform's cell models in the Verilator run of ``make gls``, which
  simulates each cell as its liberty function. The functions are proved
  equal to the models for the combinational cells the netlists use, and the
  one flip-flop the netlists use (``DFFHQx4``) is compared with its model
  over 200 random cycles of known values only.

8. Limitations
==============

The following are not done or not covered.

* ``make synth`` times before placement, with an ideal clock and pin loads
  only. Hold and the fast corner are checked by ``make pnr`` only, block by
  block.
* The ``core_rst_n`` and ``rst_n`` nets between units are timed by no run
  (section 1).
* The whole-design run joins separately synthesized units, with no
  optimization across unit boundaries.
* ``make synth`` fails while the ``ids_cavlc`` unit run misses its port
  budget, even where the whole design meets 3.0 ns, because the summary counts
  negative slack in every run.
* The whole netlist is simulated at gate level in one top-level test and a
  reset from unknown values, on the large build only (section 7.4).
