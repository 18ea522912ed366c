// ============================================================================
// ids_decoder.h : H.264 High profile macroblock reference decoder
// ============================================================================
#pragma once
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>
#include "ids_bits.h"
#include "ids_cabac.h"

namespace ids {

// ----------------------------------------------------------------------------
// Parameter sets
// ----------------------------------------------------------------------------
struct Sps {
    bool    valid                  = false;
    int     profile_idc            = 0;
    int     level_idc              = 0;
    int     chroma_format_idc      = 1;
    int     bit_depth_luma         = 8;
    int     bit_depth_chroma       = 8;
    bool    transform_bypass       = false;
    bool    scaling_present        = false;
    uint8_t scaling4[6][16]        = {};
    uint8_t scaling8[2][64]        = {};
    int     log2_max_frame_num     = 4;
    int     poc_type               = 0;
    int     log2_max_poc_lsb       = 4;
    bool    delta_poc_always_zero  = false;
    int     offset_for_non_ref_pic = 0;
    int     offset_top_to_bottom   = 0;
    int     num_ref_frames_in_cycle = 0;
    int     offset_for_ref_frame[256] = {};
    int     max_num_ref_frames     = 0;
    bool    gaps_allowed           = false;
    int     width_mbs              = 0;
    int     height_mbs             = 0;
    bool    frame_mbs_only         = true;
    bool    mbaff                  = false;
    bool    direct_8x8_inference   = false;
    int     crop_left = 0, crop_right = 0, crop_top = 0, crop_bottom = 0;
    int     max_num_reorder        = -1;
    int     max_dec_frame_buffering = -1;
};

struct Pps {
    bool    valid                    = false;
    int     sps_id                   = 0;
    bool    cabac                    = false;
    bool    bottom_field_poc_present = false;
    int     num_slice_groups         = 1;
    int     num_ref_idx_default[2]   = {1, 1};
    bool    weighted_pred            = false;
    int     weighted_bipred_idc      = 0;
    int     pic_init_qp              = 26;
    int     chroma_qp_offset[2]      = {0, 0};
    bool    deblocking_control       = false;
    bool    constrained_intra_pred   = false;
    bool    redundant_pic_cnt_present = false;
    bool    transform_8x8_mode       = false;
    bool    scaling_present          = false;
    bool    list_present[8]          = {};
    bool    list_default[8]          = {};
    uint8_t scaling4[6][16]          = {};
    uint8_t scaling8[2][64]          = {};
};

// ----------------------------------------------------------------------------
// Pictures
// ----------------------------------------------------------------------------
struct MbMotion {
    bool    intra = true;
    bool    field = false;
    int16_t mv[2][16][2] = {};
    int8_t  ref_idx[2][16];
    int     ref_pic[2][16];
    int8_t  ref_par[2][16];
};

struct Picture {
    int                   id           = 0;
    int                   width        = 0;
    int                   height       = 0;
    std::vector<uint8_t>  y, u, v;
    int                   poc          = 0;
    int                   poc_top      = 0;
    int                   poc_bottom   = 0;
    int                   frame_num    = 0;
    int                   frame_num_wrap = 0;
    int                   long_term_idx = -1;
    bool                  short_ref    = false;
    bool                  long_ref     = false;
    bool                  wait_output  = false;
    int                   decode_index = 0;
    int                   slot         = 0;
    bool                  idr_or_mmco5 = false;
    std::vector<MbMotion> motion;
    bool is_ref() const { return short_ref || long_ref; }
};
using PicPtr = std::shared_ptr<Picture>;

// ----------------------------------------------------------------------------
// Slice header
// ----------------------------------------------------------------------------
struct Mmco {
    int op = 0, diff_pic_nums_minus1 = 0, long_term_pic_num = 0, long_term_frame_idx = 0, max_long_term_idx_plus1 = 0;
};

struct SliceHeader {
    int  nal_type = 0, nal_ref_idc = 0;
    int  first_mb = 0, slice_type = 0, pps_id = 0, frame_num = 0;
    bool field_pic = false, bottom_field = false;
    int  idr_pic_id = 0, poc_lsb = 0, delta_poc_bottom = 0, delta_poc[2] = {0, 0};
    int  redundant_pic_cnt = 0;
    bool direct_spatial = false;
    bool num_ref_override = false;
    int  num_ref_idx_active[2] = {0, 0};
    bool modification_flag[2] = {false, false};
    std::vector<std::pair<int, int>> modification[2];
    int  luma_log2_wd = 0, chroma_log2_wd = 0;
    int  luma_weight[2][32] = {}, luma_offset[2][32] = {};
    int  chroma_weight[2][32][2] = {}, chroma_offset[2][32][2] = {};
    bool luma_weight_flag[2][32] = {}, chroma_weight_flag[2][32] = {};
    bool no_output_of_prior_pics = false, long_term_reference = false, adaptive_marking = false;
    std::vector<Mmco> mmco;
    int  cabac_init_idc = 0, slice_qp_delta = 0;
    int  disable_deblocking = 0, alpha_offset = 0, beta_offset = 0;
    bool is_idr() const { return nal_type == 5; }
    int  type() const { return slice_type % 5; }  // 0 P, 1 B, 2 I
};

// Per-slice state kept for deblocking and tracing
struct SliceInfo {
    int  disable_deblocking = 0;
    int  alpha_offset       = 0;
    int  beta_offset        = 0;
    int  conceal_qp         = 26;  // QPY of the last macroblock decoded, SliceQPY before one
    int  chroma_qp_offset[2] = {0, 0};
};

// ----------------------------------------------------------------------------
// Macroblock state
// ----------------------------------------------------------------------------
enum MbKind { kMbINxN, kMbI16, kMbIPcm, kMbP, kMbB, kMbPSkip, kMbBSkip, kMbBDirect };

struct MbData {
    int      slice = -1;
    int      kind = kMbPSkip;
    int      mb_type = 0;
    bool     intra = false, skip = false, t8x8 = false, concealed = false;
    bool     field = false, field_coded = false;
    int      cbp = 0, qp = 0, qpc[2] = {0, 0}, qp_delta = 0;
    int      i16_mode = 0, chroma_mode = 0;
    int      part_w = 16, part_h = 16, num_parts = 1;
    int      sub_type[4] = {0, 0, 0, 0};
    bool     sub_direct[4] = {false, false, false, false};
    int8_t   ipred[16] = {};
    int16_t  mv[2][16][2] = {};
    int8_t   ref_idx[2][16];
    int      ref_pic[2][16];
    int8_t   ref_par[2][16];
    uint8_t  total_coeff[3][16] = {};
    uint32_t cbf_luma = 0;
    uint8_t  cbf_dc = 0, cbf_cb = 0, cbf_cr = 0;
    uint8_t  mvd[2][16][2] = {};
    bool     nonzero[16] = {};
};

// Parsed levels of the current macroblock, in scan order
struct MbCoeffs {
    int luma_dc[16];
    int luma[16][16];
    int luma8[4][64];
    int chroma_dc[2][4];
    int chroma_ac[2][4][16];
    uint8_t pcm[384];
};

// ----------------------------------------------------------------------------
// Options and error flags
// ----------------------------------------------------------------------------
struct DecoderOptions {
    bool        decode_order  = false;
    bool        nv12          = false;
    bool        trace_bins    = false;
    bool        trace_mb_bits = false;
    FILE       *trace         = nullptr;
    FILE       *output        = nullptr;
    FILE       *log           = stderr;
};

enum ErrorFlag {
    kErrSyntax      = 1 << 0,
    kErrTruncated   = 1 << 1,
    kErrMbOverrun   = 1 << 2,
    kErrCabacEnd    = 1 << 3,
    kErrSliceOrder  = 1 << 4,
    kErrRange       = 1 << 5,
    kErrMissingRef  = 1 << 6,
    kErrUncovered   = 1 << 7,
    kErrUnsupported = 1 << 8,
};

class Decoder {
public:
    explicit Decoder(const DecoderOptions &options);
    void decode_stream(const uint8_t *data, size_t size);
    void flush();
    int  frames_out() const { return frames_out_; }
    int  total_errors() const { return total_errors_; }

