==========================================
Idstein-AVCD Top-Level Verification
==========================================

1. Design
=========

The block is verified at its flat ports by a C++ testbench on Verilator that
plays the host driver. The testbench parses the stream's parameter sets and
first slice headers itself, manages the DPB, builds descriptors, parameter
blocks and DPB tables in memory, and serves the AXI port from a memory model
that checks every transaction. Every output frame is compared byte for byte
with ffmpeg's decode of the same stream. The testbench is written from the
Idstein-AVCD Interface Specification and ITU-T H.264 only. It reads no RTL
other than the port list of ``ids_top``.

Streams are made at test time by ffmpeg's libx264 encoder from lavfi sources.
Nothing the encoder produces is committed. Inputs the project writes itself
(the custom scaling matrix file) are kept in ``dv/tests/cases``. The full set
also decodes the project-made streams of the stream generator, with the golden
output that the generator's own check produced: ffmpeg's decode for conforming
streams and the reference model's decode for damaged ones. That check runs
ffmpeg with ``-cpuflags 0``, because ffmpeg's SIMD code for explicit
bi-prediction with a weight denominator of 7 gives other samples than its C
code in MBAFF B slices (first seen in a B_Bi_Bi_16x8 frame macroblock of the
``sg-mbaff-weighted`` stream), while the model matches the C code.

The parts of the testbench are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Function
   * - ``dv/harness/ids_syntax.cpp``
     - Annex B split, emulation prevention removal, SPS with VUI, PPS,
       slice header as far as dec_ref_pic_marking, scaling list fall-back
   * - ``dv/harness/ids_dpb.cpp``
     - POC of all three types, marking (sliding window, MMCO 1 to 6,
       long-term), storage and bumping
   * - ``dv/harness/ids_memory.cpp``
     - AXI4 memory model, latency, backpressure, reordering, error
       injection and protocol checks
   * - ``dv/harness/ids_bench.cpp``
     - clocking, APB driver, port checks during and after reset
   * - ``dv/harness/ids_host.cpp``
     - buffer allocation, memory images, queue, interrupt service
   * - ``dv/harness/ids_host_checks.cpp``
     - address rules, region ownership, error attribution, status record,
       write coverage, frame comparison, counters, measurements
   * - ``dv/harness/ids_host_scenarios.cpp``
     - rejection, descriptor errors, hardware and soft reset runs
   * - ``dv/harness/ids_host_registers.cpp``
     - APB register rules, reset values, completion and soft reset timing,
       queue refusals
   * - ``dv/harness/ids_host_damage.cpp``
     - status records and error counters of damaged streams against the
       reference model's picture status
   * - ``dv/harness/ids_host_inject.cpp``
     - AXI error responses aimed at one picture's spill, write-back,
       co-located, byte stream and status record traffic, and the checks of
       the pictures that take them
   * - ``dv/tests/run_top.sh``
     - stream and golden generation, parallel runs, verdicts
   * - ``dv/tests/top_tests.txt``
     - the test list

2. Host driver
==============

2.1 Parsing
-----------

The testbench splits the Annex B stream into NAL units and groups the slices
of each picture. A picture starts at a slice whose first_mb_in_slice is zero.
The byte stream given to the block holds the picture's slice NAL units in
Annex B form, copied to a random byte offset so that STREAM_ADDR is not
aligned. The zero bytes that follow a slice NAL unit are left out. With
``--access-units`` the byte stream holds the picture's whole access unit
instead, bounded as ITU-T H.264, clause 7.4.1.2.3, gives. It runs from the
first SEI, SPS, PPS, access unit delimiter or NAL unit of types 14 to 18
after the previous picture's last slice, or from the picture's first slice
when there is none, to the start of the next access unit. The first picture
starts at the first byte of the file and the last one ends at its last byte.
Parameter sets, SEI, filler data, NAL units of ignored types and every zero
byte between NAL units then reach the block unchanged. With
``--picture-by-header`` a picture starts instead at a slice whose header
differs from the previous one by the first-slice rules of ITU-T H.264, clause
7.4.1.2.4, so that a picture whose slices arrive out of order is kept whole.
SPS and PPS are parsed when they arrive, the VUI as far as
max_dec_frame_buffering. Scaling lists are resolved with the fall-back rules of
ITU-T H.264, Table 7-2 (rule A when the SPS sends no matrix, rule B
otherwise), mapped to raster order with the frame zig-zag scan, and written to
the parameter block.

2.2 DPB and output order
------------------------

The DPB follows ITU-T H.264, clauses 8.2.1 and 8.2.5, and the output order
follows the bumping process of Annex C.4.5.3. The DPB size is
max_dec_frame_buffering when the VUI sends it, else the level limit of
Table A-1. A non-reference picture is output directly as soon as its POC
precedes every picture waiting for output, and this is checked again after
every bump, as the reference decoder does. Gaps in frame_num are reported as a
failure of the host, not handled.

Each descriptor's DPB table shows the DPB before the current picture is
marked. A picture keeps its slot until it leaves the DPB, and the lowest free
slot is given to a new picture. The current slot's VALID bit is set at random,
which the interface allows.

2.3 Buffers
-----------

Frame buffers are NV12 with a luma plane of PITCH x 16 x HEIGHT_MBS bytes and a
chroma plane of half that size. PITCH is the width rounded up to 64 bytes,
with ``--pitch pow2`` the next power of two, and with ``--pitch N`` the given
number of bytes, which must be a multiple of 64 from 16 x WIDTH_MBS to 65,472
(0xFFC0), or the run fails. Every size and address check of section 3.2 uses
the run's PITCH, and the write coverage map holds PITCH / 16 beats per line.
Luma and chroma bases are 64-byte aligned, motion buffers 256-byte aligned,
and each allocation is preceded by a random gap, so that a stray access falls
outside every buffer. All addresses lie above 4 GB. New buffers are filled
with random bytes before use.

A copy of the testbench that wrote PITCH modulo 8192 into the parameter block,
so that the block decoded ``pitch-8256`` with a pitch of 64 bytes, failed
that row on the write coverage, the frame comparison and the strobe rule for
bytes beyond the width (large build, run once, not kept).

The pool holds the DPB size plus one, plus the queue depth. A buffer returns to
the pool when its picture has left the DPB, has been compared, and no queued
picture lists it. By default the most recently freed buffer is reused first,
so a freed reference buffer is rewritten by the next picture (design review
finding 3). ``--fifo-buffers`` reuses the longest-free buffer instead.

2.4 Queue and interrupt
-----------------------

The testbench keeps up to ``--queue`` descriptors (1 to 4) in the ring. It can
fill the ring ahead because it marks each picture from its own parse of the
first slice header. Parameter blocks, DPB tables, status records and stream
areas belong to ring entries. On each interrupt the testbench reads and clears
IRQ_STATUS, reads QUEUE_HEAD and completes every picture the head has passed.

2.5 Status record
-----------------

The status record of each picture is compared word by word with the
testbench's own values. The words and their expected values are listed below.
The record area is filled with 0xEE before the descriptor is queued, so an
unwritten word fails.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Word
     - Expected
   * - RESULT
     - DONE, or DONE, REJECTED and ERROR for a rejected picture
   * - ERR_FLAGS
     - AXI when the picture received an error response (below), otherwise
       zero, or REJECT (and AXI after a read error) for a rejected picture
   * - REJECT_REASON
     - zero, or every failed check of the rejection case
   * - TAG
     - the descriptor's TAG
   * - POC_TOP, POC_BOTTOM
     - the testbench's POC, before any MMCO 5 adjustment
   * - PIC_INFO
     - frame_num, nal_ref_idc and IdrPicFlag of the first slice header
   * - MARKING and MMCO entries
     - the parsed dec_ref_pic_marking, up to 12 operations
   * - SLICE_COUNT
     - the number of slices of the picture
   * - CONCEALED
     - zero
   * - CYCLES
     - not zero
   * - reserved words
     - zero

RESULT has ERROR set exactly when the expected ERR_FLAGS is not zero.

Every burst that the memory model answers with SLVERR or DECERR is given to
the picture whose record must report it, by its ID class and the time of its
handshake. A write on IDs 0x08 to 0x1F belongs to the oldest queued picture
whose status record has no B response yet, because only that picture may
write (Interface Specification, section 6.8). A read on IDs 0x04 to 0x3F
belongs to the picture at QUEUE_HEAD in the cycle of its AR handshake, which
is the picture in flight, because a picture is taken only after the previous
one's PIC_DONE (section 6.4). A read on IDs 0x00 to 0x03 inside the POC cycle
table of a queued picture belongs to that picture. The other set-up reads and
the status record write are reported by no record (section 4.9). A picture
given at least one error this way must show AXI, and every other picture must
not, apart from the set-up read errors of a rejected picture. The same rule
decides PIC_ERROR when QUEUE_HEAD passes the picture. A read issued after the
picture's status record but before QUEUE_HEAD passes it still belongs to it,
so an error there fails the test, because the record cannot report it.

A damaged stream (``--allow-errors``) may set ERROR, ERR_FLAGS, SLICE_COUNT
and CONCEALED. With ``--model-status`` they are compared with the reference
model's status of each picture, which the stream generator's check writes
next to the expected frames. The model's error flags are mapped to the error
classes of the Interface Specification, section 10.1, with uncovered
macroblocks reported as MB_COUNT. SLICE_COUNT counts the slices the model
decoded, dropped slices not included, and CONCEALED the macroblocks it
concealed. At the end of the run every ERR_COUNTc of a class that no picture
reported must read zero, and every other one at least the number of pictures
that reported it, because the specification counts one event per report of
each unit.

Beyond the seeds in the test list, the damage generator was run once over the
x264 CABAC source of the ``dmg-cabac`` rows with seeds 40 to 51 (every kind), 2
to 5 (flips only) and 2 to 5 (truncation only), and over the MBAFF source of the
``dmg-mbaff`` rows with seeds 60 to 67. Each of the 28 streams ran in both
builds with ``--model-status``, and all 56 runs passed. That run predates the
intra prediction changes for unavailable neighbours, and the sweep is not part
of ``make test``.

At the end of a run PIC_COUNT, MB_COUNT and every ERR_COUNT are compared with
the testbench's counts, STATUS must read idle and empty, QUEUE_HEAD must equal
QUEUE_TAIL, no AXI transaction may be outstanding and ``irq`` must be low.

The expected ERR_COUNT5 follows the Interface Specification, sections 4.9 and
10.1. The memory model reports every burst it answers with SLVERR or DECERR.
A read on IDs 0x00 to 0x03 that lies inside bytes 0x000 to 0x11F of the
parameter block, or inside the DPB table, of a picture not yet completed
counts one event for the first such burst of that picture and region and
none for the others. Every other burst answered with an error counts one
event, the descriptor read and the status record write included, because
each is a single burst. In the ``reject`` and ``reject-small`` runs the
memory model answers 21 bursts with an error and ERR_COUNT5 must read 7, so
an expectation of one event per burst fails there.

3. Memory model
===============

3.1 Timing
----------

The memory model serves reads and writes from a sparse 40-bit memory. Its
timing modes are listed below. All random choices come from the seed.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Behaviour
   * - random (default)
     - latency 20 to 300 cycles per burst, AWREADY, WREADY and ARREADY high
       in 70% of cycles, RVALID and BVALID offered in 85% of cycles, responses
       out of order across IDs and in order within an ID
   * - ``--latency fixed``
     - latency 200 cycles, every ready high, no gap between beats, used for
       the cycle and bandwidth targets
   * - ``--latency MIN-MAX``
     - as random, with a latency of MIN to MAX cycles
   * - ``--colocated-latency N``
     - co-located reads (IDs 0x10 to 0x17) ready N cycles after their AR
       handshake, every other burst as the mode above gives
   * - ``--in-order``
     - responses in issue order
   * - ``--stall MODE``
     - in the first ``--stall-length`` (2,500) cycles of every
       ``--stall-period`` (6,000), one channel is held: ``w-spill`` keeps
       WREADY low while a spill burst is at the head of W, ``b`` starts no B
       response, ``r`` starts no R burst, ``ref-slots`` starts no reference
       fill response. The model counts the cycles in which the stall held
       spill traffic back (for ``ref-slots``, cycles with every read slot
       taken by reference fills)

The seed also sets the random initial values of the RTL registers. The bound
checkers start when the first hardware reset ends, because until then the
registers, ``core_rst_n`` included, may hold their random initial values. The rows named ``-s`` with a number in ``dv/tests/top_tests.txt`` (full
set) repeat a test at the seed that found a fault: ``sg-listmod-temporal-s3``
and ``bframes-spatial-s2`` hung in a B picture on the co-located prefetch in
``ids_mbp``, and ``weightb-implicit-s4`` and ``-s5`` stopped at cycle 1 on
the ``ids_bsr`` checker before the checkers waited for reset.

A seed sweep is run with ``dv/tests/run_top.sh --seeds 2,3,4,5
--both-builds``. Every row of the selected sets runs once per seed, named
``NAME-sSEED``, and also on the other build where the row allows it, named
``NAME-BUILD-sSEED``. A row runs on the small build only up to 2,048 pixels
wide, and a row that aims stalls or errors at spill traffic runs there only.
Rows without a simulation are left out, and a row that differs from an
earlier one only in its seed or build runs once. The width of a project-made
stream is read from its SPS with ffprobe. A sweep run that fails becomes a
row of the full set under its sweep name.

The sweeps listed below were run with ``--jobs 1`` on the RTL before the
split of ``ids_cabac_mbctx`` from ``ids_cabac_mb``, the split of
``ids_dbf_edge`` from ``ids_dbf`` and the intra fixes that came with them,
and have not been repeated since. The default set rows that predate the
error injection ran on harness binaries built before it, 33 rows on their
own build and 24 on the other.
``wide-3840`` (large only) and the four stall rows (small only) have no
other build, and ``i64-cavlc``, ``reject`` and ``pow2-large`` each have a
twin on the other build that ran once. The second sweep listed the error
injection rows as well, which those binaries could not run (32 runs stopped
on the unknown option). They are not counted there and were swept on the
current harness instead. The truncation rows were not swept.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Sweep
     - Runs
     - Result
   * - default set without the error injection rows, seeds 2 and 3, both
       builds
     - 114
     - 114 passed
   * - the same, seeds 4 and 5
     - 114
     - 114 passed
   * - ``spill-err-*``, ``wb-err*`` and ``col-err-*``, seeds 2 to 5, both
       builds where the row allows
     - 48
     - 44 passed, 4 failed: ``spill-err-w-1920-s4``,
       ``spill-err-r-2048-s4``, ``spill-err-rw-1920-s4`` and
       ``spill-err-rw-1920-s3``, which is the row ``spill-err-rw-1920``
       itself

The four failed runs hung in a P picture after an error on a spill burst of
the entropy context store (store 1) that carries record row 0. Their
known-issues entries were removed on revision ``f08c31b``, after
``ids_mbp`` began to write store entries for the pairs concealed after the
last slice of a picture (revision ``28eaad1``). The three ``-s4`` runs are
rows of the full set. All four passed in the CI run of revision
``265271f``. On revision ``2de2d6b`` the row
``spill-err-rw-1920`` was run again on its small build, at its own
seed 3 (``dv/tests/run_top.sh --set default --only spill-err-rw-1920``) and
at the harness's default seed 1 (the same with ``--seeds 1``), and passed
both times. Seed 3 again answers the store 1 write of record row 0 in
column 103 with SLVERR. In both runs the lowest damaged record row is 0, so
no sample of the P picture that took the errors is compared (section 8).

``make test-top-sweep`` sweeps the B, direct, weighting and MBAFF rows of the
full and later sets at seeds 2 to 6 (``SWEEP_SEEDS``). It takes every row
whose x264 parameters or name give B slices, direct prediction, weighted
prediction or MBAFF, the throughput rows with B pictures included, 64 rows
in all. The MBAFF rows that exist for the large build only also run on the
small build, except ``mbaff-3840``, which is wider than the small build
allows. The stream generator's run (``make streams-check``) must come first.
Under ``--both-builds`` the row ``mbaff`` on the small build is named
``mbaff-small-sSEED``, which is also the name of the row ``mbaff-small`` at
that seed, so the two runs share a log file when both run in one build
folder.

The sweep was run in two parts, on a machine shared with other work. The
first part ran on an earlier revision with three jobs, where a run of a
176x144 stream of ten pictures took two to five minutes. The whole sweep of
385 runs would have taken about seven hours, so the rows ran in order of
risk and the run was stopped at the time limit. The row groups below are
those of ``SWEEP_BOTH_BUILDS`` and ``SWEEP_OWN_BUILD`` in
``dv/harness/harness.mk``.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Rows, seeds, builds (earlier revision)
     - Runs
     - Result
   * - the 14 MBAFF rows of the large build only, seed 2, large build and
       (but for ``mbaff-3840``) small build
     - 27
     - 27 passed
   * - the 18 MBAFF rows of the small build, seeds 2 to 6
     - 90
     - 90 passed
   * - six of the MBAFF rows of the large build only (``dmg-mbaff-62``,
       ``sg-mbaff-deblock2``, ``dmg-mbaff-temporal-4``,
       ``dmg-mbaff-outside``, ``mbaff-cabac-spatial``,
       ``mbaff-cabac-temporal``), seeds 3 to 6, small build
     - 24
     - 24 passed

The runs of the third group were made with the runner on a copy of the test
list whose build column names the small build, with the same row names as
``--both-builds`` gives. None of the 141 runs failed.

The second part ran on revision ``032dc5c`` (``git describe``), with two
jobs, through ``dv/tests/run_top.sh --set full,later --build build/harness
--jobs 2`` with ``--seeds`` and ``--only`` (and ``--both-builds`` for the
first MBAFF group), one seed per call. It ran the rows that the first part
had not reached, apart from the throughput rows. A run took 10 seconds to
under five minutes. The harness was built at that revision, and the
revisions after it up to this one change no RTL, checker or harness file.

.. list-table::
   :header-rows: 1
   :widths: 40 10 50

   * - Rows, seeds, builds (revision ``032dc5c``)
     - Runs
     - Result
   * - the direct rows (``sg-mmco3-temporal``, ``sg-listmod-temporal``,
       ``sg-listmod-spatial``, ``sg-direct-poc0``, ``sg-direct-poc0-small``,
       ``sg-direct-poc1``, ``bframes-spatial``, ``bframes-temporal``,
       ``spill-17-cols``), the weighting rows
       (``sg-bipred-explicit-cabac``, ``sg-bipred-explicit-cavlc``,
       ``weightp``, ``weightb-implicit``) and the other B rows
       (``bframes-cavlc``, ``spill-queue4``, ``sg-deblock2-cabac-b``), seeds
       2 to 6, own build
     - 80
     - 80 passed
   * - the other seven MBAFF rows of the large build only
       (``mbaff-cavlc-spatial``, ``mbaff-cip``, ``mbaff-64``,
       ``mbaff-colocated-rows``, ``mbaff-colocated-spatial``,
       ``mbaff-dbf-parity``, ``mbaff``), seeds 3 to 6, large and small
       build
     - 56
     - 56 passed
   * - the six MBAFF rows of the large build only that ran on the small
       build in the first part, and ``mbaff-3840``, seeds 3 to 6, large
       build
     - 28
     - 28 passed
   * - the three MBAFF rows of the large build that have a small build twin
       (``sg-mbaff-mixed``, ``sg-listmod-temporal-mbaff``,
       ``dmg-mbaff-cabac-3-large``), seeds 2 to 6, large build
     - 15
     - 15 passed

