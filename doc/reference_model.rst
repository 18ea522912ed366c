======================================
Idstein-AVCD Transaction-Level Model
======================================

1. Overview
===========

The reference model is a C++17 macroblock-level H.264 decoder written from
ITU-T H.264. It decodes an Annex B byte stream, writes the decoded frames as
raw 4:2:0 planar (I420) or NV12 samples, and can emit a line-oriented trace of
every syntax element and intermediate value of each macroblock. Unit
testbenches call its individual stages through a C interface, and the
top-level harness checks error streams against its concealment rules.

The model has no dependency beyond the C++ standard library. Its sources are in
``dv/model`` and it is built into ``build/model``.

2. Coverage
===========

The model decodes the High profile toolset for 8-bit 4:2:0 frame pictures,
progressive or MBAFF. It covers I, P and B slices in CAVLC and CABAC, Intra
4x4, 8x8 and 16x16 prediction, the 8x8 transform, scaling matrices from the
SPS and PPS with both fall-back rule sets, I_PCM (with CABAC engine
re-initialization), constrained intra prediction, several slices per picture,
every deblocking mode (disable_deblocking_filter_idc 0, 1 and 2 with filter
offsets), up to 16 reference frames, long-term references and every memory
management control operation, reference list initialization and modification,
spatial and temporal direct prediction with and without direct_8x8_inference,
and explicit and implicit weighted prediction. All three picture order count
types are supported.

In MBAFF frames (mb_adaptive_frame_field_flag equal to 1 in a frame picture)
the model decodes macroblock pairs in pair order, parses or infers
mb_field_decoding_flag (a skipped top macroblock takes the flag of the bottom
one), and derives every neighbour through table 6-4 of ITU-T H.264. Field
macroblocks use the field scans and the field significance contexts of CABAC,
index a field reference list in which each frame entry gives its field of the
macroblock's parity first, predict from every other row of the reference with
the chroma vertical offset of table 8-10, and use field picture order counts
for temporal direct and implicit weights. Motion vector prediction scales
field and frame neighbours, and the co-located block of direct prediction is
chosen by clause 8.4.1.2.1 for each combination of field and frame pairs.
Deblocking follows clause 8.7 for mixed edges, taking bS and qPp row by row
on a left edge beside a pair of the other kind and filtering the top edge of
a frame macroblock under a field pair once per field.

The following are rejected with an unsupported flag: field pictures, SP and
SI slices, data partitioning, slice groups, bit depths above 8, chroma formats
other than 4:2:0 and transform bypass. Gaps in frame_num are not filled with non-existing
frames.

3. Command Line
===============

The driver is used as ``ids_model [options] input.264 output.yuv``. Its options
are listed below.

============================  ==========================================================
Option                        Effect
============================  ==========================================================
``--nv12``                    Writes NV12 instead of I420.
``--decode-order``            Writes frames in decode order instead of output order.
``--trace FILE``              Writes the macroblock trace to FILE.
``--bins``                    Adds every CABAC bin to the trace.
``--mb-bits``                 Adds the bit range of each CAVLC macroblock layer.
============================  ==========================================================

Frames are written in output order by default. A decoded frame enters an
output queue, and the frame with the smallest picture order count leaves when
the queue holds more frames than max_num_reorder_frames of the VUI (16 when the
VUI does not give it). The queue is emptied in order at an IDR picture, after a
picture with memory_management_control_operation 5, and at the end of the
stream. The frame cropping rectangle of the SPS is applied.

4. Trace Format
===============

The trace has one record per line. Each line begins with a tag, followed by
the decoding-order macroblock address where one applies, and then by
``name=value`` fields or by a list of integers. The tags are listed below in
the order in which they appear for a picture.

=========  ==========================================================================
Tag        Fields
=========  ==========================================================================
SLICE      Slice index, then every slice header field: first_mb, type, nal_type,
           nal_ref_idc, pps, frame_num, idr_pic_id, poc_lsb, delta_poc_bottom,
           delta_poc0, delta_poc1, the derived poc, direct_spatial,
           num_ref_override, num_ref_l0, num_ref_l1, mod_l0, mod_l1,
           no_output_prior, long_term_ref, adaptive, mmco (count), cabac_init_idc,
           slice_qp_delta, slice_qp, disable_deblocking, alpha_offset and
           beta_offset (both as the coded _div2 values).
