====================================
Idstein-AVCD Design Review Findings
====================================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had only
the requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan added five cases. The
changes made to the architecture after that were reviewed the same way, from the
architecture document and the interface specification alone (section 4). The
storage and lanes rebuilt to fit the layout blocks were reviewed from the RTL
and the architecture document, by reviewers who had not written them, and
their cases were also run as directed simulations (sections 6 and 7). The
split left-pair passes of ``ids_dbf`` were first worked through by the unit's
own designer and their cases run (section 8), and then reviewed by a reviewer
who had no part in them, from the RTL and both documents (section 9). The
merge of ``rst_n`` into the core reset was reviewed by a reviewer who had no
part in it, from the documents, the reset lines of ``ids_top`` and the checker
of ``ids_cmd`` (section 10). The picture close, the address widths
(section 12) and the co-located read completion (section 13) were reviewed
from the RTL by reviewers who had no part in them. Each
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
       QP 22 I slices in ``test-cabac`` (case ``i22-throughput``, which
       fails below 1.5)
     - run, both met
   * - 2
     - The co-located record holds a slot number, so spatial direct cannot
       tell refIdxCol 0 when a list holds one frame twice, and a stored
       long-term flag goes stale after MMCO 3.
     - high
     - Store refIdxCol per block and take long-term status from the current
       DPB table by slot.
     - ``test-mbp`` (refIdxCol and slot per block), ``streams-check`` cases
       ``mmco3_temporal`` and ``dupref_spatial``, top-level
       ``sg-mmco3-temporal``, ``sg-dupref-spatial`` and
       ``sg-dupref-spatial-small``
     - in CI, passed when run alone (not yet in a whole CI run).
       ``dupref_spatial`` fails unless the stream has spatial direct
       macroblocks over co-located blocks that use a duplicate of
       reference 0
   * - 3
     - A freed reference buffer is rewritten while its old lines sit in the
       reference cache, and the next picture hits them.
     - high
     - Clear every valid bit at each picture start.
     - ``test-top`` case ``rotate-long`` (one reference) and full set row
       ``rotate-long3`` (three references)
     - run, passes
   * - 4
     - An error inside a macroblock after its motion went downstream shifts
       every later prediction, and a concealed bottom field macroblock
       leaves rows unwritten.
     - high
     - Commit a macroblock only when it decodes without error, and a
       concealed macroblock keeps its pair's field flag.
     - ``test-cavlc`` damaged slices, ``streams-check`` cases
       ``trunc_residual``, ``trunc_mvd``, ``trunc_field_bottom`` and
       ``corrupt_field_bottom``, top-level ``sg-trunc-*`` and
       ``sg-corrupt-field-bottom`` on both builds
     - in CI, passed when run alone (not yet in a whole CI run). The
       field-pair cases fail unless the damage lies inside the bottom
       macroblock of a field pair and the model's first error is there
   * - 5
     - mb_qp_delta to QP 51 and a level of 10 overflow the 16-bit transform
       range with legal syntax.
     - high
     - Saturate at the standard's range, flag a range error, assert only
       that no value leaves its range unflagged, and saturate the same way in
       the model.
     - ``test-itq`` range phase against the model, ``streams-check`` cases
       ``qp51_overflow`` and ``qp51_limit``, top-level ``sg-qp51-overflow``
       and ``sg-qp51-limit``, ERR_FLAGS zero in every picture of the x264
       rows without injected errors or cut slices (verification document,
       section 2.5)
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
     - ``test-top`` cases ``pow2-large`` and ``pow2-small``, full set row
       ``pow2-wide``, later set rows ``perf-large-pitch4096`` and
       ``perf-small-pitch2048``
     - in CI, passed when run alone (not yet in a whole CI run), both
       targets met at PITCH 4096 and 2048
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
     - run in CI (unit test, model check and the top-level full set), all
       pass
   * - 13
     - Two field references of one frame compare equal by slot, giving bS 0
       where the standard gives 1.
     - high
     - The reference identity for deblocking is slot and parity.
     - ``test-dbf`` trace case ``mbaff_cavlc_p``, whose field macroblocks
       hold inner edges that only the parity decides, top-level ``mbaff``,
       ``mbaff-small`` and ``mbaff-dbf-parity``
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
had a separate review. Row L7 gives the cause of the stall of row L5, found
later on a rebuilt copy of the revision that stalled.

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
       stall does not recur on this revision. Its cause is given in row L7.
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
   * - L7
     - The stall of row L5, rebuilt on a copy of the revision on which it was
       seen (the windowed line stores, before the marker rule below), with
       empty entries in narrow pictures and the first window read of a shift
       or a refill of the motion store moved one cycle later. The small
       ``test-mbp`` run at seeds 3 and 7 (``+pictures=48 +max_width=16
       +mbaff=30 +reset=10``) stops in picture 10 (7x5 B, and 15x8 MBAFF P)
       with every macroblock out and one marker short. The last slice ends
       at the last macroblock, which waits in ``ids_mbp_out`` for room on
       the partition streams, and a dropped slice follows. Its start
       releases the last slice's bank, whose marker waits behind that
       macroblock. The picture end finds the engine empty and sends the
       marker of the dropped slice's bank with pic_last, which overwrites the
       waiting one, so the last slice's bank is never released on the
       ``ids_mci`` stream. With either change alone the same seeds pass.
       Both changes only move timing, and the unit test draws its pictures
       and its back-end ready signals from one random sequence, so each
       change also alters every later picture.
     - high
     - The sequencer takes a slice start or the picture end only when no
       marker is being sent or held in ``ids_mbp_out`` (Architecture
       document, section 4.5). The rule came in on a later revision than the
       one that stalled, for the same hang at another seed, and is in this
       revision. The rebuilt copy with the rule passes seeds 3 and 7.
       ``ids_mbp_chk`` asserts that no marker arrives while one is held
       (``a_marker_single``). Empty entries and the motion store's window
       reads cannot hold back a marker, so they need no change.
     - ``test-mbp`` runs with ``+damage +hold_out`` on narrow and spilling
       pictures of the small build and on the large build. They raise the
       share of dropped slices and stop the back end after every marker, so
       that bank releases meet a held marker (18, 11 and 11 times at their
       seeds), and fail if none does. On a copy of the RTL without the rule
       the two small build runs fail on ``a_marker_single``, as does the
       large build's earlier damage run at seed 9, while the small build's
       earlier runs at seeds 3, 7 and 8 pass. In their first form, which
       still sent the macroblocks of dropped slices, the large build run
       failed there too, and with the ``ids_mbp`` checkers also left out
       the two small build runs stopped as the rebuilt copy did, with every
       macroblock out and one marker short.
     - run, all pass. Seeds 20 to 39 on spilling pictures failed at 7 seeds
       (stops and wrong neighbour contexts) while the hold runs also sent
       the macroblocks and neighbour requests of dropped slices, which the
       entropy decoders never send and the entropy context store does not
       order in a spilling picture. The hold runs now send a dropped
       slice's start alone, the 20 seeds pass, and
       ``test-mbp-hold-spill`` runs seeds 20 and 29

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

