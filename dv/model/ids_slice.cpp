// ============================================================================
// ids_slice.cpp : slice header, POC, reference lists and marking
// ============================================================================
#include <algorithm>
#include <climits>
#include <cstring>
#include "ids_decoder.h"
#include "ids_tables.h"

namespace ids {

// ============================================================================
// Slice header (clause 7.3.3)
// ============================================================================
namespace {

// Header fields that read the rbsp_stop_one_bit or a later bit fail the
// header as truncated. An exp-Golomb code of more than 31 leading zeros is
// illegal, and truncated only when the stop bit lies in its first 33 bits.
// After a failure every read returns zero.
class HeaderReader {
public:
    explicit HeaderReader(BitReader &r) : r_(r), stop_(r.stop_bit_pos()) {}

    uint32_t u(int n) {
        if (fail) return 0;
        if (r_.pos() + n > stop_) {
            fail = kErrTruncated;
            return 0;
        }
        return r_.u(n);
    }
    bool bit() { return u(1) != 0; }
    uint32_t ue() {
        if (fail) return 0;
        size_t start = r_.pos();
        int zeros    = 0;
        while (r_.bit() == 0) {
            if (++zeros > 31) {
                fail = (stop_ >= start && stop_ < start + 33) ? kErrTruncated : kErrSyntax;
                return 0;
            }
        }
        uint32_t value = zeros ? ((1u << zeros) - 1) + r_.u(zeros) : 0;
        if (start + 2 * zeros >= stop_) {
            fail = kErrTruncated;
            return 0;
        }
        return value;
    }
    int se() {
        uint32_t k = ue();
        return (k & 1) ? int((k + 1) >> 1) : -int(k >> 1);
    }

