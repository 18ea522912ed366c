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

inline bool mv_far(const int16_t *a, const int16_t *b) { return std::abs(a[0] - b[0]) >= 4 || std::abs(a[1] - b[1]) >= 4; }

}  // namespace

int derive_bs(const BsInputs &in) {
    if (in.intra[0] || in.intra[1]) return in.mb_edge ? 4 : 3;
    if (in.nonzero[0] || in.nonzero[1]) return 2;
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
    (void)vertical;
    in.mb_edge = mb_edge;
    for (int s = 0; s < 2; ++s) {
        in.intra[s]   = m[s]->intra;
        in.nonzero[s] = m[s]->nonzero[blk[s]];
        for (int l = 0; l < 2; ++l) {
            in.ref_pic[s][l] = m[s]->ref_idx[l][blk[s]] >= 0 ? m[s]->ref_pic[l][blk[s]] : -1;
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

void Decoder::deblock_picture() {
    for (int addr = 0; addr < num_mbs_; ++addr) deblock_mb(addr);
}

}  // namespace ids