6. Review of the banked tag stage and the weighting lanes
=========================================================

The tag banks of the reference cache (line valid, present and lock state
banked with the tag RAMs) and the weighting lanes of ``ids_mci`` (fixed
columns with a rotation in and out, first-list samples in per-column banks,
prediction slots in 16 banks) were reviewed from the RTL and from the
architecture document, sections 4.9, 6.2 and 6.7. The cases were worked
through the RTL cycle by cycle and then run as directed simulations outside
the repository. The tag stage was reviewed at the revision whose RTL is
that of "Reference cache: bank the line state with the tag RAMs". The
weighting lanes were reviewed at "ids_mci: fixed-column weighting lanes and
banked prediction buffer" and again at "ids_mci: row ports by row parity,
prediction blocks from the bank registers". The proofs of the verification
document, section 9, were not run again. Their results are the ones the
verification document gives. The findings are listed first, then the cases
that showed no fault.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - B1
     - Mutant M29 of the mutant table names the line ``byte_index =
       in_step.xbase + col;`` of ``ids_mci_wp``, which the fixed-column
       rewrite removed. ``dv/mutants/run.sh M29`` reports it as
       ``line-gone``. ``make mutants`` counts that as a failed row, so the
       target fails. No row of the table now covers the weighting lanes or
       the prediction buffer.
     - medium
     - M29 leaves the table because its line is gone. The reason goes into
       the Mutants row of the verification document, section 8, as for M02,
       M09, M14 and M21. A later draw, limited to ``ids_mci_wp``,
       ``ids_mci_wp_lane`` and ``ids_mci_buf``, adds its replacement against
       ``test-mci-large`` and ``test-mci-small``, and the row count in the
       verification document follows.
     - ``make mutants``; M37 to M40 drawn on the rewritten modules
     - fixed: M19 and M29 left the table, four rows added
   * - B2
     - The architecture document, section 6.2, says that requests of one
       kind never meet on a tag bank. The presence query port does meet. An
       entry whose two rows clamp onto one (use1 clear, as for every beat of
       a window above the picture) has line 2 and line 3 queries that name
       the banks of lines 0 and 1. ``test-ref-large`` has a head entry of
       this kind in about 91,000 cycles. ``ids_ref_tag`` still answers the
       needed line, but only
       because its loop assigns lines 3 down to 0, so that line 0 or line 1
       is assigned last. In a copy with the loop running from 0 to 3, the
       head entry reads the presence bit of another way and sends rows with
       wrong bytes. ``test-ref-large`` fails at cycle 985 (row 0 byte 0: got
       fb, expected b0). No checker or proof states the rule.
     - low
     - The query multiplexer takes the need bits of the head entry and
       serves needed lines only. The architecture document, section 6.2,
       says that an unneeded line's query may share a bank and is not
       served. ``ids_ref_lock_chk`` asserts that the needed queries of the
       head entry lie in different banks.
     - ``a_query_apart`` of ``ids_ref_lock_chk`` in ``test-ref-large`` and
       ``test-ref-small``, ``make formal`` (``ref_lock``)
     - fixed, runs pass
   * - B3
     - The implementation document, section 5.3, still gives
       ``ids_mci_wp`` 152,347 gates and ``ids_mci_buf`` 49,247 gates. The
       known-issues list of the verification document, section 8, still
       names both as modules that need a split of their RTL. Both figures
       come from the RTL before the fixed-column lanes and the banked
       buffer. No synthesis of the new modules is reported, and nothing says
       that the figures are old. The layout block list still lays out
       ``ids_mci.u_wp`` whole (``mci_wp_large``), lanes included, so the
       split into lanes does not yet change any layout block.
     - low
     - ``make synth`` of ``ids_mci`` is run on the new RTL and both tables
       are replaced. Until then, both documents say that the figures belong
       to the previous RTL. The block list lays the lanes out apart from
       ``ids_mci_wp``, or the implementation document says that it does
       not yet, as it does for the tag banks of ``ids_ref_tag``.
     - ``make synth``; the implementation document, section 5.3
     - figures replaced; the lanes of ``ids_mci_wp`` are a block of their own

