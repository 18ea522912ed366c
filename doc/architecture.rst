==========================================
Idstein-AVCD Decoder Architecture
==========================================

1. Design
=========

Idstein-AVCD decodes H.264/AVC High profile pictures (8-bit 4:2:0, progressive
frames and MBAFF frames, CAVLC and CABAC). The host parses the sequence and
picture parameter sets, manages the decoded picture buffer and output order, and
hands the block one descriptor per picture. The block parses every slice header
of the picture, decodes the slice data, reconstructs and deblocks the macroblocks,
writes the frame in NV12, writes a status record and raises its interrupt.

The datapath is a macroblock pipeline. Inside the back end the unit of work is the
4x4 block, as in *A 4x4 Sub-Macroblock Pipelined H.264 Decoder* (section 2). A
front end (bitstream, slice header, entropy decoding, macroblock parameters) runs
ahead of the back end (reference fetch, interpolation, inverse transform,
reconstruction, deblocking, write-back). Macroblock-sized buffers decouple the two,
so the reference cache issues its misses well before the pixels are needed.

The block diagram below shows the units and the main paths between them.

::

   APB4 --> ids_cmd ---- picture context, DPB table, scaling ----------+
               |  status record, irq, counters                         |
               v                                                       v
   AXI4 <-> ids_axi <-- stream ---- ids_bsr --- bit window, slice tables
            (arbiter,                  |
             write-back,     ids_cavlc | ids_cabac <--> ids_mbp (neighbour context)
             row spill)                | syntax             | coefficients
               ^  ^  ^                 v                    v
               |  |  |              ids_mbp ---------> residual buffer (ids_itq)
               |  |  |  co-located <->   | records            |
               |  |  |                   v                    v
               |  |  +-- cache fills -- ids_ref -> ids_mci   ids_itq
               |  |                             \ prediction  / residual
               |  |                              v           v
               |  |                               ids_ipr (intra, recon)
               |  +---------- frame rows ---- ids_dbf <------+
               +------------- line spill (small build), motion records

2. Builds
=========

One RTL source serves both builds through the top-level parameter ``SMALL``. The
build-dependent values are listed below. The syntax decoded is identical.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large (``SMALL = 0``)
     - Small (``SMALL = 1``)
   * - Maximum picture width
     - 4096 (256 MBs)
     - 2048 (128 MBs)
   * - Maximum picture height
     - 4096 (256 MBs)
     - 4096 (256 MBs)
   * - Line stores
     - on chip, full width
     - window of 16 MB columns, spilled to memory above 16 columns
   * - Reference cache
     - 32 KB
     - 8 KB
   * - CABAC bins per cycle
     - 2
     - 1
   * - Inverse transform
     - one 4x4 block per cycle
     - one 4x4 block per 4 cycles
   * - Interpolation
     - 16 luma pixels per cycle
     - 4 luma pixels per cycle
   * - Deblocking
     - 4 line segments per cycle
     - 2 line segments per cycle
   * - Outstanding AXI reads
     - 32
     - 8
   * - Target, cycles per macroblock
     - 150
     - 600

3. Clock and reset
==================

One clock of 333 MHz drives the core, the APB port and the AXI port. The hardware
reset is synchronous and active low. It is also the AXI interface reset, because
it abandons outstanding transactions. The soft reset stops the block in the middle
of a picture without disturbing the fabric. ``ids_cmd`` raises quiesce,
``ids_axi`` stops issuing AR and AW, completes every accepted W burst and drains
every R and B response, and ``ids_cmd`` then pulses the core reset that every
decoding unit takes. Configuration registers keep their values. The host-visible
behaviour of both resets is given in the interface specification.

The core reset is a register of ``ids_cmd`` that goes low on the first edge
with ``rst_n`` low and in the reset step of the soft reset, and it reaches the
decoding units and the client side of ``ids_axi`` with no gate between. The
register follows ``rst_n`` one edge late, so the
units stay in reset for one edge after ``rst_n`` rises while the APB port and
the AXI manager already run. ``ids_axi`` merges ``rst_n`` into its own client
reset, so its client side is reset on the first edge and grants nothing until
the core reset has risen.

After a hardware reset of a single edge, the units keep their old state for one
cycle and can still report an error or a completion to ``ids_cmd``, which is
already out of reset. ``ids_cmd`` therefore drops every unit event while the
core reset is low. The qualifier is a second register beside the core reset
register, with the same input, so the gate adds one AND in front of the error
counter stage and no load on the core reset net. Picture completion and the
status fields are held in reset by the core reset inside ``ids_cmd``, and the
error counters are the one path that runs on ``rst_n`` alone.

4. Units
========

The units, their functions and what each produces are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - Produces
   * - ``ids_cmd``
     - APB registers, descriptor ring, parameter block and DPB table fetch,
       set-up checks, status write-back, interrupt, error counters, soft reset
     - picture context (``ids_pic_if``)
   * - ``ids_bsr``
     - stream DMA, start-code scan, emulation-prevention removal, NAL header,
       slice header, POC, list initialization and modification, weight table
     - bit window, slice tables
   * - ``ids_cavlc``
     - macroblock layer by exp-Golomb and CAVLC residual decoding
     - syntax records, coefficient chunks
   * - ``ids_cabac``
     - arithmetic decoder, context initialization, binarization
     - the same records as ``ids_cavlc``
   * - ``ids_mbp``
     - neighbour derivation, entropy neighbour context, motion vector
       prediction, direct modes, co-located records, intra modes, QP,
       concealment
     - macroblock records, partition motion, deblocking parameters
   * - ``ids_itq``
     - residual buffer, inverse scan, scaling, DC transforms, 4x4 and 8x8
       inverse transforms, I_PCM bypass
     - residual 4x4 blocks
   * - ``ids_ref``
     - partition-sized windows, clamping, non-blocking reference cache
     - window rows in request order
   * - ``ids_mci``
     - six-tap and bilinear interpolation, averaging, weighting
     - prediction 4x4 blocks
   * - ``ids_ipr``
     - intra prediction, intra 8x8 reference filter, reconstruction
     - unfiltered 4x4 blocks
   * - ``ids_dbf``
     - boundary strength, edge filters, adjacent memory
     - filtered row segments
   * - ``ids_axi``
     - AXI arbitration, ID allocation, frame write-back, row spill
     - AXI transactions

4.1 Interfaces between units
----------------------------

Every unit boundary is a SystemVerilog interface with modports, defined in
``rtl/if``. The record types are in ``ids_pkg``. The table below names them.

.. list-table::
   :header-rows: 1

   * - Interface
     - From, to
     - Contents
   * - ``ids_pic_if``
     - ``ids_cmd`` to all
     - parameters, scaling matrices, descriptor, DPB table, completion and
       error reporting, quiesce
   * - ``ids_rd_if``, ``ids_wr_if``
     - clients to ``ids_axi``
     - memory reads and writes with a client tag
   * - ``ids_bits_if``
     - ``ids_bsr`` to the entropy decoder
     - 64-bit RBSP window, bits ahead of the stop bit, slice start and end
   * - ``ids_slice_if``
     - ``ids_bsr`` to ``ids_mbp`` and ``ids_mci``
     - slice header and list table of one of two banks, bank release
   * - ``ids_mbsyn_if``
     - entropy decoder to ``ids_mbp``
     - slice start, macroblock syntax, slice end, picture end
   * - ``ids_nbctx_if``
     - ``ids_mbp`` to the entropy decoder
     - neighbour context of the macroblock about to be decoded
   * - ``ids_coef_if``
     - entropy decoder to ``ids_itq``
     - coefficient chunks, commit or discard of the open slot
   * - ``ids_mbinfo_if``
     - ``ids_mbp`` to ``ids_itq`` and ``ids_ipr``
     - modes, QP, availability, residual flag
   * - ``ids_dbfinfo_if``
     - ``ids_mbp`` to ``ids_dbf``
     - deblocking parameters, motion and reference identity per block
   * - ``ids_mvpart_if``
     - ``ids_mbp`` to ``ids_ref`` and ``ids_mci``
     - merged partitions with resolved slots
   * - ``ids_refpix_if``
     - ``ids_ref`` to ``ids_mci``
     - one 21-byte or two 13-byte window rows
   * - ``ids_resid_if``, ``ids_pred_if``, ``ids_recon_if``
     - back end
     - 4x4 blocks in the standard's block order
   * - ``ids_pix_if``
     - ``ids_dbf`` to ``ids_axi``
     - 16-byte row segments of final pixels