    int fail = 0;

private:
    BitReader &r_;
    size_t     stop_;
};

}  // namespace

// The block takes the picture size from its parameter block. Before the
// first picture the model takes it from the parameter sets that the header
// names, read ahead of the header parse.
bool Decoder::first_mb_outside(uint32_t first_mb, const BitReader &r) const {
    uint64_t num_mbs = uint64_t(num_mbs_);
    bool     mbaff   = mbaff_;
    if (!cur_) {
        BitReader ahead = r;
        ahead.ue();
        uint32_t pps_id = ahead.ue();
        if (ahead.overrun() || pps_id > 255 || !pps_[pps_id].valid || !sps_[pps_[pps_id].sps_id].valid) return false;
        const Sps &sps = sps_[pps_[pps_id].sps_id];
        num_mbs        = uint64_t(sps.width_mbs) * uint64_t(sps.height_mbs);
        mbaff          = sps.mbaff;
    }
    return uint64_t(first_mb) * (mbaff ? 2 : 1) >= num_mbs;
}

// Returns 0, or the error flag with which the header failed
int Decoder::parse_slice_header(BitReader &r, const NalUnit &nal, SliceHeader &sh) {
    HeaderReader h(r);
    sh             = SliceHeader{};
    sh.nal_type    = nal.type;
    sh.nal_ref_idc = nal.ref_idc;

    // a first_mb_in_slice outside the picture ends the parse
    uint32_t first_mb = h.ue();
    if (h.fail) return h.fail;
    if (first_mb_outside(first_mb, r)) return kErrSliceOrder;
    sh.first_mb = int(first_mb);

    uint32_t slice_type = h.ue();
    if (h.fail) return h.fail;
    if (slice_type > 9) return kErrSyntax;
    sh.slice_type = int(slice_type);
    if (sh.type() > 2) return kErrUnsupported;
    uint32_t pps_id = h.ue();
    if (h.fail) return h.fail;
    if (pps_id > 255 || !pps_[pps_id].valid || !sps_[pps_[pps_id].sps_id].valid) return kErrSyntax;
    sh.pps_id      = int(pps_id);
    const Pps &pps = pps_[sh.pps_id];
    const Sps &sps = sps_[pps.sps_id];

    sh.frame_num = int(h.u(sps.log2_max_frame_num));
    if (!sps.frame_mbs_only) sh.field_pic = h.bit();
    if (h.fail) return h.fail;
    if (sh.field_pic) return kErrUnsupported;
    if (sh.is_idr()) sh.idr_pic_id = int(h.ue());
    if (sps.poc_type == 0) {
        sh.poc_lsb = int(h.u(sps.log2_max_poc_lsb));
        if (pps.bottom_field_poc_present) sh.delta_poc_bottom = h.se();
    }
    if (sps.poc_type == 1 && !sps.delta_poc_always_zero) {
        sh.delta_poc[0] = h.se();
        if (pps.bottom_field_poc_present) sh.delta_poc[1] = h.se();
    }
    if (pps.redundant_pic_cnt_present) sh.redundant_pic_cnt = int(h.ue());
    if (sh.type() == 1) sh.direct_spatial = h.bit();

    sh.num_ref_idx_active[0] = pps.num_ref_idx_default[0];
    sh.num_ref_idx_active[1] = pps.num_ref_idx_default[1];
    if (sh.type() != 2) {
        sh.num_ref_override = h.bit();
        for (int list = 0; list < (sh.type() == 1 ? 2 : 1) && sh.num_ref_override; ++list) {
            uint32_t minus1 = h.ue();
            if (h.fail) return h.fail;
            if (minus1 > 31) return kErrSyntax;
            sh.num_ref_idx_active[list] = int(minus1) + 1;
        }
    }
    if (h.fail) return h.fail;
    if (sh.type() != 1) sh.num_ref_idx_active[1] = 0;
    if (sh.type() == 2) sh.num_ref_idx_active[0] = 0;
    if (sh.num_ref_idx_active[0] > 32 || sh.num_ref_idx_active[1] > 32) return kErrSyntax;

    // ref_pic_list_modification; abs_diff_pic_num_minus1 below MaxPicNum and
    // at most one operation per active entry (clause 7.4.3.1)
    uint32_t max_pic_num = 1u << sps.log2_max_frame_num;
    for (int list = 0; list < (sh.type() == 1 ? 2 : sh.type() == 0 ? 1 : 0); ++list) {
        sh.modification_flag[list] = h.bit();
        while (sh.modification_flag[list]) {
            uint32_t idc = h.ue();
            if (h.fail) return h.fail;
            if (idc == 3) break;
            if (idc > 5 || int(sh.modification[list].size()) >= sh.num_ref_idx_active[list]) return kErrSyntax;
            uint32_t value = h.ue();
            if (h.fail) return h.fail;
            if (idc < 2 && value >= max_pic_num) return kErrSyntax;
            sh.modification[list].push_back({int(idc), int(value)});
        }
    }

    // pred_weight_table
    if ((pps.weighted_pred && sh.type() == 0) || (pps.weighted_bipred_idc == 1 && sh.type() == 1)) {
        uint32_t luma_denom = h.ue();
        if (h.fail) return h.fail;
        if (luma_denom > 7) return kErrSyntax;
        uint32_t chroma_denom = h.ue();
        if (h.fail) return h.fail;
        if (chroma_denom > 7) return kErrSyntax;
        sh.luma_log2_wd   = int(luma_denom);
        sh.chroma_log2_wd = int(chroma_denom);
        for (int list = 0; list < (sh.type() == 1 ? 2 : 1); ++list) {
            for (int i = 0; i < sh.num_ref_idx_active[list]; ++i) {
                sh.luma_weight[list][i] = 1 << sh.luma_log2_wd;
                sh.luma_offset[list][i] = 0;
                sh.luma_weight_flag[list][i] = h.bit();
                if (sh.luma_weight_flag[list][i]) {
                    sh.luma_weight[list][i] = h.se();
                    sh.luma_offset[list][i] = h.se();
                }
                for (int c = 0; c < 2; ++c) {
                    sh.chroma_weight[list][i][c] = 1 << sh.chroma_log2_wd;
                    sh.chroma_offset[list][i][c] = 0;
                }
                sh.chroma_weight_flag[list][i] = h.bit();
                if (sh.chroma_weight_flag[list][i]) {
                    for (int c = 0; c < 2; ++c) {
                        sh.chroma_weight[list][i][c] = h.se();
                        sh.chroma_offset[list][i][c] = h.se();
                    }
                }
            }
        }
    }

    // dec_ref_pic_marking
    if (sh.nal_ref_idc != 0) {
        if (sh.is_idr()) {
            sh.no_output_of_prior_pics = h.bit();
            sh.long_term_reference     = h.bit();
        } else {
            sh.adaptive_marking = h.bit();
            if (sh.adaptive_marking) {
                for (int n = 0; n < 100; ++n) {
                    uint32_t op = h.ue();
                    if (h.fail) return h.fail;
                    if (op == 0) break;
                    if (op > 6) return kErrSyntax;
                    Mmco m;
                    m.op = int(op);
                    if (m.op == 1 || m.op == 3) m.diff_pic_nums_minus1 = int(h.ue());
                    if (m.op == 2) m.long_term_pic_num = int(h.ue());
                    if (m.op == 3 || m.op == 6) m.long_term_frame_idx = int(h.ue());
                    if (m.op == 4) m.max_long_term_idx_plus1 = int(h.ue());
                    sh.mmco.push_back(m);
                }
            }
        }
    }
    if (pps.cabac && sh.type() != 2) {
        uint32_t init_idc = h.ue();
        if (h.fail) return h.fail;
        if (init_idc > 2) return kErrSyntax;
        sh.cabac_init_idc = int(init_idc);
    }
    sh.slice_qp_delta = h.se();
    if (pps.deblocking_control) {
        uint32_t idc = h.ue();
        if (h.fail) return h.fail;
        if (idc > 2) return kErrSyntax;
        sh.disable_deblocking = int(idc);
        if (sh.disable_deblocking != 1) {
            sh.alpha_offset = h.se() * 2;
            sh.beta_offset  = h.se() * 2;
        }
    }
    return h.fail;
}

// ============================================================================
// Picture order count (clause 8.2.1)
// ============================================================================
void Decoder::compute_poc(const SliceHeader &sh) {
    const Sps &sps = *sps_active_;
    int max_frame_num = 1 << sps.log2_max_frame_num;
    if (sps.poc_type == 0) {
        if (sh.is_idr()) {
            prev_poc_msb_ = 0;
            prev_poc_lsb_ = 0;
        }
        int max_lsb = 1 << sps.log2_max_poc_lsb;
        int msb;
        if (sh.poc_lsb < prev_poc_lsb_ && prev_poc_lsb_ - sh.poc_lsb >= max_lsb / 2)
            msb = prev_poc_msb_ + max_lsb;
        else if (sh.poc_lsb > prev_poc_lsb_ && sh.poc_lsb - prev_poc_lsb_ > max_lsb / 2)
            msb = prev_poc_msb_ - max_lsb;
        else
            msb = prev_poc_msb_;
        int top    = msb + sh.poc_lsb;
        int bottom = top + sh.delta_poc_bottom;
        cur_poc_top_    = top;
        cur_poc_bottom_ = bottom;
        cur_poc_        = std::min(top, bottom);
        if (sh.nal_ref_idc) {
            prev_poc_msb_ = msb;
            prev_poc_lsb_ = sh.poc_lsb;
        }
        return;
    }

    int offset;
    if (sh.is_idr())
        offset = 0;
    else if (prev_frame_num_ > sh.frame_num)
        offset = prev_frame_num_offset_ + max_frame_num;
    else
        offset = prev_frame_num_offset_;

    if (sps.poc_type == 1) {
        int abs_frame_num = (sps.num_ref_frames_in_cycle != 0) ? offset + sh.frame_num : 0;
        if (sh.nal_ref_idc == 0 && abs_frame_num > 0) --abs_frame_num;
        int expected = 0;
        if (abs_frame_num > 0) {
            int cycle_delta = 0;
            for (int i = 0; i < sps.num_ref_frames_in_cycle; ++i) cycle_delta += sps.offset_for_ref_frame[i];
            int cycle_cnt = (abs_frame_num - 1) / sps.num_ref_frames_in_cycle;
            int in_cycle  = (abs_frame_num - 1) % sps.num_ref_frames_in_cycle;
            expected      = cycle_cnt * cycle_delta;
            for (int i = 0; i <= in_cycle; ++i) expected += sps.offset_for_ref_frame[i];
        }
        if (sh.nal_ref_idc == 0) expected += sps.offset_for_non_ref_pic;
        int top    = expected + sh.delta_poc[0];
        int bottom = top + sps.offset_top_to_bottom + sh.delta_poc[1];
        cur_poc_top_    = top;
        cur_poc_bottom_ = bottom;
        cur_poc_        = std::min(top, bottom);
    } else {
        int temp;
        if (sh.is_idr())
            temp = 0;
        else if (sh.nal_ref_idc == 0)
            temp = 2 * (offset + sh.frame_num) - 1;
        else
            temp = 2 * (offset + sh.frame_num);
        cur_poc_ = cur_poc_top_ = cur_poc_bottom_ = temp;
    }
    prev_frame_num_offset_ = offset;
    prev_frame_num_        = sh.frame_num;
}

// ============================================================================
// Reference picture lists (clause 8.2.4)
// ============================================================================
void Decoder::init_ref_lists(const SliceHeader &sh) {
    const Sps &sps    = *sps_active_;
    int max_frame_num = 1 << sps.log2_max_frame_num;
    for (auto &p : dpb_) {
        if (p->short_ref) p->frame_num_wrap = (p->frame_num > sh.frame_num) ? p->frame_num - max_frame_num : p->frame_num;
    }

    std::vector<PicPtr> shorts, longs;
    for (auto &p : dpb_) {
        if (p->short_ref) shorts.push_back(p);
        if (p->long_ref) longs.push_back(p);
    }
    std::sort(longs.begin(), longs.end(), [](const PicPtr &a, const PicPtr &b) { return a->long_term_idx < b->long_term_idx; });

    ref_list_[0].clear();
    ref_list_[1].clear();
    if (sh.type() == 0) {
        std::sort(shorts.begin(), shorts.end(),
                  [](const PicPtr &a, const PicPtr &b) { return a->frame_num_wrap > b->frame_num_wrap; });
        ref_list_[0] = shorts;
        ref_list_[0].insert(ref_list_[0].end(), longs.begin(), longs.end());
    } else if (sh.type() == 1) {
        std::vector<PicPtr> before, after;
        for (auto &p : shorts) (p->poc < cur_poc_ ? before : after).push_back(p);
        std::sort(before.begin(), before.end(), [](const PicPtr &a, const PicPtr &b) { return a->poc > b->poc; });
        std::sort(after.begin(), after.end(), [](const PicPtr &a, const PicPtr &b) { return a->poc < b->poc; });
        ref_list_[0] = before;
        ref_list_[0].insert(ref_list_[0].end(), after.begin(), after.end());
        ref_list_[0].insert(ref_list_[0].end(), longs.begin(), longs.end());
        ref_list_[1] = after;
        ref_list_[1].insert(ref_list_[1].end(), before.begin(), before.end());
        ref_list_[1].insert(ref_list_[1].end(), longs.begin(), longs.end());
        if (ref_list_[1].size() > 1 && ref_list_[0] == ref_list_[1]) std::swap(ref_list_[1][0], ref_list_[1][1]);
    }
    for (int list = 0; list < 2; ++list) {
        if (int(ref_list_[list].size()) > sh.num_ref_idx_active[list]) ref_list_[list].resize(sh.num_ref_idx_active[list]);
    }
}

void Decoder::modify_ref_lists(const SliceHeader &sh) {
    const Sps &sps    = *sps_active_;
    int max_pic_num   = 1 << sps.log2_max_frame_num;
    int curr_pic_num  = sh.frame_num;
    for (int list = 0; list < 2; ++list) {
        int active = sh.num_ref_idx_active[list];
        auto &rl   = ref_list_[list];
        if (sh.modification_flag[list]) {
            // A picture that is not in the DPB still takes its entry and
            // shifts the list (clause 8.2.4.3), and the entry is filled below.
            rl.resize(active + 1);
            int pred = curr_pic_num, idx = 0;
            for (auto &op : sh.modification[list]) {
                PicPtr pic;
                if (op.first < 2) {
                    int abs_diff = op.second + 1;
                    int no_wrap  = (op.first == 0) ? pred - abs_diff : pred + abs_diff;
                    if (no_wrap < 0) no_wrap += max_pic_num;
                    if (no_wrap >= max_pic_num) no_wrap -= max_pic_num;
                    pred        = no_wrap;
                    int pic_num = (no_wrap > curr_pic_num) ? no_wrap - max_pic_num : no_wrap;
                    for (auto &p : dpb_)
                        if (p->short_ref && p->frame_num_wrap == pic_num) pic = p;
                    for (int c = active; c > idx; --c) rl[c] = rl[c - 1];
                    rl[idx++] = pic;
                    int n = idx;
                    for (int c = idx; c <= active; ++c)
                        if (!(rl[c] && rl[c]->short_ref && rl[c]->frame_num_wrap == pic_num)) rl[n++] = rl[c];
                } else if (op.first == 2) {
                    for (auto &p : dpb_)
                        if (p->long_ref && p->long_term_idx == op.second) pic = p;
                    for (int c = active; c > idx; --c) rl[c] = rl[c - 1];
                    rl[idx++] = pic;
                    int n = idx;
                    for (int c = idx; c <= active; ++c)
                        if (!(rl[c] && rl[c]->long_ref && rl[c]->long_term_idx == op.second)) rl[n++] = rl[c];
                }
            }
        }
        rl.resize(active);
    }

    // An entry with no picture takes the reference nearest to the slice's
    // POC and counts as a short-term reference, also when that picture is
    // long-term.
    for (int list = 0; list < 2; ++list) {
        for (int i = 0; i < int(ref_list_[list].size()); ++i) {
            PicPtr &p          = ref_list_[list][i];
            ref_long_[list][i] = p && p->long_ref;
            if (p) continue;
            p = concealment_ref();
            pic_errors_ |= kErrMissingRef;
        }
    }
}

// ============================================================================
// Decoded reference picture marking (clause 8.2.5)
// ============================================================================
void Decoder::mark_references() {
    const SliceHeader &sh = sh_;
    const Sps &sps        = *sps_active_;
    prev_ref_has_mmco5_   = false;
    if (sh.nal_ref_idc == 0) return;

    if (sh.is_idr()) {
        for (auto &p : dpb_) p->short_ref = p->long_ref = false;
        if (sh.long_term_reference) {
            cur_->long_ref      = true;
            cur_->long_term_idx = 0;
        } else {
            cur_->short_ref = true;
        }
        return;
    }

    bool long_marked = false;
    if (sh.adaptive_marking) {
        for (auto &m : sh.mmco) {
            int curr_pic_num = sh.frame_num;
            if (m.op == 1 || m.op == 3) {
                int pic_num = curr_pic_num - (m.diff_pic_nums_minus1 + 1);
                for (auto &p : dpb_) {
                    if (p->short_ref && p->frame_num_wrap == pic_num) {
                        if (m.op == 1) {
                            p->short_ref = false;
                        } else {
                            for (auto &q : dpb_)
                                if (q->long_ref && q->long_term_idx == m.long_term_frame_idx) q->long_ref = false;
                            p->short_ref     = false;
                            p->long_ref      = true;
                            p->long_term_idx = m.long_term_frame_idx;
                        }
                    }
                }
            } else if (m.op == 2) {
                for (auto &p : dpb_)
                    if (p->long_ref && p->long_term_idx == m.long_term_pic_num) p->long_ref = false;
            } else if (m.op == 4) {
                for (auto &p : dpb_)
                    if (p->long_ref && p->long_term_idx >= m.max_long_term_idx_plus1) p->long_ref = false;
            } else if (m.op == 5) {
                for (auto &p : dpb_) p->short_ref = p->long_ref = false;
                prev_ref_has_mmco5_ = true;
            } else if (m.op == 6) {
                for (auto &q : dpb_)
                    if (q->long_ref && q->long_term_idx == m.long_term_frame_idx) q->long_ref = false;
                cur_->long_ref      = true;
                cur_->long_term_idx = m.long_term_frame_idx;
                long_marked         = true;
            }
        }
    } else {
        // sliding window
        int num_short = 0, num_long = 0;
        for (auto &p : dpb_) {
            num_short += p->short_ref;
            num_long += p->long_ref;
        }
        if (num_short + num_long >= std::max(sps.max_num_ref_frames, 1) && num_short > 0) {
            PicPtr oldest;
            for (auto &p : dpb_)
                if (p->short_ref && (!oldest || p->frame_num_wrap < oldest->frame_num_wrap)) oldest = p;
            if (oldest) oldest->short_ref = false;
        }
    }
    if (!long_marked) cur_->short_ref = true;
}

}  // namespace ids
