====================================
Idstein-AVCD Design Review Findings
====================================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan added five cases. The
changes made to the architecture after that were reviewed the same way, from the
architecture document and the interface specification alone (section 4). Each
finding below gives the failing case, its severity, the fix taken into the
architecture (or the reason for none) and the test or run that covers it. The
status column says whether that test runs today.

2. Findings of the first review
===============================

The first review's findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - 1
     - Two serial regular CABAC bins take about 3.4 ns against the 3.0 ns
       clock, and splitting the loop gives at most one bin per cycle.
     - high
     - The range, offset and context loop closes in one cycle, bin 2 is
       computed for both outcomes of bin 1 with rLPS per range quadrant, and
       only prefetch and output are pipelined.
     - ``make synth-unit`` on ``ids_cabac_engine``, bins per cycle on
       QP 22 I slices in ``test-cabac``
     - run, both met
   * - 2
     - The co-located record holds a slot number, so spatial direct cannot
       tell refIdxCol 0 when a list holds one frame twice, and a stored
       long-term flag goes stale after MMCO 3.
     - high
     - Store refIdxCol per block and take long-term status from the current
       DPB table by slot.
     - ``test-mbp`` (refIdxCol and slot per block), ``streams-check`` case
       ``mmco3_temporal``, top-level ``sg-mmco3-temporal``
     - run in CI (unit test, model check and the top-level full set)
   * - 3
     - A freed reference buffer is rewritten while its old lines sit in the
       reference cache, and the next picture hits them.
     - high
     - Clear every valid bit at each picture start.
     - ``test-top`` case ``rotate-long``
     - run, passes
   * - 4
     - An error inside a macroblock after its motion went downstream shifts
       every later prediction, and a concealed bottom field macroblock
       leaves rows unwritten.
     - high
     - Commit a macroblock only when it decodes without error, and a
       concealed macroblock keeps its pair's field flag.
     - ``test-cavlc`` damaged slices, ``streams-check`` cases
       ``trunc_residual`` and ``trunc_mvd``, top-level ``sg-trunc-*``
     - run; the MBAFF bottom-macroblock case is not built
   * - 5
     - mb_qp_delta to QP 51 and a level of 10 overflow the 16-bit transform
       range with legal syntax.
     - high
     - Saturate at the standard's range, flag a range error, assert only
       that no value leaves its range unflagged, and saturate the same way in
       the model.
     - ``test-itq`` range phase against the model, ``streams-check`` cases
       ``qp51_overflow`` and ``qp51_limit``
     - run, passes
   * - 6
     - A DPB table read that returns DECERR gives zero addresses and the
       picture is written from address 0. Out-of-limit fields break the same
       rule.
     - high
     - ``ids_cmd`` validates everything fetched before the first write and
       rejects the picture with no pixel or motion write.
     - ``test-top`` cases ``reject`` and ``reject-small``,
       ``test-unit-cmd``
     - run, passes
   * - 7
     - A reset in the middle of a W burst, a fill returning after reset on a
       reused ID, and a stale B response all corrupt the next picture.
     - high
     - The hardware reset is the AXI interface reset. The soft reset
       quiesces the port before resetting the decoding state.
     - ``test-top`` cases ``reset-hard`` and ``reset-soft``,
       ``test-unit-axi`` quiesce under traffic
     - run, passes
   * - 8
     - Direct and skipped B macroblocks arrive as four bi-predicted 8x8
       partitions and overrun the reference and interpolation budgets.
     - high
     - Merge partitions with equal motion before ``ids_ref``, and take two
       rows of a narrow window per cycle.
     - ``perf-large-qp22``, ``-qp26`` and ``-qp30`` (``make test-top-later``)
     - run in CI (later set), target met
   * - 9
     - Eight outstanding reads at 200 cycles carry about 1,500 bytes per
       600-cycle macroblock, short of a bi-predicted macroblock's needs.
     - high
     - Long bursts for sequential traffic, a reserved read slot only while
       its class has a request, and a cache set index that keeps the column
       band resident. The size and the targets stand.
     - ``test-ref-small`` throughput case, ``perf-small-qp*``,
       ``perf-small-1920-qp*``
     - run; the unit test's bi-predicted case misses (632 cycles and 1,490
       bytes per macroblock), the top-level streams meet both targets
   * - 10
     - Sets indexed by address bits with a 2048-byte pitch send every row
       of a column band to one set.
     - high
     - Set index from the picture row and column band with row bits folded
       in.
     - ``test-top`` cases ``pow2-large`` and ``pow2-small``
     - run, passes
   * - 11
     - The descriptor ring holds one usable entry because the next
       descriptor needs the marking of the current picture, and set-up of
       about 2,000 cycles dominates small pictures.
     - medium
     - The host reads each first slice header as far as
       dec_ref_pic_marking, and the throughput set uses pictures of at least
       900 macroblocks.
     - ``test-top`` case ``queue4``, status record checked for every
       picture
     - run, passes
   * - 12
     - A frame macroblock over a field co-located pair reads 4x4 rows 1 and
       2, which a corner-only record lacks.
     - high
     - The record keeps all sixteen blocks, and a direct macroblock of an
       MBAFF frame reads both records of the co-located pair and selects the
       block by table 8-8 of the standard.
     - ``test-mbp``: random MBAFF B pictures with pairs mixing frame and
       field against the unit model, and the x264 traces
       ``mbaff_b_spatial``, ``mbaff_b_temporal`` and
       ``mbaff_b_temporal_cavlc``; MBAFF B streams of ``model-check``;
       top-level ``mbaff-colocated-rows`` and ``mbaff-colocated-spatial``
     - unit tests run and pass; the top-level tests wait for MBAFF in
       ``ids_dbf``
   * - 13
     - Two field references of one frame compare equal by slot, giving bS 0
       where the standard gives 1.
     - high
     - The reference identity for deblocking is slot and parity.
     - ``test-dbf`` trace case ``mbaff_cavlc_p``, whose field macroblocks
       hold inner edges that only the parity decides, top-level ``mbaff``
       and ``mbaff-small``
     - run, passes in ``test-dbf``, ``mbaff``, ``mbaff-small`` and
       ``mbaff-dbf-parity``
   * - 14
     - Eight read slots run at about 89% occupancy on the small build.
     - high
     - Little's-law budget, long bursts for spill and co-located records,
       one 128-byte fill when both lines of a row miss.
     - read occupancy printed by every ``test-top`` case, spill reads
       against reference fills in ``spill-refs-2048``
     - run, reported; mean occupancy 4.5 to 5.6 of 8 on the small
       build's throughput streams (``make test-top-later``); co-located
       records still move one macroblock per burst