4.2 Slice parameters
--------------------

Slice parameters travel with the macroblock stream as a slice-start token. The
wide part (two lists of frame entries with slot, long-term flag, POCs and explicit
weights) is broadcast by ``ids_bsr`` into a per-unit copy of one of two banks,
selected alternately per slice. ``ids_bsr`` writes a bank again only after
``ids_mbp`` and ``ids_mci`` have both released it, so a unit never applies the
next slice's parameters to the current slice's macroblocks. ``ids_mbp``
releases a bank when it consumes the next slice's token or the end of the
picture. At that point it sends a marker record without prediction on both
partition streams, after every partition of that slice. The last marker of a
picture carries ``pic_last``. A picture in which no slice started gets that
marker alone, and its bank field is left undefined, because no bank is live.

``ids_mci`` releases a bank when it takes the marker of the bank's slice, or
the last marker of the picture, whatever the slice type. A marker is the last
record of its slice. No earlier record can end a slice, because concealed
records of a damaged slice may trail its header by any amount. When a slice
is dropped, its concealed records even carry the bank of the slice before.
An I slice keeps its bank until its marker too, although it reads no table.
A queued concealed record of that slice would otherwise meet the slice two on
in the same bank. On an undamaged stream an I slice has no records, so its
bank is held only until its marker passes the partitions queued ahead of it
in ``ids_mci``. ``ids_bsr`` waits for that only when it reaches the header two
slices on before then.

4.3 Commit of a macroblock
--------------------------

The entropy decoders send a macroblock's syntax record, and commit its residual
slot, only when the whole macroblock has decoded without error. On an error the
open slot is discarded and the slice is closed. No downstream unit, ``ids_ref`` in
particular, ever holds part of a macroblock that is later concealed.

4.4 Residual buffer
-------------------

The residual buffer in ``ids_itq`` holds four macroblock slots of 27 chunks. A
chunk is 16 levels in scan order. Chunks 0 to 15 hold the luma 4x4 blocks, 16 the
Intra16x16 DC, 17 and 18 the chroma DC of Cb and Cr, 19 to 22 the Cb AC blocks and
23 to 26 the Cr AC blocks. An 8x8 block of quadrant q occupies chunks 4q to 4q+3,
chunk 4q+k holding 8x8 scan positions 4i+k, which is the order CAVLC decodes them
in. A per-slot coded mask marks the chunks written, and the others read as zero,
so stale values are never used. Writes come as whole chunks because the RAM
macros have no write mask.

4.5 Entropy neighbour context and slice sequencer
-------------------------------------------------

``ids_mbp`` keeps the context that the entropy decoders read from neighbouring
macroblocks in its own line store and left-pair registers. It depends on syntax
only, never on derived motion, so it is updated as each syntax record arrives.
The answer to a request is already resolved to the standard's condition flags and
nA/nB counts for the current macroblock's frame or field mode. For the ref_idx
condition of a frame macroblock beside a field neighbour in MBAFF the standard
tests ref_idx greater than 1, so the store keeps both "greater than 0" and
"greater than 1" per partition and list.

A pair that no slice covered, and a pair left after the last slice, takes an
empty entry at its column, so the store position follows the pair order of
the picture. The rule is the same for every picture width in both builds. The
empty entries for a gap are written while the slice start that ends the gap is
held in ``ids_mbp_nbctx``, and those after the last slice while the picture end
is held, one pair a cycle whenever the line store is ready. The held record is
then passed on to the sequencer. An empty entry is never read as available,
because a neighbour pair is available only when it lies in the current slice.
In a narrow picture or in the large build the line store is always ready, so a
gap of n pairs delays the slice start or the picture end by about n cycles. In a
spilling picture an empty entry waits for the record above it, like any other
write (section 6.3).

The sequencer sends the marker of a slice bank when it takes the next slice
start or the picture end. ``ids_mbp_out`` holds one marker and sends it once
the macroblock in hand has left and both partition queues have room. While
it holds a marker it takes no result, so the marker follows every partition
of the slice and waits only for the back end. A second marker would
overwrite the held one. Two releases with no macroblock between them occur
when a slice adds none, because it was dropped or closed in its first
macroblock, and the next slice starts at the decoding position or the
picture ends there. The sequencer therefore takes a slice start or the
picture end only when the motion engine is idle, its result register is
empty, and no marker is being sent or held in ``ids_mbp_out``. The held
marker then always leaves before the next one is made.

Empty entries are written in ``ids_mbp_nbctx`` ahead of the token queue,
before the held slice start or picture end enters it. An entry waits only
for the entropy context store itself, and in a spilling picture for the
record above. The spill engine returns that record on the store's own
credits, which its earlier writes have freed. No entry waits for the
sequencer, the motion engine or ``ids_mbp_out``. The window reads of the
motion store in ``ids_mbp_nbr`` decide only when the engine takes its next
load. Entries and window reads therefore change when a slice start or the
picture end reaches the sequencer, never whether it does or which marker it
makes, and every slice bank gets its marker.

``ids_mbp_nbctx`` offers a macroblock record, a slice end or the picture end
to the two-entry token queue whenever the queue has room, but takes it from
the entropy decoder only when its line store can also take a write. In a
spilling picture a record that meets a full put queue is therefore pushed
into the token queue again in every cycle until the put queue has room, and
the sequencer receives the copies one after the other. None of them changes
what the sequencer sends. A copy of a macroblock record does not match the
next macroblock address, because the first copy has either advanced it or was
discarded itself, so the copy is discarded, as is any record at or past the end
of the picture. A copy of a slice end sets the closed flag to the value
it already holds. The first picture end makes the last marker and moves the
sequencer to its done state, which takes every further token without acting
on it until the next picture start, so a copy of the picture end makes no
marker and no release. The done state is also the state after reset.

The edge that makes the last marker is also the picture's slices-done event on
the picture interface. Every SLICE_DROP and MB_COUNT report of the picture
comes before it, including those of slices dropped after the last macroblock,
which can follow the co-located write completion. ``ids_cmd`` closes the picture
only after the front-end, co-located write, co-located read, slices-done and
write-back completions, so its status record holds every report. The co-located
read completion follows the slices-done event once the prefetch request in issue
has gone out and every prefetched record has all its beats, because the prefetch
runs ahead of the engine and stops only at the picture end.

Copies stop once the put queue has room. The write-back completion waits for
the spill engine to be idle, which it is only with every put queue empty, so
the last copy has left the token queue before the status record is written
and cannot reach the next picture. Copies of macroblock records occur while
spill writes stall, and copies of the picture end when the picture end meets
a full put queue. The large build and pictures of at most 16 columns make
none, because their line stores can always take a write.

4.6 Intra neighbours
--------------------

``ids_ipr`` predicts and reconstructs each macroblock in its own sample order,
so a field macroblock is reconstructed in field rows. Placing its rows in the
frame (clause 8.5.14) is left to ``ids_dbf`` and the write-back. I_PCM samples
pass through the same path unchanged.

In an MBAFF frame every neighbouring sample that table 6-4 locates turns out to
be the sample beside or above in the frame, taken in the current macroblock's
own field for a field macroblock. ``ids_ipr`` therefore keeps its neighbours in
picture rows and selects them by the current macroblock's position in its pair,
as listed below. The rows of the pair above are counted from 0 to 31 in the
frame.

.. list-table::
   :header-rows: 1

   * - Current macroblock
     - Top row and top right
     - Top left
     - Left row y
   * - frame, top
     - row 31 of the pairs above
     - row 31 of the pair above left
     - left pair row y
   * - frame, bottom
     - row 15 of its own pair (top macroblock), no top right
     - left pair row 15
     - left pair row 16 + y
   * - field, top
     - row 30 of the pairs above
     - row 30 of the pair above left
     - left pair row 2y
   * - field, bottom
     - row 31 of the pairs above
     - row 31 of the pair above left
     - left pair row 2y + 1

Chroma follows the same rule with rows 14 and 15 of the pair above and 16 rows
in the left pair. A left frame pair holds rows 0 to 15 in its top macroblock, a
left field pair the even rows. Availability comes from ``ids_mbp`` per
neighbouring macroblock, with the intra flags of both left macroblocks under
constrained intra prediction. ``ids_ipr`` marks each left row available by the
macroblock that holds it, so a frame macroblock beside a field pair of one intra
and one inter macroblock has no available left edge, and a field macroblock
beside such a frame pair has one half. A block's edge is available only if all
its samples are, as the standard requires. The value of a sample that is not
available is given in the interface specification (section 10.2).