The cases that were worked and showed no fault are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Case worked
     - Severity
     - Fix or reason for none
     - Covered by
     - Status
   * - B4
     - Four lookups of one beat on one tag bank.
     - none
     - None needed, because the case cannot occur. A line's bank is its two
       low row bits and its low band bit. Rows y and y+1 (frame), or frame
       rows 2c+p and 2c+2+p (field), differ in those row bits, and bands b
       and b+1 differ in the band bit. Rows that clamp onto one give use1
       clear, and the beat looks that row up once. The tag read, lookup,
       lock and release multiplexers are all masked by the need bits. No
       lookup is lost, served twice or served to another beat. The RTL has
       no stall for bank conflicts. The only wait in the lookup stage is
       the lock limit.
     - ``test-ref-large`` and ``test-ref-small`` with the bank assertions of
       ``ids_ref_lock_chk``
     - run, both pass
   * - B5
     - Large build. A four-line beat reaches the lookup stage while one of
       its lines holds 31 locks. In the cycle that line's release reaches
       its bank, a fill completes in the same bank. Three 16x16 partitions
       whose luma rows all clamp to row 0 hold that line at the limit. A
       4x4 partition at bytes 62 to 65 of rows 0 and 1 gives the four-line
       beat, and a held fill of a tag bank 0 line is released at offsets 0
       to 10. At offset 3, bank 0 sees a lookup at the limit, a release and
       a fill in one cycle.
     - none
     - None needed. The beat waits and leaves once the release has
       landed. All 83 beats come out in order and match the memory model
       byte for byte. The largest count is 31, and no lock is left at idle.
       The lock, miss and reference checkers stay silent. The small build
       cannot reach the limit, because its 32-entry queue mixes luma and
       chroma entries so that at most 23 of them name one line. The large
       ``test-ref-large`` holds a beat at the limit for 578 cycles.
     - directed run made for this review, outside the repository
     - run outside the repository, passes
   * - B6
     - The wait at the lock limit deadlocks against the fill that the miss
       path waits for.
     - none
     - None needed. Allocation needs only a free miss entry. Fills complete
       without the lookup stage. The data stage releases an entry on its
       presence bits and output credit alone. In B5 a fill was held for
       more than 200 cycles while the beat waited, and everything drained
       once it was released.
     - directed run made for this review, outside the repository
     - run outside the repository, passes
   * - B7
     - A locked line is chosen for replacement, or a lock is released twice
       or never.
     - none
     - None needed. A victim needs a count of zero. The lines the waiting
       beat has allocated stay unlocked until it leaves, but only that beat
       allocates, and each of its lines lies in its own bank. Locks are
       taken only when the beat leaves, and releases are masked by the need
       bits. A lock and a release of one line in one cycle cancel.
       ``ids_ref_lock_chk`` compares every count with the entries that name
       the line and stayed silent in every run.
     - ``test-ref-large``, ``test-ref-small``, directed run of B5
     - run, pass
   * - B8
     - A lookup and a fill of the same line in one cycle, while the beat
       waits.
     - none
     - None needed. Presence is read only by the data stage. Allocation
       clears it, and a way keeps a lock until the data stage has read its
       fill, so an old fill never completes into a way that has been
       allocated again. The next beat reads its tag words only in a cycle
       with no allocation, so dropping the write forwarding of the previous
       tag stage, which could never act, is safe. In B5 three fills
       completed into sets that the waiting beat was looking up.
     - directed run made for this review, outside the repository
     - run outside the repository, passes
   * - B9
     - The picture start clears every valid bit while a beat waits.
     - none
     - None needed, because the case cannot occur. ``ids_cmd_seq`` raises
       the picture start only after the previous picture is done.
       ``ids_ref_chk`` asserts that the cache is idle, with no fill
       outstanding, at every picture start.
     - ``test-ref-large``, ``test-ref-small`` (``a_idle_at_start``)
     - run, pass
   * - B10
     - Reset while the four-line beat waits at the lock limit, with a fill
       held.
     - none
     - None needed. All control state of the tag banks and stages is reset
       synchronously, and the tag RAM's contents are hidden by the cleared
       valid bits. After the reset, a random picture of 300 partitions
       (about 5,000 beats, three seeds) comes out correct, with the
       checkers silent and no lock left.
     - directed run made for this review, outside the repository, with the mid-traffic reset phase of
       ``test-ref-large``
     - run outside the repository, passes
   * - B11
     - Weighting lanes, rotation in and out for every start column, block
       width and row parity: luma and chroma widths 4 (start bytes 0, 4, 8
       and 12), 8 (0 and 8) and 16, in one-row and two-row (large build)
       steps.
     - none
     - None needed. ``ids_mci_wp`` feeding ``ids_mci_buf`` was checked
       against clause 8.4.2.3, with random explicit weights and offsets,
       default weights and bi-prediction. The large build covered 52 and the
       small build 28 placement classes, with 400 to 1,500 macroblocks a
       run and random output ready. Every block matched at both revisions.
       The run caught a planted copy that drops the skew of the rotation
       out (50,654 wrong bytes) and one that picks the row port without its
       valid.
     - directed run made for this review, outside the repository
     - run outside the repository, passes
   * - B12
     - Bi-prediction: a first-list row is written and read in the same
       cycle.
     - none
     - None needed, because the case cannot occur. Stores take effect from
       the first weighting stage and second-list reads are issued on
       entry. The passes run list 0 luma, list 0 chroma, list 1 luma and
       list 1 chroma, so the step before the first list 1 luma step is a
       chroma step (rows 16 to 23). A store and the read of the same row lie
       at least two steps apart, so the read follows the write.
       ``ids_mci_wp_chk`` (``a_first_list_ready``) asserts the rule. The
       directed run had about 700 list 0 chroma steps directly followed by
       list 1 luma steps in every 400 macroblocks, all correct.
     - directed run made for this review, outside the repository, with ``a_first_list_ready`` in
       ``test-mci-large`` and ``test-mci-small``
     - run, passes
   * - B13
     - Two row writes to the prediction buffer meet a 4x4 block read on
       one bank.
     - none
     - None needed. The two row writes carry adjacent rows, so they reach
       different quarters. From the second revision on, port p writes only
       the quarters of parity p. The read uses the bank's other port and
       never names the slot being written, because rows are written only
       into the filling slot. With blocks offered from the bank registers,
       the last block of a slot stays on offer while the freed slot is
       written by the next macroblock, and it goes out unchanged.
     - directed run made for this review, outside the repository, with ``test-mci-large`` and
       ``test-mci-small``
     - run, passes

7. Review of the banked deblocking buffers and the filter and transform lanes
=============================================================================

The banked sample buffers of ``ids_dbf`` (sixteen 1R1W slot banks in two
groups, eight top store banks, role pointers in place of the buffer copies),
the lane modules of ``ids_mci_filt`` and the scaling lanes and 8-point
modules of ``ids_itq_scale`` and ``ids_itq_idct8`` were reviewed from the
architecture document (sections 6.6 and 6.7) and the RTL. Cases were worked
through the RTL cycle by cycle and then run: every op of every pair kind
through ``ids_dbf_op`` and ``ids_dbf_buf`` with the row reads and received
blocks that can meet it, narrow and field-heavy MBAFF x264 streams through
the ``ids_dbf`` unit bench with its checker bound, and the new filter and
transform modules in lockstep against the modules they replace, on random
inputs. No case showed a lost or corrupted sample, two requests on one bank
port, or a lane that selects or places a sample differently from the module
it replaces. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - D1
     - A field-heavy MBAFF picture exceeds the ``ids_dbf`` stage budget of
       60 cycles per macroblock, and the figures of the Architecture
       document, section 6.6 (55.5 to 59.7 for MBAFF), do not show it. An
       x264 MBAFF stream of 10 x 6 macroblocks with every pair coded as
       fields takes 60.8 cycles per macroblock without stalls, and one of
       40 x 8 macroblocks with 90 % field macroblocks 60.1 and 60.2, in the
       large build. In a field pair the top macroblock emits no row of the
       left pair, which is final only after the bottom one, so the bottom
       macroblock passes 48 rows of the left pair and 8 rows above at one
       row per cycle after its luma left edge. A probe on ``start_mb`` gives
       70 cycles for the bottom macroblock and 53 for the top one away from
       the first column. The small build gives 102.2 on the 10 x 6 stream,
       within its 240. The previous flip-flop
       buffers give the same figures (60.9, 59.9 and 60.0), so the banks
       did not cause it, and the decoder's requirement of 150 cycles per
       macroblock is met.
     - low
     - Beside a field pair each macroblock sends the left pair's picture
       rows of its own parity, the top macroblock the even rows and the
       bottom one the odd rows, and both collect the line store word
       (Architecture document, section 6.6). The write-back takes rows of a
       column in any order (section 6.5). The all-field stream now takes
       54.5 cycles per macroblock and a 40 x 8 stream with 89 % field
       macroblocks 53.3 (row D3).
     - trace case ``mbaff_field_budget`` of ``make test-dbf-large`` and
       ``make test-dbf-small``, an all-field x264 MBAFF stream of 10 x 6
       macroblocks held against the budgets of 60 and 240 cycles per
       macroblock
     - fixed in the RTL, run, passes
   * - D2
     - The Architecture document, section 6.6, says the left macroblock
       leaves "once the current one has filtered its left edges" and that
       its rows are read "while the ops use the other group". The luma
       rows leave once the luma left edge is written, while the four chroma
       left-edge ops still read the left group. What keeps them apart is
       that no row is read in a cycle in which a left-edge op is in its
       decode stage (``left_busy``), a rule the document states only for the
       rows above. No sample is wrong; the text misstates how the banks are
       shared.
     - low
     - The sentence names the rule: left rows are not read while a
       left-edge op is in its decode stage, and the small build's second
       line group keeps the bank outputs the same way as for the rows above.
     - bank sweep (below), ``a_reads_apart`` and ``a_op_reads_held`` in
       ``make test-dbf``
     - fixed in the Architecture document, section 6.6

