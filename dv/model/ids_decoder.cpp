// ============================================================================
// ids_decoder.cpp : picture management, concealment and output
// ============================================================================
#include "ids_decoder.h"
#include <algorithm>
#include <climits>
#include <cstdlib>
#include <cstring>
#include "ids_dsp.h"
#include "ids_tables.h"

namespace ids {

extern thread_local uint8_t g_pred[3][256];
extern thread_local int     g_res[3][256];

Decoder::Decoder(const DecoderOptions &options) : opt_(options) {
    if (opt_.trace && opt_.trace_bins) cabac_.bin_trace = opt_.trace;
}

void Decoder::decode_stream(const uint8_t *data, size_t size) {
    std::vector<NalUnit> units = split_annexb(data, size);
    for (const NalUnit &nal : units) {
        if (nal.forbidden) {
            if (opt_.log) fprintf(opt_.log, "ids_model: NAL unit with forbidden_zero_bit set skipped\n");
            pic_errors_ |= kErrSyntax;
            continue;
        }
        BitReader r(nal.rbsp.data(), nal.rbsp.size());
        switch (nal.type) {
        case 1:
        case 5: handle_slice(nal); break;
        case 7: parse_sps(r); break;
        case 8: parse_pps(r); break;
        case 2:
        case 3:
        case 4:
            fprintf(opt_.log, "ids_model: data partitioning is not supported\n");
            pic_errors_ |= kErrUnsupported;
            break;
        default: break;
        }
    }
}

void Decoder::flush() {
    if (cur_) finish_picture();
    bump(true);
}

// ============================================================================
// Slices
// ============================================================================
bool Decoder::is_new_picture(const SliceHeader &sh) const {
    if (!cur_ || !have_prev_sh_) return true;
    const SliceHeader &p = prev_sh_;
    if (sh.frame_num != p.frame_num || sh.pps_id != p.pps_id) return true;
    if ((sh.nal_ref_idc == 0) != (p.nal_ref_idc == 0)) return true;
    if (sh.is_idr() != p.is_idr()) return true;
    if (sh.is_idr() && sh.idr_pic_id != p.idr_pic_id) return true;
    if (sh.poc_lsb != p.poc_lsb || sh.delta_poc_bottom != p.delta_poc_bottom) return true;
    if (sh.delta_poc[0] != p.delta_poc[0] || sh.delta_poc[1] != p.delta_poc[1]) return true;
    return false;
}

void Decoder::handle_slice(const NalUnit &nal) {
    BitReader   r(nal.rbsp.data(), nal.rbsp.size());
    SliceHeader sh;
    if (int fail = parse_slice_header(r, nal, sh)) {
        pic_errors_ |= fail;
        if (opt_.log)
            fputs(fail == kErrUnsupported ? "ids_model: field pictures, SP and SI slices are not supported\n"
                                          : "ids_model: bad slice header dropped\n",
                  opt_.log);
        if (opt_.trace) fprintf(opt_.trace, "ERR slice header flags=0x%x\n", fail);
        return;
    }
    const Pps &pps = pps_[sh.pps_id];
    const Sps &sps = sps_[pps.sps_id];
    if (sps.chroma_format_idc != 1 || sps.bit_depth_luma != 8 || sps.bit_depth_chroma != 8 || sps.transform_bypass) {
        fprintf(opt_.log, "ids_model: formats other than 8-bit 4:2:0 are not supported\n");
        pic_errors_ |= kErrUnsupported;
        return;
    }
    if (sh.redundant_pic_cnt > 0) return;

    if (is_new_picture(sh)) {
        if (cur_) finish_picture();
        start_picture(sh);
    }
    prev_sh_      = sh;
    have_prev_sh_ = true;

    // Every header that parses builds its lists, so that a slice dropped
    // below reports its missing entries as well.
    init_ref_lists(sh);
    modify_ref_lists(sh);

    // slice order; first_mb_in_slice counts pairs in MBAFF
    int first_addr = sh.first_mb * (mbaff_ ? 2 : 1);
    if (first_addr <= last_decoded_mb_ || first_addr >= num_mbs_) {
        pic_errors_ |= kErrSliceOrder;
        if (opt_.trace) fprintf(opt_.trace, "ERR slice dropped first_mb=%d flags=0x%x\n", sh.first_mb, kErrSliceOrder);
        return;
    }
    if (first_addr > last_decoded_mb_ + 1) conceal_range(last_decoded_mb_ + 1, first_addr, 0);

    sh_ = sh;
    ++slice_num_;
    SliceInfo si;
    si.disable_deblocking  = sh.disable_deblocking;
    si.alpha_offset        = sh.alpha_offset;
    si.beta_offset         = sh.beta_offset;
    si.conceal_qp          = pps.pic_init_qp + sh.slice_qp_delta;
    si.chroma_qp_offset[0] = pps.chroma_qp_offset[0];
    si.chroma_qp_offset[1] = pps.chroma_qp_offset[1];
    slices_.push_back(si);
    closed_at_ = -1;

    // implicit weights (clause 8.4.2.3.1)
    if (sh.type() == 1 && pps.weighted_bipred_idc == 2) {
        for (int i = 0; i < int(ref_list_[0].size()); ++i)
            for (int j = 0; j < int(ref_list_[1].size()); ++j) {
                const PicPtr &p0 = ref_list_[0][i], &p1 = ref_list_[1][j];
                int w0 = 32, w1 = 32;
                if (p0 && p1) {
                    int tb = clip3(-128, 127, cur_poc_ - p0->poc);
                    int td = clip3(-128, 127, p1->poc - p0->poc);
                    if (td != 0 && !ref_long_[0][i] && !ref_long_[1][j]) {
                        int tx  = (16384 + std::abs(td / 2)) / td;
                        int dsf = clip3(-1024, 1023, (tb * tx + 32) >> 6);
                        if ((dsf >> 2) >= -64 && (dsf >> 2) <= 128) {
                            w0 = 64 - (dsf >> 2);
                            w1 = dsf >> 2;
                        }
                    }
                }
                implicit_w_[i][j][0] = w0;
                implicit_w_[i][j][1] = w1;
            }
    }
    trace_slice_header(sh);

    BinCounts before = cabac_.counts;
    bool no_ref      = sh.type() != 2 && (ref_list_[0].empty() || !ref_list_[0][0]);
    if (no_ref) {
        pic_errors_ |= kErrMissingRef;
        closed_at_       = first_addr;
        last_decoded_mb_ = first_addr - 1;
        if (opt_.trace) fprintf(opt_.trace, "ERR slice=%d mb=%d flags=0x%x\n", slice_num_, first_addr, kErrMissingRef);
    } else {
        reader_ = &r;
        decode_slice_data(r);
        reader_ = nullptr;
    }
    if (opt_.trace && pps.cabac) {
        fprintf(opt_.trace, "BINS slice=%d regular=%llu bypass=%llu terminate=%llu\n", slice_num_,
                (unsigned long long)(cabac_.counts.regular - before.regular),
                (unsigned long long)(cabac_.counts.bypass - before.bypass),
                (unsigned long long)(cabac_.counts.terminate - before.terminate));
    }
}

// ============================================================================
// Pictures
// ============================================================================
void Decoder::start_picture(const SliceHeader &sh) {
    pps_active_ = &pps_[sh.pps_id];
    sps_active_ = &sps_[pps_active_->sps_id];
    const Sps &sps = *sps_active_;
    const Pps &pps = *pps_active_;

    // scaling lists after the fall-back rules
    for (int i = 0; i < 8; ++i) {
        uint8_t *dst       = (i < 6) ? scale4_[i] : scale8_[i - 6];
        const uint8_t *seq = (i < 6) ? sps.scaling4[i] : sps.scaling8[i - 6];
        int size           = (i < 6) ? 16 : 64;
        if (!pps.scaling_present) {
            memcpy(dst, seq, size);
        } else if (pps.list_present[i]) {
            if (pps.list_default[i])
                memcpy(dst, (i < 6) ? kDefault4x4[i < 3 ? 0 : 1] : kDefault8x8[i - 6], size);
            else
                memcpy(dst, (i < 6) ? pps.scaling4[i] : pps.scaling8[i - 6], size);
        } else if (i == 0 || i == 3 || i >= 6) {
            if (sps.scaling_present)
                memcpy(dst, seq, size);
            else
                memcpy(dst, (i < 6) ? kDefault4x4[i < 3 ? 0 : 1] : kDefault8x8[i - 6], size);
        } else {
            memcpy(dst, scale4_[i - 1], 16);
        }
    }

    width_mbs_  = sps.width_mbs;
    height_mbs_ = sps.height_mbs;
    mbaff_      = sps.mbaff && !sh.field_pic;
    num_mbs_    = width_mbs_ * height_mbs_;
    mbs_.assign(num_mbs_, MbData{});
    slices_.clear();
    head_concealed_  = false;
    slice_num_       = -1;
    last_decoded_mb_ = -1;
    closed_at_       = -1;

    cur_               = std::make_shared<Picture>();
    cur_->id           = next_pic_id_++;
    cur_->width        = width_mbs_ * 16;
    cur_->height       = height_mbs_ * 16;
    cur_->y.assign(size_t(cur_->width) * cur_->height, 0);
    cur_->u.assign(size_t(cur_->width / 2) * (cur_->height / 2), 0);
    cur_->v.assign(size_t(cur_->width / 2) * (cur_->height / 2), 0);
    cur_->frame_num    = sh.frame_num;
    cur_->decode_index = decode_counter_++;
    cur_->motion.assign(num_mbs_, MbMotion{});

    if (sh.is_idr()) {
        for (auto &p : dpb_) p->short_ref = p->long_ref = false;
        dpb_.clear();
        bump(true);
    }
    if (prev_ref_has_mmco5_) {
        prev_frame_num_offset_ = 0;
        prev_frame_num_        = 0;
    }
    compute_poc(sh);
    cur_->poc        = cur_poc_;
    cur_->poc_top    = cur_poc_top_;
    cur_->poc_bottom = cur_poc_bottom_;

    int max_frame_num = 1 << sps.log2_max_frame_num;
    for (auto &p : dpb_)
        if (p->short_ref) p->frame_num_wrap = (p->frame_num > sh.frame_num) ? p->frame_num - max_frame_num : p->frame_num;
    sh_ = sh;
}

PicPtr Decoder::concealment_ref() const {
    PicPtr best;
    for (auto &p : dpb_) {
        if (!p->is_ref()) continue;
        if (!best) {
            best = p;
            continue;
        }
        int d = std::abs(p->poc - cur_poc_), db = std::abs(best->poc - cur_poc_);
        if (d < db || (d == db && p->slot < best->slot)) best = p;
    }
    return best;
}

void Decoder::conceal_mb(int addr, int slice) {
    // in MBAFF a concealed bottom macroblock keeps the field flag of a
    // decoded top one, and a wholly concealed pair is a frame pair
    bool field = mbaff_ && (addr & 1) && !mbs_[addr - 1].concealed && mbs_[addr - 1].field;
    MbData &mb   = mbs_[addr];
    mb           = MbData{};
    mb.slice     = slice;
    mb.kind      = kMbPSkip;
    mb.skip      = true;
    mb.concealed = true;
    mb.field     = field;
    mb.qp        = slices_[slice].conceal_qp;
    mb.qpc[0]    = kChromaQp[clip3(0, 51, mb.qp + slices_[slice].chroma_qp_offset[0])];
    mb.qpc[1]    = kChromaQp[clip3(0, 51, mb.qp + slices_[slice].chroma_qp_offset[1])];
    PicPtr ref = concealment_ref();
    memset(mb.ref_idx, -1, sizeof(mb.ref_idx));
    memset(mb.ref_par, -1, sizeof(mb.ref_par));
    for (int l = 0; l < 2; ++l)
        for (int b = 0; b < 16; ++b) mb.ref_pic[l][b] = -1;
    for (int b = 0; b < 16; ++b) {
        mb.ref_idx[0][b] = 0;
        mb.ref_pic[0][b] = ref ? ref->id : 0;
        if (field) mb.ref_par[0][b] = int8_t(addr & 1);
    }
    int mbx, mby, step, cx, cy, cstep;
    mb_origin(addr, false, mbx, mby, step);
    mb_origin(addr, true, cx, cy, cstep);
    int ys = cur_->width, cs = cur_->width / 2;
    for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) {
            size_t k   = size_t(mby + y * step) * ys + mbx + x;
            cur_->y[k] = ref ? ref->y[k] : 128;
        }
    for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x) {
            size_t k   = size_t(cy + y * cstep) * cs + cx + x;
            cur_->u[k] = ref ? ref->u[k] : 128;
            cur_->v[k] = ref ? ref->v[k] : 128;
        }
    if (opt_.trace) fprintf(opt_.trace, "CONCEAL %d qp=%d ref=%d\n", addr, mb.qp, ref ? ref->slot : -1);
}

