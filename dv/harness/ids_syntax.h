// ============================================================================
// ids_syntax.h : host parse of NAL units, SPS, PPS, slice header
// ============================================================================
#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace harness {

// ----------------------------------------------------------------------------
// NAL units
// ----------------------------------------------------------------------------
enum NalType {
  NAL_SLICE = 1,
  NAL_IDR   = 5,
  NAL_SEI   = 6,
  NAL_SPS   = 7,
  NAL_PPS   = 8,
  NAL_AUD   = 9
};

struct NalUnit {
  int                  type    = 0;
  int                  ref_idc = 0;
  size_t               start   = 0;  // first byte of the start code
  size_t               end     = 0;  // one past the last payload byte
  std::vector<uint8_t> rbsp;
};

std::vector<NalUnit> split_nal_units(const std::vector<uint8_t> &stream);

class RbspReader {
 public:
  explicit RbspReader(const std::vector<uint8_t> &data) : data_(data) {}

  uint32_t u(int n);
  uint32_t ue();
  int32_t  se();
  bool     more_rbsp_data() const;
  bool     overrun() const { return overrun_; }
  size_t   bits_read() const { return pos_; }

 private:
  const std::vector<uint8_t> &data_;
  size_t                      pos_     = 0;
  bool                        overrun_ = false;
};

// ----------------------------------------------------------------------------
// Parameter sets
// ----------------------------------------------------------------------------
// Scaling lists are kept in raster order, after the fall-back rules.
struct ScalingMatrix {
  std::array<std::array<uint8_t, 16>, 6> list4x4;
  std::array<std::array<uint8_t, 64>, 6> list8x8;
};

struct Sps {
  bool          valid                             = false;
  int           profile_idc                       = 0;
  int           level_idc                         = 0;
  int           constraint_flags                  = 0;
  int           chroma_format_idc                 = 1;
  int           bit_depth_luma                    = 8;
  int           bit_depth_chroma                  = 8;
  bool          qpprime_y_zero_bypass             = false;
  bool          seq_scaling_matrix_present        = false;
  ScalingMatrix scaling;
  int           log2_max_frame_num                = 4;
  int           poc_type                          = 0;
  int           log2_max_poc_lsb                  = 4;
  bool          delta_pic_order_always_zero       = false;
  int           offset_for_non_ref_pic            = 0;
  int           offset_for_top_to_bottom_field    = 0;
  int           num_ref_frames_in_poc_cycle       = 0;
  std::vector<int> offset_for_ref_frame;
  int           max_num_ref_frames                = 0;
  bool          gaps_in_frame_num_allowed         = false;
  int           width_mbs                         = 0;
  int           height_map_units                  = 0;
  bool          frame_mbs_only                    = true;
  bool          mb_adaptive_frame_field           = false;
  bool          direct_8x8_inference              = false;
  int           crop_left                         = 0;
  int           crop_right                        = 0;
  int           crop_top                          = 0;
  int           crop_bottom                       = 0;
  int           max_dec_frame_buffering           = -1;
  int           num_reorder_frames                = -1;

  int height_mbs() const { return height_map_units * (frame_mbs_only ? 1 : 2); }
  int width() const { return width_mbs * 16; }
  int height() const { return height_mbs() * 16; }
  int crop_width() const { return width() - 2 * (crop_left + crop_right); }
  int crop_height() const {
    return height() - 2 * (frame_mbs_only ? 1 : 2) * (crop_top + crop_bottom);
  }
};

struct Pps {
  bool          valid                          = false;
  int           sps_id                         = 0;
  bool          entropy_coding_mode            = false;
  bool          bottom_field_pic_order_present = false;
  int           num_slice_groups               = 1;
  int           num_ref_idx_l0_default         = 1;
  int           num_ref_idx_l1_default         = 1;
  bool          weighted_pred                  = false;
  int           weighted_bipred_idc            = 0;
  int           pic_init_qp                    = 26;
  int           pic_init_qs                    = 26;
  int           chroma_qp_index_offset         = 0;
  bool          deblocking_filter_control      = false;
  bool          constrained_intra_pred         = false;
  bool          redundant_pic_cnt_present      = false;
  bool          transform_8x8_mode             = false;
  bool          pic_scaling_matrix_present     = false;
  int           second_chroma_qp_index_offset  = 0;

  // Pic-level lists as coded; the effective matrix needs the SPS too.
  std::array<int, 12>                    list_state{};
  std::array<std::array<uint8_t, 64>, 12> lists{};
};

// Effective matrix of one picture, per the fall-back rules of Table 7-2.
ScalingMatrix effective_scaling(const Sps &sps, const Pps &pps);

// ----------------------------------------------------------------------------
// Slice header
// ----------------------------------------------------------------------------
struct Mmco {
  int op                             = 0;
  int difference_of_pic_nums_minus1  = 0;
  int long_term_pic_num              = 0;
  int long_term_frame_idx            = 0;
  int max_long_term_frame_idx_plus1  = 0;
};

struct SliceHeader {
  int               nal_ref_idc             = 0;
  bool              idr                     = false;
  int               first_mb                = 0;
  int               slice_type              = 0;  // 0 P, 1 B, 2 I, 3 SP, 4 SI
  int               pps_id                  = 0;
  int               frame_num               = 0;
  bool              field_pic               = false;
  bool              bottom_field            = false;
  int               idr_pic_id              = 0;
  int               poc_lsb                 = 0;
  int               delta_poc_bottom        = 0;
  int               delta_poc[2]            = {0, 0};
  int               redundant_pic_cnt       = 0;
  bool              direct_spatial          = false;
  int               num_ref_idx_active[2]   = {0, 0};
  bool              no_output_of_prior_pics = false;
  bool              long_term_reference     = false;
  bool              adaptive_marking        = false;
  std::vector<Mmco> mmco;
  size_t            header_bits = 0;  // RBSP bits up to the end of dec_ref_pic_marking
  size_t            data_bits   = 0;  // RBSP bits up to slice_data, before CABAC alignment
};

struct ParameterSets {
  std::array<Sps, 32>  sps;
  std::array<Pps, 256> pps;
};

// Returns an empty string on success, else the reason.
std::string parse_sps(const NalUnit &nal, ParameterSets &sets);
std::string parse_pps(const NalUnit &nal, ParameterSets &sets);
std::string parse_slice_header(const NalUnit &nal, const ParameterSets &sets,
                               SliceHeader &header);

// True when header belongs to another picture than previous, the slice
// before it (ITU-T H.264, clause 7.4.1.2.4)
bool starts_new_picture(const SliceHeader &header, const SliceHeader &previous);

extern const uint8_t kZigzag4x4[16];
extern const uint8_t kZigzag8x8[64];

}  // namespace harness