4.7 CAVLC residual pipeline
---------------------------

``ids_cavlc`` reads residual blocks in four registered stages. The parse stage
is the only one that advances the bit window. In one cycle it reads the
coeff_token with its trailing ones signs, or one level_prefix with its suffix
length, or two levels when the first is at most eight bits long, or total_zeros
with the first run_before, or up to two run_before when the first code is at
most three bits long. It keeps only what the next length depends on (TotalCoeff,
suffixLength and zerosLeft). suffixLength follows from level_prefix alone,
because a level suffix never carries levelCode past the next prefix step, so no
level value is needed to read the next element. Each parse cycle passes the
window it read to the stages behind: the level stage extracts the suffix bits
and forms the levelCode offset, the value stage adds them and saturates to 16
bits, and the placement stage collects the levels and runs of a block and writes
the finished chunk. The next block's coeff_token is therefore read in the cycle
after the previous block's last run, while its levels are still in the stages
behind.

The macroblock layer offers each coded block as soon as the previous block's
coeff_token is read, with nC formed from the counts already returned. The
blocks of an 8x8 quadrant whose coded_block_pattern bit is clear take no step,
so the order moves from one coded quadrant to the next. A
failure found in a later element of an earlier block still closes the slice.
The macroblock's syntax record is taken once its last element is read and
held back until its chunks are written and its slot is committed, while the
next macroblock's header is parsed. That macroblock's residual waits for the
commit, so chunk writes of two macroblocks never mix in one slot. Its
neighbour context request waits until the held record is offered, because
``ids_mbp`` answers a request from the records it has taken.

4.8 Bit window loop
-------------------

The bit window of ``ids_bsr`` and the entropy decoder form a loop that closes
in one cycle. The window leaves its register, the decoder forms the length of
the element it reads, and the window moves by that length at the next edge.

In ``ids_cavlc`` exactly one of three parsers owns the window at a time: the
slice data loop (mb_skip_run and mb_field_decoding_flag), the macroblock layer,
or the residual parse stage. Which one it is follows from registered state, so
``advance`` does not depend on the window. Each parser forms the length of its
element without checking whether the element is legal, and the owner's length is
selected last. An illegal or truncated element still moves the window by that
length. Its failure is reported in the same cycle and closes the slice, so the
window is not read again. The lookups OR the matching entries of the prefix-free
code tables instead of chaining priorities, and leading zeros are counted in a
tree of nibbles.

``ids_bsr`` gates the length with ``advance`` ahead of its window shift, which
costs the CAVLC loop little because ``advance`` comes from registers. A length
runs from 0 to 63 bits, so a 33-bit ue(v) code or an escape level of up to 62
bits moves the window in one cycle.

The macroblock layer reads both components of an mvd in one cycle when the
horizontal code has at most seven bits. ue(v) codes have odd lengths, so the
vertical code starts at one of four offsets, whose lengths are formed in
parallel. The pair is read only when the second code is legal and lies ahead of
the stop bit, so a failure is reported for the element that causes it. An
mb_skip_run of zero starts the macroblock in the cycle it is read.

The throughput of ``ids_cavlc`` on the x264 streams of ``make test-cavlc``
(176x144, at full window and output rates) is listed below.

.. list-table::
   :header-rows: 1

   * - Stream
     - Coding
     - Cycles per macroblock
     - Cycles per coefficient
   * - ``low_qp2``
     - QP 2, High profile, three pictures
     - 63.0
     - 1.16
   * - ``ip_qp18``
     - QP 18, High profile, P pictures, three slices
     - 40.3
     - 1.26
   * - ``main_qp30``
     - QP 30, Main profile, B pictures, temporal direct
     - 22.5
     - 1.54
   * - ``ibbp_crf24``
     - CRF 24, High profile, B pyramid, weighted P
     - 17.8
     - 1.78

Each coeff_token, each total_zeros and each header element other than an mvd
pair takes a cycle of its own, so blocks with few coefficients stay well above
the aim of about one cycle per coefficient. At the top level
``perf-cavlc-qp22`` measured 113.1 cycles per macroblock with and without the
paired reads of this section, so on that stream the rate is set by the stages
behind ``ids_cavlc``.

4.9 Interpolation datapath
--------------------------

``ids_mci`` interpolates from a window of the last seven reference rows, which
``ids_mci_rows`` keeps together with the horizontal six-tap sums b1 of 16
columns of each row. A step of the sequencer covers one output row of up to 16
columns, or in the large build two output rows of a window of at most 13
columns. ``ids_mci_filt`` takes one step per cycle through three stages of
identical lanes, one lane per output sample: 16 in the large build and 4 in
the small build. Each lane is an instance of ``ids_mci_filt_lane``, which forms
the following in its three stages:

* the vertical six-tap sums h1 and m1 of two full-sample columns, and the pair
  sums of six b1 values;
* the centre sum j1 at its full range of 20 bits, the rounded half samples and
  the bilinear chroma sum;
* the sample of table 8-12 of ITU-T H.264 by quarter-sample position, the chroma
  sample, or 128 for a concealed partition without reference.

Chroma is weighted across each row first and then down, which gives exactly
the sum of the four corner weights of the standard. Each quarter-sample
position is the rounded mean of two samples, a sample that the table names
alone being taken twice, so one adder serves all sixteen positions.
``ids_mci_filt`` itself holds the stage valids and the step of each stage, and
distributes the window to the lanes.

The sequencer (``ids_mci_seq``) takes a window beat in the cycle that issues
the last step of the beat before it, or at once when that beat gave no output
row. A beat gives one step in the large build and, in the small build, one step
for each four-column chunk of each output row. Passes and partitions follow
each other without a gap, because the next partition is taken in the cycle of
the current partition's last beat. A bi-predicted 16x16 macroblock with
fractional vectors has 60 window beats, 48 of them with output rows, and takes
60 cycles in the large build and 204 in the small build.

Each lane reads a fixed position of the window, and no lane selects its own
columns. The lanes form slices, and each slice takes six window rows from the
row offset of its group and a run of columns from its first output column,
two columns further right for a horizontal luma fraction. Lane k of a slice
reads slice columns k to k + 2 and b1 column k. The slices of each build are
listed below.

=====  ======  ===============  =============================================
Build  Slices  Lanes per slice  First output column of a slice
=====  ======  ===============  =============================================
large  2       8                column 0 (slice 0), column 8 or, in a
                                two-row step, column 0 of the newer row
                                (slice 1)
small  1       4                4 x chunk, chunk 0 to 3
=====  ======  ===============  =============================================

A slice is shifted by the set bits of its first column ahead of the row
offset, so its column selection is one 2:1 stage for slice 1 of the large
build, two stages in the small build and one stage for the fraction. The bound
checker asserts that a step names no chunk past the window and that only the
large build splits its lanes over two rows. The lane is laid out as a block of
its own, and ``ids_mci_filt`` without its lanes as another (implementation
document, section 5.3).

4.10 Weighting lanes and prediction buffer
------------------------------------------

``ids_mci`` produces its prediction in steps of 16 samples in the large build
and 4 in the small build. Lane i of a step covers column chunk x lanes + i of
the partition, counted from the partition's first byte x in the buffer row.
In a narrow window of the large build, lanes 0 to 7 cover one row and lanes 8
to 15 the same columns of the next row. Buffer rows hold 16 bytes, with 16
luma rows followed by 8 chroma rows in which Cb and Cr alternate.

``ids_mci_wp`` turns the lane vector once on entry, so that every sample
reaches the column of its buffer byte, and turns the results back once into
the two row writes. Each column has its own weighting lane
(``ids_mci_wp_lane``) and its own bank of first-list samples, so no lane reads
or writes another column's byte. In the large build the columns of odd rows
are skewed by eight bytes, because the two lane halves of a narrow step fall on
adjacent rows with the same bytes and would otherwise meet in one bank. The
small build's four lanes always cover one 4-byte word of a row, so its columns
are fixed and the word is part of the bank address. The mapping is listed
below for row r and byte b.

