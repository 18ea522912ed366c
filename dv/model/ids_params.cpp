// ============================================================================
// ids_params.cpp : sequence and picture parameter sets
// ============================================================================
#include <cstring>
#include "ids_decoder.h"
#include "ids_tables.h"

namespace ids {

namespace {

// Returns false when the list uses the default (useDefaultScalingMatrixFlag)
bool parse_scaling_list(BitReader &r, uint8_t *raster, int size) {
    int last = 8, next = 8;
    const uint8_t *scan = (size == 16) ? kZigzag4x4 : kZigzag8x8;
    for (int j = 0; j < size; ++j) {
        if (next != 0) {
            int delta = r.se();
            next      = (last + delta + 256) % 256;
            if (j == 0 && next == 0) return false;
        }
        int value       = (next == 0) ? last : next;
        raster[scan[j]] = uint8_t(value);
        last            = value;
    }
    return true;
}

void skip_hrd(BitReader &r) {
    int count = r.ue() + 1;
    r.u(4);
    r.u(4);
    for (int i = 0; i < count; ++i) {
        r.ue();
        r.ue();
        r.bit();
    }
    r.u(5);
    r.u(5);
    r.u(5);
    r.u(5);
}

}  // namespace

void Decoder::parse_sps(BitReader &r) {
    Sps s;
    s.profile_idc = int(r.u(8));
    r.u(8);
    s.level_idc = int(r.u(8));
    unsigned id = r.ue();
    if (id > 31) return;
    if (s.profile_idc == 100 || s.profile_idc == 110 || s.profile_idc == 122 || s.profile_idc == 244 ||
        s.profile_idc == 44 || s.profile_idc == 83 || s.profile_idc == 86 || s.profile_idc == 118 ||
        s.profile_idc == 128 || s.profile_idc == 138 || s.profile_idc == 139 || s.profile_idc == 134 ||
        s.profile_idc == 135) {
        s.chroma_format_idc = int(r.ue());
        if (s.chroma_format_idc == 3) r.bit();
        s.bit_depth_luma   = int(r.ue()) + 8;
        s.bit_depth_chroma = int(r.ue()) + 8;
        s.transform_bypass = r.bit();
        s.scaling_present  = r.bit();
        if (s.scaling_present) {
            int lists = (s.chroma_format_idc != 3) ? 8 : 12;
            for (int i = 0; i < lists && i < 8; ++i) {
                bool present = r.bit();
                uint8_t *dst = (i < 6) ? s.scaling4[i] : s.scaling8[i - 6];
                int size     = (i < 6) ? 16 : 64;
                bool use_default = !present;
                if (present) use_default = !parse_scaling_list(r, dst, size);
                if (use_default) {
                    // fall-back rule A
                    if (present || i == 0 || i == 3 || i >= 6) {
                        if (i < 6)
                            memcpy(dst, kDefault4x4[i < 3 ? 0 : 1], 16);
                        else
                            memcpy(dst, kDefault8x8[i - 6], 64);
                    } else {
                        memcpy(dst, s.scaling4[i - 1], 16);
                    }
                }
            }
        }
    }
    if (!s.scaling_present) {
        memset(s.scaling4, 16, sizeof(s.scaling4));
        memset(s.scaling8, 16, sizeof(s.scaling8));
    }
    s.log2_max_frame_num = int(r.ue()) + 4;
    s.poc_type           = int(r.ue());
    if (s.poc_type == 0) {
        s.log2_max_poc_lsb = int(r.ue()) + 4;
    } else if (s.poc_type == 1) {
        s.delta_poc_always_zero   = r.bit();
        s.offset_for_non_ref_pic  = r.se();
        s.offset_top_to_bottom    = r.se();
        s.num_ref_frames_in_cycle = int(r.ue());
        if (s.num_ref_frames_in_cycle > 255) return;
        for (int i = 0; i < s.num_ref_frames_in_cycle; ++i) s.offset_for_ref_frame[i] = r.se();
    }
    s.max_num_ref_frames = int(r.ue());
    s.gaps_allowed       = r.bit();
    s.width_mbs          = int(r.ue()) + 1;
    int map_units        = int(r.ue()) + 1;
    s.frame_mbs_only     = r.bit();
    s.height_mbs         = map_units * (s.frame_mbs_only ? 1 : 2);
    if (!s.frame_mbs_only) s.mbaff = r.bit();
    s.direct_8x8_inference = r.bit();
    if (r.bit()) {
        s.crop_left   = int(r.ue());
        s.crop_right  = int(r.ue());
        s.crop_top    = int(r.ue());
        s.crop_bottom = int(r.ue());
    }
    if (r.bit()) {
        // vui_parameters
        if (r.bit()) {
            if (r.u(8) == 255) {
                r.u(16);
                r.u(16);
            }
        }
        if (r.bit()) r.bit();
        if (r.bit()) {
            r.u(3);
            r.bit();
            if (r.bit()) {
                r.u(8);
                r.u(8);
                r.u(8);
            }
        }
        if (r.bit()) {
            r.ue();
            r.ue();
        }
        if (r.bit()) {
            r.u(32);
            r.u(32);
            r.bit();
        }
        bool nal_hrd = r.bit();
        if (nal_hrd) skip_hrd(r);
        bool vcl_hrd = r.bit();
        if (vcl_hrd) skip_hrd(r);
        if (nal_hrd || vcl_hrd) r.bit();
        r.bit();
        if (r.bit()) {
            r.bit();
            r.ue();
            r.ue();
            r.ue();
            r.ue();
            s.max_num_reorder         = int(r.ue());
            s.max_dec_frame_buffering = int(r.ue());
        }
    }
    s.valid  = true;
    sps_[id] = s;
}

void Decoder::parse_pps(BitReader &r) {
    Pps p;
    unsigned id = r.ue();
    if (id > 255) return;
    p.sps_id = int(r.ue());
    if (p.sps_id > 31) return;
    p.cabac                    = r.bit();
    p.bottom_field_poc_present = r.bit();
    p.num_slice_groups         = int(r.ue()) + 1;
    if (p.num_slice_groups > 1) {
        fprintf(opt_.log, "ids_model: slice groups are not supported\n");
        return;
    }
    p.num_ref_idx_default[0]  = int(r.ue()) + 1;
    p.num_ref_idx_default[1]  = int(r.ue()) + 1;
    p.weighted_pred           = r.bit();
    p.weighted_bipred_idc     = int(r.u(2));
    p.pic_init_qp             = 26 + r.se();
    r.se();
    p.chroma_qp_offset[0]       = r.se();
    p.deblocking_control        = r.bit();
    p.constrained_intra_pred    = r.bit();
    p.redundant_pic_cnt_present = r.bit();
    p.chroma_qp_offset[1]       = p.chroma_qp_offset[0];
    if (r.more_rbsp_data()) {
        p.transform_8x8_mode = r.bit();
        p.scaling_present    = r.bit();
        if (p.scaling_present) {
            int lists = 6 + 2 * p.transform_8x8_mode;
            for (int i = 0; i < lists; ++i) {
                p.list_present[i] = r.bit();
                if (p.list_present[i]) {
                    uint8_t *dst      = (i < 6) ? p.scaling4[i] : p.scaling8[i - 6];
                    p.list_default[i] = !parse_scaling_list(r, dst, i < 6 ? 16 : 64);
                }
            }
        }
        p.chroma_qp_offset[1] = r.se();
    }
    p.valid  = true;
    pps_[id] = p;
}

}  // namespace ids