None of the 179 runs failed, so no sweep row was added to the test list.
The 13 ``perf-*`` rows with B pictures were not run at these seeds on
either revision, and the rows of the first part were not run again on
revision ``032dc5c``.

Error responses are injected by address range: a read or write burst that
touches the range gets SLVERR or DECERR, with zero data, and its write data is
dropped.

Error responses can also be aimed at one picture's decode traffic with
``--inject-error``. The picture is the first at or after ``--inject-picture``
(for co-located reads, the first B picture from there), and
``--inject-count`` bursts of it are answered with ``--inject-resp`` (SLVERR or
DECERR) at points drawn from the seed. A read burst answered with an error
carries zero data and a write burst's data is dropped, unless
``--inject-data keep`` is given for stream reads or status writes, in which
case the read returns the memory's bytes and the write lands. The kinds of
traffic are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Traffic
     - Burst that gets the error
   * - ``spill-write``, ``spill-read``, ``spill``
     - the spill write or read (``spill`` alternates, writes first) that
       carries the record of a drawn store, record row and column, and for
       the deblocking store the first or second burst. The testbench counts the
       passes of each store over the row from the addresses, a pass starting
       where a burst's column does not lie beyond the last one, and checks
       that each store made HEIGHT_MBS - 1 passes each way in the picture
   * - ``writeback``
     - a drawn write-back burst of the picture, in the order of its AW,
       among the 24 x HEIGHT_MBS x ceil(WIDTH_MBS / 4) bursts a picture makes
   * - ``colocated-read``
     - one of the first eight co-located read bursts of the picture, by
       number, or with ``--inject-count all`` every co-located read burst
       that belongs to the picture by the rule of section 2.5. The row
       fails if the picture issues none
   * - ``stream-read``
     - a drawn byte stream read burst of the picture, in the order of its
       AR. With the data kept the draw is made among the first
       ceil(STREAM_LEN / 256) bursts. With zero data only bursts that start
       past the end of the first slice header (up to dec_ref_pic_marking)
       are counted, so the picture fields of the status record stay
       defined. A burst lies inside one aligned 256-byte block, so the draw
       is then made among the bursts that the bytes past the first such
       boundary need, ceil((STREAM_LEN - head - 255) / 256) of them. The
       row fails if the picture is too short for the bursts asked
   * - ``status-write``
     - the status record write of ``--inject-count`` pictures in a row from
       ``--inject-picture``

With ``--inject-beats first`` a read burst answered with an error carries
it on its first beat only, with zero data there, and its other beats are
OKAY with the memory's bytes. The Interface Specification, section 10.1,
counts one event per burst, so ERR_COUNT5 is expected as before.

``--empty-slice-data N`` rewrites every slice NAL unit of picture N so that
its RBSP ends right after the slice header: under CAVLC the
rbsp_stop_one_bit follows the header's last bit, under CABAC the
cabac_alignment_one_bits come first. The first macroblock then reads the stop
bit, so by the Interface Specification, section 10.2, every slice is closed
in its first macroblock with TRUNC and the whole picture is concealed. The
record must show RESULT with ERROR, ERR_FLAGS of TRUNC alone (and AXI when
the picture received an error response), CONCEALED equal to WIDTH_MBS x
HEIGHT_MBS and SLICE_COUNT equal to the coded slices. ERR_COUNT0 counts at
least once, every other stream class zero. The frame is not compared, and
neither is a later picture that refers to it.

The checks of an injected picture follow the Interface Specification,
section 10.2. The picture completes with a status record, its interrupt
sets PIC_ERROR and no other interrupt does, RESULT has ERROR set and
ERR_FLAGS has AXI set. After write-back and co-located errors ERR_FLAGS is
AXI alone and CONCEALED is zero. After spill errors the stream classes
(TRUNC, SYNTAX, MB_COUNT, CABAC_TERM and RANGE) may also be set, because the
entropy decoder then works from zeroed or stale neighbour context, and
CONCEALED must be zero unless one of them is. ERR_COUNT5 must equal the
events of the error responses given (section 2.5), which for decode traffic
is one per burst, and a stream class counts at least once per
picture that reported it and zero when none did. Every other check of
section 3.2 stays on, write coverage, addresses and the end-of-run state
included, and every drawn point must be reached before the picture's status
write, or the test fails.

After stream read errors with the data kept, ERR_FLAGS must be AXI alone,
CONCEALED zero and SLICE_COUNT the coded count, and the frame and every
picture after it are compared, because the Interface Specification, section
10.2, has decoding go on with the data returned. With zero data the picture
decodes a damaged stream. Every class but REJECT may then be set, and
REF_MISSING, SLICE_DROP and UNSUPPORTED count like the stream classes above.
SLICE_COUNT must lie between one and the coded count plus the failed bursts,
because a zeroed burst can hide one start code or form one with the byte after
it. The picture fields of the record are compared as usual.

A status record write answered with an error must still complete its
picture. No record reports the event (Interface Specification, section 4.9),
so the record is compared as for a clean picture, the interrupt must not set
PIC_ERROR, and the next record's ERR_FLAGS stays zero. When the model drops
the data, the record is compared from the W beats the block sent. When the
testbench completes the picture, ERR_COUNT5 must already count every status
write error up to its B response, and PIC_COUNT must count the picture. The
specification sets PIC_ERROR from the record only and does not say so for
this case, so the check takes the strictest reading.

The seven rows with stream and status write errors take about 27
processor-seconds. They were also run at seeds 2 to 5 on both builds where
the row allows (``dv/tests/run_top.sh --seeds 2,3,4,5 --both-builds``) on the
revision that added them: 48 runs, all passed. Two controls on a copy of the
testbench failed as they should: ``stream-err-keep`` with the data zeroed
but the kept-data checks left on (ERR_FLAGS 0x124 and every frame differs),
and ``status-err-drop`` without the W beats kept aside (the record read
0xEEEEEEEE).

``--truncate-picture N`` cuts the last slice of picture N to
``--truncate-percent`` (30) percent of its bytes. The picture must complete
with a stream class flagged, no other class and at least one concealed
macroblock, its frame and the pictures that refer to it are not compared,
and the counters are checked as after spill errors.

Frames are compared except for the samples that the errors leave open.
In a picture with spill errors these are the macroblock rows from the
lowest record row that took an error, because that row's deblocked bottom
lines and every later row depend on the record. After a write-back error they
are the 64 bytes of each burst whose data the model dropped. A B picture with
co-located read errors is not compared, nor is a picture whose stream reads
returned zero data. A later picture that refers to a picture with open
samples is not compared either, so the rows inject into a picture that an IDR
picture follows or that no later picture refers to, and the pictures after it
show that decoding recovers bit-exactly.

3.2 Checks
----------

Every transaction is checked against the rules of the Interface
Specification. A violation fails the test and is reported with the cycle,
channel, ID and address. The checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Rule
   * - INCR, 16-byte beats, 1, 2, 4, 8 or 16 beats, address a multiple of the
       burst length, no 4 KB crossing
     - Interface Specification, section 8.1
   * - lock, cache, prot and qos fixed at 0, 0011, 000 and 0
     - section 2
   * - one outstanding transaction per ID, write-back IDs 0x08 to 0x0F in
       turn with at most 16 bursts outstanding
     - section 8.2
   * - at most 32 (large) or 8 (small) reads outstanding
     - section 8.3
   * - RREADY and BREADY high in every cycle out of reset
     - section 8.4
   * - AW and AR payload stable until accepted, W beats stable, no WVALID gap
       inside a burst, WLAST on the last beat of its AW
     - section 8.4 and the AXI4 protocol
   * - no VALID and no ready during reset, no new AR or AW after a soft reset
       request
     - sections 3.1 and 3.2
   * - set-up reads inside the queued descriptors, parameter blocks (0x000 to
       0x11F, POC table) and DPB tables, none for a picture whose addresses
       or slot fail the set-up checks
     - sections 5.2 and 8.1
   * - byte stream reads overlapping the current picture's stream, none for a
       rejected picture
     - sections 5.3 and 8.1
   * - reference fills of 4 or 8 beats inside the luma or chroma buffer of a
       slot listed as a reference, co-located reads inside a reference
       slot's motion buffer
     - sections 6.3 and 8.1, requirements invariant 3
   * - writes only to the current slot's frame and motion buffers, the status
       record and (small build) the spill region, none to the frame or motion
       buffers of a rejected picture. A frame buffer is PITCH x 16 x
       HEIGHT_MBS bytes of luma and half that of chroma, with the picture's
       PITCH
     - sections 5.3 and 10.2
   * - every write beat with all strobes set, except write-back beats beyond
       the width, whose strobes are zero
     - section 8.1
   * - no spill read accepted while a spill write to any of its bytes waits
       for data or for its B response
     - sections 6.7, 8.4 (rule 3) and 9
   * - no spill access in the large build or in a picture of at most 16
       columns; every spill access inside its store's 512 bytes per column,
       no write past the 17 beats of a deblocking record, every spill read
       starting at a record (or 256 bytes into a deblocking record)
     - section 6.7
   * - every 16-byte segment of the width written exactly once per picture,
       every motion record beat written exactly once
     - section 6.6 and 6.5
   * - co-located bytes read by a picture no more than its number of B
       slices times 128 x WIDTH_MBS x HEIGHT_MBS, twice that in an MBAFF
       frame, checked at its status record's B response
     - section 6.5
   * - the status record AW issued only after every frame and motion write
       has its B response, QUEUE_HEAD passing a picture only after its
       status record's B response
     - sections 4.6 and 9
   * - every AR and AW, with its whole burst, inside a region of a picture
       queued at the handshake, of the kind its ID reaches (below)
     - sections 6.8, 8.1 and 8.2, requirements invariant 3

The picture whose writes are allowed is the oldest queued picture whose status
record has not received its B response, because pictures are decoded one at a
time in queue order.

The ownership check takes the regions of the Interface Specification, section
6.8, over every queued picture. A picture is queued from the cycle after the
access phase of the QUEUE_TAIL write that adds it until QUEUE_HEAD passes it,
two cycles after its status record's B handshake. The regions each ID class
may reach are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - IDs
     - Region of a queued picture
   * - reads 0x00 to 0x03
     - its ring entry (64 bytes at ring base + 64 x entry), bytes 0x000 to
       0x11F of its parameter block, the POC cycle table entries below
       POC_CYCLE_LEN widened to whole beats, its DPB table (1,088 bytes)
   * - reads 0x04 to 0x07
     - its byte stream, widened to whole 16-byte beats
   * - reads 0x10 to 0x17
     - the motion buffer of a reference slot of its DPB table
   * - reads 0x18 to 0x1F, writes 0x18 to 0x1F
     - its spill region, small build only
   * - reads 0x20 to 0x3F
     - the luma or chroma buffer of a reference slot of its DPB table
   * - writes 0x00 to 0x03
     - its status record
   * - writes 0x08 to 0x0F
     - the luma or chroma buffer of its current slot
   * - writes 0x10 to 0x17
     - the motion buffer of its current slot

Reads on IDs 0x08 to 0x0F and writes on IDs 0x04 to 0x07 and 0x20 to 0x3F
reach no region. A violation names the queued pictures and the picture whose
region holds the burst, with the cycle in which QUEUE_HEAD passed it. The
check runs in every row, with a loop over at most the queued pictures and
their 17 slots per handshake.

When AXI transactions are still outstanding after the last picture, the run
fails and goes on until the port is idle, for at most the hang limit, so that
the requests that follow the late responses still meet these checks.

4. Resets
=========

Every run starts with a hardware reset of ten cycles from random initial state
(Verilator's random reset of every register), with the first APB transfer
(a read of ID) in the first cycle after ``rst_n`` rises. BUILD, STATUS,
QUEUE_HEAD, QUEUE_TAIL, CTRL and IRQ_STATUS are then compared with their reset
values.

The reset scenarios decode a stream and fire the reset in a chosen picture
after a number of write-back beats (``--reset-beats``) or cycles
(``--reset-cycles``), whichever comes first. The state of the port at that
moment (reads outstanding, a write burst open, pixels written) is recorded as
cover points.

* ``reset-hard`` holds ``rst_n`` low for eight cycles and resets the memory
  model with it, which abandons every transaction. The first APB transfer
  falls in the first cycle after ``rst_n`` rises.
* ``reset-soft`` writes CTRL.SOFT_RESET with the memory model running. It
  checks that STATUS.SOFT_RESET reads set in the cycle after the write, that
  no new AR or AW appears, and, when STATUS.SOFT_RESET clears, that nothing is
  outstanding, SOFT_RESET_DONE is set, the queue is empty and CTRL, IRQ_ENABLE,
  QUEUE_BASE and DESC_ERROR hold their specified values. STATUS is polled with
  back-to-back transfers, so either the setup or the access phase of a
  transfer falls in the first cycle after the soft reset ends.

After either reset the testbench starts over with new buffers and decodes the
whole stream, compared frame by frame.

The ``registers`` run compares every register with its reset value twice,
after the first hardware reset and after a hardware reset from a used state,
with entries queued, interrupt causes set, a descriptor failure recorded and
the counters above zero. Its soft resets are made with nothing outstanding, so
the timing of the Interface Specification, section 3.2, is checked to the
cycle. STATUS.SOFT_RESET must still read set in the ninth cycle after the
CTRL write's access phase, and the values of step 4 must hold in the tenth.
The rows ``registers-reset1`` and ``reset-hard-edge`` hold ``rst_n`` low for a
single edge (``--reset-hold 1``), the shortest reset that section 3.1 allows.
After a hardware reset in a picture every register, the counters included, is
compared with its reset value before the block is configured again.

The ``reset-status-b*`` rows place a one-edge reset at the edge that ends
cycle P + K, where P is the B handshake of a status record and K is 0 to 4
(``--reset-after-status-b``). QUEUE_HEAD has then advanced and
PIC_COUNT, depending on K, may not have. The testbench reads a register in the
first cycle after the reset, compares every register with its reset value,
checks the record that was written and decodes the stream again. The
``-queue2`` rows have the next picture fetched or in flight at that edge.

``reset-edge-trunc`` times its one-edge reset so that the first cycle after
``rst_n`` rises is the cycle in which the truncated slice of picture 1 is
reported (ERR_TRUNC), 2,270 cycles into the picture. The cycle was found at
revision ``eb98260`` in a copy that was not kept, with a probe that printed the
error events reaching ``ids_cmd`` and with ``a_core_reset_idle`` of
``ids_axi_chk`` held off in the cycle after a hardware reset. In that copy the
bound assertion ``a_no_error_after_reset`` of ``ids_cmd_chk`` failed in this
row, because the decoding units missed the reset edge. The row lands on the
event only while the decode before it keeps its timing.

As built, the units still hold their old state in that cycle, because the core
reset register falls on the reset edge and resets them one edge later.
``ids_cmd`` drops their events while the register is low (Architecture
document, section 3). Two bound assertions check the rule at every hardware
reset of every row. ``a_no_error_after_reset`` of ``ids_cmd_chk`` requires the
error increment that ``ids_cmd`` passes to its counters to be zero in the first
cycle after reset. ``a_core_reset_idle`` of ``ids_axi_chk`` requires quiesce
and idle in the cycle before the core reset falls in a soft reset. After a
one-edge hardware reset the core reset falls one edge after ``rst_n`` was low,
and the assertion then requires ``ids_axi`` to be idle and to accept no client
transfer in that cycle. The unit test ``test-unit-cmd`` drives every error
class from every unit in the cycle after a one-edge reset and reads every
ERR_COUNTc as zero.

The gate was checked at revision ``ba9dcd9`` in a copy that was not kept, with
the line of ``ids_cmd`` that drops the unit events removed. There
``reset-edge-trunc`` stopped on ``a_no_error_after_reset`` at cycle 10,222 of
the harness, with its reset at cycle 10,220, and ``test-unit-cmd`` stopped on
the same assertion in its one-edge reset case on the large build. The amended
``a_core_reset_idle``
was checked in another such copy, where the client reset of ``ids_axi`` was the
core reset alone, so that its client side kept its old state in the cycle after
a one-edge reset, and ``a_reset_quiet`` was removed so that it could not stop
the run first. ``reset-hard-edge`` then stopped on ``a_core_reset_idle`` at
cycle 6,579, with its reset at cycle 6,577 and 24 reads and 14 writes
outstanding. ``reset-edge-trunc`` passed in that copy, and the reason was not
probed.

Two readings of the specification are built into these checks. A synchronous
reset takes effect at the first clock edge, so port values are checked from
the second cycle of reset. Reset ends at the first edge that samples ``rst_n``
high, so the rule that RREADY and BREADY are high applies from the cycle after
that edge.

5. Comparison and measurements
==============================

The golden output is ffmpeg's decode of the stream in yuv420p. Frames are
compared in output order over the cropped area. A mismatch is reported with the
output frame, the picture in decode order, its type and POC, the number of
macroblocks that differ and, for the first four, the macroblock, plane,
position, expected and actual value.

The bound checker modules are compiled in with assertions on. A failing
assertion stops the simulation, and the run fails with the assertion's message
and the picture in flight.

A cycle watchdog fails a picture that takes more than 20,000 cycles plus
``--mb-limit`` (4,000) cycles per macroblock, and a hang with no AXI transfer
and no interrupt for ``--hang`` (100,000) cycles.

Each run reports the measurements listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Measurement
     - Definition
   * - cycles per macroblock
     - cycles from the first doorbell to the last status write, over all
       macroblocks, and per picture type from the cycle a picture becomes the
       oldest open picture to its status write
   * - reference bytes per inter macroblock
     - read beats on IDs 0x20 to 0x3F in P and B pictures times 16, divided
       by the inter macroblocks that ffmpeg's ``-debug mb_type`` log shows in
       those pictures, written by a single-threaded decode because a threaded
       one may print a frame's map before the frame is decoded
   * - read occupancy
     - outstanding reads, mean over all cycles and peak
   * - spill bytes per macroblock
     - read and write beats on IDs 0x18 to 0x1F times 16, divided by the
       macroblocks of the completed pictures
   * - co-located bytes per macroblock
     - read and write beats on IDs 0x10 to 0x17 times 16, divided the same
       way

The targets of requirement 5 are checked on runs with ``--latency fixed``.
``--target-cycles`` and ``--target-ref-bytes`` fail a complete run whose
average is above the target, and a run that does not complete fails because
its figures cannot be measured. The throughput set is ``perf-large-qp22`` to
``perf-small-qp30`` at 640x368 and the ``perf-*-3840-*`` and ``perf-*-1920-*``
streams at full width. ``perf-large-pitch4096`` and ``perf-small-pitch2048``
hold the same targets at the pitch of each build's widest picture. The CABAC
figure of 1.5 bins per cycle cannot be seen at the ports and is left to the
CABAC unit test. ``perf-qp22-i`` reports the
cycles per macroblock of QP 22 I pictures beside it. ``perf-cavlc-qp22``
checks the large build's targets on the QP 22 picture set coded with CAVLC,
and ``test-cavlc`` reports the CAVLC unit's cycles per coefficient on x264
streams.

The case ``i22-throughput`` of ``make test-cabac`` decodes the three QP 22 I
pictures of 176x144 with the output always ready and fails when the I slices
take fewer bins per cycle than ``CABAC_MIN_I_RATE`` of the unit's makefile,
1.5, the requirement's figure. It gives 1.818. With the figure raised to 1.9
for one run it failed.

The interpolation rate of ``ids_mci`` is held by ``make test-mci-rate-large``
and ``make test-mci-rate-small``. They share the builds of ``test-mci-large``
and ``test-mci-small`` and run only the last phase of the unit bench, 40
bi-predicted 16x16 macroblocks with windows and blocks at full rate. The bench
takes the cycles between the first prediction blocks of the first and the last
macroblock, takes off one cycle for each window row that gives no output row
(per list, five luma rows for a fractional vertical vector and one chroma
row), and divides the 768 predicted samples of each macroblock by the rest.
The run fails below ``MCI_MIN_RATE_large`` (16) or ``MCI_MIN_RATE_small`` (4)
of the unit's makefile. These are the requirement's luma figures, and the
lanes filter chroma at the same width. On revision ``f65de55`` the large build
gives 16.00 samples per cycle, 48 cycles per macroblock besides the margin
rows, and the small build gives 4.00, 192 cycles per macroblock. With the
figure raised to 16.5 for the large build and to 4.2 for the small build, each
run failed.

The deblocking stage has a budget of 60 cycles per macroblock in the large
build and 240 in the small build (Architecture document, section 6.6). The
trace case ``mbaff_field_budget`` of ``make test-dbf-large`` and ``make
test-dbf-small`` holds it against the budget. It encodes an x264 MBAFF
stream of 10 x 6 macroblocks and 8 pictures from a vertically scrolled
``testsrc2`` woven into interlaced frames (``interlaced=1``), which x264
codes entirely as field pairs, and fails unless the reference model's trace
counts field macroblocks and no frame macroblock. The unit bench then runs
every picture without stalls, compares every segment with the trace, prints
the stream's cycles per macroblock (cycles from the start of each picture to
its last segment, over all its macroblocks) and fails above the budget. On
this revision it gives 54.5 and 102.2. The RTL of revision ``9663903``,
before the split left-pair passes, gave 60.8 in the large build and failed.