Cases worked without a fault:

* Four slices in four banks, and one read and one write address per bank.
  Every op 0 to 55 of every combination of MBAFF, current field or frame, top
  or bottom, left field or frame and field or frame above (17 kinds), for
  pairs 0 to 15, run through ``ids_dbf_op`` into ``ids_dbf_buf``: the eight
  op reads meet no bank twice. This includes the parity-grouped left edge of
  a frame pair beside a field pair (q rows r, r + 2, r + 4, r + 6 in two
  halves, p rows of one field macroblock in the other group), the field
  macroblock's left edge beside a frame pair, the top edge of a field
  macroblock taking its own parity's rows from the top store, the two extra
  passes of a frame macroblock under a field pair and the bottom frame
  macroblock's top edge against the pair slot. The same sweep adds every row
  read that the emitter can issue beside that op (luma and chroma rows of
  either left macroblock, or of the top store, with the ``left_busy`` and
  ``top_busy`` exclusions), and each of the 24 blocks of each of the next
  three slots beside the op's write-back where ``rx_free`` lets it in: no
  bank meets two reads or two writes (15,232 ops, 912,384 row reads,
  720,384 blocks let in of 1,096,704). With the left pair's top macroblock
  moved into the current group the same sweep reports 301,568 read and
  36,864 write meets, so it can fail.
* Write-back of an earlier op in the cycle of a read: the RAM output is the
  read stage, so an op writes two cycles after its read in the large build
  and three in the small one, and a read in the cycle of a write to the same
  word would return the old word. Between ops that share a slice the op
  sequence keeps at least four ops, found over every pair kind with the 27
  to 32 and 47 to 52 skips, so the later op reads two cycles after the
  earlier op's write in the large build and five in the small one. Reads
  and writes of different words of one bank in one cycle use the two
  ports. Whole-slice writes carry the unfiltered lines as read
  (``ids_dbf_line`` passes them), and chroma writes only the p0 and q0 rows,
  so the p3 and p2 pointers of the field chroma top edge, which point to the
  other field, are never written.
* Role swap: pointers move only at ``start_mb``, which needs ``mb_done``,
  that is ``ops_done`` (registered after the write-back of op 55) and the end
  of the row passes; the next op reads two cycles after ``start_mb`` at the
  earliest. The bottom frame macroblock reads the pair slot only after the
  top macroblock has finished. The left rows leave after ``left_done`` (chroma)
  or ``luma_left_done`` (luma), each registered after the write-back.
* Rows above: they are loaded one cycle after the op start, 24 ops before
  the first horizontal edge; the top edge waits for ``top_ready``; in a
  one-column picture ``top_bypass`` reloads them from the word register once
  written, before any top-edge write-back, so the load never meets a
  write-back (the load has priority in ``ids_dbf_buf``).
* Stream write of the next macroblocks: at most three ahead (slots up to
  cur + 3), so the slots in use span at most seven of 16 and never alias the
  left pair; a block waits only for a write-back in its half of its group.
* Small build: the second line group filters data held in the bank outputs;
  the decode-stage ``top_busy`` and ``left_busy`` keep row reads off those
  banks until the read stage of the second group has taken the data.
* Narrow pictures, not in the unit test's stream set: x264 MBAFF streams of
  1 x 8 and 2 x 6 and 2 x 4 macroblocks (frame under field, field under
  frame and pairs beside the other kind among them) and a progressive
  1 x 4 stream match the reference model's trace with the checker bound,
  in both builds.
* ``ids_mci_filt``: about 300,000 random steps per build (any fraction,
  chroma, fill, chunk, group split and row offset the sequencer can give,
  with half-sample sums in their legal range) in lockstep with the filter
  of the previous RTL: 3,823,366 large and 879,717 small lane outputs agree.
  The range assertions of h1, m1, b1, s1 and j1 stay bound, now per lane,
  with the same limits, which fit the 15-bit and 20-bit datapaths.
* ``ids_itq_idct8``: 20,000 random blocks per build (coefficients over the
  full 16-bit range and in small ranges, I_PCM luma and chroma, frame and
  field scan, random output backpressure, a block started only when
  ``coll_free`` has returned a collect buffer) in lockstep with the previous
  module: outputs, ``out_coded``, ``coll_free`` and ``range_err`` agree in
  every cycle (80,000 outputs per build, 0 mismatches). ``ids_itq_scale``:
  300,000 random jobs per build (all six job kinds, QP 0 to 51, intra and
  inter, frame and field, levels over the full range, scaling lists redrawn
  every 2,000 jobs) in lockstep with the previous module: about 200,000
  outputs per build, 0 mismatches, including ``range_err``. The 8x8 weight
  of a scan lane is taken from the eight positions it can meet and the
  normAdjust indices from the same position, as before. The range flags are
  asserted in each lane and tied to ``range_err`` in the parent.

8. Review of the split left-pair passes beside field pairs
==========================================================

The fix of row D1 changes which macroblock sends which rows of the left pair
(Architecture document, sections 6.5 and 6.6). It was worked through the RTL
of ``ids_dbf``, ``ids_dbf_emit``, ``ids_dbf_store`` and ``ids_axi_wb`` by
the designer of ``ids_dbf``, with no reviewer outside its design, and its
cases were run. The finding is listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - D3
     - In a field pair that is not in the first column, the top macroblock
       sent no row of the left pair, because the left pair was taken as
       final only after the bottom macroblock. The top macroblock's left
       edge writes only the left pair's even picture rows (its own field
       beside a field pair, alternate rows of both macroblocks beside a
       frame pair), and the bottom macroblock's only the odd rows, so the
       even rows are final half a pair earlier. Before the fix the bottom
       macroblock passed 56 rows and took about 70 cycles, against 53 for
       the top one (row D1).
     - low
     - The top macroblock passes the left pair's even rows and the bottom
       one its odd rows, every second row in each pass. Both passes collect
       the last eight luma and four chroma rows of their parity into the
       word register, and the bottom macroblock writes the line store as
       before. The rows above, the first column, a one-column picture and
       the last pair of a picture are unchanged. The all-field stream went
       from 60.8 to 54.5 cycles per macroblock in the large build.
     - trace case ``mbaff_field_budget`` and the five MBAFF trace cases of
       ``make test-dbf``, with the checker bound; the 38 MBAFF rows of the
       top-level sets at harness seed 1 on their own build and, where the
       sweep rule of ``run_top.sh --both-builds`` allows, on the other one
       (66 runs)
     - fixed in the RTL, run; 65 runs pass. The 66th,
       ``mbaff-spill-reset-soft`` on the large build, never reaches its
       reset point, because that build has no spill burst to reset
       between, and ``make test-top-sweep`` runs that row on its own build
       only