    // exposed for the C API and the trace
    Sps  sps_[32];
    Pps  pps_[256];

private:
    // ids_params.cpp
    void parse_sps(BitReader &r);
    void parse_pps(BitReader &r);

    // ids_slice.cpp
    int  parse_slice_header(BitReader &r, const NalUnit &nal, SliceHeader &sh);
    bool first_mb_outside(uint32_t first_mb, const BitReader &r) const;
    void compute_poc(const SliceHeader &sh);
    void init_ref_lists(const SliceHeader &sh);
    void modify_ref_lists(const SliceHeader &sh);
    void mark_references();
    void trace_slice_header(const SliceHeader &sh);

    // ids_decoder.cpp
    void handle_slice(const NalUnit &nal);
    bool is_new_picture(const SliceHeader &sh) const;
    void start_picture(const SliceHeader &sh);
    void finish_picture();
    void output_picture(const PicPtr &pic);
    void bump(bool flush_all);
    void conceal_mb(int addr, int slice);
    void conceal_range(int from, int to, int flag);
    PicPtr concealment_ref() const;

    // ids_mb.cpp
    void decode_slice_data(BitReader &r);
    bool decode_mb(BitReader &r, int addr, bool skipped, bool field, bool field_coded);
    bool parse_mb_cavlc(BitReader &r, MbData &mb);
    bool parse_mb_cabac(MbData &mb);
    bool parse_residual(BitReader &r, MbData &mb);
    void derive_motion(MbData &mb, int addr);
    void derive_direct(MbData &mb, int addr, int sub_lo, int sub_hi);
    void mv_pred(int addr, const MbData &mb, int list, int ref, int bx, int by, int bw, int bh, int shape,
                 int &mvx, int &mvy);
    void neighbour_motion(int addr, const MbData &mb, int list, int x, int y, int &ref, int &mvx, int &mvy,
                          bool &avail);

