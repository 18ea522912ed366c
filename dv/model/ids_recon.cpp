// ============================================================================
// ids_recon.cpp : intra and inter prediction, residual reconstruction
// ============================================================================
#include <algorithm>
#include <cstdlib>
#include <cstring>
#include "ids_decoder.h"
#include "ids_dsp.h"
#include "ids_tables.h"

namespace ids {

// Prediction and residual of the current macroblock, kept for the trace
thread_local uint8_t g_pred[3][256];
thread_local int     g_res[3][256];

namespace {

inline int blk_of(int x, int y) { return kBlkIdx[(y >> 2) * 4 + (x >> 2)]; }

}  // namespace

// ============================================================================
// Intra reference samples
// ============================================================================
// Each neighbouring sample is located through clause 6.4.12, so in MBAFF the
// left column of a frame macroblock beside a field pair alternates between
// the two macroblocks of that pair.
void Decoder::intra_refs_luma(int addr, int x, int y, int size, IntraRefs &refs, bool for_blk) {
    bool constrained = pps_active_->constrained_intra_pred;
    int  stride      = cur_->width;
    const uint8_t *pic = cur_->y.data();
    auto sample = [&](int nx, int ny, bool in_order, int &value) {
        int na, xw, yw;
        if (!neighbour_loc(addr, nx, ny, false, na, xw, yw)) return false;
        if (na == addr) {
            int nb = blk_of(nx, ny), cur = blk_of(x, y);
            if (in_order && !(nb < cur || (size == 8 && (nb >> 2) < (cur >> 2)))) return false;
        } else if (constrained && !mbs_[na].intra) {
            return false;
        }
        int ox, oy, step;
        mb_origin(na, false, ox, oy, step);
        value = pic[(oy + yw * step) * stride + ox + xw];
        return true;
    };
    int n = (size == 16) ? 16 : 2 * size;
    int *top = refs.top(), *left = refs.left();
    for (int i = -1; i < n; ++i) top[i] = 128;
    for (int i = 0; i < size; ++i) left[i] = 128;
    int v[16];
    refs.top_ok = true;
    for (int i = 0; i < size; ++i) refs.top_ok &= sample(x + i, y - 1, false, v[i]);
    if (refs.top_ok)
        for (int i = 0; i < size; ++i) top[i] = v[i];
    refs.topright_ok = for_blk;
    for (int i = size; i < n && for_blk; ++i) refs.topright_ok &= sample(x + i, y - 1, true, v[i - size]);
    if (for_blk && refs.topright_ok && x + size < 16 && y - 1 >= 0) {
        // the top-right block inside the macroblock must precede this one
        int nb = blk_of(x + size, y - 1);
        int cur = blk_of(x, y);
        refs.topright_ok = (size == 4) ? nb < cur : (nb >> 2) < (cur >> 2);
    }
    if (refs.topright_ok)
        for (int i = size; i < n; ++i) top[i] = v[i - size];
    refs.left_ok = true;
    for (int i = 0; i < size; ++i) refs.left_ok &= sample(x - 1, y + i, false, v[i]);
    if (refs.left_ok)
        for (int i = 0; i < size; ++i) left[i] = v[i];
    refs.topleft_ok = sample(x - 1, y - 1, false, v[0]);
    if (refs.topleft_ok) top[-1] = v[0];
    left[-1] = top[-1];
}

void Decoder::intra_refs_chroma(int addr, int plane, IntraRefs &refs) {
    bool constrained = pps_active_->constrained_intra_pred;
    int  stride      = cur_->width / 2;
    const uint8_t *pic = (plane == 1) ? cur_->u.data() : cur_->v.data();
    auto sample = [&](int nx, int ny, int &value) {
        int na, xw, yw;
        if (!neighbour_loc(addr, nx, ny, true, na, xw, yw)) return false;
        if (constrained && !mbs_[na].intra) return false;
        int ox, oy, step;
        mb_origin(na, true, ox, oy, step);
        value = pic[(oy + yw * step) * stride + ox + xw];
        return true;
    };
    int *top = refs.top(), *left = refs.left();
    for (int i = -1; i < 8; ++i) top[i] = 128;
    for (int i = 0; i < 8; ++i) left[i] = 128;
    int v[8];
    refs.top_ok = true;
    for (int i = 0; i < 8; ++i) refs.top_ok &= sample(i, -1, v[i]);
    if (refs.top_ok)
        for (int i = 0; i < 8; ++i) top[i] = v[i];

    // the two halves of the left column can differ in availability only
    // under constrained intra prediction in MBAFF
    bool half_ok[2] = {true, true};
    for (int i = 0; i < 8; ++i) half_ok[i / 4] &= sample(-1, i, v[i]);
    refs.left_ok        = half_ok[0] && half_ok[1];
    refs.left_half_only = (half_ok[0] == half_ok[1]) ? -1 : half_ok[0] ? 0 : 1;
    for (int i = 0; i < 8; ++i)
        if (half_ok[i / 4]) left[i] = v[i];
    refs.topleft_ok = sample(-1, -1, v[0]);
    if (refs.topleft_ok) top[-1] = v[0];
    left[-1] = top[-1];
}

// ============================================================================
// Macroblock reconstruction
// ============================================================================
void Decoder::reconstruct_mb(int addr) {
    MbData &mb = mbs_[addr];
    int ox, oy, step, cox, coy, cstep;
    mb_origin(addr, false, ox, oy, step);
    mb_origin(addr, true, cox, coy, cstep);
    int ys = cur_->width * step, cs = cur_->width / 2 * cstep;
    uint8_t *py    = cur_->y.data() + oy * cur_->width + ox;
    uint8_t *pc[2] = {cur_->u.data() + coy * (cur_->width / 2) + cox, cur_->v.data() + coy * (cur_->width / 2) + cox};
    const uint8_t *scan4 = mb.field ? kField4x4 : kZigzag4x4;
    const uint8_t *scan8 = mb.field ? kField8x8 : kZigzag8x8;
    memset(g_res, 0, sizeof(g_res));
    for (int b = 0; b < 16; ++b) mb.nonzero[b] = false;

    if (mb.kind == kMbIPcm) {
        for (int y = 0; y < 16; ++y)
            for (int x = 0; x < 16; ++x) py[y * ys + x] = g_pred[0][y * 16 + x] = coef_.pcm[y * 16 + x];
        for (int c = 0; c < 2; ++c)
            for (int y = 0; y < 8; ++y)
                for (int x = 0; x < 8; ++x) pc[c][y * cs + x] = g_pred[1 + c][y * 8 + x] = coef_.pcm[256 + c * 64 + y * 8 + x];
        return;
    }

    int list4 = mb.intra ? 0 : 3;
    const uint8_t *w8 = scale8_[mb.intra ? 0 : 1];

    // luma residual of one 4x4 block in raster order
    auto luma_res4 = [&](int blk, int dc, bool has_dc, int out[16]) {
        int c[16] = {};
        bool any = has_dc && dc != 0;
        for (int k = 0; k < 16; ++k) {
            c[scan4[k]] = coef_.luma[blk][k];
            any |= coef_.luma[blk][k] != 0;
        }
        if (!any) {
            for (int k = 0; k < 16; ++k) out[k] = 0;
            return false;
        }
        dequant4x4(c, scale4_[list4], mb.qp, has_dc);
        if (has_dc) c[0] = dc;
        idct4x4(c, out);
        return true;
    };
    auto add_block = [&](uint8_t *dst, int stride, const uint8_t *pred, int pstride, const int *res, int rstride, int n) {
        for (int y = 0; y < n; ++y)
            for (int x = 0; x < n; ++x) dst[y * stride + x] = uint8_t(clip1(pred[y * pstride + x] + res[y * rstride + x]));
    };

    // luma
    if (mb.kind == kMbINxN) {
        int size = mb.t8x8 ? 8 : 4;
        int step = mb.t8x8 ? 4 : 1;
        int8_t raw_modes[16];
        memcpy(raw_modes, mb.ipred, sizeof(raw_modes));
        for (int blk = 0; blk < 16; blk += step) {
            int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;

            // Intra4x4PredMode / Intra8x8PredMode (clause 8.3.1.1 and 8.3.2.1)
            int modes[2];
            bool dc_only = false;
            for (int n = 0; n < 2; ++n) {
                int na, nb;
                if (!neighbour_4x4(addr, n == 0 ? x - 1 : x, n == 0 ? y : y - 1, na, nb)) {
                    dc_only = true;
                    continue;
                }
                const MbData &m = mbs_[na];
                if (!m.intra && pps_active_->constrained_intra_pred) dc_only = true;
                modes[n] = (m.kind == kMbINxN) ? m.ipred[nb] : 2;
            }
            int pred_mode = dc_only ? 2 : std::min(modes[0], modes[1]);
            int raw       = raw_modes[mb.t8x8 ? blk / 4 : blk];
            int mode      = (raw < 0) ? pred_mode : (raw < pred_mode ? raw : raw + 1);

            IntraRefs refs;
            intra_refs_luma(addr, x, y, size, refs, true);
            uint8_t pred[64];
            intra_pred_nxn(refs, size, mode, pred, size);
            for (int j = 0; j < size; ++j)
                for (int i = 0; i < size; ++i) g_pred[0][(y + j) * 16 + x + i] = pred[j * size + i];

            if (size == 4) {
                mb.ipred[blk] = int8_t(mode);
                int res[16];
                mb.nonzero[blk] = luma_res4(blk, 0, false, res) && mb.total_coeff[0][blk];
                for (int k = 0; k < 16; ++k) g_res[0][(y + k / 4) * 16 + x + k % 4] = res[k];
                add_block(py + y * ys + x, ys, pred, 4, res, 4, 4);
            } else {
                for (int k = 0; k < 4; ++k) mb.ipred[blk + k] = int8_t(mode);
                int c[64] = {}, res[64] = {};
                bool any = false;
                for (int k = 0; k < 64; ++k) {
                    c[scan8[k]] = coef_.luma8[blk / 4][k];
                    any |= c[scan8[k]] != 0;
                }
                if (any) {
                    dequant8x8(c, w8, mb.qp);
                    idct8x8(c, res);
                }
                for (int k = 0; k < 4; ++k) mb.nonzero[blk + k] = any;
                for (int k = 0; k < 64; ++k) g_res[0][(y + k / 8) * 16 + x + k % 8] = res[k];
                add_block(py + y * ys + x, ys, pred, 8, res, 8, 8);
            }
        }
    } else if (mb.kind == kMbI16) {
        IntraRefs refs;
        intra_refs_luma(addr, 0, 0, 16, refs, false);
        intra_pred_16x16(refs, mb.i16_mode, g_pred[0], 16);
        int dc[16];
        for (int k = 0; k < 16; ++k) dc[scan4[k]] = coef_.luma_dc[k];
        luma_dc_transform(dc, scale4_[0], mb.qp);
        for (int blk = 0; blk < 16; ++blk) {
            int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;
            int res[16];
            luma_res4(blk, dc[kBlkY[blk] * 4 + kBlkX[blk]], true, res);
            mb.nonzero[blk] = true;
            for (int k = 0; k < 16; ++k) g_res[0][(y + k / 4) * 16 + x + k % 4] = res[k];
        }
        add_block(py, ys, g_pred[0], 16, g_res[0], 16, 16);
    } else {
        uint8_t pc_tmp[2][64];
        inter_pred_mb(addr, g_pred[0], pc_tmp[0], pc_tmp[1]);
        memcpy(g_pred[1], pc_tmp[0], 64);
        memcpy(g_pred[2], pc_tmp[1], 64);
        if (mb.t8x8) {
            for (int b8 = 0; b8 < 4; ++b8) {
                int c[64] = {}, res[64] = {};
                bool any = false;
                for (int k = 0; k < 64; ++k) {
                    c[scan8[k]] = coef_.luma8[b8][k];
                    any |= c[scan8[k]] != 0;
                }
                if (any) {
                    dequant8x8(c, w8, mb.qp);
                    idct8x8(c, res);
                }
                int x = (b8 & 1) * 8, y = (b8 >> 1) * 8;
                for (int k = 0; k < 4; ++k) mb.nonzero[b8 * 4 + k] = any;
                for (int k = 0; k < 64; ++k) g_res[0][(y + k / 8) * 16 + x + k % 8] = res[k];
            }
        } else {
            for (int blk = 0; blk < 16; ++blk) {
                int x = kBlkX[blk] * 4, y = kBlkY[blk] * 4;
                int res[16];
                mb.nonzero[blk] = luma_res4(blk, 0, false, res);
                for (int k = 0; k < 16; ++k) g_res[0][(y + k / 4) * 16 + x + k % 4] = res[k];
            }
        }
        add_block(py, ys, g_pred[0], 16, g_res[0], 16, 16);
    }

    // chroma
    for (int c = 0; c < 2; ++c) {
        if (mb.intra) {
            IntraRefs refs;
            intra_refs_chroma(addr, c + 1, refs);
            intra_pred_chroma(refs, mb.chroma_mode, g_pred[1 + c], 8);
        }
        int list = (mb.intra ? 1 : 4) + c;
        int dc[4];
        for (int k = 0; k < 4; ++k) dc[k] = coef_.chroma_dc[c][k];
        bool any_dc = dc[0] | dc[1] | dc[2] | dc[3];
        if (any_dc) chroma_dc_transform(dc, scale4_[list], mb.qpc[c]);
        for (int blk = 0; blk < 4; ++blk) {
            int cc[16] = {}, res[16] = {};
            bool any = dc[blk] != 0;
            for (int k = 1; k < 16; ++k) {
                cc[scan4[k]] = coef_.chroma_ac[c][blk][k];
                any |= cc[scan4[k]] != 0;
            }
            if (any) {
                dequant4x4(cc, scale4_[list], mb.qpc[c], true);
                cc[0] = dc[blk];
                idct4x4(cc, res);
            }
            int x = (blk & 1) * 4, y = (blk >> 1) * 4;
            for (int k = 0; k < 16; ++k) g_res[1 + c][(y + k / 4) * 8 + x + k % 4] = res[k];
        }
        add_block(pc[c], cs, g_pred[1 + c], 8, g_res[1 + c], 8, 8);
    }
}

// ============================================================================
// Inter prediction of one macroblock (clause 8.4.2)
// ============================================================================
void Decoder::inter_pred_mb(int addr, uint8_t pred_y[256], uint8_t pred_u[64], uint8_t pred_v[64]) {
    MbData &mb = mbs_[addr];
    int mbx, mby, step;
    mb_origin(addr, false, mbx, mby, step);
    // a field macroblock predicts from fields, its origin in field rows
    if (mb.field) mby >>= 1;
    const Pps &pps = *pps_active_;
    int type       = sh_.type();
    int wp_mode    = (type == 0) ? (pps.weighted_pred ? 1 : 0) : (type == 1) ? pps.weighted_bipred_idc : 0;

    for (int blk = 0; blk < 16; ++blk) {
        int bx = kBlkX[blk] * 4, by = kBlkY[blk] * 4;
        uint8_t ly[2][16], lu[2][4], lv[2][4];
        int flags = 0;
        int refs[2] = {-1, -1};
        for (int list = 0; list < 2; ++list) {
            int ref = mb.ref_idx[list][blk];
            if (ref < 0) continue;
            int parity = 0;
            PicPtr pic;
            if (mb.field)
                pic = field_ref(list, ref, addr, parity);
            else if (ref < int(ref_list_[list].size()))
                pic = ref_list_[list][ref];
            if (!pic) pic = concealment_ref();
            if (!pic) continue;
            refs[list] = ref;
            flags |= 1 << list;
            int w = pic->width, h = pic->height, cw = w / 2, ch = h / 2;
            int mvx = mb.mv[list][blk][0], mvy = mb.mv[list][blk][1];
            int cmvy = mvy;
            if (mb.field) {
                PlaneRef py{pic->y.data() + parity * w, 2 * w, w, h / 2};
                PlaneRef pu{pic->u.data() + parity * cw, 2 * cw, cw, ch / 2};
                PlaneRef pv{pic->v.data() + parity * cw, 2 * cw, cw, ch / 2};
                // chroma of the other parity sits a quarter chroma field row
                // away (table 8-10)
                if (parity != (addr & 1)) cmvy += parity ? -2 : 2;
                luma_interp(py, mbx + bx, mby + by, mvx, mvy, 4, 4, ly[list], 4);
                chroma_interp(pu, (mbx + bx) / 2, (mby + by) / 2, mvx, cmvy, 2, 2, lu[list], 2);
                chroma_interp(pv, (mbx + bx) / 2, (mby + by) / 2, mvx, cmvy, 2, 2, lv[list], 2);
                continue;
            }
            PlaneRef py{pic->y.data(), w, w, h};
            PlaneRef pu{pic->u.data(), cw, cw, ch};
            PlaneRef pv{pic->v.data(), cw, cw, ch};
            luma_interp(py, mbx + bx, mby + by, mvx, mvy, 4, 4, ly[list], 4);
            chroma_interp(pu, (mbx + bx) / 2, (mby + by) / 2, mvx, mvy, 2, 2, lu[list], 2);
            chroma_interp(pv, (mbx + bx) / 2, (mby + by) / 2, mvx, mvy, 2, 2, lv[list], 2);
        }
        if (!flags) {
            memset(ly[0], 128, 16);
            memset(lu[0], 128, 4);
            memset(lv[0], 128, 4);
            flags = 1;
        }

        // weights
        int explicit_mode = 0, lwd = 0, w0 = 1, w1 = 1, o0 = 0, o1 = 0;
        int cwd = 0, cw0[2] = {1, 1}, cw1[2] = {1, 1}, co0[2] = {0, 0}, co1[2] = {0, 0};
        int wp_refs[2] = {refs[0] >> mb.field, refs[1] >> mb.field};
        if (wp_mode == 1) {
            explicit_mode = 1;
            lwd = sh_.luma_log2_wd;
            cwd = sh_.chroma_log2_wd;
            if (refs[0] >= 0) {
                w0 = sh_.luma_weight[0][wp_refs[0]];
                o0 = sh_.luma_offset[0][wp_refs[0]];
                for (int c = 0; c < 2; ++c) {
                    cw0[c] = sh_.chroma_weight[0][wp_refs[0]][c];
                    co0[c] = sh_.chroma_offset[0][wp_refs[0]][c];
                }
            }
            if (refs[1] >= 0) {
                w1 = sh_.luma_weight[1][wp_refs[1]];
                o1 = sh_.luma_offset[1][wp_refs[1]];
                for (int c = 0; c < 2; ++c) {
                    cw1[c] = sh_.chroma_weight[1][wp_refs[1]][c];
                    co1[c] = sh_.chroma_offset[1][wp_refs[1]][c];
                }
            }
        } else if (wp_mode == 2 && flags == 3) {
            explicit_mode = 1;
            lwd = cwd = 5;
            if (mb.field) {
                implicit_weights(addr, refs[0], refs[1], w0, w1);
            } else {
                w0 = implicit_w_[refs[0]][refs[1]][0];
                w1 = implicit_w_[refs[0]][refs[1]][1];
            }
            cw0[0] = cw0[1] = w0;
            cw1[0] = cw1[1] = w1;
        }
        uint8_t out[16];
        weighted_pred(ly[0], ly[1], flags, explicit_mode, lwd, w0, w1, o0, o1, 4, 4, 4, out);
        for (int k = 0; k < 16; ++k) pred_y[(by + k / 4) * 16 + bx + k % 4] = out[k];
        weighted_pred(lu[0], lu[1], flags, explicit_mode, cwd, cw0[0], cw1[0], co0[0], co1[0], 2, 2, 2, out);
        for (int k = 0; k < 4; ++k) pred_u[(by / 2 + k / 2) * 8 + bx / 2 + k % 2] = out[k];
        weighted_pred(lv[0], lv[1], flags, explicit_mode, cwd, cw0[1], cw1[1], co0[1], co1[1], 2, 2, 2, out);
        for (int k = 0; k < 4; ++k) pred_v[(by / 2 + k / 2) * 8 + bx / 2 + k % 2] = out[k];
    }
}

// Implicit weights of a field macroblock from the POCs of the fields
// (clause 8.4.2.3.1)
void Decoder::implicit_weights(int addr, int ref0, int ref1, int &w0, int &w1) const {
    int par0, par1;
    const PicPtr &p0 = field_ref(0, ref0, addr, par0);
    const PicPtr &p1 = field_ref(1, ref1, addr, par1);
    w0 = w1 = 32;
    if (!p0 || !p1 || ref_long_[0][ref0 >> 1] || ref_long_[1][ref1 >> 1]) return;
    int poc_cur = (addr & 1) ? cur_poc_bottom_ : cur_poc_top_;
    int poc0 = field_poc(*p0, par0), poc1 = field_poc(*p1, par1);
    int tb = clip3(-128, 127, poc_cur - poc0);
    int td = clip3(-128, 127, poc1 - poc0);
    if (td == 0) return;
    int tx  = (16384 + std::abs(td / 2)) / td;
    int dsf = clip3(-1024, 1023, (tb * tx + 32) >> 6);
    if ((dsf >> 2) >= -64 && (dsf >> 2) <= 128) {
        w0 = 64 - (dsf >> 2);
        w1 = dsf >> 2;
    }
}

}  // namespace ids