Five more trace cases of ``make test-dbf-large`` and ``make test-dbf-small``
hold the cases where the left pair of a field pair leaves by parity over the
two macroblocks of the pair. The unit bench counts these field pairs (the
split counts of its trace line) and each case fails unless its own kinds
occur. ``mbaff_field_narrow`` is a field-coded picture of 2 x 4 macroblocks,
``mbaff_field_one_column`` one of 1 x 4, where no pair is split, and
``mbaff_field_one_pair_row`` a mixed picture of 10 x 2, whose only pair row
is also its last. ``mbaff_midrow_slices_idc2`` and
``mbaff_midrow_slices_modes`` take x264 slices of six macroblocks
(``slice-max-mbs``), so slices start inside pair rows and field pairs stand
beside a left pair of another slice, rewritten to
disable_deblocking_filter_idc 2 in every slice or to the four modes of
``deblock_slices``. ``mbaff_field_budget`` and ``mbaff_cabac_b`` also require
field pairs with an intra top and an inter bottom macroblock. After its first
reset the unit bench loads the first picture again and resets once 20
segments have left. In an all-field picture wider than one pair these are the
even rows of the first pair, sent by the top macroblock of the second pair
before the bottom one sends the odd rows, and the bench fails if any of them
is an odd row. The ``ids_axi`` unit test sends the left pair of an MBAFF pair
column in the three orders of ``ids_dbf`` (Architecture document, section
6.5): in picture order, by halves beside a frame pair and by parity beside a
field pair, drawn at random for every pair past the first column.

The figures of the full-width throughput streams are listed below. They
were measured by ``make test`` (``test-top-rest``, which runs the rows of
``make test-top-later``) in the CI run of revision ``265271f``. Cycles are per
macroblock, overall and per picture type, bytes per inter macroblock for
reference reads and per macroblock for spill traffic, and occupancy is the
mean number of outstanding reads.

.. list-table::
   :header-rows: 1

   * - Stream
     - Cycles (I, P, B)
     - Reference bytes
     - Spill bytes
     - Occupancy
   * - ``perf-large-3840-qp22``
     - 125.8 (129.3, 119.7, 127.1)
     - 662.7
     - 0
     - 13.01 of 32
   * - ``perf-large-3840-qp26``
     - 127.0 (176.0, 105.9, 113.0)
     - 611.1
     - 0
     - 12.82 of 32
   * - ``perf-large-3840-qp30``
     - 98.8 (89.2, 93.6, 106.1)
     - 550.4
     - 0
     - 13.98 of 32
   * - ``perf-small-1920-qp22``
     - 483.0 (480.2, 460.5, 495.6)
     - 669.0
     - 924.0
     - 4.47 of 8
   * - ``perf-small-1920-qp26``
     - 468.1 (436.2, 437.9, 499.2)
     - 681.9
     - 924.0
     - 4.81 of 8
   * - ``perf-small-1920-qp30``
     - 451.0 (435.5, 437.7, 465.4)
     - 641.6
     - 924.0
     - 4.55 of 8

Co-located records cost 184 to 192 bytes per macroblock on these streams.

The rows at a power-of-two pitch gave the figures below, with the same streams
at other pitches for comparison, which are not rows of the suite. They were
measured with ``dv/tests/run_top.sh --set later --only`` on the RTL of
revision ``dcd111d`` (the RTL of ``265271f``). The pitch changes neither
figure by more than one cycle per macroblock.

.. list-table::
   :header-rows: 1

   * - Stream
     - PITCH
     - Cycles (I, P, B)
     - Reference bytes
   * - ``perf-large-pitch4096``
     - 4096
     - 144.0 (173.1, 126.3, 138.3)
     - 664.6
   * - same stream, large build
     - 2048
     - 144.1 (173.1, 126.1, 138.5)
     - 664.6
   * - same stream, large build
     - 640 (fitted)
     - 144.0 (173.1, 126.2, 138.3)
     - 664.6
   * - ``perf-small-pitch2048``
     - 2048
     - 486.3 (494.2, 436.6, 507.1)
     - 752.0
   * - same stream, small build
     - 4096
     - 485.3 (494.2, 436.7, 505.1)
     - 752.0
   * - same stream, small build
     - 320 (fitted)
     - 485.3 (494.2, 436.7, 505.0)
     - 752.0

These pictures hold 320 and 160 macroblocks against 920 in the throughput
set, so the set-up of each picture weighs more in their figures.

6. Test plan
============

6.1 Targets
-----------

The make targets are listed below. Each runs the selected tests in parallel on
``JOBS`` cores and ends with the line ``N passed, N failed, N xfail, N xpass``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Tests
   * - ``make test-top``
     - the default set, part of ``make test``
   * - ``make test-top-full``
     - the default set and the longer full set
   * - ``make test-top-later``
     - CABAC, B pictures, weighted prediction, MBAFF and the throughput set
   * - ``make test-top-sweep``
     - the B, direct, weighting and MBAFF rows of the full and later sets at
       harness seeds 2 to 6 (section 3.1), outside ``make test``

One test is run with ``dv/tests/run_top.sh --set default,full,later --only
NAME``.

6.2 Requirement labels
----------------------

The requirements and findings that the tests cover are named as listed below.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Label
     - Meaning
   * - R1 to R7
     - the customer requirements by priority: toolset, units, interfaces,
       builds, targets, bad input, flow
   * - Acc
     - the acceptance paragraph (host driver, memory model, resets, streams,
       byte-for-byte comparison)
   * - Inv3
     - the invariant that every reference read lands inside a DPB entry's
       buffer
   * - Rst
     - the requirement to test each reset alone, in mid-traffic, with an
       access in the first cycle after it
   * - F1 to F14, S1 to S5, L1 to L3
     - the findings of the design review, L for the review of later changes

6.3 Tests
---------

The tests are listed below. Unless stated, a test runs on the large build with
random latency and backpressure and one descriptor queued. Every decode test
also runs every check of section 3.