MBAFF      After SLICE in an MBAFF frame: first_addr (the address of the first
           macroblock, twice first_mb), poc_top and poc_bottom.
REFMOD     One ref_pic_list_modification operation: list, idc and value.
MMCO       One memory_management_control_operation and its arguments.
REFLIST    One final reference list entry: list, idx, slot, pic (a unique picture
           identity), poc, frame_num and long_term (0 for a filled entry), and
           in an MBAFF frame poc_top and poc_bottom.
WPDENOM    luma_log2_weight_denom and chroma_log2_weight_denom.
WP         One pred_weight_table entry: list, idx, flags, weights and offsets.
MB         Syntax of one macroblock: slice, type, mb_type, cbp, qp_delta,
           t8x8 (transform_size_8x8_flag), sub (the four sub_mb_type values),
           i16_mode and chroma_mode.
MBS        Derived state: qpy, qpcb and qpcr, then either ipred (the sixteen
           intra prediction modes by 4x4 block index) or l0 and l1, each holding
           ref_idx:mvx:mvy for the sixteen 4x4 blocks.
PAIR       After MBS in an MBAFF frame: field (mb_field_decoding_flag as used),
           coded (1 when it was present in the bitstream), inferred (the value
           clause 7.4.4 infers for the pair), left and above (the field flag of
           the neighbouring pair, -1 when it is not available), mb_a and mb_b
           (mbAddrA and mbAddrB of clause 6.4.11.1, -1 when not available).
COEF       Levels of one coded block in scan order: lumadc, luma4x4 n,
           luma8x8 n, chromadc c or chromaac n (Cb blocks 0 to 3, Cr 4 to 7).
PRED       Prediction samples of one 4x4 block: address, plane (0 Y, 1 Cb,
           2 Cr), block index, sixteen samples in raster order.
RES        Residual samples of one 4x4 block, same layout as PRED.
MBBITS     With ``--mb-bits``, after the lines of a coded CAVLC macroblock: start
           (the first bit of mb_type) and end (the bit after its last), in
           the RBSP of its slice NAL unit without the NAL header byte.
ERR        A closed slice, a dropped slice or a failed slice header, with the
           error flags.
CONCEAL    A concealed macroblock, its QP and the reference slot used.
BINS       Per slice, the number of regular, bypass and terminate bins.
BIN        With ``--bins``, one decoded bin: ctx (ctxIdx, ``bypass`` or 276 for
           terminate), bin, and range and offset after the bin.
REC        Reconstructed samples before deblocking, one 4x4 block per line.
DBF        Samples after deblocking, one 4x4 block per line.
PIC        End of picture: id, poc, frame_num and the error flags.
=========  ==========================================================================

Luma blocks are numbered by luma4x4BlkIdx and chroma blocks in raster order.
REC and DBF lines are written once the whole picture is decoded, so DBF holds
the final samples, including the changes made by the filtering of later
macroblocks.

In an MBAFF frame the address is the MBAFF macroblock address, so macroblocks
2n and 2n+1 are the top and bottom of pair n. The samples of a field
macroblock in PRED, RES, REC and DBF are its own rows, every other row of the
pair. The ref_idx values of a field macroblock in MBS index the field
reference list, and its vertical motion is in field units. When a skipped top
macroblock is followed by the bottom one in CABAC, the bins of the bottom
macroblock's mb_skip_flag and mb_field_decoding_flag come before the MB line
of the top macroblock, as they do in the bitstream.

5. Errors and Concealment
=========================

The model defines the decoder's behaviour on bad input, so that error streams
can be checked against it. The start code scan ends a NAL unit at the next
three-byte sequence 0x000000 or 0x000001 (ITU-T H.264, clause B.2). The bytes
from there up to the next start code belong to no NAL unit and are skipped,
which covers trailing zero bytes as well as the rest of a NAL unit that a run
of zero bytes has cut. In a slice cut this way the last one bit of the bytes
kept counts as the rbsp_stop_one_bit, so reading on past it flags the slice as
truncated. A NAL unit whose forbidden_zero_bit is 1 is skipped and flagged as
syntax. The error flags are listed below. They are reported
per picture on standard error and in the PIC trace line.