// Conceal [from, to) as part of the last slice taken, closed or not
void Decoder::conceal_range(int from, int to, int flag) {
    if (from >= to) return;

    // Ahead of the first slice taken the macroblocks take pic_init_qp. They
    // join that slice for deblocking once the picture is decoded, and stay
    // apart until then, so that its macroblocks do not see them as
    // neighbours.
    if (slices_.empty()) {
        SliceInfo si;
        si.conceal_qp          = pps_active_->pic_init_qp;
        si.chroma_qp_offset[0] = pps_active_->chroma_qp_offset[0];
        si.chroma_qp_offset[1] = pps_active_->chroma_qp_offset[1];
        slices_.push_back(si);
        slice_num_      = 0;
        head_concealed_ = true;
    }
    int slice = int(slices_.size()) - 1;
    pic_errors_ |= closed_at_ >= 0 ? flag : (flag | kErrUncovered);
    for (int a = from; a < to; ++a) conceal_mb(a, slice);
    last_decoded_mb_ = to - 1;
    closed_at_       = -1;
}

void Decoder::finish_picture() {
    if (last_decoded_mb_ + 1 < num_mbs_) conceal_range(last_decoded_mb_ + 1, num_mbs_, 0);

    // head joins the first slice taken
    if (head_concealed_ && slices_.size() > 1) {
        for (auto &mb : mbs_)
            if (mb.slice == 0) mb.slice = 1;
    }

    // trace of samples before deblocking
    if (opt_.trace) {
        for (int a = 0; a < num_mbs_; ++a) trace_samples("REC", a);
    }
    deblock_picture();
    if (opt_.trace) {
        for (int a = 0; a < num_mbs_; ++a) trace_samples("DBF", a);
        fprintf(opt_.trace, "PIC id=%d poc=%d frame_num=%d errors=0x%x\n", cur_->id, cur_->poc, cur_->frame_num,
                pic_errors_);
    }
    if (pic_errors_) {
        fprintf(opt_.log, "ids_model: picture %d (poc %d) error flags 0x%x\n", cur_->decode_index, cur_->poc,
                pic_errors_);
        ++total_errors_;
    }

    // co-located motion
    for (int a = 0; a < num_mbs_; ++a) {
        MbMotion &m     = cur_->motion[a];
        const MbData &d = mbs_[a];
        m.intra         = d.intra;
        m.field         = d.field;
        memcpy(m.mv, d.mv, sizeof(m.mv));
        memcpy(m.ref_idx, d.ref_idx, sizeof(m.ref_idx));
        memcpy(m.ref_pic, d.ref_pic, sizeof(m.ref_pic));
        memcpy(m.ref_par, d.ref_par, sizeof(m.ref_par));
    }

    // marking and DPB insertion
    mark_references();
    if (prev_ref_has_mmco5_) {
        cur_->poc_top -= cur_->poc;
        cur_->poc_bottom -= cur_->poc;
        cur_->poc              = 0;
        prev_poc_msb_          = 0;
        prev_poc_lsb_          = cur_->poc_top;
        cur_->frame_num        = 0;
        cur_->idr_or_mmco5     = true;
    }
    dpb_.erase(std::remove_if(dpb_.begin(), dpb_.end(), [](const PicPtr &p) { return !p->is_ref(); }), dpb_.end());
    if (cur_->is_ref()) {
        bool used[64] = {};
        for (auto &p : dpb_) used[p->slot] = true;
        int slot = 0;
        while (used[slot]) ++slot;
        cur_->slot = slot;
        dpb_.push_back(cur_);
    }

    // output
    cur_->wait_output = true;
    if (opt_.decode_order) {
        output_picture(cur_);
    } else {
        if (cur_->idr_or_mmco5) bump(true);
        out_queue_.push_back(cur_);
        bump(false);
    }
    cur_.reset();
    pic_errors_   = 0;
    have_prev_sh_ = false;
}

