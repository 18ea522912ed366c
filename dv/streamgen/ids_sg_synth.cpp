// ============================================================================
// ids_sg_synth.cpp : macroblock-level writer for synthesized pictures
// ============================================================================
#include "ids_sg_synth.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "ids_sg_cavlc.h"

namespace ids_sg {

namespace {

// coded_block_pattern by codeNum, 4:2:0 (ITU-T H.264, table 9-4)
const uint8_t kCbpIntra[48] = {47, 31, 15, 0,  23, 27, 29, 30, 7,  11, 13, 14, 39, 43, 45, 46,
                               16, 3,  5,  10, 12, 19, 21, 26, 28, 35, 37, 42, 44, 1,  2,  4,
                               8,  17, 18, 20, 24, 6,  9,  22, 25, 32, 33, 34, 36, 40, 38, 41};
const uint8_t kCbpInter[48] = {0,  16, 1,  2,  4,  8,  32, 3,  5,  10, 12, 15, 47, 7,  11, 13,
                               14, 6,  9,  31, 35, 37, 42, 44, 33, 34, 36, 40, 39, 43, 45, 46,
                               17, 18, 20, 24, 19, 21, 26, 28, 23, 27, 29, 30, 22, 25, 38, 41};

uint32_t cbp_code(int cbp, bool intra) {
    const uint8_t *table = intra ? kCbpIntra : kCbpInter;
    for (uint32_t k = 0; k < 48; ++k)
        if (table[k] == cbp) return k;
    return 0;
}

int blk_x(int blk) { return ((blk >> 2) & 1) * 2 + (blk & 1); }
int blk_y(int blk) { return ((blk >> 3) & 1) * 2 + ((blk >> 1) & 1); }
int blk_of(int x, int y) { return ((y >> 1) << 3) | ((x >> 1) << 2) | ((y & 1) << 1) | (x & 1); }

int combine_nc(bool avail_a, int na, bool avail_b, int nb) {
    if (avail_a && avail_b) return (na + nb + 1) >> 1;
    if (avail_a) return na;
    if (avail_b) return nb;
    return 0;
}

}  // namespace

int mvd_count(const Mb &mb) {
    if (mb.part == 0) return 1;
    if (mb.part < 3) return 2;
    int n = 0;
    for (int s : mb.sub) n += (s == 0) ? 1 : (s == 3) ? 4 : 2;
    return n;
}

// ============================================================================
// Neighbours (clause 6.4.11)
// ============================================================================
const SynthWriter::State *SynthWriter::neighbour(int addr, int dx, int dy) const {
    int x = addr % width_ + dx;
    int y = addr / width_ + dy;
    if (x < 0 || x >= width_ || y < 0) return nullptr;
    int n = y * width_ + x;
    if (n >= int(state_.size()) || !state_[size_t(n)].done || state_[size_t(n)].slice != slice_idx_) return nullptr;
    return &state_[size_t(n)];
}

int SynthWriter::nc_luma(int addr, int blk, const State &cur) const {
    int  x = blk_x(blk), y = blk_y(blk);
    bool avail_a = true, avail_b = true;
    int  na = 0, nb = 0;
    if (x > 0) {
        na = cur.total[blk_of(x - 1, y)];
    } else if (const State *n = neighbour(addr, -1, 0)) {
        na = n->total[blk_of(3, y)];
    } else {
        avail_a = false;
    }
    if (y > 0) {
        nb = cur.total[blk_of(x, y - 1)];
    } else if (const State *n = neighbour(addr, 0, -1)) {
        nb = n->total[blk_of(x, 3)];
    } else {
        avail_b = false;
    }
    return combine_nc(avail_a, na, avail_b, nb);
}

int SynthWriter::nc_chroma(int addr, int comp, int blk, const State &cur) const {
    int  x = blk & 1, y = blk >> 1;
    bool avail_a = true, avail_b = true;
    int  na = 0, nb = 0;
    if (x > 0) {
        na = cur.total_c[comp][blk - 1];
    } else if (const State *n = neighbour(addr, -1, 0)) {
        na = n->total_c[comp][y * 2 + 1];
    } else {
        avail_a = false;
    }
    if (y > 0) {
        nb = cur.total_c[comp][blk - 2];
    } else if (const State *n = neighbour(addr, 0, -1)) {
        nb = n->total_c[comp][2 + x];
    } else {
        avail_b = false;
    }
    return combine_nc(avail_a, na, avail_b, nb);
}

// ----------------------------------------------------------------------------
// Intra modes the neighbours allow, picked in rotation
// ----------------------------------------------------------------------------
int SynthWriter::pick_i16(int addr, int wanted) const {
    if (wanted >= 0) return wanted;
    bool top = neighbour(addr, 0, -1), left = neighbour(addr, -1, 0), corner = neighbour(addr, -1, -1);
    int  valid[4], n = 0;
    valid[n++] = 2;
    if (top) valid[n++] = 0;
    if (left) valid[n++] = 1;
    if (top && left && corner) valid[n++] = 3;
    return valid[addr % n];
}

int SynthWriter::pick_chroma(int addr, int wanted) const {
    if (wanted >= 0) return wanted;
    bool top = neighbour(addr, 0, -1), left = neighbour(addr, -1, 0), corner = neighbour(addr, -1, -1);
    int  valid[4], n = 0;
    valid[n++] = 0;
    if (left) valid[n++] = 1;
    if (top) valid[n++] = 2;
    if (top && left && corner) valid[n++] = 3;
    return valid[(addr / 2) % n];
}

int SynthWriter::pick_i4(int addr, int blk, int wanted, const State &) const {
    if (wanted >= 0) return wanted;
    int  x = blk_x(blk), y = blk_y(blk);
    bool left   = x > 0 || neighbour(addr, -1, 0);
    bool top    = y > 0 || neighbour(addr, 0, -1);
    bool corner = (x > 0 && y > 0) || (x == 0 && y > 0 && neighbour(addr, -1, 0)) ||
                  (x > 0 && y == 0 && neighbour(addr, 0, -1)) || (x == 0 && y == 0 && neighbour(addr, -1, -1));
    int valid[9], n = 0;
    valid[n++] = 2;
    if (top) {
        valid[n++] = 0;
        valid[n++] = 3;
        valid[n++] = 7;
    }
    if (left) {
        valid[n++] = 1;
        valid[n++] = 8;
    }
    if (top && left && corner) {
        valid[n++] = 4;
        valid[n++] = 5;
        valid[n++] = 6;
    }
    return valid[(addr * 7 + blk) % n];
}

// predIntra4x4PredMode (clause 8.3.1.1)
int SynthWriter::pred_i4(int addr, int blk, const State &cur) const {
    int x = blk_x(blk), y = blk_y(blk);
    int mode[2];
    for (int k = 0; k < 2; ++k) {
        bool inside = k == 0 ? x > 0 : y > 0;
        if (inside) {
            mode[k] = cur.i4[k == 0 ? blk_of(x - 1, y) : blk_of(x, y - 1)];
            continue;
        }
        const State *n = k == 0 ? neighbour(addr, -1, 0) : neighbour(addr, 0, -1);
        if (!n) return 2;
        mode[k] = (n->kind == kMbI4) ? n->i4[k == 0 ? blk_of(3, y) : blk_of(x, 3)] : 2;
    }
    return std::min(mode[0], mode[1]);
}

// ============================================================================
// CAVLC macroblock layer (clause 7.3.5)
// ============================================================================
void SynthWriter::write_residual(BitWriter &w, int addr, const Mb &mb, State &st, MbBits &bits) {
    bits.residual_start = w.bits();
    int luma   = mb.cbp & 15;
    int chroma = (mb.cbp >> 4) & 3;

    // luma
    if (mb.kind == kMbI16) {
        write_residual_cavlc(w, mb.luma_dc, 16, nc_luma(addr, 0, st));
        for (int blk = 0; blk < 16; ++blk)
            st.total[blk] = luma ? write_residual_cavlc(w, mb.luma[blk] + 1, 15, nc_luma(addr, blk, st)) : 0;
    } else {
        for (int blk = 0; blk < 16; ++blk)
            st.total[blk] =
                (luma >> (blk >> 2)) & 1 ? write_residual_cavlc(w, mb.luma[blk], 16, nc_luma(addr, blk, st)) : 0;
    }

    // chroma
    if (chroma)
        for (int c = 0; c < 2; ++c) write_residual_cavlc(w, mb.chroma_dc[c], 4, -1);
    for (int c = 0; c < 2; ++c)
        for (int b = 0; b < 4; ++b)
            st.total_c[c][b] =
                chroma == 2 ? write_residual_cavlc(w, mb.chroma_ac[c][b] + 1, 15, nc_chroma(addr, c, b, st)) : 0;
}

void SynthWriter::write_mb_cavlc(BitWriter &w, int addr, const Mb &mb, MbBits &bits) {
    State st;
    st.slice     = slice_idx_;
    st.kind      = mb.kind;
    st.cbp       = mb.cbp;
    bool p_slice = pic_->type == kSliceP;
    int  offset  = p_slice ? 5 : 0;
    if (!p_slice && (mb.kind == kMbSkip || mb.kind == kMbInter)) {
        fprintf(stderr, "ids_streamgen: macroblock %d is inter in an I slice\n", addr);
        exit(2);
    }

    switch (mb.kind) {
    case kMbPcm:
        w.ue(uint32_t(offset + 25));
        w.align_zero();
        w.bytes(mb.pcm, 384);
        for (int &t : st.total) t = 16;
        for (auto &c : st.total_c)
            for (int &t : c) t = 16;
        break;

    case kMbI16: {
        int mode     = pick_i16(addr, mb.i16_mode);
        int chroma   = (mb.cbp >> 4) & 3;
        int mb_type  = 1 + mode + 4 * chroma + ((mb.cbp & 15) ? 12 : 0);
        w.ue(uint32_t(offset + mb_type));
        st.chroma_mode = pick_chroma(addr, mb.chroma_mode);
        w.ue(uint32_t(st.chroma_mode));
        w.se(mb.qp_delta);
        write_residual(w, addr, mb, st, bits);
        break;
    }

    case kMbI4:
        w.ue(uint32_t(offset));
        for (int blk = 0; blk < 16; ++blk) {
            int mode    = pick_i4(addr, blk, mb.i4_mode[blk], st);
            int pred    = pred_i4(addr, blk, st);
            st.i4[blk]  = mode;
            if (mode == pred) {
                w.bit(1);
            } else {
                w.bit(0);
                w.put(uint32_t(mode < pred ? mode : mode - 1), 3);
            }
        }
        st.chroma_mode = pick_chroma(addr, mb.chroma_mode);
        w.ue(uint32_t(st.chroma_mode));
        w.ue(cbp_code(mb.cbp, true));
        if (mb.cbp) w.se(mb.qp_delta);
        write_residual(w, addr, mb, st, bits);
        break;

    case kMbInter: {
        w.ue(uint32_t(mb.part));
        if (mb.part == 3)
            for (int s : mb.sub) w.ue(uint32_t(s));
        int refs = mb.part == 0 ? 1 : mb.part < 3 ? 2 : 4;
        if (pic_->num_ref_active > 1)
            for (int r = 0; r < refs; ++r) w.te(uint32_t(mb.ref_idx[r]), uint32_t(pic_->num_ref_active - 1));
        int n = mvd_count(mb);
        for (int k = 0; k < n; ++k) {
            std::array<int, 2> v = k < int(mb.mvd.size()) ? mb.mvd[size_t(k)] : std::array<int, 2>{0, 0};
            bits.mvd_start.push_back(w.bits());
            w.se(v[0]);
            w.se(v[1]);
            bits.mvd_end.push_back(w.bits());
        }
        w.ue(cbp_code(mb.cbp, false));
        if (mb.cbp) w.se(mb.qp_delta);
        write_residual(w, addr, mb, st, bits);
        break;
    }

    case kMbSkip:
        break;
    }
    st.done               = true;
    state_[size_t(addr)] = st;
}

// ============================================================================
// CABAC macroblock layer, restricted to P_Skip, I_PCM, Intra16x16 without
// residual and P_L0_16x16 without residual (clause 9.3.3.1)
// ============================================================================
void SynthWriter::cabac_mvd(int addr, int comp, int value) {
    const State *a   = neighbour(addr, -1, 0);
    const State *b   = neighbour(addr, 0, -1);
    int          sum = (a ? a->mvd_abs[blk_of(3, 0)][comp] : 0) + (b ? b->mvd_abs[blk_of(0, 3)][comp] : 0);
    int          base   = comp ? 47 : 40;
    int          inc    = sum < 3 ? 0 : sum <= 32 ? 1 : 2;
    int          mag    = std::abs(value);
    int          prefix = std::min(mag, 9);
    for (int i = 0; i < prefix; ++i) cabac_.decision(base + (i == 0 ? inc : std::min(i + 2, 6)), 1);
    if (prefix < 9) cabac_.decision(base + (prefix == 0 ? inc : std::min(prefix + 2, 6)), 0);

    // Exp-Golomb suffix, k = 3
    if (mag >= 9) {
        int rest = mag - 9, k = 3;
        while (rest >= (1 << k)) {
            cabac_.bypass(1);
            rest -= 1 << k;
            ++k;
        }
        cabac_.bypass(0);
        while (k--) cabac_.bypass((rest >> k) & 1);
    }
    if (mag) cabac_.bypass(value < 0);
}

void SynthWriter::write_mb_cabac(BitWriter &w, int addr, const Mb &mb, MbBits &bits) {
    State        st;
    st.slice       = slice_idx_;
    st.kind        = mb.kind;
    bool         p_slice = pic_->type == kSliceP;
    const State *a       = neighbour(addr, -1, 0);
    const State *b       = neighbour(addr, 0, -1);

    if ((mb.kind == kMbI16 && mb.cbp) || mb.kind == kMbI4 || (mb.kind == kMbInter && (mb.part || mb.cbp)) ||
        (mb.kind != kMbPcm && mb.kind != kMbI16 && !p_slice) || pic_->num_ref_active > 1) {
        fprintf(stderr, "ids_streamgen: macroblock %d is outside the CABAC writer's subset\n", addr);
        exit(2);
    }

    // mb_skip_flag
    if (p_slice) {
        int inc = (a && a->kind != kMbSkip) + (b && b->kind != kMbSkip);
        cabac_.decision(11 + inc, mb.kind == kMbSkip);
    }

    if (mb.kind == kMbInter) {
        cabac_.decision(14, 0);
        cabac_.decision(15, 0);
        cabac_.decision(16, 0);
        int n = mvd_count(mb);
        for (int k = 0; k < n; ++k) {
            std::array<int, 2> v = k < int(mb.mvd.size()) ? mb.mvd[size_t(k)] : std::array<int, 2>{0, 0};
            bits.mvd_start.push_back(w.bits());
            cabac_mvd(addr, 0, v[0]);
            cabac_mvd(addr, 1, v[1]);
            bits.mvd_end.push_back(w.bits());
            for (auto &m : st.mvd_abs) {
                m[0] = std::abs(v[0]);
                m[1] = std::abs(v[1]);
            }
        }

        // coded_block_pattern of zero
        for (int b8 = 0; b8 < 4; ++b8) {
            int x8 = b8 & 1, y8 = b8 >> 1;
            int cond[2];
            for (int k = 0; k < 2; ++k) {
                bool inside = k == 0 ? x8 > 0 : y8 > 0;
                if (inside) {
                    cond[k] = 1;
                    continue;
                }
                const State *n   = k == 0 ? a : b;
                int          b8n = k == 0 ? y8 * 2 + 1 : 2 + x8;
                if (!n || n->kind == kMbPcm)
                    cond[k] = 0;
                else if (n->kind == kMbSkip)
                    cond[k] = 1;
                else
                    cond[k] = ((n->cbp >> b8n) & 1) ? 0 : 1;
            }
            cabac_.decision(73 + cond[0] + 2 * cond[1], 0);
        }
        int ca = a && (a->kind == kMbPcm || (a->kind != kMbSkip && (a->cbp >> 4)));
        int cb = b && (b->kind == kMbPcm || (b->kind != kMbSkip && (b->cbp >> 4)));
        cabac_.decision(77 + ca + 2 * cb, 0);
    } else if (mb.kind == kMbPcm || mb.kind == kMbI16) {
        // mb_type
        int suffix = 3;
        if (p_slice) {
            cabac_.decision(14, 1);
            cabac_.decision(17, 1);
            suffix = 17;
        } else {
            int inc = (a && a->kind != kMbI4) + (b && b->kind != kMbI4);
            cabac_.decision(3 + inc, 1);
        }
        if (mb.kind == kMbPcm) {
            cabac_.terminate(1);
            w.align_zero();
            bits.residual_start = w.bits();
            w.bytes(mb.pcm, 384);
            cabac_.start(&w);
            st.cbp = 0x2F;
        } else {
            int mode = pick_i16(addr, mb.i16_mode);
            cabac_.terminate(0);
            cabac_.decision(suffix + (p_slice ? 1 : 3), 0);
            cabac_.decision(suffix + (p_slice ? 2 : 4), 0);
            cabac_.decision(suffix + (p_slice ? 3 : 6), mode >> 1);
            cabac_.decision(suffix + (p_slice ? 3 : 7), mode & 1);

            // intra_chroma_pred_mode
            st.chroma_mode = pick_chroma(addr, mb.chroma_mode);
            int ia = a && (a->kind == kMbI16 || a->kind == kMbI4) && a->chroma_mode != 0;
            int ib = b && (b->kind == kMbI16 || b->kind == kMbI4) && b->chroma_mode != 0;
            for (int i = 0; i < 3; ++i) {
                int bin = i < st.chroma_mode;
                cabac_.decision(64 + (i == 0 ? ia + ib : 3), bin);
                if (!bin) break;
            }

            // mb_qp_delta of zero, then coded_block_flag of the DC block
            cabac_.decision(60, 0);
            bits.residual_start = w.bits();
            int cond[2];
            for (int k = 0; k < 2; ++k) {
                const State *n = k == 0 ? a : b;
                if (!n || n->kind == kMbPcm)
                    cond[k] = 1;
                else if (n->kind == kMbI16)
                    cond[k] = n->i16_dc_coded;
                else
                    cond[k] = 0;
            }
            cabac_.decision(85 + cond[0] + 2 * cond[1], 0);
        }
    }
    st.done               = true;
    state_[size_t(addr)] = st;
}

// ============================================================================
// Slices
// ============================================================================
std::vector<SliceOut> SynthWriter::encode(const PictureDesc &pic) {
    pic_   = &pic;
    width_ = sps_.width_mbs;
    size_t size = 0;
    for (const SliceDesc &s : pic.slices) size = std::max(size, size_t(s.end_mb));
    state_.assign(size, State{});

    // B slices are written as B_Skip runs in CAVLC only
    for (const Mb &mb : pic.mbs) {
        if (pic.type == kSliceB && (pps_.cabac || mb.kind != kMbSkip)) {
            fprintf(stderr, "ids_streamgen: B slices hold only B_Skip under CAVLC\n");
            exit(2);
        }
    }

    std::vector<SliceOut> out;
    for (size_t k = 0; k < pic.slices.size(); ++k) {
        const SliceDesc &s = pic.slices[k];
        slice_idx_         = int(k);

        SliceHeader sh;
        sh.nal_type           = pic.idr ? 5 : 1;
        sh.nal_ref_idc        = pic.nal_ref_idc;
        sh.first_mb           = s.first_mb;
        sh.slice_type         = pic.type;
        sh.pps_id             = pps_.id;
        sh.frame_num          = pic.frame_num;
        sh.idr_pic_id         = pic.idr_pic_id;
        sh.num_ref_override   = pic.type == kSliceB ||
                              (pic.type == kSliceP && pic.num_ref_active != pps_.num_ref_idx_default[0]);
        sh.num_ref_idx_active[0] = pic.num_ref_active;
        sh.num_ref_idx_active[1] = pic.num_ref_active_l1;
        sh.direct_spatial        = false;
        sh.poc_lsb               = pic.poc_lsb;
        sh.delta_poc[0]          = pic.delta_poc0;
        sh.long_term_reference   = pic.long_term_reference;
        sh.adaptive_marking      = !pic.mmco.empty();
        sh.mmco                  = pic.mmco;
        for (int l = 0; l < 2; ++l) {
            sh.mod_flag[l] = !pic.mods[l].empty();
            sh.mods[l]     = pic.mods[l];
        }
        sh.slice_qp_delta     = s.qp_delta;
        sh.disable_deblocking = s.disable_deblocking;
        sh.alpha_offset_div2  = s.alpha_offset_div2;
        sh.beta_offset_div2   = s.beta_offset_div2;

        BitWriter w;
        write_slice_header(w, sps_, pps_, sh);
        SliceOut so;
        so.nal_type = sh.nal_type;
        so.ref_idc  = pic.nal_ref_idc;

        if (pps_.cabac) {
            w.align_one();
            cabac_.init_contexts(pic.type == kSliceI, pps_.pic_init_qp + s.qp_delta);
            cabac_.start(&w);
        }
        int skip_run = 0;
        for (int addr = s.first_mb; addr < s.end_mb; ++addr) {
            const Mb &mb = pic.mbs[size_t(addr)];
            MbBits    bits;
            bits.addr  = addr;
            bits.start = w.bits();
            if (!pps_.cabac) {
                if (pic.type != kSliceI) {
                    if (mb.kind == kMbSkip) {
                        ++skip_run;
                        State st;
                        st.done               = true;
                        st.slice              = slice_idx_;
                        state_[size_t(addr)] = st;
                        continue;
                    }
                    w.ue(uint32_t(skip_run));
                    skip_run = 0;
                }
                write_mb_cavlc(w, addr, mb, bits);
            } else {
                write_mb_cabac(w, addr, mb, bits);
                bool last = addr + 1 == s.end_mb || addr == s.end_flag_at;
                cabac_.terminate(last);
                if (last) {
                    bits.end = w.bits();
                    so.mbs.push_back(bits);
                    break;
                }
            }
            bits.end = w.bits();
            so.mbs.push_back(bits);
        }
        if (!pps_.cabac) {
            if (skip_run) w.ue(uint32_t(skip_run));
            w.trailing();
        } else {
            // the flush wrote the rbsp_stop_one_bit
            w.align_zero();
        }
        for (int i = 0; i < s.extra_bytes; ++i) w.put(0x5A, 8);
        so.rbsp = w.data();
        out.push_back(so);
    }
    return out;
}

}  // namespace ids_sg