.. list-table::
   :header-rows: 1

   * - Build
     - Column of (r, b)
     - Lane i of a step goes to column
     - First-list bank address
     - Banks
   * - large
     - (b + 8 x (r mod 2)) mod 16
     - (i + x + 8 x (r0 mod 2)) mod 16, r0 the row of lane 0
     - r
     - 16 of 24 x 8 bits
   * - small
     - b mod 4
     - i
     - 4 x r + b / 4
     - 4 of 96 x 8 bits

The rotation is a multiple of four bytes, because partitions start on a
multiple of four. Row port p carries the row of parity p, so the way back is
fixed wiring. Port p takes byte b from column (b + 8 x p) mod 16 in the large
build and from column b mod 4 in the small build, in whole 4-byte words.

A bi-predicted partition stores its first-list samples in the banks from the
first pipeline stage and weights them together with the second list. Passes
run list 0 luma and chroma before list 1, and a bound checker asserts that no
second-list read meets a first-list store of the same row. Every lane forms
two products, the first-list or single-list sample times w0 and the
second-list sample times w1, adds the rounding term 2^(s-1), shifts by s, adds
the offset and clips to 0 to 255. The shift s is logWD, plus one for
bi-prediction, and the offset is o0, or (o0 + o1 + 1) >> 1 for bi-prediction.
Explicit and implicit weights arrive in the same form, and default prediction
as w = 1 and logWD = 0, so the bi-predictive average is the same path. Cr
samples sit in the odd columns of a chroma row and take the Cr weights.

``ids_mci_buf`` holds two macroblock slots of these rows in 16 banks of
12 x 32 bits, each a 1R1W wrapper with registered read. Bank (q, w) holds the
4-byte word w of every row r with r mod 4 = q, at address 6 x slot + r / 4.
Partitions are whole words wide, so a row write never writes part of a word.
Port p writes only the quarters with q mod 2 = p, so the two rows of a cycle
never meet in one bank. A 4x4 block, luma or chroma, spans four rows from a
multiple of four, so one read address serves all 16 banks in the cycle. The
words a block takes are listed below.

.. list-table::
   :header-rows: 1

   * - Blocks
     - Rows
     - Words of each quarter
   * - luma 0 to 15, block (bx, by) in the standard's order
     - 4 x by to 4 x by + 3
     - bx
   * - Cb 16 to 19, Cr 20 to 23, block k of its component
     - 16 + 4 x (k / 2) to 16 + 4 x (k / 2) + 3
     - 2 x (k mod 2) and 2 x (k mod 2) + 1, even bytes for Cb and odd for Cr

The bank registers hold the block on offer to ``ids_pred_if``. The next block
is read when they are empty or their block is taken in the same cycle, so the
buffer sends one block a cycle while ``ids_ipr`` is ready. A slot is free again
once its last block is in the bank registers, and a row write never reaches
the slot being read.

4.11 Inverse transform datapath
-------------------------------

``ids_itq`` reads at most one residual buffer chunk per cycle in the large build
and one every fourth cycle in the small build. The chunk passes through the
scaling pipeline of ``ids_itq_scale`` and then through the 4x4 transform
(``ids_itq_idct4``), or through the 8x8 transform (``ids_itq_idct8``) for the
chunks of an 8x8 quadrant and for I_PCM samples. The Intra16x16 and chroma DC
values are held in ``ids_itq_scale`` and replace position 0 of the AC blocks
that follow them.

The scaling pipeline has five stages. The first applies the inverse scan and
selects each position's weight and normAdjust factor. The second and third
run the two steps of the luma and chroma DC transforms, which mix positions,
so they stay in ``ids_itq_scale`` itself. The last two stages are the scaling lanes
(``ids_itq_scale_lane``). A lane multiplies a level by its factor and holds
the product, then shifts it with rounding and saturates it to 16 bits, with
the range error raised for a level outside that range. The large build has
16 lanes. The small build has four, and lane l takes positions l, l + 4, l + 8
and l + 12 in the four beats of a block, so it holds four products. The
shift amounts are the same for every lane and follow the job through the
pipeline.

For the 4x4 kinds a lane is one raster position after the inverse scan, so
lane l takes entry l of one of the six 4x4 matrices. Chunk k of an 8x8
quadrant holds scan positions 4i + k, with i the lane, so a lane meets at
most eight matrix positions (four chunks, frame and field scan). Its weight is
selected among those entries of each 8x8 matrix, never among all 64.

The 8x8 transform gathers a quadrant in one of two collect buffers, in scan
order, and places it in raster order as it reads it. The row pass and the
column pass each run through one-dimensional 8-point transforms
(``ids_itq_idct8_1d``), two per pass in the large build and one in the small
build, each taking one row or column per cycle. Each computes e
(or h) and registers it, and forms f and g (or k and m) in the next cycle.
Each named value is saturated to 16 bits, and a value outside that range
raises the range error. I_PCM samples pass through both steps unchanged.
The row pass writes one of two row buffers, and the column pass rounds its
results and writes one of two output buffers, which are read as four 4x4
blocks. The 8x8 transform has no 4-point step. ``ids_itq_idct4`` transforms
a whole 4x4 block per cycle in two registered passes.

Each of the six buffers of the 8x8 transform is a module of its own, with its
write and read selection, and ``ids_itq_idct8`` keeps the pass control and
picks the read data of the buffer in use. The buffers are held in flip-flops
and read without a register. A collect buffer is written in scan order and
read in raster order, so no bank layout serves both, and each buffer is
1,024 bits or less, below the size at which the RAM wrapper uses a macro.
The wrapper's registered read would also add a cycle to each pass.

The modules instantiated more than once are listed below.

==========================  =====  =====  ====================================
Module                      Large  Small  Function
==========================  =====  =====  ====================================
``ids_itq_scale_lane``      16     4      scaling of one position per beat
``ids_itq_idct8_1d``        4      2      one row or column per cycle, in
                                          either pass
``ids_itq_idct8_coll``      2      2      collect buffer, 64 x 16 bits, read
                                          one or two raster rows per cycle
``ids_itq_idct8_rowbuf``    2      2      row pass results, 64 x 16 bits,
                                          read one or two columns per cycle
``ids_itq_idct8_outbuf``    2      2      rounded residuals, 64 x 11 bits,
                                          read one 4x4 block per cycle
==========================  =====  =====  ====================================

5. Pipeline and budgets
=======================

Between the front end and the back end sit the residual buffer (four macroblock
slots), the record FIFOs of ``ids_mbp`` and a two-slot prediction buffer in
``ids_mci``. The back end consumes every stream in macroblock order, and each
joining point asserts that the macroblock numbers agree.

The per-macroblock cycle budgets of the large build for a typical inter
macroblock of the throughput set are listed below. The small build has four times
the budget.

.. list-table::
   :header-rows: 1

   * - Stage
     - Budget (cycles)
     - Basis
   * - ``ids_cabac``
     - bins / 2
     - two bins per cycle, at least 1.5 on QP 22 I slices
   * - ``ids_cavlc``
     - coefficients + coded blocks + 10
     - one or two levels, total_zeros and a run_before, or two run_before
       per cycle, one cycle per coeff_token and per macroblock header element,
       both components of a short mvd in one cycle
   * - ``ids_mbp``
     - 40
     - one partition motion vector per cycle, 16 partitions, two lists
   * - ``ids_ref`` tag stage
     - 60
     - one 21-byte row or two 13-byte rows per cycle
   * - ``ids_mci``
     - 100
     - 16 pixels per cycle, 2 x (21 + 9) rows for a bi-predicted 16x16
   * - ``ids_itq``
     - 30
     - one 4x4 block per cycle, 27 blocks with the DC blocks
   * - ``ids_ipr``
     - 80
     - three-cycle recursion per intra 4x4 block, one block per cycle inter
   * - ``ids_dbf``
     - 60
     - 48 edge segments of four lines at one per cycle (56 for a frame
       macroblock under a field pair), three cycles to start
   * - ``ids_axi`` write-back
     - 24
     - 24 beats of 16 bytes

Partitions with equal motion are merged in ``ids_mbp``, so a skipped or direct B
macroblock whose quadrants share motion is fetched and interpolated as one 16x16
window per list. Read occupancy follows Little's law. Each outstanding read holds
its slot for about 204 cycles, so 8 slots carry about 23 bursts per 600-cycle
macroblock and 32 slots about 23 bursts per 150 cycles.