Cases worked without a fault:

* Banks: a row of the left pair is still one picture row of four slices in
  four banks of the left group, read through the row requesters. The new
  reads in the top macroblock follow the ``left_busy`` rule, so none is
  issued while a left-edge op is in its decode stage, and the small build's
  second line group keeps its bank outputs. The bound checker's
  ``a_reads_apart`` and ``a_op_reads_held`` held in every run of row D3.
* Rows sent early: an even row leaves after ``luma_left_done`` (luma) or
  ``left_done`` (chroma) of the top macroblock, and no later op of either
  macroblock of the current pair writes the left pair's even rows. The last
  three luma rows and the last chroma row of each field still leave from
  the top store, unless the left pair is in the last pair row.
* Word register: between the top macroblock's pass and the bottom
  macroblock's write no other row is collected, the one-column reload
  (``top_bypass``) cannot occur outside the first column, and the line
  store takes the word at its write (into the spill queue in the small
  build).
* Write-back: the rows of a pair column in flight are the same rows as
  before, only in another order, so the slots by y mod 64 and y mod 32 still
  never meet two rows. The segments of each picture row still arrive in
  column order, the last segment of the picture is still the last row of
  the flush pass, and the interface specification leaves the order of the
  write-back bursts free.
* Size: a Yosys synthesis of ``ids_dbf_emit`` alone to generic gates
  (``read_slang``, ``synth -flatten -noabc``) gives 1,896 cells against
  1,897 before, so the ``dbf_emit`` block does not grow. ``ids_dbf`` itself
  was not synthesized again. Its change adds one four-input AND
  (``left_split``) and drops one input of the AND that gives
  ``left_here``.

9. Independent review of the split left-pair passes
===================================================

The change of row D3 was reviewed by a reviewer who had no part in it, from
the Architecture document (sections 6.5 and 6.6), the interface
specification (sections 6.7 and 8.1) and the RTL of ``ids_dbf``,
``ids_dbf_emit``, ``ids_dbf_edge``, ``ids_dbf_buf``, ``ids_dbf_store``,
``ids_line_store`` and ``ids_axi_wb``. Each case below was worked through the
RTL cycle by cycle and then run, in the unit bench of ``ids_dbf`` with its
checker bound on both builds, in the ``ids_axi`` unit test and at the top
level. No case showed a row that is lost, sent twice, sent before the last
edge that changes it, or placed in the wrong line store word, and no consumer
of the rows was found to depend on their order. The review therefore has no
finding. The cases worked are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Worked result
     - Run
   * - A field pair beside a frame pair, and a frame pair beside a field
       pair
     - By table 6-4 of ITU-T H.264 the top field macroblock takes its left
       samples from picture rows 2k of the left pair and the bottom one from
       rows 2k + 1, whether the left pair is a frame or a field pair, so each
       pass sends only rows that no later op of the pair writes. A frame pair
       beside a field pair still sends the upper and lower halves
       (``left_half`` 1 and 2), as before.
     - trace cases ``mbaff_cavlc_p``, ``mbaff_cabac_b`` and
       ``mbaff_field_one_pair_row`` (25, 31 and 8 field pairs beside a
       frame pair), both builds
   * - The first column and a one-column picture
     - ``left_split`` needs a pair past the first column. The top
       macroblock of a first-column pair sends the previous row's last pair
       whole and writes its word, and ``top_bypass`` can only occur in the
       first column, so neither path changed. A picture of two pair columns
       splits every second pair.
     - trace cases ``mbaff_field_narrow`` (2 x 4) and
       ``mbaff_field_one_column`` (1 x 4), both builds
   * - The last pair of a row and of the picture
     - The last pair of a row is sent whole by the top macroblock of the
       next row's first pair. The last pair of the picture is sent whole by
       the flush pass (``left_split`` is 0 in ``S_FLUSH``), whose last chroma
       row carries the last flag. A split pair in the last pair row sends
       all 16 luma and 8 chroma rows of its parity, the rows above included.
     - trace case ``mbaff_field_one_pair_row``, whose only pair row is the
       last (50 split pairs), and the last pair rows of the other MBAFF
       cases
   * - A slice boundary under disable_deblocking_filter_idc 2 on the left
       edge, and a left pair in another slice with that edge unfiltered
     - The left-edge ops of an unfiltered edge still run in the fixed op
       order with bS 0 and write nothing, so ``luma_left_done`` and
       ``left_done`` rise at the same op as for a filtered edge and the rows
       leave at the same points.
     - trace cases ``mbaff_midrow_slices_idc2`` and
       ``mbaff_midrow_slices_modes`` (41 split pairs beside a left pair of
       another slice, under idc 2 in every slice and under the four modes of
       ``deblock_slices``), both builds
   * - A field pair with an intra top and an inter bottom macroblock
     - The boundary strength differs per macroblock, but the passes depend
       only on the pair's field flag, which both records carry
       (Architecture document, section 7, for a concealed macroblock). The
       bound checker of ``ids_dbf`` now asserts that the two records of a
       pair carry the same field flag (``a_pair_field``).
     - trace cases ``mbaff_field_budget`` (17 such pairs) and
       ``mbaff_cabac_b`` (6), both builds; ``a_pair_field`` in every unit
       and top-level run of this section
   * - The role swap of the banks while the previous pair's rows are still
       being sent
     - ``mb_done`` needs ``emit_done``, the left slots move only at
       ``new_pair``, and the top macroblock's pass reads the slots set at
       its own start. Received blocks go to slots ahead of the current pair
       and never to the left pair. The new reads of the top macroblock meet
       left-edge p reads only while ``left_busy`` holds them back.
     - every trace case, with stalls on two pictures of three; the
       checker's bank and hazard assertions held
   * - A hard or soft reset between the top and the bottom macroblock's
       passes
     - The reset (the core reset, for a soft reset) clears the pass state,
       the row queue, ``lt_valid`` and the role pointers. The word register
       holds data only. After the reset the first split pair is in the
       second column again, and its two passes write every row of the word
       before the bottom macroblock writes it.
     - unit bench: a reset once 20 segments have left, which in
       ``mbaff_field_budget`` and ``mbaff_field_narrow`` are exactly the even
       rows of the first pair; top level: ``mbaff-field-reset-hard`` (after
       300 frame write beats of picture 1) and
       ``mbaff-field-reset-soft-small`` (after 1,500)
   * - Rows of a column out of picture order in the write-back unit
     - ``ids_axi_wb`` places a segment by y mod 64 (luma) or y mod 32
       (chroma) and by column, and issues a burst on the segment of column
       4k + 3 or of the last column. The rows in flight are the same 38 luma
       and 18 chroma rows as before, the segments of each picture row still
       arrive in column order, and a busy slot only holds the segment back.
       The interface specification leaves the order of the bursts free
       (section 8.1).
     - ``make test-unit-axi``, now with the three orders of section 6.5 of
       the Architecture document drawn per pair; top-level rows below
   * - The line store word
     - A row enters the word at its row number (luma row - 24, chroma row -
       12), so its order does not matter, and the top macroblock's pass of a
       split pair is the only pass between the previous write and the
       bottom macroblock's write. ``ids_line_store`` takes the word into its
       RAM or, in the small build, into the spill queue at ``wr_en``, so the
       next top pass cannot reach a record already taken.
     - every trace case (the word returns as the rows above of the next
       pair row, and every segment is compared);
       ``mbaff-field-spill-small`` (34 pair columns, every record spilled)
   * - The small build's two-slice datapath and its spill
     - ``left_split`` has no build condition, so the small build takes the
       same passes. Its second line group filters the data held in the bank
       outputs, which ``left_busy`` keeps until the second group has read
       them. The spill record and its two bursts are unchanged.
     - ``make test-dbf-small`` (all trace cases);
       ``mbaff-field-spill-small``, ``mbaff-field-reset-soft-small``,
       ``mbaff-spill-small``, ``mbaff-spill-reset-soft``
   * - The cycle figure of a field pair (large build)
     - A field macroblock issues 48 ops at one per cycle, and ``ops_done``
       follows the write-back of the last one, about 52 cycles after the
       start. The top macroblock's pass of 24 rows starts after
       ``luma_left_done`` (about cycle 8) and ends near cycle 34. The bottom
       macroblock's pass of 24 rows ends at the same point, its 6 luma rows
       above follow ``luma_top_done`` (op 27) and its 2 chroma rows above
       ``top_done`` (op 47, about cycle 51). Both macroblocks therefore end
       with their ops, about 54 and 55 cycles with the start, against about
       53 and 68 before, when the bottom macroblock passed 56 rows from
       about cycle 8.
     - ``mbaff_field_budget``: 54.5 on this revision and 60.8 with the
       ``ids_dbf`` RTL of revision ``9663903`` in the same bench