void Decoder::bump(bool flush_all) {
    int limit = 16;
    if (sps_active_ && sps_active_->max_num_reorder >= 0) limit = sps_active_->max_num_reorder;
    while (!out_queue_.empty() && (flush_all || int(out_queue_.size()) > limit)) {
        auto it = std::min_element(out_queue_.begin(), out_queue_.end(),
                                   [](const PicPtr &a, const PicPtr &b) { return a->poc < b->poc; });
        PicPtr p = *it;
        out_queue_.erase(it);
        output_picture(p);
    }
}

void Decoder::output_picture(const PicPtr &pic) {
    ++frames_out_;
    if (!opt_.output) return;
    const Sps &sps = *sps_active_;
    int crop_unit_y = sps.frame_mbs_only ? 2 : 4;
    int x0 = 2 * sps.crop_left, x1 = pic->width - 2 * sps.crop_right;
    int y0 = crop_unit_y * sps.crop_top, y1 = pic->height - crop_unit_y * sps.crop_bottom;
    for (int y = y0; y < y1; ++y) fwrite(&pic->y[size_t(y) * pic->width + x0], 1, x1 - x0, opt_.output);
    int cs = pic->width / 2;
    if (opt_.nv12) {
        std::vector<uint8_t> row(x1 - x0);
        for (int y = y0 / 2; y < y1 / 2; ++y) {
            for (int x = x0 / 2; x < x1 / 2; ++x) {
                row[2 * (x - x0 / 2)]     = pic->u[size_t(y) * cs + x];
                row[2 * (x - x0 / 2) + 1] = pic->v[size_t(y) * cs + x];
            }
            fwrite(row.data(), 1, row.size(), opt_.output);
        }
    } else {
        for (int y = y0 / 2; y < y1 / 2; ++y) fwrite(&pic->u[size_t(y) * cs + x0 / 2], 1, (x1 - x0) / 2, opt_.output);
        for (int y = y0 / 2; y < y1 / 2; ++y) fwrite(&pic->v[size_t(y) * cs + x0 / 2], 1, (x1 - x0) / 2, opt_.output);
    }
}