3. Cases of the second review
=============================

The second review's cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - S1
     - The DPB holds one reference while num_ref_idx_l0_active is 2, and a
       macroblock codes ref_idx 1. The entry has no slot, so the fetch reads
       a stale or current buffer.
     - high
     - ``ids_bsr`` fills each empty active entry with the concealment
       reference and flags it. A P or B slice without any reference is
       closed as an error and concealed.
     - ``test-bsr`` random DPB tables, ``streams-check`` cases
       ``missing_ref`` and ``no_reference``
     - run, passes
   * - S2
     - Two-row reads of a field reference hit rows y and y+2, which share
       banks when banks are selected by row parity.
     - high
     - Banks selected by the two low bits of the picture row.
     - ``test-ref-large`` and ``test-ref-small`` MBAFF field windows
     - run, passes
   * - S3
     - Co-located records prefetched for one slice's RefPicList1[0] are
       used by the next slice, whose list names another picture.
     - high
     - Buffered records carry their source slot and are refetched when it
       differs.
     - ``test-mbp`` co-located refetch, ``streams-check`` case
       ``listmod_temporal``, top-level ``sg-listmod-temporal``
     - run in CI (unit test, model check and the top-level full set)
   * - S4
     - cabac_zero_words after the stop bit make end_of_slice disagree with
       the end of the NAL unit, so a good slice is flagged and its last
       macroblock concealed.
     - medium
     - The stop bit is located ignoring trailing zero bytes and
       cabac_zero_words, and end_of_slice is compared with it.
     - ``test-bsr`` directed case, ``streams-check`` case
       ``cabac_zero_words``, top-level ``sg-cabac-zero-words``
     - run in CI (unit test, model check and the top-level full set)
   * - S5
     - A frame macroblock beside a field neighbour with ref_idx 1 needs
       "ref_idx greater than 1" for its CABAC context, which a single stored
       bit cannot give.
     - high
     - The neighbour context keeps both comparisons and resolves the
       condition for the current macroblock.
     - ``test-mbp`` MBAFF neighbour context against its model
     - run; the top-level MBAFF tests pass