    // neighbours
    int  pair_available(int addr, int n, bool any_slice = false) const;
    int  inferred_field(int addr) const;
    void mb_origin(int addr, bool chroma, int &x, int &y, int &row_step) const;
    bool neighbour_loc(int addr, int xn, int yn, bool chroma, int &nb_addr, int &xw, int &yw,
                       bool any_slice = false) const;
    int  mb_available(int addr, int n) const;
    bool neighbour_4x4(int addr, int x, int y, int &nb_addr, int &nb_blk) const;
    int  ref_parity(int addr, int ref) const { return (ref & 1) ? 1 - (addr & 1) : (addr & 1); }
    const PicPtr &field_ref(int list, int ref, int addr, int &parity) const;
    int  field_poc(const Picture &pic, int parity) const { return parity ? pic.poc_bottom : pic.poc_top; }
    void implicit_weights(int addr, int ref0, int ref1, int &w0, int &w1) const;
    bool col_block(int addr, int cblk, const PicPtr &col_pic, const MbMotion *&col, int &blk, int &scale) const;
    const MbData *mb_at(int addr) const { return addr >= 0 ? &mbs_[addr] : nullptr; }

    // CABAC syntax elements
    int  cabac_mb_skip(int addr);
    int  cabac_field_flag(int addr);
    int  cabac_mb_type(int addr);
    int  cabac_mb_type_i(int ctx_offset, bool prefix_ctx, int addr);
    int  cabac_sub_mb_type();
    int  cabac_ref_idx(int addr, const MbData &mb, int list, int blk);
    int  cabac_mvd(int addr, const MbData &mb, int list, int blk, int comp);
    int  cabac_cbp(int addr, const MbData &mb);
    int  cabac_qp_delta();
    int  cabac_chroma_mode(int addr);
    bool cabac_residual_block(int addr, MbData &mb, int cat, int blk, int *levels, int max_coeff, int &count);
    int  cabac_cbf_ctx(int addr, const MbData &mb, int cat, int blk);

    // ids_recon.cpp
    void reconstruct_mb(int addr);
    void inter_pred_mb(int addr, uint8_t pred_y[256], uint8_t pred_u[64], uint8_t pred_v[64]);
    void intra_refs_luma(int addr, int x, int y, int size, struct IntraRefs &refs, bool for_blk);
    void intra_refs_chroma(int addr, int plane, struct IntraRefs &refs);

    // ids_deblock.cpp
    void deblock_picture();
    void deblock_mb(int addr);
    void deblock_mb_mbaff(int addr);
    int  boundary_strength(int addr_q, int blk_q, int addr_p, int blk_p, bool mb_edge, bool vertical);

    void trace_mb(int addr);
    void trace_samples(const char *tag, int addr);

    DecoderOptions opt_;
    int            total_errors_ = 0;
    int            frames_out_   = 0;

    // active state
    const Sps     *sps_active_ = nullptr;
    const Pps     *pps_active_ = nullptr;
    SliceHeader    sh_;
    SliceHeader    prev_sh_;
    bool           have_prev_sh_ = false;
    int            slice_num_    = -1;
    std::vector<SliceInfo> slices_;
    bool           head_concealed_ = false;
    PicPtr         cur_;
    std::vector<MbData> mbs_;
    int            width_mbs_ = 0, height_mbs_ = 0, num_mbs_ = 0;
    bool           mbaff_ = false;
    int            last_decoded_mb_ = -1;
    int            closed_at_ = -1;
    int            pic_errors_ = 0;
    int            decode_counter_ = 0;
    int            next_pic_id_ = 1;
    int            mb_qp_ = 26, prev_qp_delta_ = 0;
    bool           prev_mb_had_delta_ = false;
    uint8_t        scale4_[6][16] = {};
    uint8_t        scale8_[2][64] = {};

    // POC and reference state
    int  prev_poc_msb_ = 0, prev_poc_lsb_ = 0;
    int  prev_frame_num_offset_ = 0, prev_frame_num_ = 0;
    bool prev_ref_has_mmco5_ = false;
    int  cur_poc_ = 0, cur_poc_top_ = 0, cur_poc_bottom_ = 0;
    std::vector<PicPtr> dpb_;
    std::vector<PicPtr> out_queue_;
    std::vector<PicPtr> ref_list_[2];
    bool ref_long_[2][32] = {};
    int  implicit_w_[32][32][2] = {};

    // entropy
    CabacEngine cabac_;
    BitReader  *reader_ = nullptr;
    BinCounts   slice_bins_start_;
    MbCoeffs    coef_;
};

}  // namespace ids