.. list-table::
   :header-rows: 1
   :widths: 18 44 10 28

   * - Test
     - Covers
     - Set
     - Requirement, finding
   * - ``host-bpyramid``, ``host-mbaff``
     - the testbench's own DPB and output order on a B-pyramid stream with
       MMCO 1 and an MBAFF stream, against ffmpeg's frame count, without
       simulation
     - default
     - Acc
   * - ``i64-cavlc``, ``i64-cavlc-small``
     - CAVLC I pictures, 64x64, both builds
     - default
     - R1, R4
   * - ``ippp-ref1``, ``ippp-ref3``
     - CAVLC IPPP with one and three references, every partition size
       (small build)
     - default
     - R1, Inv3
   * - ``slices``
     - four slices per picture
     - default
     - R1
   * - ``t8x8-off``, ``t8x8-on``
     - 8x8 transform and intra 8x8 off and on
     - default
     - R1
   * - ``cqm-jvt``, ``cqm-custom``
     - default (JVT) and custom scaling matrices in the PPS, fall-back rule A
       for the lists x264 leaves out, Cb and Cr lists that differ from luma
     - default
     - R1
   * - ``cip``
     - constrained intra prediction
     - default
     - R1
   * - ``deblock-offset``, ``deblock-off``
     - slice alpha and beta offsets, disable_deblocking_filter_idc 1
     - default
     - R1
   * - ``motion-edge``
     - a fast-scrolling source with a 64-pixel search range, vectors past
       the picture edge
     - default
     - corner cases, Inv3
   * - ``wide-3840``, ``narrow-256``
     - full-width line stores (3840x32, large) and a narrow picture on the
       small build
     - default
     - R4, Acc
   * - ``pow2-large``, ``pow2-small``
     - a 256-byte pitch for a 176-pixel picture, partial write-back strobes
     - default
     - F10, R4
   * - ``pitch-8256``, ``pitch-8256-small``, ``pitch-ffc0-tall``,
       ``pitch-ffc0-tall-small``, ``pitch-8192-spill``
     - PITCH of 8192 bytes and more, which the set-up check must compare in
       all 16 bits: CAVLC IPPP at 64x64 with two references and PITCH 8256
       on both builds, an I and a P picture of 64x272 with PITCH 0xFFC0 on
       both builds, whose line offsets pass 2 to the power 24, and a spilling
       picture of 304x32 (19 columns, partial write-back strobes) with PITCH
       8192 on the small build. Write-back, reference fills and write
       coverage are checked at that pitch and every frame against ffmpeg
     - default
     - R4, R3, Inv3
   * - ``rotate-long``
     - 30 pictures at 64x64 with one reference, most recently freed buffer
       reused first, IDR every 12 pictures
     - default
     - F3
   * - ``queue4``
     - four descriptors queued
     - default
     - F11
   * - ``reset-hard``, ``reset-soft``
     - each reset in the middle of picture 1 with reads and writes
       outstanding, then a clean decode
     - default
     - Rst, F7, Acc
   * - ``spill-w-1920``, ``spill-b-2048``, ``spill-r-1920``,
       ``spill-refs-2048``
     - row spill of the small build against write-back and reference
       traffic at 1920 and 2048 wide (four macroblock rows, I and P), with a
       stall window of 3,000 cycles in every 5,000 aimed at one channel: W
       ready low while spill write data is at the head of W, no B response,
       no R burst started, and reference fills held until they take all
       eight read slots. A run whose stall never held spill traffic back
       fails
     - default
     - R4, R3, F9, F14
   * - ``spill-random-1920``, ``spill-random-2048``
     - the same widths, CABAC, with random latency and ready and valid at 40%
       and 60%, seeds 6 and 7
     - default
     - R4, R3
   * - ``spill-reset-hard``, ``spill-reset-soft``
     - each reset in picture 1 of a spilling picture, 40,000 and 30,000
       cycles in, with spill reads and writes in flight, then a clean decode
     - default
     - R4, Rst, F7
   * - ``spill-err-w-1920``, ``spill-err-r-2048``, ``spill-err-rw-1920``,
       ``spill-err-rw-2048``
     - error responses on the row spill traffic of the small build at 1920
       and 2048 wide (section 3.1): two spill writes with SLVERR under
       CAVLC, two spill reads with DECERR under CABAC, and two writes and two
       reads in the last P picture under CABAC, each in a P picture that an
       IDR picture follows, and two writes or reads with DECERR in the first
       I picture, whose P picture is not compared and whose following IDR
       picture is
     - default
     - R6, R4, R3
   * - ``wb-err``, ``wb-err-1920``
     - error responses on three write-back bursts of a P picture at 96x64
       (large build) and on four of a spilling P picture at 1920 wide (small
       build, DECERR), every other sample compared
     - default
     - R6, R3
   * - ``col-err-temporal``, ``col-err-spatial``
     - error responses on two co-located reads of a non-reference B
       picture under temporal direct (large build) and spatial direct
       (small build, DECERR); the B picture itself is not compared, every
       reference read must still land in a reference buffer
     - default
     - R6, R3, Inv3
   * - ``colocated-late-cabac-s1`` to ``-s4``, ``colocated-late-cavlc-s1``
       to ``-s4``, each also with ``-small`` before the seed
     - an I, P, B, IDR stream of 160x16 (10x1 macroblocks) in both entropy
       modes (temporal direct under CABAC, spatial under CAVLC), two
       descriptors queued, every burst answered after 4 to 40 cycles but
       co-located reads after 6,000. The B picture's slice data is empty
       (``--empty-slice-data``), so it is concealed whole, and every
       co-located read of it gets SLVERR on its first beat. Its record must
       show TRUNC and AXI, the IDR picture queued behind it, whose DPB table
       holds no reference, must not show AXI, and no burst may reach a
       region of the B picture after QUEUE_HEAD has passed it. The checkers
       of ``ids_cmd`` and ``ids_mbp`` require the close to follow the
       co-located read completion (``a_close_after_col_reads``), co-located
       requests and responses only between a picture's start and that
       completion (``a_colr_req_in_picture``, ``a_colr_rsp_in_picture``) and
       nothing outstanding at the completion or at the next start
       (``a_colr_done_answered``, ``a_colr_start_answered``). Seeds 1 to 4
       on both builds
     - default
     - R6, R3, Inv3
   * - ``stream-err-keep``, ``stream-err-keep-small``
     - SLVERR (large build) and DECERR (small build) with the data kept on
       three byte stream read bursts of the first I picture of a CABAC IPP
       stream of 128x96 with three slices per picture (section 3.1). The
       record must show AXI alone and every frame must match ffmpeg
     - default
     - R6, R3
   * - ``stream-err-zero``, ``stream-err-zero-small``,
       ``stream-err-zero-p``
     - DECERR with zero data on two stream bursts past the first slice
       header of the I picture of a CABAC stream of 128x96 with three
       slices, on both builds, and SLVERR on one burst of the CAVLC P
       picture (small build). The picture completes with AXI and possibly
       slice-layer classes, and the IDR picture after it must match
     - default
     - R6, R3
   * - ``status-err-drop``, ``status-err-keep-small``
     - SLVERR with the data dropped on the status record writes of pictures
       1 and 2 of a CAVLC IPPP stream of 96x64 (large build), and DECERR with
       the data written on those of pictures 0 to 2 of a CABAC stream with
       two descriptors queued (small build). Each picture completes without
       PIC_ERROR and with a clean record, ERR_COUNT5 counts each write, and
       every frame must match
     - default
     - R6, R3
   * - ``trunc-p-1920``, ``trunc-i-1920``, ``trunc-p-256``,
       ``trunc-p-1920-large``
     - the last slice of one picture cut to 30 percent (section 3.1), CAVLC:
       a P picture and an I picture 1920 wide on the small build, which
       spill their line stores, a P picture 256 wide on the small build,
       which does not, and the same P picture 1920 wide on the large build,
       which has no spill either. The
       picture completes with TRUNC or another stream class and concealed
       macroblocks, and the IDR picture after it matches
     - default
     - R6, R4
   * - ``reject``, ``reject-small``
     - every set-up check of the Interface Specification, section 5.2, alone
       and two together, PITCH 0xFFE0, error responses on one beat of the
       parameter block and of the DPB table, on every burst of the parameter
       block read, of the DPB table read and of both in one picture (each
       read one ERR_COUNT5 event, and a case fails unless a read took more
       than one failed burst), a descriptor read error and a misaligned
       status address with recovery through DESC_ERROR, four rejected
       descriptors queued, PIC_COUNT, ERR_COUNT5 and ERR_COUNT6, no write
       landing
     - default
     - F6, R3
   * - ``axi-write-error``
     - SLVERR on one co-located write of picture 2 of a P-only stream, whose
       records no later picture reads: the picture completes with RESULT
       ERROR and ERR_FLAGS AXI, ERR_COUNT5 counts the response, every frame
       still matches
     - default
     - R6, F6
   * - ``registers``, ``registers-small``
     - every register against its reset value after the first hardware
       reset and after a reset from a used state, unmapped offsets and
       aliases of mapped ones with PSLVERR, PADDR[1:0] and PPROT ignored,
       read-only registers, byte strobes and PSTRB zero on every writable
       register, reserved bits, CTRL.ENABLE clear with one to four entries
       queued, refused QUEUE_TAIL and QUEUE_BASE writes that move no
       register or counter (and the same writes with PSTRB[0] clear or PSTRB
       zero accepted), a QUEUE_TAIL write refused
       in cycle P+1 and accepted in P+2 of a head advance, QUEUE_HEAD,
       IRQ_STATUS, STATUS, PIC_COUNT, MB_COUNT and ``irq`` in P+1 to P+3 of
       a status write's B handshake, IRQ_ENABLE masking and the one-cycle ``irq`` delay
       on both edges, W1C and its strobes, BUSY_CYCLES cleared while busy,
       CTRL.ENABLE cleared in a descriptor fetch, a ring base moved in all 40
       bits, soft resets of an idle block (step 4 in the tenth cycle, a second
       request ignored, QUEUE_TAIL and base writes refused, a W1C and an
       IRQ_ENABLE write in the cycle of SOFT_RESET_DONE, ENABLE written from
       bit 0, queued entries dropped unfetched, registers and counters kept),
       a soft reset requested in the cycle after a status write's B
       handshake, which completes that picture,
       DESC_ERROR strobes, a descriptor failure behind a picture in flight, a
       soft reset that clears a recorded failure, and a clean decode. PRDATA
       must be zero in the access phase of a write, and PSLVERR low outside
       access phases. Both, and PREADY, must be zero during the hardware
       reset.
     - default
     - R3, Rst
   * - ``registers-reset1``, ``reset-hard-edge``
     - a hardware reset of one edge, at the end of the register run and in
       picture 1 of a decode
     - default
     - Rst
   * - ``reset-edge-trunc``
     - a hardware reset of one edge whose first cycle after reset is the
       cycle of the ERR_TRUNC event of a truncated slice, then every register
       and ERR_COUNTc at its reset value (section 4)
     - default
     - Rst, R6
   * - ``reject-decode``
     - the rejection run followed by a clean decode
     - default
     - F6
   * - ``test-unit-cmd``
     - the ``ids_cmd`` unit test on both builds, with stand-ins for memory,
       ``ids_axi`` and the decoding units: reset values, byte strobes, the
       queue with prefetch, every set-up check of the Interface
       Specification, section 5.2, alone, PITCH at and above 8192 (8192,
       8256 and 0xFFC0 accepted with the widest lines, 8224 and 16 x
       WIDTH_MBS - 64 rejected, WIDTH_MBS 511 with PITCH 8192 rejected for
       WIDTH alone and with PITCH 8128 for both), descriptor failures with
       recovery, a descriptor failure in the prefetch behind a picture in
       flight (DESC_ERROR.HEAD one past QUEUE_HEAD, the failed entry fetched
       again after the clear), counters, soft reset at five points of a
       picture, a hardware reset, and a one-edge hardware reset in a picture
       with every unit raising every error class in the cycle after it,
       after which every ERR_COUNTc and PIC_COUNT must read zero. SLICE_DROP
       reports that arrive 0 to 20 cycles after the front-end, co-located
       and write-back completions, before the slices-done event, must count
       in SLICE_COUNT and ERR_FLAGS. A one-edge hardware reset two, three and
       four cycles after a status record's B handshake must leave every
       register at its reset value with no completion counted. The
       co-located read completion comes up to 4,000 cycles late at random,
       and up to 6,000 cycles late in seven directed pictures with an AXI
       error shortly before it, and no status record may be requested before
       it. ``test-mbp`` has a ``+col_end`` run per build in which P,
       truncated B and I pictures end with co-located reads still waiting or
       open, answered 6,000 cycles late and half of them with an error. The
       completion must come once, after the picture end, with nothing
       waiting or open, and no request may follow it
     - unit
     - F6, R3, Rst
   * - ``tall-4096-*``
     - pictures of 256 macroblock rows, one and two columns wide, CAVLC,
       CABAC and MBAFF, each followed by further pictures, both builds
     - default
     - R4, R6
   * - ``colocated-once-*``
     - IPB with spatial direct and one reference per list at 320x160,
       480x192 and 640x368, fixed 200-cycle latency, against the cycle
       targets, the co-located read bound of section 3.2 and the progress
       bound of the co-located reader (``a_colr_progress``). They run on the
       harness builds with counters (section 10)
     - later
     - R5, R1
   * - ``reset-status-b0`` to ``reset-status-b4``, ``-queue2``, ``-small``
     - a one-edge hardware reset 0 to 4 cycles after a status record's B
       handshake, with one or two pictures queued, on both builds
     - default
     - Rst
   * - ``sg-tail-drop-*``
     - 2x2-macroblock pictures of one slice per macroblock sent in the orders
       1, 3, 2, 0 and 0, 3, 2, 1 (CAVLC and CABAC, I and P, both builds,
       harness seeds 1 to 4), where two slices are dropped after the last
       macroblock, so SLICE_COUNT must read 2 with SLICE_DROP and MB_COUNT
       set
     - full
     - R6
   * - ``reset-hard-small``, ``reset-soft-small``
     - both resets on the small build in picture 2
     - full
     - Rst, F7
   * - ``rotate-long3``, ``rotate-fifo``
     - 120 pictures with three references, and reuse of the longest-free
       buffer on the small build
     - full
     - F3
   * - ``queue4-small``
     - four descriptors queued, two slices, responses in order
     - full
     - F11
   * - ``size-80x48``, ``size-crop``, ``size-1920``, ``size-2048-small``,
       ``size-4096``, ``pow2-wide``
     - sizes from 80x48 to the width limit of each build, frame cropping,
       a 2048-byte pitch
     - full
     - R4, F10
   * - ``lowqp``, ``highqp``
     - QP 4 and QP 51
     - full
     - R1
   * - ``refs16``
     - sixteen reference frames, every DPB slot in use
     - full
     - R1
   * - ``partitions-all``
     - 8x4, 4x8 and 4x4 partitions with four references
     - full
     - R1
   * - ``perf-cavlc``, ``perf-cavlc-small``
     - cycles per macroblock and reference bytes at fixed 200-cycle latency
       on 920-macroblock CAVLC pictures, against the targets of each build
     - full
     - R5, F9, F14
   * - ``sg-deblock2-cavlc`` to ``sg-qp51-limit`` (15 tests)
     - the project-made conforming streams of the stream generator:
       disable_deblocking_filter_idc 2 and mixed modes, cabac_zero_words,
       I_PCM under CAVLC and CABAC, long-term references with MMCO 3 and 6,
       MMCO 5, MMCO 3 before temporal direct, list modification per slice,
       explicit bi-prediction weights, QP 51, against ffmpeg
     - full
     - R1, F2, S3, S4, corner cases
   * - ``sg-pcm-cabac-large``
     - I_PCM in I and P slices under CABAC with engine re-initialization on
       the large build (two bins per cycle), against ffmpeg
     - full
     - R1, corner cases
   * - ``sg-far-mv-cavlc``, ``sg-far-mv-cabac`` and their ``-small`` variants
     - motion vectors up to 670 samples left and right of and 230 samples
       above and below an 80x64 picture, in eight directions, with quarter
       sample fractions in both components, so that luma and chroma
       interpolation read clamped samples only. Inter macroblocks sit among
       intra ones, so every vector is the coded mvd. CAVLC uses every
       partition size and two references, CABAC 16x16 partitions. Both
       builds, against ffmpeg
     - full
     - corner cases, Inv3
   * - ``sg-direct-poc0``, ``sg-direct-poc0-small``
     - B pictures of B_Skip only under temporal direct and
       weighted_bipred_idc 2, with co-located P macroblocks that are intra
       (Intra 16x16 and I_PCM) or refer to a long-term IDR picture or to
       short-term pictures. POC type 0 distances of up to 600 clip tb and td
       at 127 and -128 and give DistScaleFactor of 1023 and -1024, whose
       implicit weights fall back to 32 and 32, long-term pairs take the
       default weights, and one list 1 is modified. Against ffmpeg
     - full
     - R1, corner cases
   * - ``sg-direct-poc1``
     - 37 pictures with POC type 1 (a three-entry cycle table,
       offset_for_non_ref_pic -5, offset_for_top_to_bottom_field -1), a
       frame_num wrap, MMCO 4 raising and later lowering
       MaxLongTermFrameIdx so that a long-term picture is dropped, MMCO 1 and
       3, and MMCO 2 dropping the long-term IDR picture, with temporal
       direct B pictures whose distances depend on the POC. Against ffmpeg
     - full
     - R1, corner cases
   * - ``sg-dupref-spatial``, ``sg-dupref-spatial-small``
     - an x264 CABAC stream of 128x96 from ``testsrc`` fading in, 12
       pictures, IBBP with three references, spatial direct and weightp=2,
       under which x264 lists reference 0 of a P picture again at later
       indices with other weights. The streams-check case ``dupref_spatial``
       fails unless the model's trace shows B_Skip or B_Direct_16x16
       macroblocks over blocks of their co-located P picture that use such a
       duplicate (refIdxCol above 0, the slot of reference 0) with motion of
       at most one quarter sample, where colZeroFlag must be 0. On this
       stream there are 24 such macroblocks in three P pictures. Both builds,
       against ffmpeg
     - full
     - R1, F2
   * - ``sg-nal-framing-cavlc``, ``sg-nal-framing-cabac`` and their
       ``-small`` variants
     - byte stream framing (Interface Specification, section 10.2). x264
       streams of 96x64 and six pictures of three slices each, CAVLC IPP
       with an IDR picture, SPS and PPS every third picture, and CABAC I P
       B B P B. ``ids_streamgen frame`` rewrites the framing from a
       ``.frame`` file in ``dv/tests/cases/streamgen`` and copies every NAL
       unit payload unchanged. It adds one to 300 zero bytes after slices,
       SPS and PPS, so that picture byte streams end in one, two, three and
       300 zero bytes. It puts a zero_byte before every NAL unit of some
       pictures and three-byte start codes before later slices and inserted
       NAL units in others. It inserts access unit delimiters, SPS and PPS repeated in
       a non-IDR access unit, and user data SEI whose zero runs take
       emulation prevention bytes. Between slices it inserts filler data and
       NAL units of types 0, 21, 23, 24 and 31, and after one last slice 256
       filler NAL units whose zero runs start 17 bytes apart. One run
       therefore starts at every offset modulo 256, so runs cross 16-byte
       beats and 256-byte bursts at every phase whatever STREAM_ADDR is.
       SEI padding places the end of the first slice of three or four
       pictures at chosen offsets modulo 16. The CABAC stream adds one to 40
       cabac_zero_words, so that slices end in 0x000003, followed by none to
       64 zero bytes, by filler data or by the end of the stream. With ``--access-units``, against ffmpeg, status
       record included. The streams-check cases also fail when the framed
       stream decodes to other frames than its source
     - full
     - R1, R2, R6
   * - ``sg-nal-ep-data``, ``sg-nal-ep-header`` and their ``-small``
       variants
     - emulation prevention bytes in slice NAL units. ``nal_ep_data`` holds
       two x264 CAVLC IDR pictures of 128x64 over noise at QP 2, two slices
       each, whose long level codes leave 0x000003 followed by 0x00, 0x01,
       0x02 and 0x03 in slice data (4, 1, 2 and 1 of them).
       ``nal_ep_header`` holds 16 CAVLC pictures of 64x64 with 16 references
       under weighted prediction, where the zero weight flags of P pictures
       with 13 or more active references take emulation prevention bytes in
       five slice headers. ``ids_streamgen frame`` counts them by place, and
       the cases fail when a count that their ``.frame`` file requires is
       zero. Zero bytes after slices and mixed start codes as above. With
       ``--access-units``, against ffmpeg, status record included. A copy of
       either stream with one such emulation prevention byte doubled, which
       hands the block the 0x03 as data, fails on the large build with
       ERROR in the status record and frames that differ from ffmpeg's
     - full
     - R1, R2
   * - ``sg-cabac-slice-drop``
     - the x264 CABAC source of the damaged streams with one change: the
       last slice of the second IDR picture starts at macroblock 20, inside
       the slice before it, so it must be dropped and its macroblocks
       concealed. Against the model, status record included
     - full
     - R6
   * - ``sg-slice-leap-cavlc``, ``sg-slice-leap-cabac``
     - x264 P streams of 192x112 with a slice every 16 macroblocks. In
       picture 2 the slice at 32 is moved to 72 and cut after its header, so
       32 to 71 are concealed as uncovered, the slices at 48 and 64 are
       dropped, 72 to 79 are concealed with the failed slice and the slice
       at 80 is decoded. In picture 3 the slice is moved to 80, where the
       next slice it leaves in place starts and is decoded. CAVLC on the
       small build, CABAC on the large build, against the model, status
       record included
     - full
     - R6
   * - ``dmg-cavlc-10`` to ``dmg-cavlc-46``, ``dmg-cabac-15`` to
       ``dmg-cabac-37`` (9 tests), ``dmg-cabac-flip``, ``dmg-cabac-trunc``
     - x264 IBBP streams of 128x96 with three slices per picture and an IDR
       every four pictures, damaged by ``ids_streamgen damage SEED`` in
       pictures 1 and later: bit flips in slice data, truncation at a random
       byte, a dropped or repeated slice, a wrong first_mb_in_slice and a
       slice moved so that it runs past the picture. The seeds give each
       entropy mode every kind, and flips and truncation in I, P and B
       slices. In ``dmg-cavlc-46`` a flip gives an mb_skip_run that runs
       far past the picture. ``dmg-cabac-flip`` and ``dmg-cabac-trunc`` apply one kind
       only, to the last slices of B, P and I pictures. Frames against the
       model, status records and error counters against the model's
       picture status, both builds
     - full
     - R6, corner cases
   * - ``dmg-mbaff-62``, ``dmg-mbaff-64``
     - x264 CABAC MBAFF streams of 128x96 with mixed field and frame pairs,
       I, P and B pictures and three slices per picture, damaged in the same
       way (seeds 62 and 64). Checked as the rows above, large and small
       build
     - full
     - R6, corner cases
   * - ``sg-trunc-residual`` to ``sg-no-reference-slices`` (28 tests)
     - the project-made damaged streams (truncation in residual and mvd data,
       macroblock overrun, CABAC termination, corrupt slices, saturation at
       QP 51, missing references, a lost IDR picture so that the next P
       picture has no reference at all, under CAVLC with one slice and under
       CABAC with two of its four slices lost as well, slice order under CAVLC
       and CABAC and a slice starting at the last decoded macroblock,
       concealment with disable_deblocking_filter_idc 2, a NAL unit ended
       by three zero bytes inside residual data, and the QP of concealed
       macroblocks after a lost slice, in cut slices, ahead of the first
       slice taken and in P slices without a reference) with
       ``--allow-errors``, against the reference model's decode: the frames
       must match, the block must not hang and must write only inside its
       buffers. All but ``sg-slice-order-cabac`` and ``sg-slice-order-tail``
       also compare each status record and the error counters with the
       model's status
     - full
     - R6, F4, F5, S1
   * - ``sg-trunc-field-bottom``, ``sg-corrupt-field-bottom`` and their
       ``-small`` variants
     - an x264 CAVLC MBAFF stream of 160x96, four pictures (I and P), coded
       entirely as field pairs, whose first P picture is cut short or has 48
       bits overwritten with zeros from the middle of the first coded inter
       bottom macroblock of a field pair below the first pair row, whose top
       macroblock is coded. ``ids_streamgen cut`` takes the macroblock's bit
       range from the model's trace (``--mb-bits``) and fails when the
       stream holds no such macroblock. The streams-check cases
       ``trunc_field_bottom`` and ``corrupt_field_bottom`` fail unless the
       model's first error in that picture is at that macroblock (TRUNC for
       the cut, SYNTAX on this stream for the zeros) and the earlier
       pictures and pair rows are intact. The model conceals the bottom
       macroblock with its pair's field flag (Transaction-Level Model,
       section 5), so a block that conceals it as a frame macroblock fails
       the frame comparison. With ``--allow-errors``, against the model's
       frames and status, both builds
     - full
     - R6, F4
   * - ``mbaff-cabac-spatial`` to ``mbaff-dbf-parity`` (12 tests)
     - x264 MBAFF streams of rotating content woven into interlaced frames,
       so that field and frame pairs mix: CABAC and CAVLC, I, P and B
       pictures, spatial and temporal direct, implicit weights, 8x8
       transform on and off, constrained intra, three slices with deblocking
       offsets, widths 64 to 3840 (large) and 256 (small).
       ``mbaff-colocated-rows`` and ``mbaff-colocated-spatial`` are B
       streams with 8x4 and 4x8 partitions in field and frame macroblocks of
       the co-located P pictures under direct_8x8_inference, for temporal
       and spatial direct. ``mbaff-dbf-parity`` is a P stream whose field
       macroblocks use field reference indices up to 7. The model matches
       ffmpeg on each (``make model-check``). libx264 refuses weighted P
       prediction with interlaced coding, so explicit weights are left to
       ``sg-mbaff-weighted``
     - full
     - R1, F12, F13, corner cases
   * - ``mbaff-field-all``, ``mbaff-field-spill-small``,
       ``mbaff-field-reset-hard``, ``mbaff-field-reset-soft-small``
     - x264 MBAFF streams of vertically scrolled ``testsrc2`` woven into
       interlaced frames, which x264 codes as field pairs, so the left pair
       of nearly every pair leaves by parity: 160x96 on the large build,
       544x64 (34 pair columns, the line stores spill) on the small build,
       and the two resets after 300 and 1,500 frame write beats of picture 1
       at 176x64 (large) and 544x64 (small)
     - full
     - R1, R4, Rst
   * - ``mbaff-spill-small``, ``mbaff-spill-b-small``
     - x264 MBAFF streams of the small build at 512 wide (32 pair columns),
       so every line store spills by pair rows and the deblocking record of
       17 beats travels as two bursts. ``mbaff-spill-small`` is CABAC with B
       pictures at 512x96; ``mbaff-spill-b-small`` is CAVLC I and P at
       512x64 with B responses held back 3,000 cycles in every 5,000
     - full
     - R4, R1, F9
   * - ``sg-mbaff-mixed``, ``sg-mbaff-mixed-small``
     - a project-written CAVLC MBAFF stream of 6x3 pairs and five pictures
       whose frame and field pairs alternate in a checkerboard that moves
       from picture to picture, so that every pair edge joins a frame pair
       and a field pair (frame over field, field over frame, side by side).
       Every macroblock is I_PCM or P_L0_16x16 with field or frame reference
       indices, so intra and inter macroblocks meet on both sides of mixed
       edges. Four slices start mid-row with disable_deblocking_filter_idc
       2, 0, 2 and 1, so the third slice meets pairs of the other kind on
       its left and top slice edges under idc 2. Both builds, against
       ffmpeg
     - full
     - R1, corner cases
   * - ``sg-mbaff-weighted``
     - an x264 MBAFF CABAC IBBP stream rewritten to weighted_pred_flag 1
       and weighted_bipred_idc 1 with explicit weights in every P and B
       slice (denominators 6 and 5, 5 and 4, 7 and 7, 0 and 1), small
       build, against ffmpeg
     - full
     - R1
   * - ``sg-mbaff-deblock2``
     - an x264 MBAFF CABAC IBBP stream of four slices per picture whose
       slices are all rewritten to disable_deblocking_filter_idc 2, against
       ffmpeg. In its eight pictures 69 top edges between a frame pair
       and a field pair lie on a slice boundary, with inter and intra pairs
       on both sides, and 87 left and top mixed edges lie inside
       slices, some with an intra pair beside an inter pair. No left mixed
       edge falls on a slice boundary, and the content is libx264's choice,
       not a controlled pattern
     - full
     - R1, corner cases
   * - ``dmg-wide-cavlc-4``, ``dmg-wide-cabac-3``, ``dmg-wide-gap``,
       ``dmg-wide-outside``, ``dmg-wide-cavlc-4-large``,
       ``dmg-wide-cabac-3-large``
     - x264 IBBP streams of 320x64 (20 columns, so the small build's line
       stores spill) with three slices per picture, damaged like the
       ``dmg-cavlc`` rows: every kind at seeds 4 (CAVLC) and 3 (CABAC), lost
       slices and slices moved forward only (``gap``), and first_mb_in_slice
       outside the picture or 2 to the power 16 past the slice's own address
       (``outside`` and ``wrap`` kinds). Small build, and the first two also
       on the large build. Against the model and its picture status
     - full
     - R6, R4, L1, L2
   * - ``dmg-retry-cavlc``, ``dmg-retry-cabac``, ``dmg-retry-mbaff``
     - the ``retry`` damage kind on the 320x64 and MBAFF 320x96 streams:
       a copy of a slice cut after its header, so it fails in its first
       macroblock, followed by the intact slice, which must be decoded.
       CAVLC on the small build, CABAC on the large build, MBAFF CAVLC on
       the small build
     - full
     - R6, L4
   * - ``dmg-leap-cavlc-3``, ``dmg-leap-cabac-7``,
       ``dmg-leap-wide-cavlc-7``, ``dmg-leap-wide-cabac-3``,
       ``dmg-leap-mbaff-cavlc-2``, ``dmg-leap-mbaff-cabac-9``, and
       ``-small`` or ``-large`` copies of four of them
     - the ``leap`` damage kind on the 128x96, 320x64 and MBAFF 320x96
       streams: a copy of a slice whose first_mb_in_slice is moved forward,
       inside the slice or past the next slice's start, cut after its header,
       followed by the intact slice. The copy fails in its first macroblock,
       the macroblocks it skipped are concealed, and every later slice that
       starts below its address is dropped, the intact one included. The
       128x96 streams run on both builds, ``wide`` and ``mbaff`` on the small
       build and their CABAC streams also on the large build
     - full
     - R6
   * - ``dmg-mbaff-cabac-3``, ``dmg-mbaff-cavlc-7``, ``dmg-mbaff-gap``,
       ``dmg-mbaff-cabac-split``, ``dmg-mbaff-temporal-4``,
       ``dmg-mbaff-cabac-3-large``, ``dmg-mbaff-outside``
     - x264 MBAFF IBBP streams of 320x96 (20 pair columns) with three slices
       per picture, damaged in the same way: every kind in both entropy
       modes, lost and forward-moved slices, bit flips and truncation only
       (``split``, errors inside pairs), every kind under temporal direct,
       and first_mb_in_slice past the pairs of the picture. Small build,
       except ``-temporal-4``, ``-cabac-3-large`` and ``-outside``
     - full
     - R6, R4, L1, L2
   * - ``sg-listmod-temporal-mbaff``, ``sg-listmod-temporal-mbaff-small``
     - an x264 MBAFF CABAC stream of 176x144 with temporal direct and five
       slices per picture, rewritten so that slices 1 and 3 of each B
       picture name another RefPicList1[0], so the co-located pairs are
       refetched at every slice boundary. Both builds, against ffmpeg
     - full
     - R1, S3
   * - ``spill-split-hard-w``, ``spill-split-soft-w``, ``spill-split-hard-r``,
       ``spill-split-soft-r``
     - each reset in picture 1 of a spilling picture (640 wide, 40 columns),
       at the first point after 20,000 or 25,000 cycles where the first
       burst of a deblocking record has its B response (``-w``) or its last
       read beat (``-r``), so the second burst is not yet issued. Then a
       clean decode
     - full
     - R4, Rst
   * - ``spill-error-first``, ``spill-error-second``
     - SLVERR on the first or the second write burst of the deblocking
       record of column 1 in every row of the last picture (640 wide). That
       picture must complete with ERR_AXI only and the error
       counter must match the responses given. Its frame is not compared,
       because the lost records change its pixels
     - full
     - R4, R6
   * - ``spill-17-cols``, ``mbaff-spill-17-cols``
     - 17 columns, the narrowest picture that spills, CABAC IBBP with
       temporal direct, progressive and MBAFF, small build
     - full
     - R4
   * - ``spill-queue4``, ``mbaff-spill-reset-soft``
     - four descriptors queued on a spilling CABAC IBBP stream of 320x64
       with two slices per picture, and a soft reset between the two write
       bursts of a deblocking record in an MBAFF picture of 512x64, small
       build
     - full
     - R4, Rst
   * - ``sg-deblock2-wide``, ``sg-mbaff-deblock2-wide``
     - x264 CABAC IBBP streams of 320x64 and MBAFF 320x96 rewritten to
       disable_deblocking_filter_idc 2 in every slice, so top edges on slice
       boundaries meet rows that were spilled. Small build, against ffmpeg
     - full
     - R1, R4
   * - ``cavlc-qp1-noise``, ``cavlc-qp1-noise-8x8``
     - CAVLC I and P at QP 1 on noise, 4x4 and 8x8 transforms, about 5,000
       levels per stream with level_prefix 15 (none above 15), both builds
     - full
     - R1
   * - ``cabac-i``, ``cabac-p``, ``cabac-p-small``
     - CABAC I and P pictures
     - later
     - R1
   * - ``bframes-spatial``, ``bframes-temporal``, ``bframes-cavlc``
     - B pictures with spatial and temporal direct, B-pyramid
     - later
     - R1, F2, F8
   * - ``weightp``, ``weightb-implicit``
     - explicit and implicit weighted prediction
     - later
     - R1
   * - ``mbaff``, ``mbaff-small``
     - MBAFF frames
     - later
     - R1, F12, F13
   * - ``pitch-ffc0-cabac-b``, ``pitch-8256-cabac-b-small``,
       ``pitch-ffc0-mbaff``
     - PITCH of 8192 bytes and more under CABAC: IBBP with temporal direct at
       96x64 and PITCH 0xFFC0 (large build), IBP with temporal direct at
       304x32 and PITCH 8256 on the small build, which spills, and MBAFF
       frames at 64x64 with PITCH 0xFFC0, whose field rows are two lines
       apart (large build)
     - later
     - R4, R1, Inv3
   * - ``perf-large-qp22`` to ``perf-large-qp30``, ``perf-small-qp22`` to
       ``perf-small-qp30``, ``perf-qp22-i``
     - the throughput set (IBBP CABAC, QP 22, 26 and 30, 920 macroblocks)
       against the targets of each build, and QP 22 I pictures, at fixed
       latency
     - later
     - R5, F1, F8, F9, F14
   * - ``perf-cavlc-qp22``
     - the QP 22 IBBP picture set of the throughput set coded with CAVLC,
       against the large build's targets at fixed latency
     - later
     - R5, F9, F14
   * - ``perf-large-3840-qp22`` to ``-qp30``, ``perf-small-1920-qp22`` to
       ``-qp30``
     - the throughput set at full width, 3840x64 on the large build and
       1920x128 on the small build (960 macroblocks, four pictures), where
       the small build spills its line stores
     - later
     - R5, R4, F9, F14
   * - ``perf-large-pitch4096``, ``perf-small-pitch2048``
     - the QP 22 IBBP content of ``perf-large-qp22`` at 640x128 (large
       build) and 320x128 (small build), four pictures, with PITCH 4096 and
       2048, the pitch of each build's widest picture, so that every line
       of a column band has the same low address bits. Against the targets
       of each build at fixed latency
     - later
     - R5, F10