The read bursts per macroblock of the small build at full width are budgeted
below against those 23. Reference fills are what remains.

.. list-table::
   :header-rows: 1

   * - Reads
     - Bursts per macroblock
     - Basis
   * - Line store spill
     - 3.0
     - one burst per group: 1/2 (motion), 1/4 (entropy context), 1/4
       (samples), 2 per column (deblocking rows). An MBAFF pair counts as
       one column, so MBAFF pictures need half (1.5)
   * - Co-located records
     - 1.0 in B pictures
     - one 8-beat burst per macroblock record
   * - Byte stream
     - under 0.5
     - 256-byte bursts at QP 22
   * - Reference fills
     - about 18.5 in B pictures
     - what the 8 slots leave

The CABAC engine is the one loop that cannot be cut by a register. Its two-bin
step closes in one cycle. Both candidate contexts of the second bin sit in context
cache registers, the second bin is computed for both outcomes of the first with
rLPS taken for each range quadrant, a repeated context is forwarded, and only
context prefetch, binarization control and output are pipelined, following *A
160k-Gate H.264/AVC Decoder for HDTV* (CABAC section).

6. Memory system
================

6.1 AXI traffic
---------------

Every transaction is an INCR burst aligned to its own size, so no burst crosses a
4 KB boundary. The ID ranges, outstanding limits and ordering rules are part of
the interface specification.

6.2 Reference cache
-------------------

The cache sits in front of ``ids_mci``. It holds 64-byte lines of one picture
row and is set-associative, 32 KB or 8 KB. The set index is formed from the
picture row and the 64-byte column band with row bits folded in, so that a
power-of-two pitch does not send every row of a window to one set. Every valid
bit is cleared at the start of each picture, because the host reuses buffers.
The tag stage computes the partition-sized window (luma (w+5)x(h+5) with a
fractional vector, wxh without, chroma (w/2+1)x(h/2+1) on the interleaved
plane), clamps it to the picture, looks up one window row per cycle, allocates
miss entries and issues fills. A fill is one 4-beat burst per line, or one
8-beat burst for two missing lines side by side in one row when the left one is
128-byte aligned. Lines referenced by a pending request are locked until the
data stage has read them. The data stage works in request order and delivers one
row of up to 21 bytes, or two rows of up to 13 bytes, per cycle.

Tags and line state are divided into eight tag banks, selected by the two low
bits of the picture row and the low bit of the band. A bank (``ids_ref_tag_bank``)
holds the tag RAM, the valid, present and lock state and the replacement pointers
of its own sets. In each cycle it serves one lookup, with the allocation and the
lock in the looked-up set, one release, one fill completion and one presence
query. The tag and data stages reach a bank through one multiplexer per port,
selected by the bank bits of the line, and take its answers back the same way.

Requests of one kind never meet on a bank, so no bank arbitrates or stalls. The
four lines of a beat are rows y and y+1 of bands b and b+1, and they differ in
the two low row bits or in the low band bit. A field reference reads rows y and
y+2 of the frame, which also differ in those row bits. Where clamping at the
picture edge maps both rows onto one, the beat looks up that row once, and the
entry it leaves needs only that row. The lookup, release and presence query
multiplexers take the need bits of the beat or entry, so a line that is not
needed never takes a bank port. One beat is looked up at a time, a release
names the lines of one entry, which are the lines of one beat, and one fill
completes in a cycle. A lock and a release of one line in one cycle cancel in
the bank.

A line counts one lock for each entry that names it, up to 31. A beat waits in
the lookup stage while any way of a set it looks up is at that limit. The locks
it waits for belong to entries ahead of it in the data queue, which the data
stage releases without waiting for the tag stage, so the wait always ends. The
waiting beat holds no lock yet, and the lines it has already allocated stay out
of replacement because no other beat allocates until it leaves.

Data RAM banks are selected by the 16-byte word and the two low bits of the
picture row. Row parity alone would not do, because a field reference of an
MBAFF field macroblock reads rows y and y+2 in one cycle. With two row bits,
rows y and y+1 and rows y and y+2 always fall in different banks.

The data RAM is therefore sixteen banks of one 16-byte word each, four row banks
by four word banks. A bank holds word w of the lines whose row falls in its row
bank, 128 words deep in the large build and 32 in the small build. A beat reads
three words of each of its two rows, so six banks in one cycle, while a fill
writes one word a cycle through the second port. The small build keeps the
same sixteen banks of 4,096 bits and builds each one from three macro tiles,
as the large build does (section 6.7). A two-row beat needs at most two words
of each row, because its rows are at most 13 bytes wide, so the banks of two
different row banks that lie two words apart are never needed in one cycle.
Two such banks could share one macro of 64 words (eight banks and 16 tiles in
place of 48) if a two-row beat read only the words it needs. The data stage
reads three words of each row, so this pairing is not built.

6.3 Line stores and spill
-------------------------

``ids_mbp`` (motion and entropy neighbour context), ``ids_ipr`` and ``ids_dbf``
each keep a line store of the macroblock row above, one record per column. Each
is an ``ids_line_store`` with a column-addressed write and read, a read-ready
and a write-ready signal on which the unit stalls, and an ``ids_spill_if`` port
to ``ids_axi``. In the large build the store is an on-chip RAM of 256 columns and
both ready signals are high. In the small build it holds a window of 16 columns.
A picture of at most 16 columns uses the window as a plain RAM. A wider picture
spills, following the data-storage buffer of *A 160k-Gate H.264/AVC Decoder
for HDTV* (Fig. 22.3.5), as described below.

Every record the unit writes goes into a put queue of one burst's worth of
records and out through the spill engine to the spill region. The engine reads
the records back in write order into window slots the store has released, so the
window holds the row above from a little behind the unit's column to about 13
columns ahead of it. A unit that writes column c of a row never reads columns up
to c of the row above again, so each write releases one slot once the first row
is past. A read at a column not yet filled, or a write with a full put queue,
stalls the unit. The slot of a record follows from the fill position and the
reader's row and column, so the store needs no tags. The units keep the write
order exact. ``ids_mbp`` writes an empty entry into the entropy context store
for each pair that no slice covered, at the next slice start, and for each
pair left after the last slice, before the picture end passes (section 4.5).
Each empty entry waits for the record above it, because its write releases
that record's slot. ``ids_dbf_store`` compares full column numbers
for its same-column bypass. A slice that starts below the decoding position
(Interface Specification, section 10.2) is dropped by both entropy decoders,
which send its start but none
of its macroblocks. ``ids_mbp`` keeps the store's write position at such a
start and serves any request of the slice from the slice's own position.

The spill engine (``ids_axi_spill``) keeps per store the write, response, read
and fill positions of the current picture. It writes a full aligned group of
columns (16 beats) per burst, or one column at the end of a row, and issues the
AW only once the put queue holds the whole group. A record longer than one
burst (the 17-beat deblocking record) takes a column slot of 32 beats and
travels as two bursts, its first 16 beats and the rest, with no padding. The
second write burst follows the first in the same state machine, and the
column's write is acknowledged at the second B response. The second read burst
is issued once the first has returned, and only then does the read position
move on and the slot credit fall. It reads a group only after the
B response of its write, only into released slots, and writes a column of a row
only after the record of the row above in that column has come back, because
both share one place in the spill region. Each store has one read ID and one
write ID (0x18 + store), so a store has at most one burst in flight each way,
and the two bursts of a long record return in order.
The last row of a picture is not spilled. An AXI error on a spill burst is
flagged as ERR_AXI and the burst counts as done, so the picture completes. The
write-back completion waits for the engine to be idle, so no spill write
follows a status record.

The window must cover the unit's look-ahead plus one full read burst, or the
unit waits on reads it has not released slots for. The largest group is 4
columns and the look-ahead two columns, against 16 slots. In MBAFF pictures
the motion, entropy context and sample stores hold one record per pair column
and count pair rows. The ``ids_dbf`` store holds one record per pair column
and counts pair rows too.