4. Review of later changes
==========================

The later changes are the row spill engine of the small build (windowed line
stores, spill in ``ids_axi``, two-burst deblocking records, reads only after
the B response, region layout), the MBAFF deblocking order and pair handling,
the CAVLC residual pipeline, the co-located staging rule in ``ids_mbp``, the
slice-drop rule of both entropy decoders and the bad-input rules of the
Interface Specification, section 10. Their findings are listed below. Each
failing case names the test that shows it, the picture in decode order and
what was expected against what was seen. Row L5 records a later change of
the gap-entry rule of the entropy context store, whose failing case came from
a unit test run. Row L6 records a later change of the slice bank release
rule of ``ids_mci``, whose failing case came from a proof. Neither change has
had a separate review.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - L1
     - In a small build picture wider than 16 columns a slice that must be
       dropped, because its first macroblock is not beyond the last decoded
       one, still writes one record into the entropy neighbour context store,
       at the column of its own first macroblock or pair, and the store's
       write order breaks. ``dmg-wide-cavlc-4``, picture 2 (B, 20x4): slice
       0 decodes to macroblock 28 and fails in 29, slice 1 starts at 20 and
       is dropped, and the store gets column 0 where column 9 is due.
       ``dmg-mbaff-cabac-3``, picture 1 (P, 20x3 pairs): slice 1 is moved to
       pair 8 and dropped, and the store gets pair column 8 where column 0
       of pair row 1 is due. ``dmg-wide-cabac-3``, picture 3 (B): the second
       copy of slice 1 is dropped. It starts in column 0 of row 1 while
       column 0 of row 2 is due, which the write-order check cannot tell
       apart, and the store's spill credit exceeds its 16-slot window. The
       line store checkers stop each run. The same three streams decode
       correctly on the large build.
     - high
     - The entropy neighbour context in ``ids_mbp`` keeps its store
       position at a slice start behind it, so a dropped slice writes
       nothing. Gap entries also wait for the record above, because each
       one releases that record's window slot.
     - ``dmg-wide-cavlc-4``, ``dmg-wide-cabac-3``, ``dmg-mbaff-cabac-3``,
       and the same streams on the large build (``-large``)
     - run, all pass
   * - L2
     - A slice whose first_mb_in_slice lies outside the picture (80 to 159
       in a 20x4 picture, 60 to 119 pairs in a 20x6 MBAFF picture, or
       2 to the power 16 macroblocks past its own address) is dropped and
       its macroblocks are concealed as they should be, but the picture is
       flagged SYNTAX where the Interface Specification, section 10.2, gives
       SLICE_DROP. ``dmg-wide-outside``, picture 1: ERR_FLAGS 0x006 against
       0x104, and after nine pictures ERR_COUNT1 reads 6 and ERR_COUNT8 0
       against 0 and 6. Frames, CONCEALED and SLICE_COUNT match.
     - low
     - The specification stands. ``ids_bsr`` flags SLICE_DROP for a
       first_mb_in_slice outside the picture.
     - ``dmg-wide-outside`` (small build), ``dmg-mbaff-outside`` (large
       build), ``test-bsr``
     - run, all pass
   * - L3
     - The read budget of the small build at full width gives the line
       store spill 2.0 bursts per macroblock, but its own basis (1/2 + 1/4 +
       1/4 + 2) sums to 3.0 in a progressive picture. The measured traffic
       agrees with 3.0: 528 bytes read and 528 written per column (the
       record slots of the Interface Specification, section 6.7), which over
       seven of the eight rows of a 1920x128 picture is 924 bytes per
       macroblock.
     - low
     - The architecture document gives 3.0, and 1.5 for MBAFF pictures. The
       share left for reference fills (about 19) already followed from 3.0.
     - ``perf-small-1920-qp26`` (spill bytes per macroblock)
     - run, 924.0 bytes per macroblock
   * - L4
     - The reference model keeps a CABAC macroblock whose decoding read past
       the end of the NAL unit, and reports the error in the macroblock
       after it. The Interface Specification, section 10.2, conceals the
       macroblock in which the error was found, and the block does so.
       ``dmg-retry-cabac``, picture 1 (P, 20x4): a copy of slice 1 cut after
       its header (one byte of slice data, shorter than the arithmetic
       decoder's 9-bit start) precedes the intact slice 1. The block flags
       TRUNC, keeps nothing of the cut copy and decodes the intact slice
       (ERR_FLAGS 0x001, CONCEALED 0, SLICE_COUNT 4). The
       model keeps macroblock 20, drops the intact slice as not beyond it
       and conceals 39 macroblocks (0x101, 39, 3).
     - medium
     - Fixed in the model: the read past the stop bit is tested after the
       mb_skip_flag, the macroblock layer and the end_of_slice_flag, before
       the macroblock counts as decoded.
     - ``dmg-retry-cabac``, with ``dmg-retry-cavlc`` and ``dmg-retry-mbaff``
       running the same damage under CAVLC
     - run, ``dmg-retry-cabac`` and ``dmg-cabac-flip`` pass
   * - L5
     - The entropy context store of ``ids_mbp`` took empty entries for
       uncovered pairs and for pairs after the last slice only in spilling
       pictures of the small build, so narrow pictures and the large build
       ran a second rule that no spilling test exercised. On an earlier
       revision, with the entries enabled in narrow pictures as well, the
       small ``test-mbp`` run (seeds 3 and 7) stopped in a damaged picture
       with every macroblock out and one partition marker missing. The
       stall does not recur on this revision and its cause was not found.
     - medium
     - One rule for every width in both builds: every uncovered pair and
       every pair after the last slice takes an empty entry, written while
       the slice start or the picture end is held. The Architecture
       document, section 4.5, gives the argument that the entries cannot
       hold back a slice start, the picture end or a marker.
     - ``test-mbp`` damage runs (seed 7 on narrow and seed 8 on spilling
       pictures of the small build, seed 9 on the large build), with the
       ``dmg-*``, ``trunc-*``, ``spill-err-*``, ``sg-*`` and ``mbaff*`` rows
       of both builds
     - run, all pass
   * - L6
     - ``ids_mci`` released the bank of an I slice at its header and let a
       record of the newer live bank end the older slice. After a gap or a
       dropped slice behind an I slice, concealed records of that slice
       could still be queued when ``ids_bsr`` wrote the slice two on into
       the same bank. Slice 0 is I in bank 0, slices 1, 2 and 3 are P in
       banks 1, 0 and 1. A concealed record of slice 0 arrives in the cycle
       of the header of slice 2, so it ends slice 1 and bank 1 is released.
       ``ids_bsr`` writes slice 3 into bank 1, and the next partition of
       slice 1 reads the weights and POCs of slice 3.
     - high
     - ``ids_mci`` releases a bank only at the marker of its slice or the
       last marker of the picture, for every slice type (Architecture
       document, section 4.2).
     - ``formal-mci_bank-clean``, ``formal-mci_bank-damaged``,
       ``test-mci-large``, ``test-mci-small`` (damaged phases), with the
       ``dmg-*``, ``sg-conceal-*``, ``sg-trunc-*`` and
       ``sg-cabac-slice-drop`` rows
     - run, all pass

5. Review of the cache banks and the gap-entry rule
===================================================

The small build's cache banks in macro tiles, the 1R1W wrapper threshold of
4,096 bits, the gap-entry rule for every picture width and the shared
temporal scaling table were reviewed from the architecture, implementation and
interface documents alone. The findings are listed below. R1 concerns a rule
older than these changes, which the review of the gap-entry rule brought out.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1
     - A slice whose first_mb_in_slice was moved forward fails in its first
       macroblock, and a later slice starts below that address. In a 16x8
       picture slice A decodes macroblocks 0 to 31, slice X is moved to 80
       and cut after its header, and the intact slice C starts at 48.
       ``ids_mbp`` conceals 32 to 79 when X starts and drops C, but both
       entropy decoders compare C only with the last decoded macroblock
       (31), parse it and commit its residual slots, which ``ids_mbp``
       never reads. The residual buffer fills and the picture hangs.
       ``sg-slice-leap-cavlc``, picture 2: no AXI transfer and no interrupt
       for 100,000 cycles at macroblock 72, where ERR_FLAGS 0x105,
       CONCEALED 48 and SLICE_COUNT 4 are expected.
     - high
     - The Interface Specification, section 10.2, defines the decoding
       position as the first macroblock of the last slice taken or the
       macroblock after the last one decoded, whichever is later. Both
       entropy decoders move their position to the first macroblock of
       every slice they take, so they drop the same slices as ``ids_mbp``
       and the reference model.
     - ``sg-slice-leap-cavlc``, ``sg-slice-leap-cabac`` and the ten
       ``dmg-leap-*`` rows (narrow, spilling and MBAFF pictures, CAVLC and
       CABAC, both builds), with ``dmg-retry-*`` for a slice that starts
       exactly at the failed macroblock
     - run, all pass
   * - R2
     - The implementation document still gave the small build's
       ``ids_ref`` with 78,041 flip-flops and no macros, ``ids_bsr`` without
       macros and the whole-design figures of the old mapping, although the
       wrapper table now puts 48 tiles in the small ``ids_ref`` and 3 in
       ``ids_bsr``. No synthesis, macro lint or macro simulation had been run
       on the new mapping.
     - medium
     - ``make synth`` was run again for the small build's ``ids_ref`` and
       ``ids_bsr`` and the tables were replaced. The whole-design runs of
       both builds and the large build's ``ids_bsr`` were not run again on
       this revision, which the implementation document says. The flip-flop
       arrays over 2,048 bits are listed with their reasons (Architecture
       document, section 6.7).
     - ``make synth SYN_UNITS="ref bsr" BUILDS=small``, ``make lint``
       (macro path), ``test-ref-small`` on the macro models, small rows of
       ``make test-top-macros``
     - unit runs meet 3.0 ns; whole-design runs not repeated
   * - R3
     - The reason given for keeping sixteen banks in the small build was
       false. A two-row beat needs at most two words of each row, so bank
       (0, 0) and bank (1, 2) are never needed together, and pairing such
       banks gives eight banks of 64 words in 16 tiles in place of 48.
     - low
     - The reason is corrected in the Architecture document, section 6.2.
       The pairing needs a data stage that reads only the words a beat
       needs and is not built, so the small build keeps 48 tiles.
     - none, no change of function
     - not built