=======  =================  ================================================================
Bit      Name               Cause
=======  =================  ================================================================
0x001    syntax             Invalid code or value out of range in slice data or a header.
0x002    truncated          CAVLC syntax or a slice header field read the rbsp_stop_one_bit,
                            the CABAC engine read a later bit, or data ran past the end of
                            the NAL unit.
0x004    mb_overrun         Macroblock count ran past the end of the picture.
0x008    cabac_end          end_of_slice_flag equal to 1 before the byte of the stop bit.
0x010    slice_order        first_mb_in_slice not above the last macroblock decoded or concealed.
0x020    range              A coefficient or transform value was saturated.
0x040    missing_ref        A reference list entry held no picture.
0x080    uncovered          Macroblocks that no slice covered were concealed.
0x100    unsupported        A stream feature outside the model's coverage was found.
=======  =================  ================================================================

Each flag belongs to one error class of the Interface Specification, section
10.1: syntax to SYNTAX, truncated to TRUNC, mb_overrun and uncovered to
MB_COUNT, cabac_end to CABAC_TERM, slice_order to SLICE_DROP, range to RANGE,
missing_ref to REF_MISSING and unsupported to UNSUPPORTED. The stream
generator's check writes, for each picture of a damaged stream, the flags, the
number of CONCEAL lines and the number of SLICE lines of the trace, which the
top-level testbench compares with the status record.

A syntax error, a truncated slice, a macroblock count past the picture or a
misplaced CABAC end_of_slice_flag closes the slice. The macroblock in which the
error happened and all later macroblocks up to the first macroblock of the next
slice, or the end of the picture, are concealed. A macroblock that completed
before the error is kept. Under CABAC the check for a read past the stop bit
runs after the mb_skip_flag, after the macroblock layer and after the
end_of_slice_flag, and each of them belongs to the current macroblock. The
bottom macroblock's flags, read ahead after a skipped top macroblock in MBAFF,
are checked with the bottom macroblock, and a skipped top macroblock whose
bottom macroblock fails there keeps the inferred field flag. The
end_of_slice_flag check passes when the bit position after the terminating bin
is one past the rbsp_stop_one_bit, or lies in the stop bit's byte, since an
encoder may pad the arithmetic code word up to that byte. Trailing zero bytes
and cabac_zero_words after the stop bit are legal.

CAVLC slice data is read as the block reads it, from the 64 bits ahead of the
position. An exp-Golomb code with more than 16 leading zeros, a level_prefix
above 32 and a coeff_token, total_zeros or run_before that matches no code are
illegal. An illegal code flags the slice as truncated when the bits it would
take reach the stop bit or pass those 64 bits, and as syntax otherwise. It
would take 2n + 1 bits for n leading zeros, the zeros of a level_prefix and
the bit after them, 16 bits for a coeff_token (8 for chroma DC and 6 for nC of
8 or more), 9 for a total_zeros and 11 for a run_before.

Data after the last macroblock of the picture flags the slice as mb_overrun.
A CAVLC P or B slice whose last macroblock was coded first reads one more
mb_skip_run, and when that read fails the slice is flagged as truncated or
syntax instead, by the rules of CAVLC slice data.

A slice header that fails to parse drops its slice with the flag of the first
field that failed, and the slice is not taken. A field that reads the
rbsp_stop_one_bit or a later bit fails as truncated. An exp-Golomb code with
more than 31 leading zeros fails as truncated when the stop bit lies within its
first 33 bits and as syntax otherwise. A value out of range fails as syntax,
including an abs_diff_pic_num_minus1 of MaxPicNum or more and more
ref_pic_list_modification operations than active entries (ITU-T H.264, clause
7.4.3.1). A field picture or an SP or SI slice fails as unsupported at its
field_pic_flag or slice_type. A first_mb_in_slice outside the picture fails as
slice_order as soon as it is read, so the rest of that header is neither
parsed nor used for the picture. The size is that of the picture being
decoded, and before the first picture that of the parameter sets the header
names.