// ============================================================================
// Trace
// ============================================================================
void Decoder::trace_slice_header(const SliceHeader &sh) {
    FILE *t = opt_.trace;
    if (!t) return;
    static const char *kType[3] = {"P", "B", "I"};
    fprintf(t,
            "SLICE %d first_mb=%d type=%s nal_type=%d nal_ref_idc=%d pps=%d frame_num=%d idr_pic_id=%d poc_lsb=%d "
            "delta_poc_bottom=%d delta_poc0=%d delta_poc1=%d poc=%d direct_spatial=%d num_ref_override=%d "
            "num_ref_l0=%d num_ref_l1=%d mod_l0=%d mod_l1=%d no_output_prior=%d long_term_ref=%d adaptive=%d "
            "mmco=%d cabac_init_idc=%d slice_qp_delta=%d slice_qp=%d disable_deblocking=%d alpha_offset=%d "
            "beta_offset=%d\n",
            slice_num_, sh.first_mb, kType[sh.type()], sh.nal_type, sh.nal_ref_idc, sh.pps_id, sh.frame_num,
            sh.idr_pic_id, sh.poc_lsb, sh.delta_poc_bottom, sh.delta_poc[0], sh.delta_poc[1], cur_poc_,
            sh.direct_spatial, sh.num_ref_override, sh.num_ref_idx_active[0], sh.num_ref_idx_active[1],
            sh.modification_flag[0], sh.modification_flag[1], sh.no_output_of_prior_pics, sh.long_term_reference,
            sh.adaptive_marking, int(sh.mmco.size()), sh.cabac_init_idc, sh.slice_qp_delta,
            pps_active_->pic_init_qp + sh.slice_qp_delta, sh.disable_deblocking, sh.alpha_offset / 2,
            sh.beta_offset / 2);
    if (mbaff_)
        fprintf(t, "MBAFF first_addr=%d poc_top=%d poc_bottom=%d\n", sh.first_mb * 2, cur_poc_top_, cur_poc_bottom_);
    for (int list = 0; list < 2; ++list)
        for (auto &op : sh.modification[list]) fprintf(t, "REFMOD list=%d idc=%d value=%d\n", list, op.first, op.second);
    for (auto &m : sh.mmco)
        fprintf(t, "MMCO op=%d diff_pic_nums_minus1=%d long_term_pic_num=%d long_term_frame_idx=%d max_lt_idx_plus1=%d\n",
                m.op, m.diff_pic_nums_minus1, m.long_term_pic_num, m.long_term_frame_idx, m.max_long_term_idx_plus1);
    for (int list = 0; list < 2; ++list)
        for (int i = 0; i < int(ref_list_[list].size()); ++i) {
            const PicPtr &p = ref_list_[list][i];
            fprintf(t, "REFLIST list=%d idx=%d slot=%d pic=%d poc=%d frame_num=%d long_term=%d", list, i,
                    p ? p->slot : -1, p ? p->id : -1, p ? p->poc : 0, p ? p->frame_num : 0, int(ref_long_[list][i]));
            if (mbaff_) fprintf(t, " poc_top=%d poc_bottom=%d", p ? p->poc_top : 0, p ? p->poc_bottom : 0);
            fprintf(t, "\n");
        }
    bool wp = (pps_active_->weighted_pred && sh.type() == 0) || (pps_active_->weighted_bipred_idc == 1 && sh.type() == 1);
    if (wp) {
        fprintf(t, "WPDENOM luma=%d chroma=%d\n", sh.luma_log2_wd, sh.chroma_log2_wd);
        for (int list = 0; list < 2; ++list)
            for (int i = 0; i < sh.num_ref_idx_active[list]; ++i)
                fprintf(t, "WP list=%d idx=%d luma_flag=%d w=%d o=%d chroma_flag=%d cbw=%d cbo=%d crw=%d cro=%d\n", list, i,
                        sh.luma_weight_flag[list][i], sh.luma_weight[list][i], sh.luma_offset[list][i],
                        sh.chroma_weight_flag[list][i], sh.chroma_weight[list][i][0], sh.chroma_offset[list][i][0],
                        sh.chroma_weight[list][i][1], sh.chroma_offset[list][i][1]);
    }
}

