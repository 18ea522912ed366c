// ============================================================================
// ids_sg_syntax.cpp : parameter sets and slice header, parse and write
// ============================================================================
#include "ids_sg_syntax.h"

namespace ids_sg {

namespace {

void skip_scaling_list(BitReader &r, int size) {
    int last = 8, next = 8;
    for (int j = 0; j < size; ++j) {
        if (next != 0) {
            next = (last + r.se() + 256) % 256;
        }
        last = next ? next : last;
    }
}

}  // namespace

// ============================================================================
// Sequence parameter set (ITU-T H.264, clause 7.3.2.1.1)
// ============================================================================
bool parse_sps(const std::vector<uint8_t> &rbsp, Sps &sps) {
    BitReader r(rbsp.data(), rbsp.size());
    sps             = Sps{};
    sps.profile_idc = int(r.u(8));
    r.u(8);
    sps.level_idc = int(r.u(8));
    sps.id        = int(r.ue());
    if (sps.id > 31) return false;
    static const int kHighProfiles[] = {100, 110, 122, 244, 44, 83, 86, 118, 128, 138, 139, 134, 135};
    for (int p : kHighProfiles) {
        if (sps.profile_idc != p) continue;
        sps.chroma_format_idc = int(r.ue());
        if (sps.chroma_format_idc == 3) r.bit();
        r.ue();
        r.ue();
        r.bit();
        if (r.bit()) {
            for (int i = 0; i < (sps.chroma_format_idc != 3 ? 8 : 12); ++i)
                if (r.bit()) skip_scaling_list(r, i < 6 ? 16 : 64);
        }
        break;
    }
    sps.log2_max_frame_num = int(r.ue()) + 4;
    sps.poc_type           = int(r.ue());
    if (sps.poc_type == 0) {
        sps.log2_max_poc_lsb = int(r.ue()) + 4;
    } else if (sps.poc_type == 1) {
        sps.delta_poc_always_zero  = r.bit();
        sps.offset_for_non_ref_pic = r.se();
        sps.offset_top_to_bottom   = r.se();
        int cycle                  = int(r.ue());
        for (int i = 0; i < cycle && !r.overrun(); ++i) sps.offset_for_ref_frame.push_back(r.se());
    }
    sps.max_num_ref_frames = int(r.ue());
    r.bit();
    sps.width_mbs      = int(r.ue()) + 1;
    sps.height_mbs     = int(r.ue()) + 1;
    sps.frame_mbs_only = r.bit();
    if (!sps.frame_mbs_only) {
        sps.mbaff = r.bit();
        sps.height_mbs *= 2;
    }
    sps.direct_8x8_inference = r.bit();
    sps.valid                = !r.overrun();
    return sps.valid;
}

void write_sps(BitWriter &w, const Sps &sps) {
    w.put(uint32_t(sps.profile_idc), 8);
    w.put(0, 8);
    w.put(uint32_t(sps.level_idc), 8);
    w.ue(uint32_t(sps.id));
    if (sps.profile_idc == 100) {
        w.ue(1);
        w.ue(0);
        w.ue(0);
        w.bit(0);
        w.bit(0);
    }
    w.ue(uint32_t(sps.log2_max_frame_num - 4));
    w.ue(uint32_t(sps.poc_type));
    if (sps.poc_type == 0) w.ue(uint32_t(sps.log2_max_poc_lsb - 4));
    if (sps.poc_type == 1) {
        w.bit(sps.delta_poc_always_zero);
        w.se(sps.offset_for_non_ref_pic);
        w.se(sps.offset_top_to_bottom);
        w.ue(uint32_t(sps.offset_for_ref_frame.size()));
        for (int offset : sps.offset_for_ref_frame) w.se(offset);
    }
    w.ue(uint32_t(sps.max_num_ref_frames));
    w.bit(0);
    w.ue(uint32_t(sps.width_mbs - 1));
    w.ue(uint32_t(sps.height_mbs / (sps.frame_mbs_only ? 1 : 2) - 1));
    w.bit(sps.frame_mbs_only);
    if (!sps.frame_mbs_only) w.bit(sps.mbaff);
    w.bit(sps.direct_8x8_inference);
    w.bit(0);
    w.bit(0);
    w.trailing();
}

// ============================================================================
// Picture parameter set (clause 7.3.2.2)
// ============================================================================
bool parse_pps(const std::vector<uint8_t> &rbsp, const Sps *sps_table, Pps &pps) {
    BitReader r(rbsp.data(), rbsp.size());
    pps        = Pps{};
    pps.id     = int(r.ue());
    pps.sps_id = int(r.ue());
    if (pps.id > 255 || pps.sps_id > 31 || !sps_table[pps.sps_id].valid) return false;
    pps.cabac                    = r.bit();
    pps.bottom_field_poc_present = r.bit();
    pps.num_slice_groups_minus1  = int(r.ue());
    if (pps.num_slice_groups_minus1 != 0) return false;
    pps.num_ref_idx_default[0]    = int(r.ue()) + 1;
    pps.num_ref_idx_default[1]    = int(r.ue()) + 1;
    pps.weighted_pred             = r.bit();
    pps.weighted_bipred_idc       = int(r.u(2));
    pps.pic_init_qp               = 26 + r.se();
    pps.pic_init_qs               = 26 + r.se();
    pps.chroma_qp_index_offset    = r.se();
    pps.deblocking_control        = r.bit();
    pps.constrained_intra_pred    = r.bit();
    pps.redundant_pic_cnt_present = r.bit();

    // raw tail up to the stop bit
    size_t stop = r.stop_bit();
    size_t pos  = r.pos();
    if (stop > pos) {
        BitWriter tail;
        copy_bits(tail, rbsp, pos, stop);
        pps.tail      = tail.data();
        pps.tail_bits = stop - pos;
        pps.transform_8x8_mode = (rbsp[pos >> 3] >> (7 - (pos & 7))) & 1;
    }
    pps.valid = !r.overrun();
    return pps.valid;
}

void write_pps(BitWriter &w, const Pps &pps) {
    w.ue(uint32_t(pps.id));
    w.ue(uint32_t(pps.sps_id));
    w.bit(pps.cabac);
    w.bit(pps.bottom_field_poc_present);
    w.ue(0);
    w.ue(uint32_t(pps.num_ref_idx_default[0] - 1));
    w.ue(uint32_t(pps.num_ref_idx_default[1] - 1));
    w.bit(pps.weighted_pred);
    w.put(uint32_t(pps.weighted_bipred_idc), 2);
    w.se(pps.pic_init_qp - 26);
    w.se(pps.pic_init_qs - 26);
    w.se(pps.chroma_qp_index_offset);
    w.bit(pps.deblocking_control);
    w.bit(pps.constrained_intra_pred);
    w.bit(pps.redundant_pic_cnt_present);
    copy_bits(w, pps.tail, 0, pps.tail_bits);
    w.trailing();
}

// ============================================================================
// Slice header (clause 7.3.3)
// ============================================================================
bool parse_slice_header(BitReader &r, int nal_type, int nal_ref_idc, const Sps &sps, const Pps &pps,
                        SliceHeader &sh) {
    sh             = SliceHeader{};
    sh.nal_type    = nal_type;
    sh.nal_ref_idc = nal_ref_idc;
    sh.first_mb    = int(r.ue());
    sh.slice_type  = int(r.ue());
    sh.pps_id      = int(r.ue());
    if (sh.type() > 2) return false;
    sh.frame_num = int(r.u(sps.log2_max_frame_num));
    if (!sps.frame_mbs_only) {
        sh.field_pic = r.bit();
        if (sh.field_pic) sh.bottom_field = r.bit();
    }
    if (sh.idr()) sh.idr_pic_id = int(r.ue());
    if (sps.poc_type == 0) {
        sh.poc_lsb = int(r.u(sps.log2_max_poc_lsb));
        if (pps.bottom_field_poc_present && !sh.field_pic) sh.delta_poc_bottom = r.se();
    }
    if (sps.poc_type == 1 && !sps.delta_poc_always_zero) {
        sh.delta_poc[0] = r.se();
        if (pps.bottom_field_poc_present && !sh.field_pic) sh.delta_poc[1] = r.se();
    }
    if (pps.redundant_pic_cnt_present) sh.redundant_pic_cnt = int(r.ue());
    if (sh.type() == kSliceB) sh.direct_spatial = r.bit();

    // active references
    if (sh.type() != kSliceI) {
        sh.num_ref_idx_active[0] = pps.num_ref_idx_default[0];
        if (sh.type() == kSliceB) sh.num_ref_idx_active[1] = pps.num_ref_idx_default[1];
        sh.num_ref_override = r.bit();
        if (sh.num_ref_override) {
            sh.num_ref_idx_active[0] = int(r.ue()) + 1;
            if (sh.type() == kSliceB) sh.num_ref_idx_active[1] = int(r.ue()) + 1;
        }
    }

    // ref_pic_list_modification
    int lists = sh.type() == kSliceB ? 2 : sh.type() == kSliceP ? 1 : 0;
    for (int l = 0; l < lists; ++l) {
        sh.mod_flag[l] = r.bit();
        if (!sh.mod_flag[l]) continue;
        for (;;) {
            ListMod m;
            m.idc = int(r.ue());
            if (m.idc == 3) break;
            if (m.idc > 5 || r.overrun()) return false;
            m.value = int(r.ue());
            sh.mods[l].push_back(m);
        }
    }

    // pred_weight_table
    if (sh.has_weights(pps)) {
        sh.luma_log2_wd = int(r.ue());
        if (sps.chroma_format_idc) sh.chroma_log2_wd = int(r.ue());
        for (int l = 0; l < lists; ++l) {
            sh.weights[l].resize(size_t(sh.num_ref_idx_active[l]));
            for (WeightEntry &e : sh.weights[l]) {
                e.luma_flag = r.bit();
                if (e.luma_flag) {
                    e.luma_weight = r.se();
                    e.luma_offset = r.se();
                }
                if (!sps.chroma_format_idc) continue;
                e.chroma_flag = r.bit();
                if (e.chroma_flag) {
                    for (int c = 0; c < 2; ++c) {
                        e.chroma_weight[c] = r.se();
                        e.chroma_offset[c] = r.se();
                    }
                }
            }
        }
    }

    // dec_ref_pic_marking
    if (nal_ref_idc) {
        if (sh.idr()) {
            sh.no_output_of_prior_pics = r.bit();
            sh.long_term_reference     = r.bit();
        } else {
            sh.adaptive_marking = r.bit();
            while (sh.adaptive_marking) {
                Mmco m;
                m.op = int(r.ue());
                if (m.op == 0) break;
                if (m.op > 6 || r.overrun()) return false;
                if (m.op == 1 || m.op == 3) m.arg0 = int(r.ue());
                if (m.op == 2) m.arg0 = int(r.ue());
                if (m.op == 3 || m.op == 6) m.arg1 = int(r.ue());
                if (m.op == 4) m.arg0 = int(r.ue());
                sh.mmco.push_back(m);
            }
        }
    }

    if (pps.cabac && sh.type() != kSliceI) sh.cabac_init_idc = int(r.ue());
    sh.slice_qp_delta = r.se();
    if (pps.deblocking_control) {
        sh.disable_deblocking = int(r.ue());
        if (sh.disable_deblocking != 1) {
            sh.alpha_offset_div2 = r.se();
            sh.beta_offset_div2  = r.se();
        }
    }
    return !r.overrun();
}

void write_slice_header(BitWriter &w, const Sps &sps, const Pps &pps, const SliceHeader &sh) {
    w.ue(uint32_t(sh.first_mb));
    w.ue(uint32_t(sh.slice_type));
    w.ue(uint32_t(sh.pps_id));
    w.put(uint32_t(sh.frame_num), sps.log2_max_frame_num);
    if (!sps.frame_mbs_only) {
        w.bit(sh.field_pic);
        if (sh.field_pic) w.bit(sh.bottom_field);
    }
    if (sh.idr()) w.ue(uint32_t(sh.idr_pic_id));
    if (sps.poc_type == 0) {
        w.put(uint32_t(sh.poc_lsb), sps.log2_max_poc_lsb);
        if (pps.bottom_field_poc_present && !sh.field_pic) w.se(sh.delta_poc_bottom);
    }
    if (sps.poc_type == 1 && !sps.delta_poc_always_zero) {
        w.se(sh.delta_poc[0]);
        if (pps.bottom_field_poc_present && !sh.field_pic) w.se(sh.delta_poc[1]);
    }
    if (pps.redundant_pic_cnt_present) w.ue(uint32_t(sh.redundant_pic_cnt));
    if (sh.type() == kSliceB) w.bit(sh.direct_spatial);

    // active references
    if (sh.type() != kSliceI) {
        w.bit(sh.num_ref_override);
        if (sh.num_ref_override) {
            w.ue(uint32_t(sh.num_ref_idx_active[0] - 1));
            if (sh.type() == kSliceB) w.ue(uint32_t(sh.num_ref_idx_active[1] - 1));
        }
    }

    // ref_pic_list_modification
    int lists = sh.type() == kSliceB ? 2 : sh.type() == kSliceP ? 1 : 0;
    for (int l = 0; l < lists; ++l) {
        w.bit(sh.mod_flag[l]);
        if (!sh.mod_flag[l]) continue;
        for (const ListMod &m : sh.mods[l]) {
            w.ue(uint32_t(m.idc));
            w.ue(uint32_t(m.value));
        }
        w.ue(3);
    }

    // pred_weight_table
    if (sh.has_weights(pps)) {
        w.ue(uint32_t(sh.luma_log2_wd));
        if (sps.chroma_format_idc) w.ue(uint32_t(sh.chroma_log2_wd));
        for (int l = 0; l < lists; ++l) {
            for (const WeightEntry &e : sh.weights[l]) {
                w.bit(e.luma_flag);
                if (e.luma_flag) {
                    w.se(e.luma_weight);
                    w.se(e.luma_offset);
                }
                if (!sps.chroma_format_idc) continue;
                w.bit(e.chroma_flag);
                if (e.chroma_flag) {
                    for (int c = 0; c < 2; ++c) {
                        w.se(e.chroma_weight[c]);
                        w.se(e.chroma_offset[c]);
                    }
                }
            }
        }
    }

    // dec_ref_pic_marking
    if (sh.nal_ref_idc) {
        if (sh.idr()) {
            w.bit(sh.no_output_of_prior_pics);
            w.bit(sh.long_term_reference);
        } else {
            w.bit(sh.adaptive_marking);
            if (sh.adaptive_marking) {
                for (const Mmco &m : sh.mmco) {
                    w.ue(uint32_t(m.op));
                    if (m.op == 1 || m.op == 2 || m.op == 3 || m.op == 4) w.ue(uint32_t(m.arg0));
                    if (m.op == 3 || m.op == 6) w.ue(uint32_t(m.arg1));
                }
                w.ue(0);
            }
        }
    }

    if (pps.cabac && sh.type() != kSliceI) w.ue(uint32_t(sh.cabac_init_idc));
    w.se(sh.slice_qp_delta);
    if (pps.deblocking_control) {
        w.ue(uint32_t(sh.disable_deblocking));
        if (sh.disable_deblocking != 1) {
            w.se(sh.alpha_offset_div2);
            w.se(sh.beta_offset_div2);
        }
    }
}

}  // namespace ids_sg