The ``ids_ipr`` line store is one RAM of 512-bit words, one word per macroblock
column. A word holds the two bottom rows of the pair row above, before
deblocking: row 31 in bits 255 to 0 and row 30 in bits 511 to 256, each as 16
luma bytes followed by the 8 Cb and 8 Cr bytes of chroma rows 15 and 14. Row 30
is the last row of the top macroblock of a field pair, or the second last row of
the bottom macroblock of a frame pair. Progressive pictures use row 31 only, as
the last row of the macroblock above. A pair writes its word once its bottom
macroblock has drained, so both macroblocks of a pair read the same word. Each
macroblock reads its own column when it starts and, when intra, the next column
for the top-right samples. The top-left samples of the next pair are kept in
registers from the word read by this pair, because this pair overwrites that
word. Registers also hold the left pair's right column in picture rows (32 luma
and 16 chroma rows per component) and the right column and last row of the
current pair's top macroblock.

The ``ids_dbf`` line store (``ids_dbf_store``) is one ``ids_line_store`` of one
2,160-bit word per macroblock column, or per pair column in MBAFF. A word holds
the last eight luma rows and the last four rows of each chroma plane of the
macroblock or pair, in picture order, and the deblocking parameters of the
bottom block row of both macroblocks of the pair (the parameters of a
progressive macroblock twice). The field flag of the pair is part of those
parameters.

6.4 Co-located motion
---------------------

For every decoded picture ``ids_mbp`` writes one 128-byte record per macroblock to
the picture's motion buffer. The record keeps, per 4x4 block, the motion vector,
refIdxCol as the co-located picture used it and the slot and parity of the picture
referred to. Spatial direct needs refIdxCol equal to 0, which a slot number cannot
tell when a list holds one picture twice. Long-term status is taken from the
current DPB table by slot, because marking can change after the record was
written. B pictures read the record of RefPicList1[0] ahead of need. Buffered
records are tagged with their source slot and refetched when a later slice's
RefPicList1[0] differs, because slices of one picture may order their lists
differently.

In an MBAFF frame the co-located macroblock and its 4x4 row depend on the
frame or field mode of the current macroblock and of the co-located pair
(ITU-T H.264, table 8-8), so a direct macroblock reads both records of the
co-located pair. A frame macroblock over a field pair reads the field
macroblock whose parity is nearer in POC, rows 2b and 2b + 1 for a current
macroblock with bottom flag b, and doubles the vertical vector. A field
macroblock over a frame pair reads rows 0 and 2 of the top macroblock for its
upper half and of the bottom macroblock for its lower half, and halves the
vertical vector toward zero. Under direct_8x8_inference these are the
outer-column blocks of all four rows, which is why the record keeps all sixteen
blocks. The prefetcher keeps both records of a pair staged until a later pair
is needed, so the bottom macroblock reuses them without a refetch.

Two staging registers hand records to the engine. A staged record counts as
used once a later address is needed, or, while nothing is needed, once its
address has been needed; before the first need of a picture no record counts
as used, so the prefetched record of the first macroblock waits for it. While
a single record is needed and neither register holds it, both registers are
free, so a restart to a lower address, after a refetch or a dropped record,
always finds a register. A record already staged is dropped from the ring
instead of being staged twice, which keeps the two registers distinct for a
pair.

Temporal direct reads DistScaleFactor from a table that ``ids_mbp`` builds at
the start of each B slice, one entry a cycle. It holds 16 entries indexed by
frame refIdxL0, and in MBAFF slices 64 more indexed by parity and field
refIdxL0 and computed from field POCs (80 cycles in all). A field macroblock
maps the co-located reference to the field that the co-located block used, or,
over a frame pair, to the field of its own parity. Spatial direct compares the
stored vertical vector unscaled for colZeroFlag. Weighting in ``ids_mci``
follows the same rules: implicit weights use field POCs for field
macroblocks, and explicit weights are indexed by refIdx >> 1. Both units take
tx, the clipping of tb and td and the rounding of DistScaleFactor from one
definition in ``ids_pkg``. tx is a constant table of the 256 clipped values of
td, so neither unit divides.

6.5 Write-back
--------------

``ids_dbf`` releases a row segment only when no later edge can change it. A
segment is 16 bytes of one picture row, so a field pair leaves as 32 luma and
16 chroma rows with its two macroblocks interleaved. The rows of a pair
column leave in picture order, except beside a field pair, where the even
picture rows of the left pair leave before its odd rows (section 6.6). The
write-back buffer in ``ids_axi`` keeps one 64-byte slot per picture row in
flight (luma rows by y mod 64, chroma rows by y mod 32) and combines segments
of four adjacent macroblock columns into one burst, with WSTRB limited to the
picture width at the right edge. The segments of a row arrive in column
order, and at most 38 luma and 18 chroma rows are in flight in MBAFF, so the
buffer serves both frame kinds and either row order unchanged.

6.6 Deblocking
--------------

``ids_dbf`` filters macroblocks in decoding order, which in MBAFF is the top
and then the bottom macroblock of each pair, pairs in raster order.
Reconstructed blocks are written straight into a macroblock slot of the sample
banks, and the macroblock stays in its slot while it is filtered, while it is
the left macroblock or half of the left pair of the next one, and in MBAFF
while the top macroblock of a pair waits for the bottom one. Slot n holds
macroblock n mod 16 of the picture. Role pointers name the slots of the
current macroblock, of the pair's top macroblock and of the two left
macroblocks, and move when a macroblock starts, so no samples are copied. The
rows above are held in a top store loaded from the line store. Blocks hold a
macroblock's own rows, so the rows of a field macroblock are its field lines.

The banks hold row slices of four samples, and every bank has one read and one
write address per cycle. Sixteen ``ids_ram_1r1w`` banks of 128 words of 32
bits hold the slots, in two groups of eight, and eight flip-flop banks of six
words hold the top store. The bank of a slice follows from its block number
blk and its row in the block. A slot block is numbered {by[1], bx[1], by[0],
bx[0]} for luma and 16 + {component, block row, block column} for chroma. A
top store block is {t[2], column} for luma row t above and 8 + {component,
column} for chroma. The mapping is listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Slot banks
     - Top store banks
   * - Group
     - slot[1] in MBAFF, slot[0] otherwise
     - --
   * - Half
     - blk[1] xor blk[0]
     - blk[2] xor blk[0]
   * - Lane
     - {row[1] xor blk[2], row[0]}
     - {row[1] xor blk[1], row[0]}
   * - Word
     - slot without its group bit, then blk[4:1]
     - blk[3:1]

The group alternates between consecutive macroblocks, or pairs in MBAFF, so
the left macroblock or pair is always in the other group. The half is the
checkerboard of 4x4 blocks, so the two sides of an inner edge, and the rows of
the pair's top macroblock above the bottom frame macroblock, lie in opposite
halves. The lane is a one-to-one map of the four rows of a block, so the four
slices of an op that stay in one block take the four lanes of one half. An op
whose slices span two blocks of one column, the parity-grouped left-edge ops
(rows r, r + 2, r + 4 and r + 6) and the extra passes of the top edge, has
two slices in each half with different lanes. The xor with blk[2] puts the four
block columns of one picture row in four banks, so a row is read in one cycle.
A parity-grouped left-edge op could not be served within one group, because
its q rows take two lanes of each half while its p rows, four rows of one
block, take all four lanes of one half. This is why the left macroblock lives
in the other group. Chroma p3 and p2 of a field top edge, which the filter never
uses, point to the other field's rows so that the four slices take four banks.
The bound checker of ``ids_dbf`` asserts that no two requests meet one bank in
a cycle.

Every edge of a macroblock is cut into segments of four lines, and each
segment is one op in a fixed order: luma left edge, chroma left edges, luma
inner vertical edges, chroma inner vertical edges, luma top edge, luma inner
horizontal edges, chroma top edges, chroma inner horizontal edges. An op names
its p and q sides as four row slices of four samples, each a pointer to a
block and a row. The pipeline decodes the op, computes the boundary strength
and thresholds, reads the slices, filters them in two stages and writes the
slices back whole, with the unchanged samples as read. The registered read of
the banks serves as the register of the read stage, so an op writes its
slices three cycles after its read, and ops that share slices are at least
four cycles apart. The large build filters four lines per cycle and the small
build two, so an op takes one or two cycles. In the small build an op is read
once, its first two lines wait in registers, and its slices are written after
the second two. A slice is written only when one of its lines is filtered.
The left-edge ops of a picture's first column read nothing, because the left
slot may be stale there, and write nothing, because their bS is 0.

The op pointers carry the MBAFF geometry of ITU-T H.264, clause 8.7.1 and
table 6-4:

* A left edge between pairs of the same kind maps rows one to one. Beside a
  field pair the lines of a frame macroblock are taken by parity, so that all
  four lines of an op have their p samples in one field macroblock. A field
  macroblock beside a frame pair takes its p samples from alternate rows of
  the left frame macroblocks.
* The top edge of a frame macroblock under a field pair is filtered twice,
  once per field, with the q rows of that parity and the p rows of the field
  macroblock above. These are the two extra passes of four luma and four
  chroma ops.
* The top edge of a field macroblock uses the rows of its own parity above,
  from the top field macroblock of a field pair above or from the bottom frame
  macroblock of a frame pair above. The bottom macroblock of a frame pair
  filters its top edge against the slot of the top macroblock.

Boundary strength follows clause 8.7.2.1. Across a macroblock edge between a
frame and a field macroblock (mixedModeEdgeFlag) a macroblock without intra
prediction or coefficients gets bS 1 without a motion test. bS 4 needs a
vertical edge or frame macroblocks on both sides, so a horizontal macroblock
edge of a field macroblock gets 3. The vertical motion limit of field
macroblocks is 4 in quarter frame samples, which is 2 in the field vectors
the unit receives. References are compared as pictures: slot and parity, so
that the two fields of one frame differ. Left-edge lines get their own bS,
because beside a pair of the other kind each line has its own p block. Chroma
line k of the left edge takes the bS of luma row 2k in a field macroblock
beside a frame pair and of luma row 4 x (k / 2) + (k mod 2) otherwise.
qPav and the indices of clause 8.7.2.2 use the QP of the p macroblock of each
op, which with the parity grouping is one macroblock per op.
disable_deblocking_filter_idc 2 tests the slice of the left pair or the
macroblock above.

The left macroblock or pair leaves once the current one has filtered its left
edges, except the last three luma rows and the last chroma row (six and two in
MBAFF), which leave from the top store once the next row has filtered its top
edges. Beside a frame pair the upper half of the left pair is final after the
top macroblock and leaves then, and the rest after the bottom one. Beside a
field pair each macroblock filters the left pair's picture rows of its own
parity, so the top macroblock sends the even rows and the bottom one the odd
rows, each in a pass over every second row. Rows are read through the bank
ports, one picture row of four slices per cycle. The luma rows of the left
macroblock leave once the luma left edge is written, while the chroma left
edge ops still read the left group, so no left row is read in a cycle in which
a left edge op is in its decode stage. The luma rows above leave once the luma
top edge is written, and give way to the chroma top edge ops that read the top
store under the same rule. In the small build the second line group of an op
filters the data held in the bank outputs, which the same rule keeps
unchanged.
When the current macroblock writes the left pair to the line store, its pass
goes on to the last rows, and the eight luma and four chroma rows of the line
store word are collected in a word register on the way. Beside a field pair
both passes run to the last row of their parity and collect the word together,
the even rows in the top macroblock and the odd rows in the bottom one, which
then writes it. No other row enters the word register between the two. In a
one-column picture that word holds the rows above the current macroblock
itself, so the top store is loaded again from the word register once it is
written, and the horizontal edges wait for it.

The sequence handles four hazards. Role pointers move only when a macroblock
starts, after every op and row read of the previous macroblock has completed,
so no role changes under an edge still being filtered. Up to three
macroblocks are received ahead of the one in the filter. The blocks of the
next macroblock, or of the next pair in MBAFF, go to the other group, and a
block that meets a write-back in the half of its group waits for the next
cycle. Slots in use, from the left pair to the last macroblock received, span
at most seven of the sixteen. A bank holds its read data only until the next
read, so a row is taken from the bank outputs in the cycle after its read and
is read only when the output queue has room, and the rows above are not read
while an op that reads them is in its read stage.

The cycles per macroblock measured by ``make test-dbf-large`` and ``make
test-dbf-small`` on this revision without stalls are listed below, against
budgets of 60 and 240. The all-field stream is held against the budget by
its trace case (``mbaff_field_budget``), which fails above it.

.. list-table::
   :header-rows: 1

   * - Picture
     - Large build
     - Small build
   * - progressive, 256 x 2 (small build 16 x 2) macroblocks, random
       parameters
     - 53.1
     - 102.6
   * - progressive x264 stream, 11 x 9 macroblocks
     - 53.5
     - 101.5
   * - MBAFF x264 streams, 8 x 4 to 10 x 6 macroblocks
     - 54.5 to 56.3
     - 102.2 to 104.8
   * - MBAFF x264 stream of 10 x 6 macroblocks, every pair coded as fields
     - 54.5
     - 102.2

A one-column picture takes longer (73.8 and 113.5 cycles for the 1 x 4
picture of the random set), because its horizontal edges wait for the word
register. The left pair of a field pair is split between the two passes
because a bottom macroblock that passed all 48 rows of the left pair and the 8
rows above at one row per cycle would add about six cycles per macroblock to
the all-field stream in the large build.

6.7 On-chip arrays
------------------

Every RAM is an instance of ``ids_ram_1r1w`` (one read and one write port) or
``ids_ram_1rw`` (one port). FIFOs and the buffers that are read or written in
several places in one cycle are register arrays outside the wrappers, and
those over 2,048 bits are listed at the end of this section. For the ASAP7
implementation the 1R1W wrapper builds an array of 4,096 bits or more from a
grid of the platform's fakeregfile macros (one read and one write port), and
the 1RW wrapper builds an array over 4,096 bits from fakeram macros (one port,
no write mask). The wrapper picks the macro shape whose grid costs the least
floorplan area, and smaller arrays stay in flip-flops. Every instance is a
1R1W wrapper and its macro has the same two ports, so no unit arbitrates
between a write and a read of one array. Both ports can meet on one address,
and the read then returns the old word. The read data is held until the next
read, which the deblocking banks rely on (section 6.6), so a memory that
replaces a macro must hold it too.

The wrapper instances of both builds are listed below. Count is the number of
instances of the same shape, Bits the size of one instance and Macros the macro
total of all of them. The counts follow from the wrapper's rule. The
synthesized units hold exactly these macros (``make synth``), except the large
build's ``ids_bsr``, whose netlist is older than the 4,096-bit threshold
(implementation document, section 3), and ``ids_dbf`` of both builds, whose
netlists predate its sample banks.

=====  =======  =============================================  =====  =====  =====  =======  ==================  ======
Build  Unit     Instance                                       Count  Depth  Width  Bits     Macro               Macros
=====  =======  =============================================  =====  =====  =====  =======  ==================  ======
large  ids_bsr  ``u_dma.u_buffer``                             1      32     128    4,096    fakeregfile_32x46   3
large  ids_mbp  ``u_nbctx.u_line``                             1      256    370    94,720   fakeregfile_128x64  12
large  ids_mbp  ``u_mvp.u_nbr.u_line``                         1      256    646    165,376  fakeregfile_128x64  22
large  ids_mbp  ``u_mvp.u_direct.u_dsf``                       1      128    12     1,536    flip-flops          --
large  ids_mbp  ``u_colr.u_ram``                               1      64     128    8,192    fakeregfile_64x64   2
large  ids_itq  ``u_buf.u_ram``                                1      108    256    27,648   fakeregfile_128x64  4
large  ids_ref  ``u_tag.g_bank[b].u_bank.u_tag_ram``           8      16     96     1,536    flip-flops          --
large  ids_ref  ``u_data.u_queue.u_ram``                       1      128    61     7,808    fakeregfile_128x64  1
large  ids_ref  ``u_data.g_row_bank[r].g_word_bank[w].u_ram``  16     128    128    16,384   fakeregfile_128x64  32
large  ids_mci  ``u_wgt.g_list[l].u_table``                    2      32     116    3,712    flip-flops          --
large  ids_mci  ``u_wp.g_bank[c].u_bank``                      16     24     8      192      flip-flops          --
large  ids_mci  ``u_buf.g_quarter[q].g_word[w].u_bank``        16     12     32     384      flip-flops          --
large  ids_ipr  ``u_line``                                     1      256    512    131,072  fakeregfile_128x64  16
large  ids_dbf  ``u_buf.g_bank[b].u_ram``                      16     128    32     4,096    fakeregfile_128x64  16
large  ids_dbf  ``u_store.u_line``                             1      256    2160   552,960  fakeregfile_128x64  68
large  ids_axi  ``u_wb.u_rows``                                1      384    128    49,152   fakeregfile_128x64  6
small  ids_bsr  ``u_dma.u_buffer``                             1      32     128    4,096    fakeregfile_32x46   3
small  ids_mbp  ``u_nbctx.u_line``                             1      16     370    5,920    fakeregfile_32x46   9
small  ids_mbp  ``u_mvp.u_nbr.u_line``                         1      16     646    10,336   fakeregfile_32x46   15
small  ids_mbp  ``u_mvp.u_direct.u_dsf``                       1      128    12     1,536    flip-flops          --
small  ids_mbp  ``u_colr.u_ram``                               1      16     128    2,048    flip-flops          --
small  ids_itq  ``u_buf.u_ram``                                1      108    256    27,648   fakeregfile_128x64  4
small  ids_ref  ``u_tag.g_bank[b].u_bank.u_tag_ram``           8      4      96     384      flip-flops          --
small  ids_ref  ``u_data.u_queue.u_ram``                       1      32     53     1,696    flip-flops          --
small  ids_ref  ``u_data.g_row_bank[r].g_word_bank[w].u_ram``  16     32     128    4,096    fakeregfile_32x46   48
small  ids_mci  ``u_wgt.g_list[l].u_table``                    2      32     116    3,712    flip-flops          --
small  ids_mci  ``u_wp.g_bank[c].u_bank``                      4      96     8      768      flip-flops          --
small  ids_mci  ``u_buf.g_quarter[q].g_word[w].u_bank``        16     12     32     384      flip-flops          --
small  ids_ipr  ``u_line``                                     1      16     512    8,192    fakeregfile_32x46   12
small  ids_dbf  ``u_buf.g_bank[b].u_ram``                      16     128    32     4,096    fakeregfile_128x64  16
small  ids_dbf  ``u_store.u_line``                             1      16     2160   34,560   fakeregfile_32x46   47
small  ids_axi  ``u_wb.u_rows``                                1      384    128    49,152   fakeregfile_128x64  6
=====  =======  =============================================  =====  =====  =====  =======  ==================  ======