void Decoder::trace_mb(int addr) {
    FILE *t = opt_.trace;
    if (!t) return;
    const MbData &mb = mbs_[addr];
    static const char *kKind[8] = {"I_NxN", "I_16x16", "I_PCM", "P", "B", "P_Skip", "B_Skip", "B_Direct_16x16"};
    fprintf(t, "MB %d slice=%d type=%s mb_type=%d cbp=%d qp_delta=%d t8x8=%d sub=%d,%d,%d,%d i16_mode=%d chroma_mode=%d\n",
            addr, mb.slice, kKind[mb.kind], mb.mb_type, mb.cbp, mb.qp_delta, mb.t8x8, mb.sub_type[0], mb.sub_type[1],
            mb.sub_type[2], mb.sub_type[3], mb.i16_mode, mb.chroma_mode);
    fprintf(t, "MBS %d qpy=%d qpcb=%d qpcr=%d", addr, mb.qp, mb.qpc[0], mb.qpc[1]);
    if (mb.intra) {
        fprintf(t, " ipred=");
        for (int b = 0; b < 16; ++b) fprintf(t, "%s%d", b ? "," : "", mb.ipred[b]);
    } else {
        for (int list = 0; list < 2; ++list) {
            fprintf(t, " l%d=", list);
            for (int b = 0; b < 16; ++b)
                fprintf(t, "%s%d:%d:%d", b ? "," : "", mb.ref_idx[list][b], mb.mv[list][b][0], mb.mv[list][b][1]);
        }
    }
    fprintf(t, "\n");

    // MBAFF pair state: field flag, whether it was coded, the pairs to the
    // left and above (-1 unavailable, else their field flag) and mbAddrA/B
    if (mbaff_) {
        int pa = pair_available(addr, 0), pb = pair_available(addr, 1);
        fprintf(t, "PAIR %d field=%d coded=%d inferred=%d left=%d above=%d mb_a=%d mb_b=%d\n", addr, mb.field,
                mb.field_coded, inferred_field(addr), pa < 0 ? -1 : int(mbs_[pa].field),
                pb < 0 ? -1 : int(mbs_[pb].field), mb_available(addr, 0), mb_available(addr, 1));
    }

    // coefficient levels in scan order
    if (mb.kind == kMbI16) {
        fprintf(t, "COEF %d lumadc", addr);
        for (int k = 0; k < 16; ++k) fprintf(t, " %d", coef_.luma_dc[k]);
        fprintf(t, "\n");
    }
    if (mb.t8x8) {
        for (int b8 = 0; b8 < 4; ++b8) {
            if (!(mb.cbp & (1 << b8))) continue;
            fprintf(t, "COEF %d luma8x8 %d", addr, b8);
            for (int k = 0; k < 64; ++k) fprintf(t, " %d", coef_.luma8[b8][k]);
            fprintf(t, "\n");
        }
    } else if (mb.kind != kMbIPcm) {
        for (int b = 0; b < 16; ++b) {
            if (!(mb.cbp & (1 << (b / 4)))) continue;
            fprintf(t, "COEF %d luma4x4 %d", addr, b);
            for (int k = 0; k < 16; ++k) fprintf(t, " %d", coef_.luma[b][k]);
            fprintf(t, "\n");
        }
    }
    if (mb.kind != kMbIPcm && (mb.cbp & 0x30)) {
        for (int c = 0; c < 2; ++c) {
            fprintf(t, "COEF %d chromadc %d", addr, c);
            for (int k = 0; k < 4; ++k) fprintf(t, " %d", coef_.chroma_dc[c][k]);
            fprintf(t, "\n");
        }
    }
    if (mb.kind != kMbIPcm && (mb.cbp & 0x20)) {
        for (int c = 0; c < 2; ++c)
            for (int b = 0; b < 4; ++b) {
                fprintf(t, "COEF %d chromaac %d", addr, c * 4 + b);
                for (int k = 1; k < 16; ++k) fprintf(t, " %d", coef_.chroma_ac[c][b][k]);
                fprintf(t, "\n");
            }
    }

    // prediction and residual per 4x4 block
    for (int plane = 0; plane < 3; ++plane) {
        int n = plane ? 4 : 16, w = plane ? 8 : 16;
        for (int b = 0; b < n; ++b) {
            int x = plane ? (b & 1) * 4 : kBlkX[b] * 4, y = plane ? (b >> 1) * 4 : kBlkY[b] * 4;
            fprintf(t, "PRED %d %d %d", addr, plane, b);
            for (int k = 0; k < 16; ++k) fprintf(t, " %d", g_pred[plane][(y + k / 4) * w + x + k % 4]);
            fprintf(t, "\nRES %d %d %d", addr, plane, b);
            for (int k = 0; k < 16; ++k) fprintf(t, " %d", g_res[plane][(y + k / 4) * w + x + k % 4]);
            fprintf(t, "\n");
        }
    }
}

void Decoder::trace_samples(const char *tag, int addr) {
    FILE *t = opt_.trace;
    int mbx, mby, step, cx, cy, cstep;
    mb_origin(addr, false, mbx, mby, step);
    mb_origin(addr, true, cx, cy, cstep);
    int ys = cur_->width, cs = cur_->width / 2;
    for (int plane = 0; plane < 3; ++plane) {
        int n = plane ? 4 : 16;
        for (int b = 0; b < n; ++b) {
            int x = plane ? cx + (b & 1) * 4 : mbx + kBlkX[b] * 4;
            int y = plane ? (b >> 1) * 4 : kBlkY[b] * 4;
            const std::vector<uint8_t> &p = plane == 0 ? cur_->y : plane == 1 ? cur_->u : cur_->v;
            int s  = plane ? cs : ys;
            int y0 = plane ? cy : mby, dy = plane ? cstep : step;
            fprintf(t, "%s %d %d %d", tag, addr, plane, b);
            for (int k = 0; k < 16; ++k) fprintf(t, " %d", p[size_t(y0 + (y + k / 4) * dy) * s + x + k % 4]);
            fprintf(t, "\n");
        }
    }
}

}  // namespace ids