A concealed macroblock is an inter macroblock with zero motion and no
residual. Its samples are copied from the co-located samples of the nearest
reference picture, which is the reference with the smallest absolute picture
order count distance to the current picture (as the first slice header of the
picture that parses gives it), ties going to the lower slot. A picture takes
the lowest free slot when it is marked as a reference and keeps it while it
stays a reference. With no reference picture the samples are 128. In
deblocking a concealed macroblock is treated as a skipped inter macroblock.

A concealed macroblock inside a slice that was taken and then closed, by an
error or by a missing reference, takes that slice's filter parameters and the
QP that the slice had reached at the error. This is the QPY of the last
macroblock decoded in the slice, or SliceQPY when none was decoded. The
mb_qp_delta of the macroblock that failed does not count, because that
macroblock is concealed. Macroblocks that no slice covered take the QP and
filter parameters of the last slice taken before them in the picture, in the
same way, and belong to that slice in deblocking. Ahead of the first slice taken they take pic_init_qp
(26 + pic_init_qp_minus26) and otherwise belong to that slice in deblocking,
with its filter parameters, so under disable_deblocking_filter_idc 2 the edge
between them and its macroblocks is filtered. The chroma QPs follow from the
luma QP through the PPS offsets, as for any macroblock, and no QP is taken from
an earlier picture.

The stream generator's cases ``nal_zero_run`` (three zero bytes inside
residual data), ``conceal_qp``, ``conceal_qp_head`` and ``conceal_qp_noref``
exercise the end of a NAL unit and the concealment QP in
``make streams-check``. For the last three the check compares the QP of every
CONCEAL line with the value that the generator derives from its own
description of the stream. The decode of ``conceal_qp`` must also equal
ffmpeg's decode of an equivalent stream that codes the concealed macroblocks
as P_Skip, whose QP the standard derives the same way.

In an MBAFF frame a concealed bottom macroblock keeps the field flag of a
decoded top macroblock, and a pair concealed as a whole is a frame pair. A
concealed field macroblock copies its own rows.

A slice is dropped and flagged as slice_order when its first_mb_in_slice lies
outside the picture or below the position reached, which is the address after
the last macroblock decoded or concealed. Uncovered macroblocks concealed at a
slice start count as concealed. A failed macroblock and the rest of its slice
do not, so a slice that starts at the failed macroblock is decoded and every
slice that starts below it is dropped.

Every slice header that parses builds its reference lists, also when its slice
is then dropped below the position reached. A list entry inside the active
list that holds no picture flags missing_ref and is filled with the reference
nearest to the picture order count of its slice header, by the rule for
concealment. The filled entry counts as a short-term reference with that
picture's picture order count, also when the picture is long-term, which
matters for temporal direct prediction and implicit weights. A
ref_pic_list_modification operation that names a picture absent from the DPB
still inserts its entry and shifts the list (clause 8.2.4.3), and the entry is
filled in the same way. A P or B slice without any reference picture is closed
at its first macroblock. Coefficients after scaling and all intermediate values
of the inverse transforms are saturated to the range -32768 to 32767.

6. C Interface
==============

The header ``dv/model/ids_model_api.h`` declares a C interface to the stages of
the model. Arrays of coefficients and samples are in raster order. The
functions are listed below.

===============================  ============================================================
Function                         Purpose
===============================  ============================================================
ids_decode_stream                Decodes a whole stream to a YUV file and an optional trace.
ids_dequant4x4, ids_dequant8x8   Scaling of a 4x4 or 8x8 block (clause 8.5.12.1).
ids_idct4x4, ids_idct8x8         Inverse transforms with the final rounding shift.
ids_luma_dc_transform            Intra 16x16 DC transform and scaling.
ids_chroma_dc_transform          4:2:0 chroma DC transform and scaling.
ids_range_error                  Reads and clears the saturation flag.
ids_intra_pred                   Intra 4x4, 8x8 (with reference filtering), 16x16 or
                                 chroma prediction from neighbour samples.
ids_luma_interp                  Six-tap luma interpolation from a reference window.
ids_chroma_interp                Bilinear chroma interpolation from a reference window.
ids_weighted_pred                Default, explicit or implicit sample weighting.
ids_boundary_strength            bS of one block pair from its inputs, including the MBAFF
                                 edge kind and field flags (zero for progressive frames).