6.4 Corner cases of the requirements
------------------------------------

The corner cases that the requirements name are covered by the tests listed
below. The table also says what the earlier tests left out, which the tests
of the stream generator's corner cases (``dv/streamgen/ids_sg_corner.cpp``)
add. MBAFF edges between frame and field pairs, slice boundaries under
disable_deblocking_filter_idc 2 included, are tested by ``sg-mbaff-mixed``,
``sg-mbaff-deblock2`` and the ``mbaff-*`` tests.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Corner case
     - Tests
   * - Motion vectors far outside the picture
     - ``sg-far-mv-*`` on both builds, in both entropy modes. Before them
       only ``motion-edge`` reached past the edge, by about 24 samples, and
       the ``ids_ref`` unit test.
   * - Temporal direct with an intra or long-term co-located block
     - ``sg-direct-poc0`` and ``sg-direct-poc1`` by construction. In
       ``sg-mmco3-temporal`` MMCO 3 makes the picture that the co-located P
       picture referred to long-term before the B picture, and its check
       confirms a long-term list 0 entry and B_Skip macroblocks, but not the
       co-located references. ``bframes-temporal`` and the x264 temporal
       streams hold intra co-located blocks only where libx264 chose them.
   * - Implicit weights at the limits of the POC distance
     - ``sg-direct-poc0``, for direct blocks only, because the generator
       writes no B macroblock other than B_Skip. ``weightb-implicit`` covers
       small distances only.
   * - I_PCM under CABAC with engine re-initialization
     - ``sg-pcm-cabac`` (small build) and ``sg-pcm-cabac-large``, in I and
       P slices.
   * - POC type 1, MMCO 2 and 4
     - ``sg-direct-poc1``. ``sg-ltref-cavlc`` and ``sg-ltref-cabac`` already
       sent MMCO 2, and MMCO 4 with a limit that dropped no picture.

6.5 Not covered
---------------

The following are not covered by the top-level tests yet. The co-located
motion records are checked for coverage only, not for content. Explicit B
macroblocks with implicit weights at clipped POC distances have no stream.
The project-made streams run only in the full set, because they come from the
stream generator's own target. The rows with PITCH 0xFFC0 decode at most 272
lines, so luma line offsets reach about 17.7 MB, not the 268 MB of a picture
of 4,096 lines at that pitch.

These register rules of the Interface Specification are not checked at the
ports. A counter's saturation at 0xFFFFFFFF would take 2 to the power 32
events. A DESC_ERROR clear in the cycle that a failure is recorded, a status
write's B handshake in the setup or the access phase of a soft reset request
(only the cycle before the setup phase is checked), error responses and
descriptor failures taken inside a soft reset, and an APB access phase in
progress when ``rst_n`` rises all need a cycle that the testbench cannot aim
at from the ports, or a driver that holds an APB transfer across a reset. The end of STATUS.BUSY around a picture's
interrupt is not checked, because section 4.5 gives it only as "until the
picture's interrupt bit is set". A write with PSTRB zero to an unmapped
offset is not made, because section 4.1 gives it no error as a zero-strobe
write and PSLVERR as an access outside the map.

7. Cover points
===============

The testbench counts the cover points listed below, and the runner sums them
over the selected tests and names every point that no test hit. A point counts
only when the picture or case it belongs to passed its status checks. The list
the runner checks against is ``dv/tests/cover_points.txt``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Hit when
   * - ``picture_I``, ``picture_P``, ``picture_B``
     - a picture of the type completes
   * - ``several_slices``
     - a picture of more than one slice completes
   * - ``mmco``, ``long_term_reference``
     - a picture with MMCO operations, or one with a long-term reference in
       its DPB table, completes
   * - ``idr_after_first``
     - an IDR picture other than the first completes
   * - ``three_or_more_references``, ``slot_above_7``
     - a DPB table with three or more references, or a current slot above 7
   * - ``stream_unaligned``, ``pitch_pow2_above_width``,
       ``pitch_8192_or_more``
     - a picture with an unaligned byte stream, with a power-of-two pitch
       above the width, or with a pitch of 8192 bytes or more
   * - ``queue_full``, ``ring_wrap``
     - four entries queued, a ring entry used a second time
   * - ``writeback_strobe_zero``, ``reference_fill_8_beats``
     - a write-back beat beyond the width, an 8-beat reference fill
   * - ``reads_reordered``
     - a read burst returned ahead of an older ready one
   * - ``hard_reset_*``, ``soft_reset_*``
     - a reset with reads outstanding, writes outstanding, a write burst open,
       or pixels of the picture already written
   * - ``descriptor_read_error``, ``descriptor_status_align``
     - the descriptor failure passed its checks and recovered
   * - ``reject_*``
     - the rejection case passed its checks
   * - ``register_rules``
     - the register run passed
   * - ``axi_write_error_flagged``
     - a picture with a write error response reported it as specified
   * - ``spill_write_error_flagged``, ``spill_read_error_flagged``,
       ``writeback_error_flagged``, ``colocated_read_error_flagged``,
       ``stream_read_error_flagged``, ``stream_read_error_data_used``,
       ``status_write_error_completed``
     - a picture that took an injected error on that traffic passed its
       status checks (``stream_read_error_data_used`` for stream reads with
       the data kept)
   * - ``damaged_picture_flagged``
     - a picture of a damaged stream completed with an error flag
   * - ``damaged_picture_concealed``
     - a picture of a damaged stream matched the model's status with
       concealed macroblocks

8. Known issues
===============

A test that fails stays in the suite. A failing test that is accepted as a
known issue is listed in ``dv/tests/known_issues.txt``, one test or make target
per line, its name first and the reason after it. The runners report a listed
test that fails as XFAIL and do not fail ``make test`` for it. A listed test
that passes is reported as XPASS, so that its entry can be removed. A failing
test that is not listed fails the target. A unit below the coverage target of
section 10 is listed the same way, as ``coverage-<unit>``.