Arrays of more than 2,048 bits that are held in flip-flops are listed below,
with the reason each one is not a macro. They were found by elaborating each
build with Yosys (``read_slang`` and ``proc``, the macro path defined) and
listing every register and memory over 2,048 bits, and each was then read in
the RTL. Instances are named inside their unit, except the DPB table of the
picture interface, which ``ids_cmd`` writes. An ``ids_fifo`` presents its head
entry in the cycle it becomes valid, which a macro's registered read would
delay by one cycle, so every FIFO below stays in flip-flops for that reason.

.. list-table::
   :header-rows: 1

   * - Unit
     - Instance
     - Build
     - Depth x width
     - Bits
     - Reason
   * - ``ids_cmd``
     - ``fetch_dpb``
     - both
     - 17 x 204
     - 3,468
     - DPB table of the next picture, copied whole into ``pic.dpb`` when the
       picture starts
   * - ``ids_top``
     - ``pic.dpb``
     - both
     - 17 x 204
     - 3,468
     - DPB table of the current picture, read at independent slots in one
       cycle by ``ids_bsr``, ``ids_mbp``, ``ids_ref`` and ``ids_axi``
   * - ``ids_axi``
     - ``u_wr.g_source[s].u_data``, four instances
     - both
     - 16 x 144
     - 2,304 each
     - write data FIFO of each write source
   * - ``ids_itq``
     - ``u_blk_fifo``
     - both
     - 12 x 177
     - 2,124
     - FIFO of transformed 4x4 blocks
   * - ``ids_mbp``
     - ``u_tok_fifo``
     - both
     - 2 x 1,563
     - 3,126
     - FIFO of syntax tokens
   * - ``ids_mbp``
     - ``u_colw.u_queue``
     - both
     - 2 x 1,041
     - 2,082
     - FIFO of co-located motion records to write
   * - ``ids_mbp``
     - ``u_out.u_dbf_fifo``
     - both
     - 2 x 1,167
     - 2,334
     - FIFO of deblocking records
   * - ``ids_mbp``
     - ``u_out.u_mci_fifo``
     - both
     - 16 x 136
     - 2,176
     - FIFO of motion partitions
   * - ``ids_mci``
     - ``u_wgt.g_list[l].u_table``, two instances
     - both
     - 32 x 116
     - 3,712 each
     - 1R1W wrapper under 4,096 bits (flip-flop path)
   * - ``ids_dbf``
     - ``u_store.u_line.g_window.fill_asm``
     - small
     - 1 x 2,176
     - 2,176
     - one spilled record, assembled from its 17 read beats before it is
       written to the window RAM
   * - ``ids_dbf``
     - ``u_store.u_line.g_window.u_put``
     - small
     - 1 x 2,176
     - 2,176
     - one-record FIFO of a record waiting to be spilled

The top store of ``ids_dbf`` (``u_buf.top_mem``, eight banks of 6 x 32 bits,
1,536 bits in all) and its line store word register (``u_store.word_rows``,
1,536 bits) are below that size and stay in flip-flops.

7. Errors and concealment
=========================

The entropy decoders detect truncated slice data, illegal syntax (values out of
range, invalid codes, ref_idx beyond the active list), a macroblock count past
the picture, a CABAC read past the RBSP stop bit and a CABAC end_of_slice_flag
before the byte of the stop bit. cabac_zero_words and trailing zero bytes after
the stop bit are legal and ignored. The start code scan ends a NAL unit at the
next 0x000000 as well as at 0x000001 and drops the bytes up to the next start
code prefix, so slice data cut by a run of zero bytes ends there. In each
error case the slice is closed and flagged, and ``ids_mbp`` conceals its
remaining macroblocks up to the next slice's first macroblock or the end of
the picture. Macroblocks that no slice
covered are concealed the same way. A slice whose first macroblock lies below
the decoding position is dropped and flagged. The position is the first
macroblock of the last slice taken or the macroblock after the last one decoded,
whichever is later. Each entropy decoder moves it to the first macroblock of
every slice it takes, even one that then fails there, because ``ids_mbp``
conceals from that address on and would drop a later slice that starts below it.
The entropy decoder does not parse such a slice, because residual slots
committed for macroblocks that ``ids_mbp`` discards would never be read and
would fill the residual buffer. Both entropy decoders implement this rule. They
send the slice-start record alone, and ``ids_mbp`` drops the slice and flags
SLICE_DROP.

A concealed macroblock is decoded as an inter macroblock with zero motion and no
residual, from the nearest reference (smallest POC distance, ties to the lower
slot). Without any reference it is mid-grey. It takes part in deblocking as a
skipped inter macroblock. Its QP is the QPY of the last macroblock decoded in the
last slice taken, or that slice's SliceQPY when none was decoded, and ahead of
the first slice taken it is pic_init_qp. ``ids_mbp`` marks each concealment job
with whether its slice has decoded a macroblock yet, and its QP stage picks the
running QP or the slice context's QP from that mark. In MBAFF it keeps its pair's field flag
when the other macroblock of the pair was decoded.

A reference list entry inside the active list that holds no picture, which legal
syntax can reach after a lost reference, is filled with the concealment reference
and flagged, so reads stay inside a DPB buffer. A P or B slice with no reference
at all is marked in its slice header (``no_reference``). The entropy decoders
send its slice start without parsing it, and ``ids_mbp`` takes it as a slice
closed by an error, so it conceals the slice without flagging MB_COUNT.

Values that leave the standard's ranges are saturated at the range limit and
flagged. The saturation points are fixed, so the reference model and the RTL
agree on corrupt data. They are the scaled coefficients d, the values e, f, g
and h of the 4x4 inverse transform, every intermediate of both passes of the 8x8
inverse transform, and f and dc of the luma and chroma DC transforms. Each is
limited to -32768 to 32767. Stream reads past the buffer return zero and flag
truncation. AXI error responses are counted and flagged, and decoding continues.
Every loop is bounded, so a picture always completes.

8. Datapath sizing
==================

Widths follow the standard's ranges. Coefficients and the intermediate values of
the 4x4 and 8x8 inverse transforms are 16-bit signed, the six-tap intermediate of
the centre half-sample position is kept at its full range, and the weighted
prediction rounding is sized for the largest weight and offset. Bound checker
modules assert that no value leaves its range without the range error being
flagged, that the CABAC range stays within 256 to 510 with the offset below it,
that every macroblock of a slice retires exactly once in decode order, and that
every reference read lands inside a DPB slot's buffer.