ids_filter_indices               indexA and indexB from qPav and the filter offsets.
ids_filter_line                  Filters one line segment across an edge.
ids_cavlc_block                  Parses one residual_block_cavlc from a bit buffer.
ids_cabac_create, _destroy       CABAC engine on a bit buffer.
ids_cabac_init_contexts          Context initialization for a slice type and QP.
ids_cabac_init_engine            Arithmetic decoder initialization.
ids_cabac_decode_decision        One regular bin.
ids_cabac_decode_bypass          One bypass bin.
ids_cabac_decode_terminate       One terminate bin.
ids_cabac_state, _context        Range, offset and bit position; one context's state.
===============================  ============================================================

``make -f dv/model/model.mk model`` builds ``build/model/libids_model.a`` for
the testbenches and the driver ``build/model/ids_model``.

7. Comparison With ffmpeg
=========================

``make model-check`` reads the model driver of the stream generator's build
(``build/streamgen/model/ids_model``), generates streams with ffmpeg's libx264
from lavfi sources into ``build/model/streams``, decodes each with ffmpeg to
yuv420p and with the model, and compares the two byte for byte. A failing
stream is reported with its first differing frame (in output order) and the
column and row of the 16x16 macroblock that holds the first differing sample.
The variable ``BUILD_DIR`` moves the build and the streams elsewhere. The
streams are listed below with the result of the last run, which took about 50
seconds.

==================  =========  =====================================================  ======
Stream              Size       Encoder settings                                       Result
==================  =========  =====================================================  ======
i_cavlc_64          64x64      CAVLC, I only, QP 26, no 8x8 transform                 match
i_cabac_64          64x64      CABAC, I only, QP 22, no 8x8 transform                 match
i_cavlc_8x8         96x64      CAVLC, I only, QP 24, 8x8 transform                    match
i_cabac_8x8         96x64      CABAC, I only, QP 24, 8x8 transform                    match
p1_cavlc_176        176x144    CAVLC, IPPP, 1 reference, no 8x8 transform             match
p3_cavlc_176        176x144    CAVLC, IPPP, 3 references                              match
p1_cabac_176        176x144    CABAC, IPPP, 1 reference, no 8x8 transform             match
p3_cabac_352        352x288    CABAC, IPPP, 3 references                              match
cqm_jvt             128x96     CABAC, cqm=jvt                                         match
cqm_file            128x96     CAVLC, custom matrices from a cqmfile                  match
constrained         128x96     CABAC, constrained intra prediction                    match
slices4             176x144    CABAC, 4 slices                                        match
slices4_cavlc       176x144    CAVLC, 4 slices                                        match
deblock_off         128x96     CABAC, deblock offsets -3,2                            match
no_deblock          128x96     CAVLC, deblocking disabled                             match
wide_3840           3840x32    CABAC, 2 references                                    match
noise_qp22          128x96     CABAC, QP 22, temporal noise                           match
weightp2            176x144    CABAC, fade, weightp=2                                 match
b2_spatial          176x144    CABAC, 2 B frames, spatial direct                      match
b3_temporal         176x144    CABAC, 3 B frames, temporal direct                     match
b2_cavlc            128x96     CAVLC, 2 B frames                                      match
b3_weightb          176x144    CABAC, fade, 3 B frames, weightb, B pyramid            match
b_pyramid_352       352x288    CABAC, 3 B frames, 4 references, weightp=2             match
p_noise_352         352x288    CAVLC, QP 22, noise, 3 references                      match
b_temporal_cqm      176x144    CAVLC, temporal direct, cqm=jvt, noise                 match
b_slices3           176x144    CABAC, 2 B frames, 3 slices, deblock 2,-1              match
idr_gop5            128x96     CABAC, 2 B frames, IDR every 5 frames                  match
mbaff               176x144    CABAC, interlaced=1, tff, progressive source           match
==================  =========  =====================================================  ======

The stream mbaff is MBAFF coded, but its progressive source leaves every pair a
frame pair. The MBAFF streams listed below take a rotating test pattern and
weave pairs of its frames into interlaced frames with the ``interlace`` filter,
so that libx264 codes a mix of field and frame pairs. For each of them the
check also requires both field and frame macroblocks in the model's trace.
Every one is coded with interlaced=1, and tff or bff gives the field order of
the source.