The known issues, missed targets and features not yet built are listed below.
Each line gives the reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Seeds of the ``ids_mbp`` unit test
     - The random pictures of ``test-mbp`` and the ready signals of its back
       end come from one random sequence. A change that moves timing in
       ``ids_mbp`` therefore changes every later picture of a run, and a
       fixed seed does not repeat a picture across such revisions. The stall
       met when empty entries were enabled in narrow pictures hid this way
       (Design Review Findings, section 4, rows L5 and L7). Its cause, a
       slice marker overwritten after a dropped slice, was fixed on a later
       revision, and at seeds 3 and 7 it showed only with the timing of the
       revision that stalled. The ``+hold_out`` runs of ``test-mbp`` aim at
       that case directly and fail if they do not reach it.
   * - Vectors past 16 bits in the ``ids_mbp`` unit test
     - The random pictures of ``test-mbp`` draw motion vector differences up
       to 2048 in size and do not keep the vectors inside the standard's
       range. Temporal direct scaling and the MBAFF frame and field
       conversions can then take a vector past 16 bits, where the model keeps
       the wider value and the block wraps it, and the comparison fails. The
       small build run with ``+max_width=16 +mbaff=30 +reset=10`` meets this
       at seeds 69, 98 and 114 (seed 114 on the revision before the present
       gap-entry rule). Conforming streams never carry such vectors, and the
       fixed seeds of ``test-mbp`` do not meet it.
   * - Error responses in damaged pictures
     - The injected spill errors of ``spill-err-*`` leave the frames from
       the first damaged row open (section 3.1), and the rows draw their
       points from one seed each, so a row whose lowest damaged row is 0
       compares nothing of that picture. Status records, counters, write
       coverage, the address checks and the pictures that follow are
       checked in every case. Stream reads answered with zero data
       (``stream-err-zero*``) leave the whole picture open, because the
       testbench cannot decode the damaged stream itself. A probe zeroed
       the same bytes in a copy of the stream and decoded it with the
       reference model, for ``stream-err-zero`` (whose stream
       ``stream-err-zero-small`` shares) and ``stream-err-zero-p`` at seeds 1
       to 5 on both builds (20 runs, not kept). Under the NAL unit and
       concealment QP rules of the Interface Specification, section 10.2,
       the frames, the classes other than AXI, CONCEALED and SLICE_COUNT
       equalled the model's in ``stream-err-zero-p`` at seeds 2 to 5. The
       other 12 runs differed in the end of a NAL unit, because the block
       then read on through a run of zero bytes inside slice data. The block
       now ends a NAL unit at 0x000000 as well, and the probe has not been
       repeated since.
   * - Concealment QP
     - The Interface Specification, section 10.2, gives a concealed
       macroblock the QPY of the last macroblock decoded in its slice, or
       SliceQPY if none was decoded, the same of the last slice taken before
       a macroblock that no slice covers, and pic_init_qp ahead of the first
       slice taken. ``ids_mbp`` and the reference model both follow it
       (Transaction-Level Model, section 5). Before the rule the block used
       SliceQPY in every case, and ``sg-conceal-qp``, ``sg-conceal-qp-head``
       and ``sg-trunc-residual`` show the difference (in ``sg-conceal-qp``,
       picture 1, Cb sample (31, 15) of macroblock 11 is 130 under the rule
       and was 133 from the earlier block). On revision ``f44e7f8`` ``sg-conceal-qp``, ``sg-conceal-qp-large``,
       ``sg-conceal-qp-head``, ``sg-conceal-qp-head-small``,
       ``sg-conceal-qp-noref`` and its small twin, ``sg-trunc-residual``,
       ``dmg-cavlc-29``, ``dmg-cabac-16``, ``dmg-cabac-37``, ``dmg-mbaff-64``,
       ``dmg-mbaff-cabac-split``, ``dmg-wide-cavlc-4`` and
       ``dmg-wide-cavlc-4-large`` pass, and so do the ``stream-err-zero*``
       rows.
   * - Spill error responses
     - An AXI error on a spill burst is flagged and counted like any other
       and the burst counts as done, so the picture completes.
       ``spill-error-first`` and ``spill-error-second`` inject SLVERR on one
       burst of a deblocking record in every row of the last picture and
       check completion, ERR_AXI and the error counter. The frame of that
       picture is not compared, because the stale neighbour data changes
       its pixels. Errors on spill reads and on the other stores are
       injected by the ``spill-err-*`` rows (section 3.1).
   * - Two-burst spill records
     - The deblocking record of 17 beats is the only record that travels
       as two bursts. Its path is tested at the top level only
       (``spill-*``, ``mbaff-spill-*``, ``size-2048-small``,
       ``perf-cavlc-small``); the ``ids_dbf`` and ``ids_axi`` unit tests
       tie the spill port off. With one ID per store the second write burst
       waits for the first burst's B response and the second read burst for
       the first burst's data, so the deblocking store spends two round
       trips per column each way. On ``perf-small-1920-qp26`` the I and P
       pictures took 436.2 and 437.9 cycles per macroblock at the harness's
       fixed 200-cycle latency in the CI run of section 11.3, against 251.5
       and 282.3 with the 9-beat record, which fits that bound; the
       600-cycle target is still met.
       ``spill-err-rw-1920`` answers the second read burst of a deblocking
       record with SLVERR and ``spill-err-rw-2048`` the second write burst of
       one with DECERR, each with the first burst of the record answered
       normally.
       ``spill-split-*`` reset the block between the two bursts of a record
       and ``spill-error-*`` give one of the two write bursts SLVERR.
   * - Small build reference bandwidth
     - The ``ids_ref`` unit test's bi-predicted 16x16 throughput case needs
       632 cycles and 1,490 bytes per macroblock in the small build, against
       600 and 1,000. Replacement is round robin, with no policy that keeps
       the current column band resident. On the x264 throughput streams the
       small build meets both targets (``perf-small-qp*`` and
       ``perf-small-1920-qp*``), so the case is a worst case that the
       streams do not reach.
   * - CAVLC throughput
     - 1.16 cycles per coefficient at QP 2, 1.26 at QP 18, 1.54 at QP 30 and
       1.78 at CRF 24 on the x264 streams of ``test-cavlc``, against an aim
       of about one. Each coeff_token, each total_zeros and each header
       element other than an mvd pair still takes a cycle of its own, which
       dominates where blocks carry few coefficients.
   * - Timing closure
     - ``make synth`` meets 3.0 ns before placement in every unit run and in
       both whole designs (large build +191.5 ps, stitched on revision
       ``1c0e7f7``, small build +264.8 ps on revision ``02117a5``,
       implementation document, section 3). The small build has not been
       synthesized since the changes of ``ids_cmd``, ``ids_mbp``,
       ``ids_mci_seq``, ``ids_bsr_nal`` and ``ids_itq_idct8``, and neither
       build since the constraints gave the ports a drive and a load or since
       the later changes of ``ids_cmd``, ``ids_mbp`` and the entropy slice
       control. ``make pnr`` does not pass. 25 of its 90 blocks pass
       with the present flow configuration and constraints (section 5.4 of
       the implementation document), among them ``spill_path_small``
       (+114.0 ps worst setup at the slow corner), which holds a worst path of
       a whole-design run from end to end. So does ``cabac_loop_large``, whose
       worst setup path is the CABAC engine to bit window loop (+126.4 ps).
       ``mbp_colr_large`` fails in global routing at 45 % and at 25 %
       utilization (3,516 and 3,668 overflows, congested at the die edge
       among the record output pins beside the record RAM macros). The other
       blocks have not been laid out.
   * - SLICE_COUNT width
     - SLICE_COUNT of the status record has 16 bits (Interface
       Specification, section 6.4), so a 4096x4096 picture of 65,536
       single-macroblock slices reads 0. Not run.
   * - Reset nets between units
     - The ``core_rst_n`` net from its register in ``ids_cmd_seq`` to every
       decoding unit and the client side of ``ids_axi``, and the ``rst_n``
       net from the port to ``ids_cmd`` and ``ids_axi``, are timed by no run
       at either corner. ``make synth`` cuts them before placement, and each
       layout block times only its own part of them from its reset port
       (implementation document, section 1). Only a layout of the whole
       design would buffer and time the part between blocks. A branch that
       arrived an edge late would take its unit out of reset a cycle after
       the others.
   * - Gate-level runs
     - ``make gls`` (implementation document, section 7) simulates the
       whole large-build netlist outside CI: ``ippp-ref1`` in Verilator,
       compared with ffmpeg's decode byte for byte, and the reset from
       unknown values in Icarus with the platform's cell models. Every unit
       was synthesized again for the RTL of revision ``1c0e7f7``, and every
       netlist passes the check of section 7.1 of that document on that
       revision. ``make gls-top`` passed on revision ``1c0e7f7`` (23,151
       cycles, every picture equal, 52 min 17 s) and ``make gls-reset``
       passed on it (every control output known after reset, 24 min 11 s),
       so ``make gls`` passes on these netlists. At revision ``734b577`` the check calls
       every netlist stale, because ``Makefile``, which is in every input
       set, changed in its ``make test`` grouping, and the netlists were not
       made again for it. ``make gls`` runs one top-level test only, on the large
       build, before placement and with zero delays, and the Verilator run
       simulates each cell as its liberty function, proved equal to the
       cell models for the combinational cells the netlist uses and
       compared over 200 random cycles for its flip-flop. The small build's
       netlist and the other tests are not run at gate level. The netlist
       check does not see the flow installation or the tool versions.
   * - Review of later architecture changes
     - The review of the later changes (Design Review Findings, section 4)
       worked cases through the architecture and interface documents only.
       It did not read the RTL, so its failing cases name the symptom at
       the ports and checkers, not the cause. L1 and L2 were fixed in the
       RTL and L4 in the model. The review of section 5 (R1 to R3) did
       not read the RTL either, and R1 was fixed in both entropy decoders.
   * - Mutants
     - ``make mutants`` runs in CI over every unit. The table holds 33 rows:
       M02, M09, M14 and M21 left it because their lines are gone
       (``ids_cabac_mb``, ``ids_dbf`` and ``ids_mbp_nbr`` were rewritten),
       and a later draw (seed ``ids-mutants-2``) added M31 to M34. M20 left
       it when ``ids_bsr`` began to pass on slices without any reference, and
       a third draw (seed ``ids-mutants-3``, one row per class) added M35 and
       M36, which ``dv/mutants/run.sh M35 M36`` ran on their own: both were
       killed. M19 and M29 left it when ``ids_mci_filt`` and ``ids_mci_wp``
       were rebuilt as lanes, and a fourth draw (seed ``ids-mutants-4``, two
       rows per class, limited to the rebuilt modules of the deblocking
       buffers, the motion compensation lanes and buffer, the reference tag
       stage and the inverse transform lanes) added M37 to M40, which
       ``dv/mutants/run.sh M37 M38 M39 M40`` ran on their own: all four were
       killed. The ``ids_cabac`` rows run ``test-cabac``, because the
       top-level default set run alone in each copy takes longer than the
       runner's 30-minute limit. One ``make mutants`` run on this revision
       took 4 minutes on eight cores: every unit's unmutated test had passed
       in ``make test``, 31 rows were killed, and M13 and M15 survived and
       are the two waivers, each equivalent for the reason in its row.
       M13 changes the reset value
       of ``err_trunc``, an output of ``ids_bsr_exp``, so it is compared at
       the ports of ``ids_bsr``, where its readers are. ``make
       mutant-proofs`` flattens both copies of ``ids_bsr``, matches every
       net by name except ``err_trunc`` and its three aliases, and proves
       all 12,344 matched nets equal with Yosys ``equiv_simple`` and
       ``equiv_induct``. Outputs and registers are among them, so M13 is
       equivalent at the unit's ports. The run took about 80 seconds of
       processor time. Two controls were run with the same script and the
       same unmatched nets. A copy whose ``ack`` resets to 1 left
       ``u_exp.ack`` unproven. A copy that writes 1 to ``err_trunc`` with
       ``ack`` left three nets of its readers unproven (``u_hdr.rd_error``,
       ``u_pwt.write_ok`` and ``u_pwt.err_trunc``). eqy was not used for
       M13, because its sat strategy passed a copy of ``ids_bsr_exp`` alone
       whose ``err_trunc`` output resets to 1, which ABC's ``dprove``
       showed to differ one cycle after reset. For the partition of that
       register the strategy's SAT problem had no solution from the second
       step on, so the partition was checked for one step only. M15 is
       therefore proved the same way as M13, at the ports of ``ids_cmd``
       with ``u_fetch.cur_valid`` left unmatched: ``make mutant-proofs``
       (``dv/mutants/prove.sh M15``) proved every matched net of the unit
       equal in about 3 minutes on this revision. Its earlier eqy proof,
       which passed 3,544 partitions, is no longer used.
   * - Harness seed sweep
     - On an earlier revision the B, direct, weighting and MBAFF rows of the
       full and later sets ran at harness seeds 2 to 6 on their own build,
       except ``mbaff``, ``sg-listmod-spatial`` and ``sg-direct-poc1``,
       which failed at every seed then. After the co-located prefetch fix
       every large build row except the MBAFF ones passed at all five seeds,
       as did ``sg-direct-poc0-small`` and ``bframes-temporal``.
       ``make test-top-sweep`` was then run in two parts (section 3.1). The
       first, on a revision before ``032dc5c``, passed 141 MBAFF runs. The
       second, on revision ``032dc5c``, passed all 179 runs of the rows the
       first had not reached: the 16 direct, weighting and other B rows at
       seeds 2 to 6, and the remaining MBAFF rows (the seven large build
       only rows on both builds at seeds 3 to 6, the other seven on the
       large build at seeds 3 to 6, and the three with a small build twin at
       seeds 2 to 6).
       The 13 throughput rows with B pictures ran at seeds 2 to 6 on the RTL
       of revision ``2ee8fcd`` (the harness of ``make test`` of its CI
       run): 65 runs, all passed, with at most 134.5 cycles per macroblock
       in the large build, 506.4 in the small build and 818.9 reference
       bytes per inter macroblock. The 141 runs of the first part and the
       179 of the second were not repeated on a later revision.
   * - Co-located bursts
     - ``ids_mbp`` reads and writes one 128-byte record per burst, not the
       long bursts covering several macroblocks that the read budget assumes.
   * - Gaps of the top-level tests
     - The co-located motion records are checked at the ports for their
       addresses and write coverage only, not for their content. Explicit B
       macroblocks with implicit weights at clipped POC distances have no
       stream. The rows with PITCH 0xFFC0 decode at most 272 lines (section
       6.5).
   * - Constrained intra in MBAFF
     - Under constrained intra prediction x264 uses left-dependent intra
       modes beside an MBAFF pair of one intra and one inter macroblock,
       which the standard forbids. ffmpeg flags such a macroblock and
       conceals, so no such stream is in the model check or the top-level
       sets. The block decodes it as the interface specification gives
       (section 10.2), with 128 in place of the unavailable samples and no
       error flag, and the model does the same. ``test-ipr`` runs one such
       stream (``mbaff_constrained_left``) against the model. Its random
       pictures draw such a mode for about one 4x4 or 8x8 block in eight, and
       for every 8x8 block that has top-right samples but no top row. Neither the block nor the model detects the violation.
   * - CI processor time
     - One ``.ci/run`` of revision ``5e4925b`` took 130 processor-minutes of
       its targets and 27 minutes of wall time on eight cores beside one
       layout run (section 11.3), above the aim of about 120
       processor-minutes and within half an hour. The run of revision
       ``ad39f6b`` had taken 94 and 23 with 16 fewer rows and without the
       region checks, and how much of the rise each part causes was not
       measured. Two cores would need about 65 minutes plus the package
       installation.
   * - Coverage run
     - ``make coverage`` measures the unit tests, the default set and the 30
       rows of ``dv/coverage/top_runs.txt`` only (section 10). The other
       full and later rows run on harness builds without counters, so they
       add nothing to its figures.
   * - Arms with a bare return
     - Verilator 5.052 counts no ``if`` or ``case`` arm whose body is a bare
       return. The threshold table lines of ``ids_dbf_thresh`` are excluded
       for this reason. Such arms in ``ids_cabac_pkg``, ``ids_cabac_mb_pkg``,
       ``ids_mbp_pkg``, ``ids_cavlc_pkg`` and ``ids_bsr_hdr`` stay in the
       figures and read as missed whether or not a test reaches them.
   * - Bounded proofs
     - The read limit of ``ids_axi_rd`` and the ``ids_ref_miss`` fill
       properties are proved to depth 12 only, the release order of the
       reference cache data stage to depth 16 only, and the slice markers of
       ``ids_mbp_out`` to depth 12 only (section 9). None of the four was
       made unbounded. A further PDR run of the slice markers reached frame
       10 and stopped at its time-out of 300 seconds, and the other three
       were not tried again. PDR runs of several minutes each do not fit the
       processor time aim of the CI run (section 11), and k-induction would
       need invariants on the modules' internal state, which a harness
       written from the ports cannot state.
   * - Sequencer marker proof
     - ``mbp_ctl.sby`` proves the marker and release rule of
       ``ids_mbp_ctl`` without a bound, but only in pictures of up to
       4 x 4 macroblocks and against models of the engine and of
       ``ids_mbp_out`` (section 9). That ``ids_mbp`` forms the
       sequencer's idle input from exactly the engine's idle output, its
       result register and the marker of ``ids_mbp_out`` is checked by
       ``ids_mbp_ctl_chk`` in simulation only. Both the proof and the
       checker allow further picture ends after the picture end, which
       the sequencer takes without a marker. They are copies that
       ``ids_mbp_nbctx`` pushes into the token queue while its line
       store has no write room, in spilling pictures of the small build
       (architecture document, section 4.5). Probes in a copy of
       revision ``2de2d6b`` counted copies of every kind. ``test-mbp``
       of the small build at seeds 5, 8, 12 and 20 with pictures of 17
       to 40 columns saw two to six picture-end copies per run, and the
       top-level rows ``spill-w-1920`` and ``spill-r-1920`` saw 1,623
       and 10 macroblock copies, each discarded one address behind the
       next, and no picture-end copy. Every run passed. That no copy is
       left in the token queue at the next picture start follows from
       the spill engine's idle rule by reasoning only. No test or proof
       covers it.
   * - No-grant clause of ``a_core_reset_idle``
     - After a one-edge hardware reset the assertion requires ``ids_axi`` to
       accept no client transfer in the cycle in which the core reset
       falls. In a copy of revision ``ba9dcd9`` that was not kept, the
       ``running`` flops of ``ids_axi_rd``, ``ids_axi_wr`` and
       ``ids_axi_wb`` were set instead of cleared by reset, and
       ``reset-hard-edge`` and ``reset-edge-trunc`` still passed. Whether no
       client requested in that cycle was not probed, so no row is known to
       exercise the clause.
   * - APB access ending on the reset edge
     - A transfer whose access phase falls in the cycle with ``rst_n`` low
       completes at the reset edge, and a write in it has no effect, as the
       Interface Specification, section 3.1, states (Design Review Findings,
       section 10, row C4). No row ends an access phase on the reset edge,
       so the case is specified and not tested.

9. Formal proofs
================

``make formal`` runs SymbiYosys on the places where the block has ordering
and ownership rules. Each proof drives one module at its ports from a proof
harness in ``dv/formal``, so a change inside the module leaves the harness
valid. The harness assumes only what the module's neighbours guarantee.
Each task runs on its own with a time-out of 900 seconds, and a failed,
undecided or timed-out task fails the target, unless it is listed in
``dv/tests/known_issues.txt`` as ``formal-<proof>-<task>``, in which case it
is reported as XFAIL (section 8). Yosys reads immediate
assertions only, so each property is also written as a concurrent assertion
in the module's bound checker, which Verilator runs in the unit test and in
every top-level test.

The property sets, their sizes and their proof methods are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 40 20 18

   * - Proof (task)
     - Properties
     - Size
     - Method
   * - ``fifo.sby`` (``depth3``, ``depth4``)
     - A tracked token of arbitrary fixed value, pushed at an arbitrary time,
       leaves at exactly the pop its position predicts, so nothing is lost,
       duplicated or reordered. Count, full and empty match a shadow
       occupancy exactly. Resets at any time.
     - WIDTH 4, DEPTH 3 and 4
     - unbounded, PDR
   * - ``axi_rd.sby`` (``ownership``)
     - At most one grant a cycle and only to a valid request. No AR is
       issued with an ID whose last R beat has not arrived. Every AR belongs
       to the oldest granted request and carries an ID of its client's range.
     - small build
     - unbounded, PDR
   * - ``axi_rd.sby`` (``routing``)
     - For an arbitrary watched ID, each R beat reaches exactly the client
       that was granted the request issued with that ID, with its tag and
       last flag. No response leaves without an R beat.
     - small build
     - unbounded, PDR
   * - ``axi_rd.sby`` (``progress``)
     - A granted request is issued within 7 cycles, when the subordinate
       accepts an AR within 2 cycles and no quiesce is requested.
     - small build
     - unbounded, PDR
   * - ``axi_rd.sby`` (``limit``)
     - Reads issued and not yet complete, plus granted requests not yet
       issued, never exceed the build limit of eight.
     - small build
     - bounded, depth 12
   * - ``ref_miss.sby``
     - An entry is never requested again before its last beat. A watched
       allocation's request has the allocation's length, each of its beats
       is written to the word and location of its own line, and each of its
       lines is made present exactly once.
     - small build, 2 location bits
     - bounded, depth 12
   * - ``ref_lock.sby`` (``tag``)
     - For an arbitrary watched line, the lock count of ``ids_ref_tag``
       equals the number of beat entries pushed to the data stage and not
       yet released that name the line. No lock is lost, taken twice or
       left behind, and the count never wraps. A line that such an entry
       names is never chosen for replacement. The four lines of an entry lie
       in four different tag banks. Every needed line of the beat in the
       lookup stage reaches the lookup port of its own tag bank, and no port
       serves a line that is not needed there, so no lookup is lost, served
       twice or served to another beat.
     - small build
     - unbounded, k-induction
   * - ``ref_lock.sby`` (``data``)
     - ``ids_ref_data`` releases lines only for an entry it holds, holds at
       most 34 entries (the queue and its output stage), and holds none when
       idle. Resets at any time.
     - small build
     - unbounded, PDR
   * - ``ref_lock.sby`` (``order``)
     - A watched entry, when its turn in push order comes, releases exactly
       its own lines, each once.
     - small build
     - bounded, depth 16
   * - ``ref_queue.sby`` (``depth3``, ``depth4``)
     - The beat queue of ``ids_ref_data`` (``ids_ref_queue``) delivers a
       tracked token at exactly the pop its position predicts. Empty and
       room match a shadow occupancy, and nothing leaves an empty queue.
       Resets at any time.
     - WIDTH 4, DEPTH 3 and 4
     - unbounded, PDR
   * - ``mci_bank.sby`` (``clean``)
     - A partition that reads the slice tables of ``ids_mci_wgt`` finds its
       own slice in its bank. ``ids_mci_wgt`` releases only a bank that
       ``ids_bsr`` wrote and that it has not released since. A bank is
       released within 3 cycles of the marker of its slice or of the last
       marker of the picture. Resets at any time.
     - both banks, 14 slices a picture
     - unbounded, PDR
   * - ``mci_bank.sby`` (``damaged``)
     - The properties of ``clean``, with concealed records and dropped
       slices.
     - both banks, 14 slices a picture
     - unbounded, PDR
   * - ``mbp_out.sby``
     - A watched marker leaves on the ``ids_mci`` partition stream after the
       last partition of every inter result taken before it and before any
       partition of a result taken after it, with its bank and
       ``pic_last``. No marker and no macroblock end leaves that was not
       taken. Resets at any time.
     - one module, no parameters
     - bounded, depth 12
   * - ``mbp_ctl.sby`` (``markers``)
     - ``ids_mbp_ctl`` sends a marker in the cycle after it takes a slice
       start while a slice is live or the picture end of the current
       picture, and at no other time. Exactly the markers that close a live
       slice come with a release, and the release and the marker carry that
       slice's bank. Only the marker of the picture end carries
       ``pic_last``. A marker leaves only once every job taken before it has
       left the engine's result register and no marker is held in
       ``ids_mbp_out``. Resets at any time.
     - pictures of up to 4 x 4 macroblocks, engine of up to three jobs
     - unbounded, PDR
   * - ``mbp_ctl.sby`` (``reach``)
     - Cover check of the ``markers`` harness. A release after a job, a
       release with the last marker, a last marker alone, a second marker
       and a picture end after the last marker are each reached.
     - as ``markers``
     - cover, depth 32

In the read path proofs the responses come only for IDs that are open at the
subordinate, with any order, interleaving and last flag. All five clients
(``ids_cmd``, ``ids_bsr``, co-located, reference and spill) take part. The
column, reference and spill clients use tags 0 to 3, so 20 IDs can be in use
against a limit of eight. The harness resets the module in the first cycle only, and the core
reset is tied to the port reset. In the miss table proof the tag stage
allocates only while an entry is free, and memory returns each request's
beats in any order between requests.