Pictures only a few pairs wide stay above the stage budget, as before the
change, because the flush pass of the last pair and the whole passes of the
first column are shared by few macroblocks. Without stalls the field-coded
2 x 4 picture of ``mbaff_field_narrow`` takes 63.2 cycles per macroblock
(66.4 with the RTL of revision ``9663903``) and the 1 x 4 picture of
``mbaff_field_one_column`` 80.2 on both revisions. The decoder's target of
150 cycles per macroblock applies to the full-width streams of the
throughput set, so this is no finding. These figures were read from the unit
bench with ``+budget=60``; the trace cases do not hold them against the
budget.

With ``a_pair_field`` bound, ``make test-dbf`` (both builds, 12 trace cases
each), ``make test-unit-axi`` and 28 top-level rows passed on this revision,
each row at harness seed 1 on its own build. The large rows were
``mbaff``, ``mbaff-64``, ``mbaff-3840``, ``mbaff-cabac-spatial``,
``mbaff-dbf-parity``, ``mbaff-field-all``, ``mbaff-field-reset-hard``,
``sg-mbaff-mixed``, ``sg-mbaff-deblock2``, ``dmg-mbaff-62``,
``dmg-mbaff-temporal-4``, ``dmg-mbaff-cabac-3-large``, ``dmg-mbaff-outside``
and ``dmg-leap-mbaff-cabac-9-large``. The small rows were ``mbaff-small``,
``mbaff-slices-idc``, ``mbaff-spill-small``, ``mbaff-spill-17-cols``,
``mbaff-spill-reset-soft``, ``mbaff-field-spill-small``,
``mbaff-field-reset-soft-small``, ``sg-mbaff-mixed-small``,
``sg-mbaff-deblock2-wide``, ``dmg-mbaff-64``, ``dmg-mbaff-cabac-split``,
``dmg-mbaff-cavlc-7``, ``dmg-mbaff-gap`` and ``dmg-retry-mbaff``, so
concealment that starts inside a pair ran with the new assertion. The other
MBAFF rows of section 8 and the harness seed sweep were not run again. The
Yosys cell count of ``ids_dbf_emit`` in section 8 was not repeated, because
the module has an interface port at its top and would need a wrapper.

10. Review of the merged core reset
===================================

In the reviewed revision the core reset of the decoding units and of the client
side of ``ids_axi`` was ``rst_n`` AND the soft reset register of ``ids_cmd``,
formed in ``ids_top``. The change was reviewed by a reviewer who
had no part in it, from the Architecture document (section 3), the Interface
Specification (sections 2, 3 and 4.1), the Implementation document (sections
1, 5.2, 5.3 and 5.5), the constraints comment in ``syn/orfs/constraints.sdc``,
the reset lines of ``ids_top`` and the checker ``ids_cmd_chk``. No unit RTL
was read. Two probes were run for the review in copies that were not kept.
``syn/stitch.tcl`` was run on a replica of ``ids_top`` with one register-driven
soft reset and one unit, and the result was timed by OpenSTA with the SDC of
``syn/orfs`` at the slow corner. A Yosys cone trace of ``ids_axi`` on both
builds (``read_slang``, flattened, flip-flops and memories as cut points)
listed the inputs that reach an AXI output without a register. The review ran
no simulation, and the rows named below were not run by it.

The faults found are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - C1
     - ``rst_n`` reaches the top port 600 ps after the clock (its maximum
       input delay) and then passes the AND in ``ids_top`` before it reaches
       any unit. Every unit block, ``ids_axi`` included, is laid out with its
       reset input at the same 600 ps, so the AND and the top-level net to
       the units lie outside every path that a block times. The whole-design
       run of ``make synth``, the only run that times paths between units,
       cuts the resets. In the replica the AND2 cell with one load adds
       28.5 ps, so the unit budget is exceeded before any wire or buffer.
       Before the change the core reset started at a register of ``ids_cmd``,
       which left the 600 ps to the wire.
     - medium
     - The AND is removed, and the core reset again starts at the register
       of ``ids_cmd``. The event that the AND was added for is now dropped in
       ``ids_cmd``, which ignores every unit event while a second register
       beside the core reset register is low (Architecture document,
       section 3).
     - ``reset-edge-trunc``, which fails with the gate removed, and
       ``a_no_error_after_reset``
     - fixed
   * - C2
     - ``ids_top`` held no logic before the change and now holds the AND
       (one AND2 cell in the stitched top-level netlist). No line of
       ``syn/blocks.txt`` lays out ``ids_top``, so ``make pnr`` places the
       gate in no block, against the rule of the Implementation document,
       section 5.3, that every module holding logic is in one block.
     - low
     - Fixed with row C1. ``ids_top`` holds no logic again, and the
       exception is gone from the Implementation document, sections 5.3 and
       5.5.
     - ``reset-edge-trunc`` and ``make lint``
     - fixed
   * - C3
     - The constraints comment names ``core_rst_n`` as the net "from the
       command unit to the core". At the top that net is now the output of
       the AND, and the net from ``ids_cmd`` is ``soft_rst_n``. The port of
       ``ids_cmd`` keeps the name ``core_rst_n``, so the cuts still match
       (cases below), but the comment describes the old net.
     - low
     - None needed after the fix of row C1. The net from ``ids_cmd`` to the
       units is ``core_rst_n`` again, as the comment says.
     - --
     - closed
   * - C4
     - An APB transfer with its setup phase in the last cycle before
       ``rst_n`` falls has its access phase in the reset cycle. PREADY does
       not depend combinationally on ``rst_n`` (Interface Specification,
       section 2) and is high in that access phase (section 4.1), so the transfer completes at the first
       rising edge with ``rst_n`` low, although section 3.1 says that no
       port accepts a transfer from that edge. A write completes without
       error and is lost, because every register holds its reset value
       after the edge. The case predates the merge.
     - low
     - No change of the design, because a registered PREADY cannot fall on
       the edge that samples ``rst_n``. Section 3.1 of the Interface
       Specification now states the case as built: the transfer completes
       on the reset edge, a read returns the value of its setup phase, and
       a write has no effect.
     - The test plan checks port values from the second reset cycle
       (Verification document, section 4). No row is described as ending
       an access phase on the reset edge.
     - specified, no test