==========================  =======  ================================================  ======
Stream                      Size     Encoder settings                                  Result
==========================  =======  ================================================  ======
mbaff_p_cavlc               176x144  CAVLC, IPPP, 3 references, tff                    match
mbaff_p_cabac_4x4           176x144  CABAC, IPPP, 2 references, no 8x8, bff            match
mbaff_i_cavlc               176x144  CAVLC, I only, QP 22, tff                         match
mbaff_i_cabac_4x4           176x144  CABAC, I only, QP 22, no 8x8, bff                 match
mbaff_b_spatial             176x144  CABAC, 2 B, spatial direct, all partitions, tff   match
mbaff_b_temporal            176x144  CABAC, 3 B, temporal direct, all partitions, bff  match
mbaff_b_spatial_cavlc       176x144  CAVLC, 2 B, spatial direct, bff                   match
mbaff_b_temporal_cavlc_4x4  176x144  CAVLC, 2 B, temporal direct, no 8x8, tff          match
mbaff_64                    64x64    CABAC, 2 B, tff                                   match
mbaff_64_cavlc              64x64    CAVLC, 2 B, bff                                   match
mbaff_352                   352x288  CABAC, 2 B, B pyramid, 3 references, tff          match
mbaff_352_cavlc             352x288  CAVLC, 2 B, temporal direct, scrolling, bff       match
mbaff_weightb               176x144  CABAC, fade, 3 B, implicit weights, tff           match
mbaff_slices                176x144  CABAC, 2 B, 3 slices, deblock 2,-1, tff           match
mbaff_constrained           176x144  CAVLC, 2 B, constrained intra, bff                match
mbaff_noise                 176x144  CABAC, QP 22, noise, 3 references, tff            match
==========================  =======  ================================================  ======

The streams below repeat the MBAFF tests of the top-level full set with the
same lavfi sources and libx264 settings (default rate control), so that the
model is known to match ffmpeg on each of them. All but top_mbaff_3840 are
also checked for field and frame macroblocks. The last run took about 75
seconds for the whole check.

=============================  ========  =================================================  ======
Stream                         Size      Encoder settings                                   Result
=============================  ========  =================================================  ======
top_mbaff_cabac_spatial        176x144   CABAC, 2 B, spatial direct, weightb, all parts     match
top_mbaff_cabac_temporal       176x144   CABAC, 2 B, temporal direct, bff                   match
top_mbaff_cavlc_spatial        176x144   CAVLC, 2 B, spatial direct, weightb, 3 slices      match
top_mbaff_cavlc_temporal       176x144   CAVLC, 2 B, temporal direct, no 8x8, all parts     match
top_mbaff_cip                  176x144   CAVLC, 2 B, constrained intra, bff                 match
top_mbaff_slices_idc           176x144   CABAC, 2 B, 3 slices, deblock 2,-1                 match
top_mbaff_64                   64x64     CABAC, 2 B                                         match
top_mbaff_256                  256x64    CABAC, 2 B, bff                                    match
top_mbaff_3840                 3840x32   CABAC, 1 B, scrolling                              match
top_mbaff_colocated_rows       176x144   CABAC, 3 B, temporal direct, all parts, subme 9    match
top_mbaff_colocated_spatial    176x144   CABAC, 3 B, spatial direct, all parts, subme 9     match
top_mbaff_dbf_parity           176x144   CABAC, P only, 4 references, all parts             match
=============================  ========  =================================================  ======

I_PCM, explicit bi-prediction weights, long-term references with MMCO and
disable_deblocking_filter_idc 2 are decoded by the model but are not produced
by libx264, so this check does not compare them against ffmpeg. In MBAFF this
also holds for explicit weighted P prediction, which libx264 refuses with
interlaced coding. Under constrained intra prediction, a left neighbour
column whose two halves differ in availability (possible only in MBAFF) is
handled as clause 8.3.4 requires but does not occur in mbaff_constrained.
libx264 does not always avoid intra modes that need the left column beside a
mixed intra and inter field pair. Such a stream does not conform, ffmpeg
reports a decoding error on it, and it is not used.