In the line lock proofs the window beats, fills, free miss entries, line
presence and output backpressure are unconstrained, and resets come at any
time. The ``tag`` task drives ``ids_ref_tag`` alone and takes from the data
stage only that it releases a watched line while an entry naming it is held,
and never two lines of one tag bank in one cycle. The ``data`` and
``order`` tasks drive ``ids_ref_data`` alone and prove that release order
from the other side, with the tag stage pushing only while the queue has
room. Helper properties on the four pipeline stages of ``ids_ref_tag``
(every valid stage holds lines whose tag banks follow from its row and band
bits) make the lock count inductive, and they are proved with it. The lock
count is read from the bank that holds the watched line. Each tag bank has
one lookup, one release and one fill port and no arbitration, because the
lines of one beat, and so of one entry, never share a bank (architecture
document, section 6.2). The port property of the ``tag`` task shows this for
lookups, and the release assumption of the ``tag`` task is the same rule for
releases. The checker ``ids_ref_lock_chk`` follows every line and every entry
at once in simulation, where the proofs follow one. It also asserts that the
lines of the beat in the lookup stage and the lines released in one cycle lie
in different banks, and the port property for lookups.

In the slice bank proofs ``ids_bsr`` writes the tables and header of slice k
into bank k mod 2 only after ``ids_mci`` has released the bank and
``ids_mbp`` has taken slice k - 1, so that it no longer holds slice k - 2.
``ids_mbp`` takes a slice only after its header. The records of slice k
reach ``ids_mci_wgt`` in order and with any stalls. They are partitions in
bank k, none in an I slice, and then one marker in bank k once ``ids_mbp``
has taken slice k + 1. The last marker of the picture carries ``pic_last`` once every
slice is taken. Neither task bounds how late a marker arrives, so the marker
of an I slice may come after ``ids_bsr`` has served the next slice. The
``damaged`` task adds concealed records in bank k, or in the previous bank
when slice k was dropped. In simulation the checker ``ids_mci_bank_chk``
tells a slice by its first macroblock address, since slices arrive in
address order.

The ``mbp_out.sby`` proof gives the ``ids_mbp`` side of that stream. Results,
markers and backpressure on all five outputs are unconstrained, except that
``ids_mbp_ctl`` sends a marker only while no result is offered and no marker
is pending, and every partition of an inter result predicts from a list or
is concealed, so that it cannot be taken for a marker. ``ids_mbp_out_chk``
checks both assumptions and the properties in simulation, for every marker.
The ``mbp_ctl.sby`` proof gives the first assumption from the sequencer's
side.

The ``mbp_ctl.sby`` harness drives ``ids_mbp_ctl`` at its ports and was
written from the architecture document (sections 4.2 and 4.5) and the
module's port list, without its body. The motion engine is modelled as
holding up to three jobs. It moves one at a time into its result register,
from which ``ids_mbp_out`` takes it at any time. With its result register
empty, it reports idle only while it holds no job. ``ids_mbp_out`` holds a marker from the cycle after
it arrives until it leaves, at any time, or passes it on at once. The idle
input of ``ids_mbp_ctl`` is formed from these as ``ids_mbp`` forms it: engine
idle, result register empty and no marker being sent or held. Tokens hold
while they wait and come only between a picture start and the picture end,
in any order of kinds and with any header and macroblock fields. The
parameters, the DPB table and the current slot hold through a picture, and a
picture start comes only outside a picture. Further picture ends may follow
the picture end until the next picture start. The first form of the harness
did not allow them, and its checker failed in ``make test-mbp`` (small build,
seed 8): after a record past the last macroblock of a picture, the sequencer
took a second picture end in the cycle after the first and sent no marker
for it. The architecture document does not describe that case. The proof
now admits such picture ends and shows that they get no marker and no
release.

The checker ``ids_mbp_ctl_chk`` is bound in ``ids_mbp``, so it runs in the
``ids_mbp`` unit test and in every top-level test. It asserts the properties
of the ``markers`` task against the real engine and ``ids_mbp_out``, with a
count of jobs taken less results taken in place of the engine model. It also
asserts every assumption of the harness: tokens hold while they wait and
come only in a picture or as a further picture end, no picture start comes
inside a picture, the parameters hold through a picture, the engine reports
idle with an empty result register only when it holds no job, a result is
offered only for a job taken, and ``ids_mbp_out`` raises its marker busy
flag only after a marker.

Three faults were made at the ports in copies of the harness, because the
verifier does not read the module body, and run as bounded checks of depth
40, because no marker of the harness comes before step 27. Driving the sequencer's idle input from
the engine's idle output alone failed ``p_marker_drained`` at step 27.
Delaying the marker by a cycle failed ``p_marker_owed`` at step 27, and
inverting the released bank failed ``p_release_bank`` at step 27.

``make formal FORMAL_SBY=mbp_ctl.sby JOBS=3`` passed both tasks on a loaded
machine: ``markers`` in 64 seconds of processor time (65 seconds of wall
time) and ``reach`` in 31 (31 of wall time), so the proof adds under two
processor-minutes to ``make formal``. The other 15 tasks were not run
again, because none of their files changed. With the checker, ``make
test-mbp`` passed every run of both builds and all 20 reference model
traces. Thirteen top-level rows passed with it, run by
``dv/tests/run_top.sh --only``: ``ippp-ref1``, ``slices``,
``trunc-p-1920-large``, ``reset-hard``, ``reset-soft``, ``bframes-spatial``
and ``mbaff-cabac-spatial`` on the large build, and ``ippp-ref3``,
``trunc-p-256``, ``trunc-i-1920``, ``spill-reset-hard``,
``reset-hard-small`` and ``mbaff-cavlc-temporal`` on the small build. So
did the 47 damaged-stream rows (``dmg-*``, ``sg-conceal-*``, ``sg-trunc-*``
and ``sg-cabac-slice-drop``, each on the build its row names), after ``make
streams-check``. No other top-level row was run with it.

The three checkers were added to ``dv/checkers/checkers.f`` and to the unit
tests of ``ids_ref``, ``ids_mci`` and ``ids_mbp``. A copy of the RTL whose
replacement ignores the lock failed ``a_victim_unheld`` in ``make
test-ref-small``. A copy whose tag bank lookup port also took a line that the
beat does not need failed ``a_lookup_served`` in the same test. With the
checkers, ``make test-ref-large`` and ``make test-ref-small`` passed on the
revision before the release rule of ``ids_mci_wgt`` became the marker rule,
and again after the line state was divided into tag banks.

The ``ids_mci`` unit test closes every slice with its marker, as ``ids_mbp``
does, and lets ``ids_bsr`` write a bank as soon as ``ids_mci`` has released it,
while records of the slice before may still be queued. Its damaged pictures
hold slices of one or two macroblocks, I slices of concealed records, and
dropped slices whose concealed records carry the bank of the slice before.
The test fails unless at least one header waited for the queued records of
an I slice (202 did in the large build, 254 in the small). A copy with the
earlier release rule failed the testbench's bank check in its first picture
in ``make test-mci-small``. With that check waived for I slices, it failed
``a_bank_current`` in the second phase.

With the marker rule, ``make test-mci-large``, ``make test-mci-small``,
``make test-mbp`` and ``make lint`` passed. So did eight top-level rows
(``weightp``, ``weightb-implicit``, ``weightb-implicit-s4``,
``weightb-implicit-s5``, ``bframes-spatial``, ``bframes-spatial-s2`` and
``bframes-cavlc`` on the large build, ``bframes-temporal`` on the small build)
and the 37 damaged-stream rows (``dmg-*``, ``sg-conceal-*``, ``sg-trunc-*`` and
``sg-cabac-slice-drop``, each on the build its row names), run by
``dv/tests/run_top.sh --only`` after ``make streams-check``. The other
top-level rows were not run with this rule.

``make formal JOBS=2`` ran every task in 10 minutes of wall time on a heavily
loaded shared machine, and all 15 passed. PDR did not converge on the read
limit or the miss table within 500 seconds, and was stopped after a few
minutes on the release order over the 32-entry beat queue and after 300
seconds on the slice markers, so those are bounded model checks, run with
abc bmc3. Within
12 cycles of reset the harness can grant the ninth request, so the first
overflow is within reach, but a longer history is not. Within 16 cycles at
most 15 entries enter the beat queue, so the order check never fills it,
and ``ref_queue.sby`` proves the queue order without a bound at small
depths. One run of the order check to depth 20 passed in 7 minutes 47
seconds, too long for CI. On the lock count PDR was stopped after six minutes. With the helper
properties, k-induction closes it in under a minute.

After the line state was divided into tag banks, ``make formal JOBS=2`` was
run with the ``ref_lock``, ``ref_miss`` and ``ref_queue`` proofs only, and
all six of their tasks passed in 6 minutes of wall time on a loaded machine.
The other proofs do not read the reference cache and were not run again.
``make test-ref-large`` and ``make test-ref-small`` passed with the bank port
assertions of ``ids_ref_lock_chk``, and every phase of both took the same
cycles and read the same bytes as before the change. The top-level rows
``ippp-ref3``, ``motion-edge``, ``pow2-large``, ``pow2-small``,
``bframes-spatial``, ``perf-large-qp26`` and ``perf-small-qp26`` passed, and
the two throughput rows gave the same cycles per macroblock and reference
bytes per inter macroblock as before (123.6 and 730.2 in the large build,
486.3 and 773.7 in the small build). No other top-level row was run on this
change.

Every proof except the read limit and the miss table was run against planted
faults on copies of the RTL, and the sequencer marker proof against faults
at the ports of ``ids_mbp_ctl`` in copies of its harness. The faults that
were caught are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Proof (task)
     - Planted fault
     - Failed property
   * - ``fifo.sby``
     - FIFO read pointer that wraps early
     - token order
   * - ``axi_rd.sby`` (``ownership``, ``routing``, ``progress``)
     - ID not marked busy at its grant, R beat decoded to the wrong client,
       AR that drops while waiting
     - one per task
   * - ``ref_lock.sby`` (``tag``)
     - victim chosen from the rotation without looking at the lock
     - ``p_victim_free``, step 10
   * - ``ref_lock.sby`` (``tag``)
     - release lost when a line is locked and released in one cycle
     - ``p_lock_count``, step 9
   * - ``ref_lock.sby`` (``tag``)
     - bank lookup port also taken by a line that the beat does not need
     - ``p_lookup_served``, step 6
   * - ``ref_lock.sby`` (``data``, ``order``)
     - lines released again in the cycle after the pop
     - ``p_release_pushed``, ``p_release_lines``, step 6
   * - ``ref_queue.sby`` (``depth4``)
     - queue read pointer that wraps early
     - ``p_token_order``, step 9
   * - ``mci_bank.sby`` (``clean``, ``damaged``)
     - the earlier release rule: an I slice released at its header, and a
       record of the newer live bank ending the older slice
     - ``p_bank_current``, steps 10 and 9
   * - ``mci_bank.sby`` (``clean``, ``damaged``)
     - pending release not cleared when it is sent
     - ``p_release_taken``, step 7
   * - ``mci_bank.sby`` (``clean``, ``damaged``)
     - pending release sent for the wrong bank
     - ``p_release_taken``, step 6
   * - ``mci_bank.sby`` (``clean``, ``damaged``)
     - marker of bank 1 not released
     - ``p_release_bound``, step 17
   * - ``mbp_out.sby``
     - marker sent while a macroblock is still in hand
     - ``p_marker_after``, step 5
   * - ``mbp_out.sby``
     - result taken while a marker is pending
     - ``p_marker_before``, step 7
   * - ``mbp_ctl.sby`` (``markers``, as a bounded check)
     - idle input of the sequencer driven from the engine's idle output alone
     - ``p_marker_drained``, step 27
   * - ``mbp_ctl.sby`` (``markers``, as a bounded check)
     - marker delayed by a cycle
     - ``p_marker_owed``, step 27
   * - ``mbp_ctl.sby`` (``markers``, as a bounded check)
     - released bank inverted
     - ``p_release_bank``, step 27

The three ``tag`` faults were caught by the same harness run as a bounded
check of depth 12, because the k-induction base case of depth 3 is too short
to reach them and the induction step alone leaves the task undecided. They
were planted in the banked tag stage, the first two inside
``ids_ref_tag_bank``.

The earlier release rule is the fault that these proofs first found. Its
``damaged`` trace is this case. Slice 0 is an I slice in bank 0, and slices
1, 2 and 3 are P slices in banks 1, 0 and 1. ``ids_mci`` releases bank 0 at
the header of slice 0, and concealed records of slice 0 follow. ``ids_bsr``
writes the header of slice 2 into bank 0 in the cycle in which one of them
arrives. Bank 0 is now live and newer than bank 1, so the record ends slice 1
and bank 1 is released. ``ids_bsr`` writes slice 3 into bank 1, and the first
partition of slice 1 reads the tables of slice 3. In another form the marker
of slice 0 arrives in the cycle of the header of slice 2 and ends slice 2 in
its own bank. The ``clean`` task now fails on that rule as well, because it
no longer assumes that the marker of an I slice arrives before ``ids_bsr``
has served the next slice.

Two further faults were run and not caught, because the harness cannot
produce the case they need. A marker that releases its bank without checking
that the bank is live passes, because the harness sends no marker in a
picture without a slice (``e_part_taken`` admits no record before the first
slice is taken). A last marker that does not release the other bank passes,
because every slice before the last has had its own marker by then.

10. Code coverage
=================

The unit test builds of ``make test`` carry Verilator's line and user
coverage counters (``--coverage-line --coverage-user``), and so do the
harness builds in ``build/harness-cov`` that run the top-level rows measured
for coverage. Each group of ``make test`` writes its counts to a folder of
its own in ``build/coverage/runs``. ``make coverage`` merges these counts
with ``verilator_coverage`` and reports line and branch points per unit
against 90 percent. It runs first any group that has no counts there, so the
target also works alone, in a clean folder. A branch point is an arm of an
``if`` or ``case``. A point counts as hit when any instance in any run hit
it. Points outside ``rtl`` (checkers, testbenches, the coverage writer) are
not counted. The counters raise two warnings that builds without them do not
have (UNOPTFLAT in ``ids_cavlc``, SIDEEFFECT in the ``ids_itq`` checkers), so
the builds with counters waive these two. ``make lint`` checks the RTL
without the counters.

The counters are left out of the checkers and testbenches
(``dv/coverage/ids_cov.vlt``), whose points are not counted. In one
top-level run (``rotate-long`` and ``host-bpyramid``, large build) the counters
took 30 percent more processor time in this form (17.5 against 13.5 seconds),
and 83 percent more with counters in the checkers (24.7 seconds). ``make
test`` therefore runs the default set and the rows named in
``dv/coverage/top_runs.txt`` (``test-top-cov``) on the harness builds with
counters, and the other rows of the full and later sets (``test-top-rest``)
on the plain builds in ``build/harness``. Together the two targets run every
row of ``make test-top-all`` once.

The two kinds of harness build do not evaluate an ``always_comb`` block alike.
In the plain builds Verilator's data-flow optimization turns the block into
expressions ordered by their dependencies, so a value that the block reads
before it assigns it is read after the assignment. The counters keep the
block as statements in source order, where such a read returns the value of
the previous evaluation. The ``colocated-once-*`` rows are therefore listed
in ``dv/coverage/top_runs.txt`` and run on the builds with counters, in which
a free test of ``ids_mbp_colr`` that reads a staging hit before it is formed
refetches records and fails the progress bound or the co-located read bound.

The runs that feed the figures are listed below. They are groups of ``make
test``, which run two or three at a time (``TEST_PARALLEL``).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Run
     - Contents
   * - Unit tests
     - every unit target of ``make test``: ``test-unit-axi``, ``test-bsr``,
       ``test-cabac-engine``, ``test-cabac-init``, ``test-cabac``,
       ``test-cabac-small``, ``test-cavlc``, ``test-unit-cmd``, ``test-dbf``,
       ``test-dbf-thresh``, ``test-ipr``, ``test-itq``, ``test-mbp``,
       ``test-mbp-trace-small-wide``, ``test-mci-large``, ``test-mci-small``,
       ``test-ref-large`` and ``test-ref-small``
   * - Project-written streams
     - ``streams-check``, which makes the streams of the ``sg-*`` rows (no RTL)
   * - Top-level default set
     - every row of the default set of ``dv/tests/top_tests.txt``
   * - Further top-level rows
     - the rows of the full and later sets named in
       ``dv/coverage/top_runs.txt``, each with what it adds (B pictures,
       direct modes, weighting, MBAFF, I_PCM, long-term references, damaged
       and illegal streams, 16 references, 4096 wide, co-located reads)

The reference model check (``model-check``) holds no RTL and writes no
counts. The other rows of the full and later sets (the throughput rows among
them) run without counters, so ``make coverage`` does not measure them. The
cover points of section 7 are summed over the rows of ``test-top-cov``, and
all of them must be hit. A group that leaves no counts fails ``make
coverage``. A unit test binary that a make call of one of its own targets
built (for example ``make test-ipr-large``) has no counters, and a later
``make test`` reuses it while its sources are unchanged, so such a binary is
removed first.

``dv/coverage/exclusions`` lists excluded RTL lines, one line each with its
reason. The target fails when a test fails, when a coverage file or the cover
point summary is missing, when a line of a coverage file cannot be parsed,
when an exclusion has no reason or matches nothing, when a cover point is not
hit, or when a unit or the total is below 90 percent in lines or branches and
is not listed. A unit below target that ``dv/tests/known_issues.txt`` lists as
``coverage-<unit>`` (``coverage-total`` for the total) is reported as XFAIL
and does not fail the target. A listed unit that reaches 90 percent is
reported as XPASS, so that its line can be removed.

The figures below come from a ``make coverage`` run of CI (``.ci/run`` on
a clean clone, eight cores) before the counts moved into ``make test``, on the
same RTL. Its tests ran for 622 seconds,
all 17 groups and the top-level rows passed, all 51 cover points were hit and
every unit passed. The counts are per source line, so a module's parameter
sets (for example the two builds of ``ids_axi_spill`` or the FIFO widths)
share their points.

