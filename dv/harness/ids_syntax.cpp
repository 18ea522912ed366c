// ============================================================================
// ids_syntax.cpp : host parse of NAL units, SPS, PPS, slice header
// ============================================================================
#include "ids_syntax.h"

namespace harness {

const uint8_t kZigzag4x4[16] = {0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15};

const uint8_t kZigzag8x8[64] = {
    0,  1,  8,  16, 9,  2,  3,  10, 17, 24, 32, 25, 18, 11, 4,  5,
    12, 19, 26, 33, 40, 48, 41, 34, 27, 20, 13, 6,  7,  14, 21, 28,
    35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23, 30, 37, 44, 51,
    58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63};

// ----------------------------------------------------------------------------
// Default scaling lists, in zig-zag order (Tables 7-3 and 7-4)
// ----------------------------------------------------------------------------
static const uint8_t kDefault4x4Intra[16] = {6,  13, 13, 20, 20, 20, 28, 28,
                                             28, 28, 32, 32, 32, 37, 37, 42};
static const uint8_t kDefault4x4Inter[16] = {10, 14, 14, 20, 20, 20, 24, 24,
                                             24, 24, 27, 27, 27, 30, 30, 34};
static const uint8_t kDefault8x8Intra[64] = {
    6,  10, 10, 13, 11, 13, 16, 16, 16, 16, 18, 18, 18, 18, 18, 23,
    23, 23, 23, 23, 23, 25, 25, 25, 25, 25, 25, 25, 27, 27, 27, 27,
    27, 27, 27, 27, 29, 29, 29, 29, 29, 29, 29, 31, 31, 31, 31, 31,
    31, 33, 33, 33, 33, 33, 36, 36, 36, 36, 38, 38, 38, 40, 40, 42};
static const uint8_t kDefault8x8Inter[64] = {
    9,  13, 13, 15, 13, 15, 17, 17, 17, 17, 19, 19, 19, 19, 19, 21,
    21, 21, 21, 21, 21, 22, 22, 22, 22, 22, 22, 22, 24, 24, 24, 24,
    24, 24, 24, 24, 25, 25, 25, 25, 25, 25, 25, 27, 27, 27, 27, 27,
    27, 28, 28, 28, 28, 28, 30, 30, 30, 30, 32, 32, 32, 33, 33, 35};

enum ListState { LIST_ABSENT = 0, LIST_CODED = 1, LIST_DEFAULT = 2 };

// ----------------------------------------------------------------------------
// Annex B split
// ----------------------------------------------------------------------------
std::vector<NalUnit> split_nal_units(const std::vector<uint8_t> &stream) {
  std::vector<NalUnit> units;
  std::vector<size_t>  payload_starts;
  std::vector<size_t>  code_starts;
  size_t               size = stream.size();

  for (size_t i = 0; i + 2 < size; ++i) {
    if (stream[i] == 0 && stream[i + 1] == 0 && stream[i + 2] == 1) {
      size_t code = (i > 0 && stream[i - 1] == 0) ? i - 1 : i;
      code_starts.push_back(code);
      payload_starts.push_back(i + 3);
      i += 2;
    }
  }

  for (size_t n = 0; n < payload_starts.size(); ++n) {
    size_t begin = payload_starts[n];
    size_t end   = (n + 1 < payload_starts.size()) ? code_starts[n + 1] : size;
    while (end > begin && stream[end - 1] == 0) --end;
    if (end <= begin) continue;

    NalUnit nal;
    nal.start   = code_starts[n];
    nal.end     = end;
    nal.ref_idc = (stream[begin] >> 5) & 3;
    nal.type    = stream[begin] & 31;

    // Emulation prevention removal
    int zeros = 0;
    for (size_t i = begin + 1; i < end; ++i) {
      uint8_t byte = stream[i];
      if (zeros >= 2 && byte == 3) {
        zeros = 0;
        continue;
      }
      nal.rbsp.push_back(byte);
      zeros = (byte == 0) ? zeros + 1 : 0;
    }
    units.push_back(std::move(nal));
  }
  return units;
}

// ----------------------------------------------------------------------------
// RBSP reader
// ----------------------------------------------------------------------------
uint32_t RbspReader::u(int n) {
  uint32_t value = 0;
  for (int i = 0; i < n; ++i) {
    uint32_t bit = 0;
    if (pos_ < data_.size() * 8) {
      bit = (data_[pos_ >> 3] >> (7 - (pos_ & 7))) & 1;
    } else {
      overrun_ = true;
    }
    ++pos_;
    value = (value << 1) | bit;
  }
  return value;
}

uint32_t RbspReader::ue() {
  int zeros = 0;
  while (u(1) == 0) {
    if (++zeros > 31 || overrun_) {
      overrun_ = true;
      return 0;
    }
  }
  if (zeros == 0) return 0;
  return ((1u << zeros) - 1) + u(zeros);
}

int32_t RbspReader::se() {
  uint32_t code = ue();
  return (code & 1) ? int32_t((code + 1) / 2) : -int32_t(code / 2);
}

bool RbspReader::more_rbsp_data() const {
  size_t last_one = 0;
  bool   found    = false;
  for (size_t byte = data_.size(); byte-- > 0 && !found;) {
    if (data_[byte] == 0) continue;
    for (int bit = 0; bit < 8; ++bit) {
      if ((data_[byte] >> bit) & 1) {
        last_one = byte * 8 + (7 - bit);
        found    = true;
        break;
      }
    }
  }
  return found && pos_ < last_one;
}

// ----------------------------------------------------------------------------
// Scaling lists
// ----------------------------------------------------------------------------
static int parse_scaling_list(RbspReader &reader, uint8_t *raster, int size) {
  const uint8_t *scan       = (size == 16) ? kZigzag4x4 : kZigzag8x8;
  int            last_scale = 8;
  int            next_scale = 8;
  for (int j = 0; j < size; ++j) {
    if (next_scale != 0) {
      int delta  = reader.se();
      next_scale = (last_scale + delta + 256) % 256;
      if (j == 0 && next_scale == 0) return LIST_DEFAULT;
    }
    int value         = (next_scale == 0) ? last_scale : next_scale;
    raster[scan[j]]   = uint8_t(value);
    last_scale        = value;
  }
  return LIST_CODED;
}

static void default_list(int index, uint8_t *raster) {
  if (index < 6) {
    const uint8_t *table = (index < 3) ? kDefault4x4Intra : kDefault4x4Inter;
    for (int j = 0; j < 16; ++j) raster[kZigzag4x4[j]] = table[j];
  } else {
    const uint8_t *table = ((index - 6) % 2 == 0) ? kDefault8x8Intra : kDefault8x8Inter;
    for (int j = 0; j < 64; ++j) raster[kZigzag8x8[j]] = table[j];
  }
}

// Resolves twelve lists from coded state; fallback is the list set used by
// rule B for lists 0, 3, 6 and 7, or null for rule A.
static void resolve_lists(const std::array<int, 12>                     &state,
                          const std::array<std::array<uint8_t, 64>, 12> &coded,
                          const std::array<std::array<uint8_t, 64>, 12> *fallback,
                          std::array<std::array<uint8_t, 64>, 12>       &out) {
  for (int i = 0; i < 12; ++i) {
    int size = (i < 6) ? 16 : 64;
    if (state[i] == LIST_CODED) {
      out[i] = coded[i];
    } else if (state[i] == LIST_DEFAULT) {
      default_list(i, out[i].data());
    } else {
      bool first = (i == 0 || i == 3 || i == 6 || i == 7);
      if (first) {
        if (fallback) {
          out[i] = (*fallback)[i];
        } else {
          default_list(i, out[i].data());
        }
      } else {
        int previous = (i < 6) ? i - 1 : i - 2;
        out[i]       = out[previous];
      }
    }
    for (int j = size; j < 64; ++j) out[i][j] = 0;
  }
}

static void flat_lists(std::array<std::array<uint8_t, 64>, 12> &out) {
  for (auto &list : out) list.fill(16);
}

static ScalingMatrix to_matrix(const std::array<std::array<uint8_t, 64>, 12> &lists) {
  ScalingMatrix matrix;
  for (int i = 0; i < 6; ++i)
    for (int j = 0; j < 16; ++j) matrix.list4x4[i][j] = lists[i][j];
  for (int i = 0; i < 6; ++i)
    for (int j = 0; j < 64; ++j) matrix.list8x8[i][j] = lists[6 + i][j];
  return matrix;
}

static std::array<std::array<uint8_t, 64>, 12> from_matrix(const ScalingMatrix &matrix) {
  std::array<std::array<uint8_t, 64>, 12> lists{};
  for (int i = 0; i < 6; ++i)
    for (int j = 0; j < 16; ++j) lists[i][j] = matrix.list4x4[i][j];
  for (int i = 0; i < 6; ++i)
    for (int j = 0; j < 64; ++j) lists[6 + i][j] = matrix.list8x8[i][j];
  return lists;
}

ScalingMatrix effective_scaling(const Sps &sps, const Pps &pps) {
  if (!pps.pic_scaling_matrix_present) return sps.scaling;

  std::array<std::array<uint8_t, 64>, 12> out{};
  if (sps.seq_scaling_matrix_present) {
    auto sequence = from_matrix(sps.scaling);
    resolve_lists(pps.list_state, pps.lists, &sequence, out);
  } else {
    resolve_lists(pps.list_state, pps.lists, nullptr, out);
  }
  return to_matrix(out);
}

// ----------------------------------------------------------------------------
// SPS
// ----------------------------------------------------------------------------
static void skip_hrd(RbspReader &reader) {
  int count = reader.ue() + 1;
  reader.u(4);
  reader.u(4);
  for (int i = 0; i < count; ++i) {
    reader.ue();
    reader.ue();
    reader.u(1);
  }
  reader.u(5);
  reader.u(5);
  reader.u(5);
  reader.u(5);
}

static void parse_vui(RbspReader &reader, Sps &sps) {
  if (reader.u(1)) {
    if (reader.u(8) == 255) {
      reader.u(16);
      reader.u(16);
    }
  }
  if (reader.u(1)) reader.u(1);
  if (reader.u(1)) {
    reader.u(3);
    reader.u(1);
    if (reader.u(1)) {
      reader.u(8);
      reader.u(8);
      reader.u(8);
    }
  }
  if (reader.u(1)) {
    reader.ue();
    reader.ue();
  }
  if (reader.u(1)) {
    reader.u(32);
    reader.u(32);
    reader.u(1);
  }
  bool nal_hrd = reader.u(1);
  if (nal_hrd) skip_hrd(reader);
  bool vcl_hrd = reader.u(1);
  if (vcl_hrd) skip_hrd(reader);
  if (nal_hrd || vcl_hrd) reader.u(1);
  reader.u(1);
  if (reader.u(1)) {
    reader.u(1);
    reader.ue();
    reader.ue();
    reader.ue();
    reader.ue();
    sps.num_reorder_frames      = reader.ue();
    sps.max_dec_frame_buffering = reader.ue();
  }
}

std::string parse_sps(const NalUnit &nal, ParameterSets &sets) {
  RbspReader reader(nal.rbsp);
  Sps        sps;
  sps.profile_idc      = reader.u(8);
  sps.constraint_flags = reader.u(8);
  sps.level_idc        = reader.u(8);
  uint32_t id          = reader.ue();
  if (id > 31) return "sps id out of range";

  std::array<int, 12>                     state{};
  std::array<std::array<uint8_t, 64>, 12> coded{};
  int                                     high_profiles[] = {100, 110, 122, 244, 44, 83,
                                                             86,  118, 128, 138, 139, 134, 135};
  bool                                    high = false;
  for (int profile : high_profiles) high |= (sps.profile_idc == profile);
  if (high) {
    sps.chroma_format_idc = reader.ue();
    if (sps.chroma_format_idc == 3) reader.u(1);
    sps.bit_depth_luma             = 8 + reader.ue();
    sps.bit_depth_chroma           = 8 + reader.ue();
    sps.qpprime_y_zero_bypass      = reader.u(1);
    sps.seq_scaling_matrix_present = reader.u(1);
    if (sps.seq_scaling_matrix_present) {
      int lists = (sps.chroma_format_idc != 3) ? 8 : 12;
      for (int i = 0; i < lists; ++i) {
        if (reader.u(1)) state[i] = parse_scaling_list(reader, coded[i].data(), i < 6 ? 16 : 64);
      }
    }
  }

  std::array<std::array<uint8_t, 64>, 12> lists{};
  if (sps.seq_scaling_matrix_present) {
    resolve_lists(state, coded, nullptr, lists);
  } else {
    flat_lists(lists);
  }
  sps.scaling = to_matrix(lists);

  sps.log2_max_frame_num = 4 + reader.ue();
  sps.poc_type           = reader.ue();
  if (sps.poc_type == 0) {
    sps.log2_max_poc_lsb = 4 + reader.ue();
  } else if (sps.poc_type == 1) {
    sps.delta_pic_order_always_zero    = reader.u(1);
    sps.offset_for_non_ref_pic         = reader.se();
    sps.offset_for_top_to_bottom_field = reader.se();
    sps.num_ref_frames_in_poc_cycle    = reader.ue();
    if (sps.num_ref_frames_in_poc_cycle > 255) return "poc cycle too long";
    for (int i = 0; i < sps.num_ref_frames_in_poc_cycle; ++i)
      sps.offset_for_ref_frame.push_back(reader.se());
  } else if (sps.poc_type != 2) {
    return "bad pic_order_cnt_type";
  }
  sps.max_num_ref_frames        = reader.ue();
  sps.gaps_in_frame_num_allowed = reader.u(1);
  sps.width_mbs                 = reader.ue() + 1;
  sps.height_map_units          = reader.ue() + 1;
  sps.frame_mbs_only            = reader.u(1);
  if (!sps.frame_mbs_only) sps.mb_adaptive_frame_field = reader.u(1);
  sps.direct_8x8_inference = reader.u(1);
  if (reader.u(1)) {
    sps.crop_left   = reader.ue();
    sps.crop_right  = reader.ue();
    sps.crop_top    = reader.ue();
    sps.crop_bottom = reader.ue();
  }
  if (reader.u(1)) parse_vui(reader, sps);
  if (reader.overrun()) return "sps truncated";

  sps.valid     = true;
  sets.sps[id]  = sps;
  return "";
}

// ----------------------------------------------------------------------------
// PPS
// ----------------------------------------------------------------------------
std::string parse_pps(const NalUnit &nal, ParameterSets &sets) {
  RbspReader reader(nal.rbsp);
  Pps        pps;
  uint32_t   id = reader.ue();
  if (id > 255) return "pps id out of range";
  pps.sps_id = reader.ue();
  if (pps.sps_id > 31 || !sets.sps[pps.sps_id].valid) return "pps refers to a missing sps";
  const Sps &sps = sets.sps[pps.sps_id];

  pps.entropy_coding_mode            = reader.u(1);
  pps.bottom_field_pic_order_present = reader.u(1);
  pps.num_slice_groups               = reader.ue() + 1;
  if (pps.num_slice_groups != 1) return "slice groups are outside High profile";
  pps.num_ref_idx_l0_default    = reader.ue() + 1;
  pps.num_ref_idx_l1_default    = reader.ue() + 1;
  pps.weighted_pred             = reader.u(1);
  pps.weighted_bipred_idc       = reader.u(2);
  pps.pic_init_qp               = 26 + reader.se();
  pps.pic_init_qs               = 26 + reader.se();
  pps.chroma_qp_index_offset    = reader.se();
  pps.deblocking_filter_control = reader.u(1);
  pps.constrained_intra_pred    = reader.u(1);
  pps.redundant_pic_cnt_present = reader.u(1);
  pps.second_chroma_qp_index_offset = pps.chroma_qp_index_offset;
  if (reader.more_rbsp_data()) {
    pps.transform_8x8_mode         = reader.u(1);
    pps.pic_scaling_matrix_present = reader.u(1);
    if (pps.pic_scaling_matrix_present) {
      int lists = 6 + ((sps.chroma_format_idc != 3) ? 2 : 6) * (pps.transform_8x8_mode ? 1 : 0);
      for (int i = 0; i < lists; ++i) {
        if (reader.u(1))
          pps.list_state[i] = parse_scaling_list(reader, pps.lists[i].data(), i < 6 ? 16 : 64);
      }
    }
    pps.second_chroma_qp_index_offset = reader.se();
  }
  if (reader.overrun()) return "pps truncated";

  pps.valid     = true;
  sets.pps[id]  = pps;
  return "";
}

// ----------------------------------------------------------------------------
// Slice header
// ----------------------------------------------------------------------------
static void skip_list_modification(RbspReader &reader) {
  if (!reader.u(1)) return;
  for (int guard = 0; guard < 64; ++guard) {
    uint32_t idc = reader.ue();
    if (idc == 3 || reader.overrun()) return;
    reader.ue();
  }
}

static void skip_weight_table(RbspReader &reader, const SliceHeader &header, int chroma) {
  reader.ue();
  if (chroma) reader.ue();
  int lists = (header.slice_type == 1) ? 2 : 1;
  for (int list = 0; list < lists; ++list) {
    for (int i = 0; i < header.num_ref_idx_active[list]; ++i) {
      if (reader.u(1)) {
        reader.se();
        reader.se();
      }
      if (chroma && reader.u(1)) {
        for (int j = 0; j < 4; ++j) reader.se();
      }
    }
  }
}

std::string parse_slice_header(const NalUnit &nal, const ParameterSets &sets,
                               SliceHeader &header) {
  RbspReader reader(nal.rbsp);
  header             = SliceHeader();
  header.nal_ref_idc = nal.ref_idc;
  header.idr         = (nal.type == NAL_IDR);
  header.first_mb    = reader.ue();
  header.slice_type  = reader.ue() % 5;
  header.pps_id      = reader.ue();
  if (header.pps_id > 255 || !sets.pps[header.pps_id].valid) return "slice refers to a missing pps";
  const Pps &pps = sets.pps[header.pps_id];
  const Sps &sps = sets.sps[pps.sps_id];
  if (header.slice_type > 2) return "SP and SI slices are outside High profile";

  header.frame_num = reader.u(sps.log2_max_frame_num);
  if (!sps.frame_mbs_only) {
    header.field_pic = reader.u(1);
    if (header.field_pic) header.bottom_field = reader.u(1);
  }
  if (header.idr) header.idr_pic_id = reader.ue();
  if (sps.poc_type == 0) {
    header.poc_lsb = reader.u(sps.log2_max_poc_lsb);
    if (pps.bottom_field_pic_order_present && !header.field_pic)
      header.delta_poc_bottom = reader.se();
  }
  if (sps.poc_type == 1 && !sps.delta_pic_order_always_zero) {
    header.delta_poc[0] = reader.se();
    if (pps.bottom_field_pic_order_present && !header.field_pic) header.delta_poc[1] = reader.se();
  }
  if (pps.redundant_pic_cnt_present) header.redundant_pic_cnt = reader.ue();
  if (header.slice_type == 1) header.direct_spatial = reader.u(1);

  header.num_ref_idx_active[0] = pps.num_ref_idx_l0_default;
  header.num_ref_idx_active[1] = pps.num_ref_idx_l1_default;
  if (header.slice_type != 2) {
    if (reader.u(1)) {
      header.num_ref_idx_active[0] = reader.ue() + 1;
      if (header.slice_type == 1) header.num_ref_idx_active[1] = reader.ue() + 1;
    }
  }
  if (header.slice_type == 2) {
    header.num_ref_idx_active[0] = 0;
    header.num_ref_idx_active[1] = 0;
  } else if (header.slice_type == 0) {
    header.num_ref_idx_active[1] = 0;
  }

  if (header.slice_type != 2) skip_list_modification(reader);
  if (header.slice_type == 1) skip_list_modification(reader);

  bool weights = (pps.weighted_pred && header.slice_type == 0) ||
                 (pps.weighted_bipred_idc == 1 && header.slice_type == 1);
  if (weights) skip_weight_table(reader, header, sps.chroma_format_idc != 0);

  if (header.nal_ref_idc != 0) {
    if (header.idr) {
      header.no_output_of_prior_pics = reader.u(1);
      header.long_term_reference     = reader.u(1);
    } else {
      header.adaptive_marking = reader.u(1);
      if (header.adaptive_marking) {
        for (int guard = 0; guard < 66; ++guard) {
          Mmco mmco;
          mmco.op = reader.ue();
          if (mmco.op == 0 || reader.overrun()) break;
          if (mmco.op > 6) return "bad memory_management_control_operation";
          if (mmco.op == 1 || mmco.op == 3) mmco.difference_of_pic_nums_minus1 = reader.ue();
          if (mmco.op == 2) mmco.long_term_pic_num = reader.ue();
          if (mmco.op == 3 || mmco.op == 6) mmco.long_term_frame_idx = reader.ue();
          if (mmco.op == 4) mmco.max_long_term_frame_idx_plus1 = reader.ue();
          header.mmco.push_back(mmco);
        }
      }
    }
  }
  if (reader.overrun()) return "slice header truncated";
  header.header_bits = reader.bits_read();

  // The rest of the header, for streams whose slice data is replaced
  if (pps.entropy_coding_mode && header.slice_type != 2) reader.ue();
  reader.se();
  if (pps.deblocking_filter_control && reader.ue() != 1) {
    reader.se();
    reader.se();
  }
  header.data_bits = reader.overrun() ? 0 : reader.bits_read();
  return "";
}

bool starts_new_picture(const SliceHeader &header, const SliceHeader &previous) {
  return header.frame_num != previous.frame_num || header.pps_id != previous.pps_id ||
         header.field_pic != previous.field_pic || header.bottom_field != previous.bottom_field ||
         (header.nal_ref_idc == 0) != (previous.nal_ref_idc == 0) || header.idr != previous.idr ||
         (header.idr && header.idr_pic_id != previous.idr_pic_id) ||
         header.poc_lsb != previous.poc_lsb ||
         header.delta_poc_bottom != previous.delta_poc_bottom ||
         header.delta_poc[0] != previous.delta_poc[0] ||
         header.delta_poc[1] != previous.delta_poc[1];
}

}  // namespace harness