The cases that hold are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Worked result
     - Covered by
   * - ``rst_n`` low for one edge in a picture
     - As built after the fix of row C1: the register falls on the reset
       edge, so the units are reset on the next edge and keep their old
       state for one cycle. ``ids_cmd``, the AXI manager and the client side
       of ``ids_axi`` are reset on the first edge. An event that a unit
       reports in that cycle is dropped by ``ids_cmd`` and reaches no
       register or counter.
     - ``reset-edge-trunc``, ``reset-hard-edge``, ``registers-reset1``, and
       ``a_no_error_after_reset`` at every hardware reset of every row
   * - ``rst_n`` low for one edge on the B handshake of a status write
     - BREADY equals ``rst_n``, so no B is taken on the reset edge. A B
       taken one edge earlier is in ``ids_axi`` or at the input of
       ``ids_cmd`` in the reset cycle, and both are reset on that edge, so
       PIC_DONE, QUEUE_HEAD and PIC_COUNT keep their reset values.
     - no row times the reset on a status B handshake
   * - ``rst_n`` low for one edge in soft reset steps 1 to 4
     - ``ids_cmd`` is reset on the edge, so STATUS.SOFT_RESET clears,
       SOFT_RESET_DONE is not set and the queue is empty, as section 3.1
       requires. The register keeps the units in reset for the next edge
       whatever step was in progress, and the fabric reset abandons the
       transfers that step 2 was draining. A step 4 update on the reset edge
       loses to the reset.
     - no row
   * - A soft reset requested as ``rst_n`` rises
     - A CTRL write whose setup phase is in the first cycle after reset, or
       whose access phase was carried over the reset, ends at the second
       edge after reset (section 4.1), and STATUS.SOFT_RESET is set in the
       third cycle. The register rose on the first edge, so the two resets
       never overlap and ``a_core_reset_quiet`` sees quiesce and idle.
     - no row writes CTRL.SOFT_RESET in the first cycle after a hardware
       reset
   * - ``rst_n`` low for many cycles, and the order of leaving reset
     - ``ids_cmd`` and the AXI manager run from the first cycle after reset,
       the client side and the units one edge later. No request can reach a
       client side still in reset, because a descriptor fetch needs
       CTRL.ENABLE and a QUEUE_TAIL write, and the first write takes effect
       at the end of the second cycle. The fabric is reset with the block,
       so no R or B arrives while RREADY and BREADY are already high.
     - the ten-cycle reset that starts every run, with a read of ID in the
       first cycle after it, and ``reset-hard``
   * - AXI transactions outstanding at the reset
     - AWVALID, WVALID and ARVALID are registers and can be high in the
       reset cycle. The fabric is reset on the same edge, so a handshake
       there is dropped on both sides, and no VALID is driven from that edge
       (section 2). RREADY and BREADY are low in the reset cycle.
     - ``reset-hard``, ``spill-reset-hard``, ``spill-split-hard-w`` and
       ``spill-split-hard-r``
   * - A combinational path from ``rst_n`` through the AND to a port
     - The core reset reaches no AXI output without a register. ``rst_n``
       reaches only RREADY and BREADY, which section 2 allows. The AND is
       removed since (row C1), and ``ids_axi`` is unchanged.
     - cone trace of ``ids_axi``, both builds, run for this review and not
       in CI
   * - The reset cuts of ``make synth``
     - The stitched top keeps the nets ``rst_n``, ``soft_rst_n`` and
       ``core_rst_n`` by name around the AND2 cell. With ``ids_unplaced`` set
       OpenSTA finds no path from ``rst_n`` or through either net, and with
       it unset both paths are timed. The output port of ``ids_cmd`` is
       still named ``core_rst_n``, so the cut of its unit run still applies.
       Since the fix of row C1 the net ``soft_rst_n`` no longer exists.
     - replica run of ``syn/stitch.tcl``. ``make synth`` was not run on this
       revision
   * - Reset from an unknown state
     - As built after the fix of row C1: the register is reset on the first
       edge with ``rst_n`` low, and the units from the second. Under the
       reviewed AND they were reset from the first edge.
     - the reset run from unknown values of ``make gls`` (Implementation
       document, section 7.1), not run on this revision
   * - The checkers after the change
     - As built after the fix of row C1: ``a_core_reset_idle`` of
       ``ids_axi_chk`` takes the register, which falls one edge after
       ``rst_n`` was low or after quiesce and idle. After a hardware reset it
       requires ``ids_axi`` to be idle and to grant no client in the cycle
       in which the register falls. ``a_no_error_after_reset`` of
       ``ids_cmd_chk`` checks that no error count reaches the counter stage
       in that cycle.
     - ``registers-reset1``, ``reset-hard-edge`` and ``reset-edge-trunc``

11. Review of the NAL unit end and the divided 8x8 transform
============================================================

Two changes were reviewed by a reviewer who had no part in them: the NAL
scanner of ``ids_bsr``, which now ends a NAL unit at 0x000000 as well as at a
start code prefix (Annex B.2 of the standard), and the division of
``ids_itq_idct8`` into the transform control and three buffer modules
(``ids_itq_idct8_coll``, ``ids_itq_idct8_rowbuf`` and
``ids_itq_idct8_outbuf``, Architecture document, section 4.11). The reviewer
read the RTL of both changes and of the old ``ids_itq_idct8``, the window
control of ``ids_bsr``, the NAL splitter of the reference model, the NAL
paragraph of the Interface Specification, and the constraints file. The
bodies of ``ids_itq_idct8_1d`` and ``ids_bsr_dma`` and the bsr unit
testbench were not read. Three probes were run in copies that were not kept.
The old and the new ``ids_itq_idct8`` ran side by side in Verilator for
300,000 cycles in each build with random inputs and output stalls and one
reset, and gave no difference in 118,000 (large) and 94,000 (small) outputs,
while a copy with one read index changed differed after 25 cycles. A bench of
``ids_bsr_nal`` alone ran seven byte sequences with and without random stalls
(a unit ended by three zeros, an emulation prevention byte before the end and
before a zero, a stream that ends inside a zero run, cabac_zero_words, and a
stray byte after the end) and gave the expected bytes in each. The unit tests
``make test-bsr`` and ``make test-itq`` passed in a fresh clone. No
equivalence proof, synthesis or layout was run for the review.