.. list-table::
   :header-rows: 1
   :widths: 22 16 11 16 11 12

   * - Unit
     - Lines
     - Lines %
     - Branches
     - Branches %
     - Verdict
   * - ``axi``
     - 89 of 90
     - 98.9 %
     - 185 of 190
     - 97.4 %
     - PASS
   * - ``bsr``
     - 278 of 288
     - 96.5 %
     - 434 of 454
     - 95.6 %
     - PASS
   * - ``cabac``
     - 423 of 430
     - 98.4 %
     - 602 of 638
     - 94.4 %
     - PASS
   * - ``cavlc``
     - 282 of 289
     - 97.6 %
     - 418 of 424
     - 98.6 %
     - PASS
   * - ``cmd``
     - 123 of 125
     - 98.4 %
     - 139 of 140
     - 99.3 %
     - PASS
   * - ``common``
     - 12 of 12
     - 100.0 %
     - 42 of 42
     - 100.0 %
     - PASS
   * - ``dbf``
     - 182 of 182
     - 100.0 %
     - 264 of 268
     - 98.5 %
     - PASS
   * - ``ipr``
     - 143 of 143
     - 100.0 %
     - 183 of 188
     - 97.3 %
     - PASS
   * - ``itq``
     - 140 of 140
     - 100.0 %
     - 192 of 192
     - 100.0 %
     - PASS
   * - ``mbp``
     - 268 of 280
     - 95.7 %
     - 486 of 500
     - 97.2 %
     - PASS
   * - ``mci``
     - 103 of 105
     - 98.1 %
     - 194 of 202
     - 96.0 %
     - PASS
   * - ``ref``
     - 101 of 101
     - 100.0 %
     - 160 of 160
     - 100.0 %
     - PASS
   * - ``top``
     - 0 of 0
     - 100.0 %
     - 40 of 40
     - 100.0 %
     - PASS
   * - Total
     - 2144 of 2185
     - 98.1 %
     - 3339 of 3438
     - 97.1 %
     - PASS

Every unit meets 90 percent in lines and branches, so the known-issues list
holds no ``coverage-<unit>`` line. These figures come from the earlier form of
the target, which built and ran its tests a second time. Its runs are those
that ``make test`` now makes with counters, so the figures are expected to
stay the same, but ``make coverage`` in its present form has not yet
completed a run. The processor time of the runs is given in section 11.

The points still missed are listed by the target in
``build/coverage/missed.txt``. Most are error branches of the slice header
parser (values out of range), the CABAC and CAVLC macroblock parsers and the
weighting of ``ids_mci``, and the arms of functions in ``ids_cabac_pkg``,
``ids_cabac_mb_pkg`` and ``ids_bsr_hdr`` whose body is a bare return.
Verilator 5.052 counts no such arm, which ``test-dbf-thresh`` showed for the
threshold tables of ``ids_dbf_thresh``: it drives every index and every clip
and checks each result against the reference model's tables, and their points
still read zero. Those table lines are the only exclusions, each with this
reason. The other bare-return arms are left in the figures as missed, and
lower them. The RTL has no covergroups or cover properties, so the user
column is empty.

11. CI run
==========

``.ci/run`` installs the packages that the checks use (``ccache``,
``ffmpeg``, ``g++``, ``make`` and ``python3``) after ``apt-get update``,
checks that every tool is found, and runs ``make lint``, ``make test``,
``make elab``, ``make formal``, ``make mutants`` and ``make coverage`` in this
order with ``JOBS`` set to the number of cores. Every target runs even when
an earlier one failed. The verdict of each target is printed with its wall
and processor time (user and system), and the run ends with the line
``N passed, N failed``. HOME may be empty, so the compiler cache is kept in
``build/ccache``.

``make test`` runs three groups at a time (``TEST_PARALLEL``), each with
``JOBS`` jobs, and prints the wall and processor seconds of each group.
``make elab`` runs the large and the small build side by side, each in a
Yosys process of about 4 GB. ``make mutants`` runs ``JOBS`` copies at a time,
each built with one job, and lists the same two figures per row in
``build/mutants/results.tsv``.

11.1 Processor time
-------------------

The processor time of a run is kept down as follows:

* The unit tests and the coverage rows of the top level count coverage in
  ``make test`` itself, and ``make coverage`` merges their counts
  (section 10), so no test is built or run twice.
* The harness builds compile the model's C++ at ``-O2`` (``HARNESS_OPT``),
  and its construction and initial code (Verilator's ``OPT_SLOW``) at
  ``-O0``. Nearly all of a top-level row's processor time is spent in the
  model's clocked code: in a profile of row ``wide-3840`` the harness C++,
  the memory model and Verilator's runtime took under 3 percent of the
  samples, and in row ``spill-b-2048`` the simulation took 81.9 of the 82.4
  seconds of the row with its x264 encode and ffmpeg decodes.
* The unit test builds compile their construction and initial code at
  ``-O0`` too. Their clocked code and the testbench C++ keep the level they
  had (``OPT_FAST`` of ``-O1`` or ``-O2``).
* ``test-mbp`` runs the runs of its large build right after that build and
  those of its small build after the small one (``test-mbp-large`` and
  ``test-mbp-small``), with the same seeds and arguments as before. A
  mutated copy that a large run kills stops before the small testbench is
  built.
* ``test-mbp-trace-small-wide`` and ``test-mbp-hold-spill`` run on the small
  testbench of ``test-mbp``, and ``make test`` runs the three targets in one
  group, in this order. Each of the two made a build of its own before, with
  the same sources and flags.
* The x264 streams and golden decodes of the top-level rows are kept in one
  folder (``build/top-streams``) for the plain and the counting harness
  builds, so that a stream used by rows of ``test-top-cov`` and
  ``test-top-rest`` is made once. Seven of the 93 x264 streams were made
  twice before.
* ``make mutants`` does not run the unmutated tests of a unit again when
  ``make test`` passed every one of them on the same sources. Its row
  ``base-<unit>`` then reads ``passed in make test``, with the group named.
  The check is that every group holding one of the unit's targets ended with
  exit status 0 and that no file under ``rtl``, ``dv`` or ``include`` and no
  Makefile changed after it. Otherwise the unmutated copy is built and run as
  before.
* The C++ compiler of every Verilator build runs through ccache. Paths below
  the repository are hashed relative to it (``CCACHE_BASEDIR``), and the
  unit test builds compile their generated code in four groups whatever
  ``JOBS`` is, so the mutated copies of ``make mutants`` take the objects
  that their mutation leaves unchanged (the reference model, Verilator's
  runtime) from the entries of ``make test``. A mutated copy still compiles
  most of its generated code, because one changed line renumbers
  Verilator's temporaries across the model.
* The CABAC, intra prediction and deblocking tests, the trace runs of
  ``test-mbp`` and ``model-check`` use the stream generator's build of the
  reference model (``build/streamgen/model``). ``model-check`` and each of
  the three trace runs of ``ids_mbp`` compiled the model sources in one g++
  call before, about 19 processor seconds each.
* Every unit test build compiles Verilator's runtime library at ``-O2``
  (``OPT_GLOBAL``), as the harness builds do, so that ccache can serve one
  compile of it to the later builds with the same compiler flags. Before,
  ``-O1``, ``-Os`` and ``-O2`` made four such sets among the unit builds,
  and each set compiled the library again, about 23 processor seconds at
  ``-Os``. Two sets remain, the builds with ``-std=c++17`` and those
  without.
* ``make test`` builds the stream generator and its model first, and the
  top-level group makes the four harness builds itself, while the unit groups
  run beside it. Before, every group waited for the four harness builds.
  This changes the wall time only.
* The ffmpeg macroblock-type log of a project-made stream is made once per
  stream, and again only when ``streams-check`` has rewritten the stream, so
  the 108 rows on project-made streams decode 87 streams for it, not 108.
* ``make elab`` checks for latches with ``select -assert-none`` on the
  latch cell types, and for combinational loops, undriven and multiply
  driven nets with ``check -assert``. ``check`` follows loops bit by bit, so
  a word-wide cell that feeds only some of its bits back is not counted. The
  earlier script also ran ``scc``, which found two such word-level cycles in
  the large build and no bit-level loop, and it read the result of ``scc``
  and the list of latch cells through ``select -list``, which returns nothing
  to Tcl, so neither of these two checks could fail. The new latch check was
  shown to fail on a module with an ``always_latch`` block, and ``check
  -assert`` on a module with a combinational loop and on one with two
  drivers of a net. Dropping ``scc`` saved about 10 seconds in the large
  build, where ``check`` itself takes about 150 of the 250 seconds.

11.2 Measured effect
--------------------

The figures below were measured on the shared eight-core machine under a
load average of 22 to 35 from other work, with at most three jobs, so only
the processor time (user and system, in seconds) is compared. Under this
load two runs of the same binary differed by 4 percent for a run of 11
seconds and by a third for runs of 3 to 4 seconds. Each "before" figure is
the revision before these changes, each "after" figure this revision.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step (make target)
     - Before
     - After
     - Note
   * - Harness build, large (``make harness``)
     - 250
     - 412
     - ``build-jobs 2``, empty compiler cache
   * - Harness build, small (``make harness``)
     - 261
     - 317
     - after: runtime and harness objects from the large build's cache
   * - Row ``wide-3840``, simulation only (``make test-top``)
     - 11.5, 11.9
     - 9.0, 8.5
     - large build, two runs each
   * - Row ``spill-b-2048``, simulation only (``make test-top``)
     - 81.9
     - 71.3
     - small build
   * - ``ids_mbp_tb`` build with counters, large (``make test-mbp``)
     - 153
     - 123
     - one job, no compiler cache. Its first run took 1.1 and 0.7 seconds
   * - ``make elab``, large build
     - 257
     - 247
     - before: the large build alone
   * - ``make elab``, both builds
     - 512
     - 480
     - before: one build after the other. After: both at once, 922 seconds
       of wall time under the load above
   * - ``make mutants``, unit ``ids_ref`` (``base-ref``, ``M10``, ``M25``,
       ``M34``, ``M36``)
     - 136
     - 99
     - one job, after ``test-ref-large`` and ``test-ref-small``. After: the
       same jobs less the 37 seconds of ``base-ref``, not measured as a run
   * - ``make mutants``, ``base-cmd`` (``dv/mutants/run.sh base:cmd M05 M15
       M24``)
     - not run
     - 0
     - after ``run_targets.sh`` ran ``test-unit-cmd`` (106 seconds). The
       row read ``passed in make test``. ``M05`` and ``M24`` were killed
       (10 seconds each), ``M15`` survived as its waiver expects (22)
   * - ``make mutants``, ``M03``, ``M18`` and ``M27`` (``dv/mutants/run.sh
       M03 M18 M27``)
     - not run
     - 153, 155, 153
     - three at a time, empty compiler cache. Each was killed by the first
       run of ``test-mbp-large`` and built no small testbench

A top-level row therefore runs in 13 to 26 percent less processor time,
and each of the four harness builds costs about 60 to 160 seconds more. The
other unit test builds that compiled everything at ``-O1`` or ``-O2``
(``test-unit-axi``, ``test-bsr``, ``test-cabac``, ``test-cavlc``,
``test-unit-cmd``, ``test-dbf``, ``test-ipr``, ``test-itq``) and the two at
``OPT_SLOW=-O1`` (``test-mci-*``, ``test-ref-*``) were changed in the same
way as ``ids_mbp_tb`` and were not measured one by one. After the change
``make test-unit-cmd test-ref-large test-ipr``, ``make test-mbp``, ``make
test-unit-axi test-mci-small test-bsr`` and ``make test-cavlc test-itq
test-dbf test-cabac`` passed with counters. ``test-cabac-small``,
``test-mci-large`` and ``test-ref-small``, whose builds take the same flags
as a target of their own unit that passed, were not run after it. The ``-O2`` harness builds gave the same
cycle counts and metrics as the ``-O1`` builds in rows ``wide-3840`` and
``spill-b-2048``, and nine rows of the default set passed on them
(``dv/tests/run_top.sh --set default --only
i64-cavlc,i64-cavlc-small,ippp-ref1,ippp-ref3,slices,t8x8-on,cqm-custom,motion-edge,pow2-small``).

11.3 Whole run
--------------

One run of ``.ci/run`` on a clean clone of revision ``5e4925b``, with an
empty HOME, was made on the eight-core machine while one layout run of six
cores ran beside it. Every target passed. The wall and processor times of
each target are listed below, in seconds, with those of the earlier run of
revision ``ad39f6b``, which two layout runs of three cores each shared.

.. list-table::
   :header-rows: 1
   :widths: 28 12 14 12 14 20

   * - Target
     - Wall
     - Processor
     - Wall before
     - Processor before
     - Result
   * - ``make lint``
     - 61
     - 60
     - 49
     - 48
     - pass, header check included
   * - ``make test``
     - 1,184
     - 6,982
     - 1,022
     - 4,954
     - 19 of 19 target groups, 330 top-level rows (330 passed), 59 of 59
       cover points
   * - ``make elab``
     - 64
     - 101
     - 47
     - 75
     - pass
   * - ``make formal``
     - 131
     - 135
     - 132
     - 137
     - 17 of 17 tasks
   * - ``make mutants``
     - 120
     - 465
     - 106
     - 431
     - 31 killed, 2 waived
   * - ``make coverage``
     - 28
     - 28
     - 18
     - 18
     - 98.4 % of lines, 97.5 % of branches
   * - Whole run (targets only)
     - 1,588
     - 7,771
     - 1,374
     - 5,663
     - pass

The whole run took 27 minutes of wall time and 130 processor-minutes of its
targets, against 23 and 94 before, and so exceeds the aim of about 120
processor-minutes. Between the two runs 16 top-level rows of about a second
each were added, every row gained the region and error attribution checks of
section 3.2, four rows moved to the builds with counters, and the machine
carried six layout cores instead of six spread over two runs. The share of
each was not measured. On two cores the same work would take about 65
minutes plus the package installation. Further savings that were not
made:

* Rows of ``test-top-cov`` that add no line, branch or cover point could
  move to the plain builds. Finding them needs the counts of each of its
  rows on its own, which were not measured.
* The top-level model runs its clocked code every cycle whatever the
  activity, at about 8,000 cycles per second in the large build, and each
  throughput row of the small build decodes 5,520 macroblocks at up to 600
  cycles each.
  Profile-guided compilation of the harness was not tried.
* The processor time of a mutated copy comes mostly from compiling its unit
  testbench. A mutant's test stops at its first failing command, so a row
  that names two targets (``test-mci-*``, ``test-ref-*``) runs the second
  only when the first does not kill it. The test column of the table was
  not changed, and no row was run against a smaller test.

11.4 Where the time goes
------------------------

The processor time of ``make test`` in the CI run of revision ``2ee8fcd`` splits as
follows. The shares were measured one at a time on the shared eight-core
machine under a load average of 16 to 20 from other work, in processor
seconds (user and system).

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Part
     - Processor
     - How it was measured
   * - Simulation of the top-level rows
     - 4,600 to 7,000
     - The rows ran 42,962,606 cycles on the plain builds (164 rows) and
       12,326,219 on the builds with counters (91 rows). Rows
       ``i64-cavlc``, ``ippp-ref1`` and ``bframes-spatial`` of the large
       build ran at 7,700 to 9,300 cycles per second under that load, and
       the counters add about 30 percent (section 10). The whole top-level
       group took 7,183 with ``streams-check`` and the ffmpeg runs. In the
       ``make test`` below, under a lighter load, the group took 6,602 with
       the four harness builds.
   * - Four harness builds
     - 1,674
     - with the stream generator's tools, the rest of ``make test`` after
       its groups. The large build without counters took 493 alone, with
       ``build-jobs 2`` and an empty compiler cache. One generated file of
       1.07 MB took 10.6 seconds at ``-O2``.
   * - Unit test groups and ``model-check``
     - 2,405
     - Mostly builds. The runs of ``test-ref-large`` and
       ``test-ref-small`` took 12.9 and 9.0 of their 104 and 87 seconds,
       those of ``test-unit-axi`` 2.5 of 151, ``test-unit-cmd`` 0.2 of 71,
       ``test-cabac-engine`` 0.3 of 63 and ``test-cabac-init`` under 0.1
       of 55. The build of ``test-cabac-init`` took 53 seconds without the
       compiler cache, of which Verilator's runtime library took 23 at
       ``-Os``.
   * - ``streams-check``
     - 144
     - with the builds of the stream generator and of its model
   * - One compile of the reference model
     - 19
     - g++ ``-O2`` of the 12 model sources besides the driver's main file

In a profile of row ``ippp-ref1`` the model's clocked code
(``_nba_sequent`` functions) took over 95 percent of the samples, one
function alone 27 percent. The rows and the four harness builds therefore
take most of ``make test``, and without fewer or faster rows ``make test``
alone stays above the aim of about 120 processor-minutes (7,200 seconds)
for the six targets together. The figures also depend on the load of the
machine by a quarter or more, as the top-level group shows.

The changes listed last in section 11.1 were measured as a whole, by the
groups of ``nice -n 19 make test JOBS=2`` of revision ``26c4e09`` against
those of the CI run of revision ``2ee8fcd`` (eight jobs). The load differed between the two runs,
so a difference of a few seconds in a group says little. Every group listed
passed.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16

   * - Group of ``make test``
     - Before
     - After
   * - ``test-mbp``, ``test-mbp-trace-small-wide`` and
       ``test-mbp-hold-spill`` (one group after)
     - 453
     - 229
   * - ``test-cavlc+test-itq``
     - 366
     - 264
   * - ``test-cabac+test-cabac-small``
     - 278
     - 204
   * - ``test-dbf``
     - 155
     - 117
   * - ``test-unit-axi``
     - 151
     - 125
   * - ``test-bsr``
     - 147
     - 89
   * - ``test-ipr``
     - 122
     - 100
   * - ``test-mci-large``, ``test-mci-small``, ``test-mci-rate-large``,
       ``test-mci-rate-small``
     - 227
     - 189
   * - ``test-ref-large``, ``test-ref-small``
     - 191
     - 128
   * - ``model-check``
     - 91
     - 54
   * - ``test-unit-cmd``
     - 71
     - 47
   * - ``test-cabac-engine``, ``test-cabac-init``
     - 118
     - 54
   * - ``test-dbf-thresh``
     - 35
     - 28
   * - All of the above
     - 2,405
     - 1,628

``model-check`` alone, run by ``make model-check`` with the model of the
stream generator's build already made, took 60 seconds and passed its 56
streams.

The whole ``make test`` call passed. Its 19 groups passed,
``streams-check`` its 87 streams, and the 255 top-level rows gave 253
passes and the 2 expected failures of ``dv/tests/known_issues.txt``
(``sg-nal-zero-run`` and ``sg-nal-zero-run-small``), with 59 of 59 cover
points in ``test-top-cov``. It took 7,219 seconds of wall time and 8,327
processor seconds (7,934 user and 393 system) under ``nice -n 19`` with two
jobs beside layout runs, against 2,062 and 11,262 in the CI run of revision
``2ee8fcd`` on eight cores. The top-level group (``streams-check``,
``test-top-cov``, ``test-top-rest`` and now the four harness builds) took
6,602 of them. Its rows, streams, seeds and harness flags are those of that
run, so its share of the difference comes from the load.

Further savings that were not tried: ``-O3`` or profile-guided compilation
of the harness model, splitting the model's large functions
(``--output-split-cfuncs``), linking one library of the reference model into
the unit test builds in place of compiling its sources there, and
``-std=c++17`` in the five unit builds without it, which would leave one set
of runtime objects.
