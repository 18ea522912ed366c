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
its area script, because the speed script needed over an hour for the largest
units. Its netlists are the slower of the two, so the slack figures below are
pessimistic in that respect.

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

@RESULTS@

4. Make targets
===============

The targets are listed below. ``lint-macros`` is part of ``make lint``. The
others run outside the per-landing checks.

=======================  ======================================================
Target                   Function
=======================  ======================================================
``make synth``           synthesis of every unit of both builds, OpenSTA of each
                         unit and of the whole design, summary in
                         ``build/syn/summary.txt``, nonzero exit on a failed
                         unit, an incomplete whole-design run or a negative
                         setup slack
``make lint-macros``     Verilator and slang on both builds with the macro
                         composition and models
``make test-top-macros`` top-level default set on harnesses with the macro
                         composition and models
``make synth-unit``      the whole layout flow for one block (``SYN_UNIT``,
                         ``SYN_FILES``, ``SYN_TARGET``)
=======================  ======================================================

Each unit is built in ``build/syn/<build>/<unit>``, where ``paths_full.txt``
holds the five worst paths in full. ``JOBS`` sets how many units are
synthesized at once.