The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - N1
     - The scanner counts a NAL header byte of 0x00 towards the zero run,
       the model does not. ``00 00 01 00 00 00 01 65 80`` gives a type-0
       unit and the type-5 unit in the block and the type-5 unit alone in
       the model. The block skips type 0 without an error flag, so the ports
       show no difference. The old scanner did the same.
     - low
     - None. A header byte of zero is nal_unit_type 0, which the standard
       leaves unspecified and the block ignores, and the Interface
       Specification does not define its end.
     - the review's scanner bench
     - open
   * - N2
     - The reads of the collect and output buffers have no register, so the
       paths from the transform control's counters through a buffer's read
       multiplexer back into the transform control cross two or three
       layout blocks. Each block times its share against the 600 ps port
       budget, and no layout run times the whole path.
     - low
     - None. The whole-design run of ``make synth`` times these paths before
       placement, and the large build meets 3.0 ns with +191.5 ps on revision
       ``1c0e7f7`` (Implementation document, sections 3 and 5.5).
     - ``make synth``
     - open
   * - N3
     - The raster and step selection of the collect buffer is now built
       once per buffer ahead of the buffer selection, where the old module
       built it once after it. The function is the same, the area likely
       larger.
     - low
     - None.
     - --
     - open
   * - N4
     - The I_PCM and field flags of a collect buffer (``pcm_q``,
       ``field_q``) are not reset. They only choose the read order, and
       every read waits for the buffer's full flag, which is reset, as in the
       old module.
     - low
     - None.
     - --
     - open
   * - N5
     - The NAL splitter of the bsr unit testbench changed in the same commit
       as the scanner, so the unit test is not an independent check of the
       new rule.
     - low
     - The top-level rows ``sg-nal-zero-run`` and ``sg-nal-zero-run-small``
       compare the block with the reference model, whose splitter was
       written from the specification before the change.
     - ``sg-nal-zero-run``, ``sg-nal-zero-run-small``
     - closed

12. Review of the picture close and the address widths
======================================================

Four changes were reviewed by a reviewer who had no part in them: the picture
now closes only after ``ids_mbp`` has taken its picture end (the slices-done
event on the picture interface, Architecture document, section 4.5), the
MBAFF flag of the parameter block is taken as 0 with FRAME_MBS_ONLY, the
``next_mb`` field of the syntax interface has one more bit, and the checker
``a_count_after_head`` requires ``rst_n`` in every cycle it looks back over.
The reviewer read the difference of ``rtl/`` and ``dv/checkers/`` against the
revision before the changes, the sequencer of ``ids_mbp_ctl``, the completion
paths of ``ids_bsr``, the entropy decoders, ``ids_itq``, ``ids_ref`` and
``ids_axi``, and the Interface Specification, sections 3, 4.9, 5, 6.2, 6.4,
9 and 10. Cases were worked through by hand (a picture end before the picture
start, an empty stream, a failed stream read, a rejected picture, copies of
the picture end, a soft reset and a one-edge hardware reset between the
slices-done event and the close, back-to-back pictures). No simulation, lint
or proof was run for the review, and the unit testbenches were not read. The
widened pair position of ``ids_mbp_nbctx`` and the reordered free test of
``ids_mbp_colr`` were not part of it.

No fault was shown. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - P1
     - When the front-end completion is the last of the four, a picture
       closes about five cycles later than before, the path from the end of
       the byte stream through the entropy decoder, the token queue and the
       sequencer to the slices-done event. CYCLES grows by as much.
     - low
     - None. The Interface Specification, sections 5.1 and 6.4, allows it.
     - ``test-unit-cmd``
     - accepted
   * - P2
     - Co-located reads that ``ids_mbp_colr`` prefetches are not waited for
       by the co-located completion. With slow read responses and fast
       write responses an error response to such a read arrives after the
       close and is lost, or is flagged in the next picture's ERR_FLAGS, and
       a request still waiting at the close is issued during the next
       picture into a buffer that belongs to no queued picture.
     - medium
     - ``ids_mbp_colr`` stops its prefetch at the picture end and signals
       the co-located read completion once no request waits and every
       issued record has all its beats. The status record waits for it
       (Interface Specification, section 5.1). Reviewed in section 13.
     - ``colocated-late-*``, ``test-mbp`` (``+col_end``), ``a_colr_req_in_picture``,
       ``a_close_after_col_reads``
     - fixed

13. Review of the co-located read completion
============================================

The change of P2 in section 12 was reviewed by a reviewer who had no part in
it. The reviewer read the difference of ``rtl/`` and ``dv/checkers/``, in
full ``ids_mbp_colr``, ``ids_mbp``, ``ids_cmd_seq`` and ``ids_axi_rd``, in
part the sequencer of ``ids_mbp_ctl``, ``ids_mbp_mvp``, ``ids_bsr``,
``ids_mbp_slice``, ``ids_axi`` and the reset wiring of ``ids_top``, and the
Interface Specification, sections 3.2, 5.1, 6.5, 6.8, 8.3 and 10.2. Cases were
worked through by hand: a picture without B slices, a prefetch still
allocating or a split record waiting at the picture end, the picture end in
the same cycle as an allocation, a grant or the last beat, a restart to a
lower address just before the end, MBAFF pictures, back-to-back pictures, a
soft reset and a one-edge hardware reset between the picture end and the
completion, a rejected picture, and the error event of ``ids_axi`` against
the collection of ERR_FLAGS. The reviewer ran the ``colocated-late-*``,
``col-err-*`` and 22 reset, spill and MBAFF rows, ``test-mbp`` and
``test-unit-cmd``, all passing, and a copy of the RTL whose close did not
wait for the completion, which ``a_colr_req_in_picture`` and
``a_close_after_col_reads`` stopped. No lint or proof was run for the review,
and a soft reset during the close of a B picture was worked by hand only.

No fault was shown. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 20 10

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - C1
     - A picture closes one cycle later when no co-located read is open at
       its end, and later by the read latency when reads are open (up to
       about 11,800 cycles in the 6,000-cycle latency runs of ``test-mbp``).
       CYCLES grows by as much.
     - low
     - None. The Interface Specification, sections 5.1 and 6.4, allows it.
     - ``test-mbp``, ``colocated-late-*``
     - accepted
   * - C2
     - In the ``ids_mbp`` unit testbench the picture is always active, so the
       part of ``a_colr_req_in_picture`` that looks at the active picture is
       checked at the top level only.
     - low
     - None.
     - ``colocated-late-*``
     - accepted
