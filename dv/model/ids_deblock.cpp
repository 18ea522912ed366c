// ============================================================================
// ids_deblock.cpp : deblocking filter process of a frame
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include "ids_decoder.h"
#include "ids_dsp.h"
#include "ids_tables.h"

namespace ids {

namespace {

// The vertical limit is four quarter frame samples, which is two quarter
// samples of a field
inline int blk_of(int x, int y) { return kBlkIdx[(y >> 2) * 4 + (x >> 2)]; }

inline bool mv_differs(const int16_t *a, const int16_t *b, int limit_y) {
    return std::abs(a[0] - b[0]) >= 4 || std::abs(a[1] - b[1]) >= limit_y;
}

}  // namespace

int derive_bs(const BsInputs &in) {
    if (in.intra[0] || in.intra[1]) {
        bool frames = !in.field[0] && !in.field[1];
        return (in.mb_edge && (frames || (in.mbaff && in.vertical))) ? 4 : 3;
    }
    if (in.nonzero[0] || in.nonzero[1]) return 2;
    if (in.mixed_edge) return 1;
    int limit_y = in.field[1] ? 2 : 4;
    auto mv_far = [limit_y](const int16_t *a, const int16_t *b) { return mv_differs(a, b, limit_y); };
    int p0 = in.ref_pic[0][0], p1 = in.ref_pic[0][1], q0 = in.ref_pic[1][0], q1 = in.ref_pic[1][1];
    int np = (p0 >= 0) + (p1 >= 0), nq = (q0 >= 0) + (q1 >= 0);
    if (np != nq) return 1;
    const int16_t *pm0 = in.mv[0][0], *pm1 = in.mv[0][1], *qm0 = in.mv[1][0], *qm1 = in.mv[1][1];
    if (np == 1) {
        int pr = p0 >= 0 ? p0 : p1, qr = q0 >= 0 ? q0 : q1;
        if (pr != qr) return 1;
        return mv_far(p0 >= 0 ? pm0 : pm1, q0 >= 0 ? qm0 : qm1) ? 1 : 0;
    }
    if (!((p0 == q0 && p1 == q1) || (p0 == q1 && p1 == q0))) return 1;
    if (p0 != p1) {
        if (p0 == q0) return (mv_far(pm0, qm0) || mv_far(pm1, qm1)) ? 1 : 0;
        return (mv_far(pm0, qm1) || mv_far(pm1, qm0)) ? 1 : 0;
    }
    bool straight = mv_far(pm0, qm0) || mv_far(pm1, qm1);
    bool crossed  = mv_far(pm0, qm1) || mv_far(pm1, qm0);
    return (straight && crossed) ? 1 : 0;
}

int Decoder::boundary_strength(int addr_q, int blk_q, int addr_p, int blk_p, bool mb_edge, bool vertical) {
    const MbData *m[2] = {&mbs_[addr_p], &mbs_[addr_q]};
    int blk[2]         = {blk_p, blk_q};
    BsInputs in{};
    in.mb_edge    = mb_edge;
    in.vertical   = vertical;
    in.mbaff      = mbaff_;
    in.mixed_edge = mbaff_ && m[0]->field != m[1]->field;
    for (int s = 0; s < 2; ++s) {
        in.intra[s]   = m[s]->intra;
        in.nonzero[s] = m[s]->nonzero[blk[s]];
        in.field[s]   = mbaff_ && m[s]->field;
        for (int l = 0; l < 2; ++l) {
            // the two fields of one frame are different reference pictures
            int pic          = m[s]->ref_pic[l][blk[s]];
            int key          = pic < 0 ? -1 : 3 * pic + 1 + m[s]->ref_par[l][blk[s]];
            in.ref_pic[s][l] = m[s]->ref_idx[l][blk[s]] >= 0 ? key : -1;
            in.mv[s][l][0]   = m[s]->mv[l][blk[s]][0];
            in.mv[s][l][1]   = m[s]->mv[l][blk[s]][1];
        }
    }
    return derive_bs(in);
}

void Decoder::deblock_mb(int addr) {
    const MbData &mb    = mbs_[addr];
    const SliceInfo &si = slices_[mb.slice];
    if (si.disable_deblocking == 1) return;
    int mbx = addr % width_mbs_, mby = addr / width_mbs_;
    int ys = cur_->width, cs = cur_->width / 2;
    uint8_t *py = cur_->y.data() + mby * 16 * ys + mbx * 16;
    uint8_t *pu = cur_->u.data() + mby * 8 * cs + mbx * 8;
    uint8_t *pv = cur_->v.data() + mby * 8 * cs + mbx * 8;

    auto qp_luma   = [&](const MbData &m) { return m.kind == kMbIPcm ? 0 : m.qp; };
    auto qp_chroma = [&](const MbData &m, int c) {
        return int(kChromaQp[clip3(0, 51, qp_luma(m) + slices_[m.slice].chroma_qp_offset[c])]);
    };

    for (int dir = 0; dir < 2; ++dir) {
        bool vertical = dir == 0;
        int  nb_addr  = vertical ? (mbx > 0 ? addr - 1 : -1) : (mby > 0 ? addr - width_mbs_ : -1);
        bool filter_mb_edge = nb_addr >= 0;
        if (filter_mb_edge && si.disable_deblocking == 2 && mbs_[nb_addr].slice != mb.slice) filter_mb_edge = false;

        for (int edge = 0; edge < 4; ++edge) {
            if (edge == 0 && !filter_mb_edge) continue;
            if ((edge & 1) && mb.t8x8) continue;
            const MbData &p = (edge == 0) ? mbs_[nb_addr] : mb;
            int bs[4];
            for (int k = 0; k < 4; ++k) {
                int qx = vertical ? edge : k, qy = vertical ? k : edge;
                int blk_q = kBlkIdx[qy * 4 + qx];
                int px = vertical ? (edge == 0 ? 3 : edge - 1) : k;
                int pyb = vertical ? k : (edge == 0 ? 3 : edge - 1);
                int blk_p = kBlkIdx[pyb * 4 + px];
                bs[k] = boundary_strength(addr, blk_q, edge == 0 ? nb_addr : addr, blk_p, edge == 0, vertical);
            }

            // luma
            int qpav   = (qp_luma(p) + qp_luma(mb) + 1) >> 1;
            int idx_a  = clip3(0, 51, qpav + si.alpha_offset);
            int idx_b  = clip3(0, 51, qpav + si.beta_offset);
            for (int line = 0; line < 16; ++line) {
                uint8_t *pix = vertical ? py + line * ys + edge * 4 : py + edge * 4 * ys + line;
                filter_line(pix, vertical ? 1 : ys, false, bs[line / 4], idx_a, idx_b);
            }

            // chroma edges at luma edges 0 and 2
            if (edge & 1) continue;
            for (int c = 0; c < 2; ++c) {
                uint8_t *pc = c ? pv : pu;
                int qpc    = (qp_chroma(p, c) + qp_chroma(mb, c) + 1) >> 1;
                int ca     = clip3(0, 51, qpc + si.alpha_offset);
                int cb     = clip3(0, 51, qpc + si.beta_offset);
                for (int line = 0; line < 8; ++line) {
                    uint8_t *pix = vertical ? pc + line * cs + edge * 2 : pc + edge * 2 * cs + line;
                    filter_line(pix, vertical ? 1 : cs, true, bs[line / 2], ca, cb);
                }
            }
        }
    }
}

// ============================================================================
// MBAFF frames (clause 8.7 with MbaffFrameFlag equal to 1)
// ============================================================================
// Every edge is filtered line by line. The macroblock on the p side of each
// line is found through table 6-4, so a left edge beside a pair of the other
// kind takes bS and qPp row by row from both macroblocks of that pair.
void Decoder::deblock_mb_mbaff(int addr) {
    const MbData &mb    = mbs_[addr];
    const SliceInfo &si = slices_[mb.slice];
    if (si.disable_deblocking == 1) return;
    int ys = cur_->width, cs = cur_->width / 2;
    int ox, oy, step, cox, coy, cstep;
    mb_origin(addr, false, ox, oy, step);
    mb_origin(addr, true, cox, coy, cstep);
    int lrow = ys * step, crow = cs * cstep;
    uint8_t *py = cur_->y.data() + oy * ys + ox;
    uint8_t *pc[2] = {cur_->u.data() + coy * cs + cox, cur_->v.data() + coy * cs + cox};

    auto qp_luma   = [&](const MbData &m) { return m.kind == kMbIPcm ? 0 : m.qp; };
    auto qp_chroma = [&](const MbData &m, int c) {
        return int(kChromaQp[clip3(0, 51, qp_luma(m) + slices_[m.slice].chroma_qp_offset[c])]);
    };
    auto luma_line = [&](uint8_t *pix, int across, int bs, const MbData &p) {
        int qpav = (qp_luma(p) + qp_luma(mb) + 1) >> 1;
        filter_line(pix, across, false, bs, clip3(0, 51, qpav + si.alpha_offset), clip3(0, 51, qpav + si.beta_offset));
    };
    auto chroma_line = [&](int c, uint8_t *pix, int across, int bs, const MbData &p) {
        int qpav = (qp_chroma(p, c) + qp_chroma(mb, c) + 1) >> 1;
        filter_line(pix, across, true, bs, clip3(0, 51, qpav + si.alpha_offset), clip3(0, 51, qpav + si.beta_offset));
    };
    bool slice_edges = si.disable_deblocking != 2;
    int  prow        = (addr / 2) / width_mbs_;

    // left macroblock edge
    if (pair_available(addr, 0, true) >= 0 && (slice_edges || mb_available(addr, 0) >= 0)) {
        int bs[16], nb[16];
        for (int k = 0; k < 16; ++k) {
            int xw, yw;
            neighbour_loc(addr, -1, k, false, nb[k], xw, yw, true);
            bs[k] = boundary_strength(addr, blk_of(0, k), nb[k], blk_of(xw, yw), true, true);
            luma_line(py + k * lrow, 1, bs[k], mbs_[nb[k]]);
        }
        // chroma rows take bS from the luma row of the same parity in a
        // frame macroblock beside a field pair
        bool mixed = mbs_[nb[0]].field != mb.field;
        for (int c = 0; c < 2; ++c)
            for (int k = 0; k < 8; ++k) {
                int na, xw, yw;
                neighbour_loc(addr, -1, k, true, na, xw, yw, true);
                int row = (mixed && mb.field) ? 2 * k : ((k >> 1) << 2) + (k & 1);
                chroma_line(c, pc[c] + k * crow, 1, bs[row], mbs_[na]);
            }
    }

    // internal vertical edges
    for (int edge = 1; edge < 4; ++edge) {
        if ((edge & 1) && mb.t8x8) continue;
        int bs[4];
        for (int k = 0; k < 4; ++k)
            bs[k] = boundary_strength(addr, kBlkIdx[k * 4 + edge], addr, kBlkIdx[k * 4 + edge - 1], false, true);
        for (int k = 0; k < 16; ++k) luma_line(py + k * lrow + edge * 4, 1, bs[k / 4], mb);
        if (edge & 1) continue;
        for (int c = 0; c < 2; ++c)
            for (int k = 0; k < 8; ++k) chroma_line(c, pc[c] + k * crow + edge * 2, 1, bs[k / 2], mb);
    }

    // top macroblock edge
    bool has_top = mb.field ? prow > 0 : ((addr & 1) || prow > 0);
    if (has_top && (slice_edges || mb_available(addr, 1) >= 0)) {
        int above = 2 * (addr / 2 - width_mbs_);
        if (!mb.field && !(addr & 1) && mbs_[above].field) {
            // a frame macroblock under a field pair: the edge is filtered
            // once per field, the current rows taken in field order
            for (int j = 0; j < 2; ++j) {
                int bs[4];
                for (int k = 0; k < 4; ++k)
                    bs[k] = boundary_strength(addr, kBlkIdx[k], above + j, kBlkIdx[12 + k], true, false);
                for (int x = 0; x < 16; ++x) luma_line(py + j * ys + x, 2 * ys, bs[x / 4], mbs_[above + j]);
                for (int c = 0; c < 2; ++c)
                    for (int x = 0; x < 8; ++x) chroma_line(c, pc[c] + j * cs + x, 2 * cs, bs[x / 2], mbs_[above + j]);
            }
        } else {
            int na, xw, yw, bs[4];
            for (int k = 0; k < 4; ++k) {
                neighbour_loc(addr, 4 * k, -1, false, na, xw, yw, true);
                bs[k] = boundary_strength(addr, kBlkIdx[k], na, blk_of(xw, yw), true, false);
            }
            for (int x = 0; x < 16; ++x) luma_line(py + x, lrow, bs[x / 4], mbs_[na]);
            for (int c = 0; c < 2; ++c)
                for (int x = 0; x < 8; ++x) chroma_line(c, pc[c] + x, crow, bs[x / 2], mbs_[na]);
        }
    }

    // internal horizontal edges
    for (int edge = 1; edge < 4; ++edge) {
        if ((edge & 1) && mb.t8x8) continue;
        int bs[4];
        for (int k = 0; k < 4; ++k)
            bs[k] = boundary_strength(addr, kBlkIdx[edge * 4 + k], addr, kBlkIdx[(edge - 1) * 4 + k], false, false);
        for (int x = 0; x < 16; ++x) luma_line(py + edge * 4 * lrow + x, lrow, bs[x / 4], mb);
        if (edge & 1) continue;
        for (int c = 0; c < 2; ++c)
            for (int x = 0; x < 8; ++x) chroma_line(c, pc[c] + edge * 2 * crow + x, crow, bs[x / 2], mb);
    }
}

void Decoder::deblock_picture() {
    for (int addr = 0; addr < num_mbs_; ++addr) {
        if (mbaff_)
            deblock_mb_mbaff(addr);
        else
            deblock_mb(addr);
    }
}

}  // namespace ids
