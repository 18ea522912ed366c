// ============================================================================
// ids_sg_syntax.h : parameter sets and slice header, parse and write
// ============================================================================
#pragma once
#include <cstdint>
#include <vector>

#include "ids_sg_bits.h"

namespace ids_sg {

enum SliceType { kSliceP = 0, kSliceB = 1, kSliceI = 2 };

// ----------------------------------------------------------------------------
// Sequence parameter set (the fields a slice header depends on)
// ----------------------------------------------------------------------------
struct Sps {
    bool valid              = false;
    int  profile_idc        = 100;
    int  level_idc          = 30;
    int  id                 = 0;
    int  chroma_format_idc  = 1;
    int  log2_max_frame_num = 4;
    int  poc_type           = 2;
    int  log2_max_poc_lsb   = 4;
    bool delta_poc_always_zero = false;
    int  offset_for_non_ref_pic = 0;
    int  offset_top_to_bottom   = 0;
    std::vector<int> offset_for_ref_frame;
    int  max_num_ref_frames = 1;
    int  width_mbs          = 1;
    int  height_mbs         = 1;
    bool frame_mbs_only     = true;
    bool mbaff              = false;
    bool direct_8x8_inference = true;
};

// ----------------------------------------------------------------------------
// Picture parameter set; bits after redundant_pic_cnt_present_flag are kept raw
// ----------------------------------------------------------------------------
struct Pps {
    bool valid                    = false;
    int  id                       = 0;
    int  sps_id                   = 0;
    bool cabac                    = false;
    bool bottom_field_poc_present = false;
    int  num_slice_groups_minus1  = 0;
    int  num_ref_idx_default[2]   = {1, 1};
    bool weighted_pred            = false;
    int  weighted_bipred_idc      = 0;
    int  pic_init_qp              = 26;
    int  pic_init_qs              = 26;
    int  chroma_qp_index_offset   = 0;
    bool deblocking_control       = true;
    bool constrained_intra_pred   = false;
    bool redundant_pic_cnt_present = false;
    bool transform_8x8_mode       = false;
    std::vector<uint8_t> tail;
    size_t               tail_bits = 0;
};

// ----------------------------------------------------------------------------
// Slice header
// ----------------------------------------------------------------------------
struct Mmco {
    int op   = 0;
    int arg0 = 0;  // difference_of_pic_nums_minus1, long_term_pic_num or max_long_term_frame_idx_plus1
    int arg1 = 0;  // long_term_frame_idx for operation 3
};

struct ListMod {
    int idc   = 0;
    int value = 0;
};

struct WeightEntry {
    bool luma_flag      = false;
    int  luma_weight    = 0;
    int  luma_offset    = 0;
    bool chroma_flag    = false;
    int  chroma_weight[2] = {0, 0};
    int  chroma_offset[2] = {0, 0};
};

struct SliceHeader {
    int  nal_type        = 1;
    int  nal_ref_idc     = 0;
    int  first_mb        = 0;
    int  slice_type      = 0;
    int  pps_id          = 0;
    int  frame_num       = 0;
    bool field_pic       = false;
    bool bottom_field    = false;
    int  idr_pic_id      = 0;
    int  poc_lsb         = 0;
    int  delta_poc_bottom = 0;
    int  delta_poc[2]    = {0, 0};
    int  redundant_pic_cnt = 0;
    bool direct_spatial  = true;
    bool num_ref_override = false;
    int  num_ref_idx_active[2] = {0, 0};
    bool mod_flag[2]     = {false, false};
    std::vector<ListMod> mods[2];
    int  luma_log2_wd    = 0;
    int  chroma_log2_wd  = 0;
    std::vector<WeightEntry> weights[2];
    bool no_output_of_prior_pics = false;
    bool long_term_reference     = false;
    bool adaptive_marking        = false;
    std::vector<Mmco> mmco;
    int  cabac_init_idc  = 0;
    int  slice_qp_delta  = 0;
    int  disable_deblocking = 0;
    int  alpha_offset_div2  = 0;
    int  beta_offset_div2   = 0;

    int  type() const { return slice_type % 5; }
    bool idr() const { return nal_type == 5; }
    bool has_weights(const Pps &pps) const {
        return (pps.weighted_pred && type() == kSliceP) || (pps.weighted_bipred_idc == 1 && type() == kSliceB);
    }
};

// ----------------------------------------------------------------------------
// Parsers and writers
// ----------------------------------------------------------------------------
bool parse_sps(const std::vector<uint8_t> &rbsp, Sps &sps);
bool parse_pps(const std::vector<uint8_t> &rbsp, const Sps *sps_table, Pps &pps);
bool parse_slice_header(BitReader &r, int nal_type, int nal_ref_idc, const Sps &sps, const Pps &pps,
                        SliceHeader &sh);

void write_sps(BitWriter &w, const Sps &sps);
void write_pps(BitWriter &w, const Pps &pps);
void write_slice_header(BitWriter &w, const Sps &sps, const Pps &pps, const SliceHeader &sh);

}  // namespace ids_sg
