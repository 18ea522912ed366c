// ============================================================================
// cavlc_ref.cpp : slice_data() and macroblock_layer() decoder for CAVLC
// ============================================================================
// Written from ITU-T H.264 clauses 7.3.4, 7.3.5 and 9.2 with the project's
// error rules: an element that reads past the RBSP stop bit is a truncation,
// an element whose code or value is not allowed is a syntax error, and levels
// saturate at 16 bits.
#include <algorithm>
#include <cstdio>
#include <sstream>

#include "cavlc_ref.h"
#include "ids_tables.h"

namespace cavlc {

std::function<void(const BlockEvent &)> g_block_hook;

namespace {

struct Fail {
    uint32_t err;
};

[[noreturn]] void fail(int bit) { throw Fail{1u << bit}; }

int lz64(uint64_t w) { return w ? __builtin_clzll(w) : 64; }

class Reader {
public:
    Reader(const std::vector<uint8_t> &data, size_t pos, size_t stop) : data_(data), pos_(pos), stop_(stop) {}

    const std::vector<uint8_t> &data() const { return data_; }

    uint64_t window() const {
        uint64_t w = 0;
        for (int i = 0; i < 64; ++i) {
            size_t p = pos_ + i;
            int    b = (p / 8 < data_.size()) ? (data_[p / 8] >> (7 - p % 8)) & 1 : 0;
            w        = (w << 1) | uint64_t(b);
        }
        return w;
    }
    int    avail() const { return stop_ > pos_ ? int(std::min<size_t>(64, stop_ - pos_)) : 0; }
    void   skip(int n) { pos_ += size_t(n); }
    size_t pos() const { return pos_; }

    uint32_t ue() {
        uint64_t w  = window();
        int      lz = lz64(w);
        if (lz > 16) fail((2 * lz + 1 > avail()) ? ERR_TRUNC : ERR_SYNTAX);
        int len = 2 * lz + 1;
        if (len > avail()) fail(ERR_TRUNC);
        uint32_t v = uint32_t(w >> (63 - 2 * lz)) - 1;
        skip(len);
        return v;
    }
    int32_t se() {
        uint32_t k = ue();
        return (k & 1) ? int32_t((k + 1) / 2) : -int32_t(k / 2);
    }
    int bit() {
        if (avail() == 0) fail(ERR_TRUNC);
        int b = int(window() >> 63);
        skip(1);
        return b;
    }

private:
    const std::vector<uint8_t> &data_;
    size_t                      pos_;
    size_t                      stop_;
};

// Table 7-11, 7-13 and 7-14 as used by the macroblock layer
struct MbType {
    bool valid = false;
    int  cls   = MBC_I_NXN;
    bool i_nxn = false, i16 = false, pcm = false, direct16 = false, is8x8 = false, ref0 = false;
    int  part     = PART_16X16;
    int  pred[2]  = {PRED_L0, PRED_L0};
    int  i16_mode = 0, cbp_chroma = 0, cbp_luma = 0;
};

MbType intra_type(int t) {
    MbType m;
    m.valid = t <= 25;
    if (t == 0) {
        m.i_nxn = true;
    } else if (t == 25) {
        m.pcm = true;
        m.cls = MBC_I_PCM;
    } else if (t < 25) {
        m.i16        = true;
        m.cls        = MBC_I_16X16;
        m.i16_mode   = (t - 1) % 4;
        m.cbp_chroma = ((t - 1) / 4) % 3;
        m.cbp_luma   = t >= 13 ? 15 : 0;
    }
    return m;
}

MbType mb_type_of(int slice_type, int t) {
    if (slice_type == SLICE_I) return intra_type(t);
    if (slice_type == SLICE_P) {
        if (t >= 5) return intra_type(t - 5);
        MbType m;
        m.valid = true;
        m.cls   = MBC_INTER;
        if (t == 0) m.part = PART_16X16;
        else if (t == 1) m.part = PART_16X8;
        else if (t == 2) m.part = PART_8X16;
        else {
            m.part  = PART_8X8;
            m.is8x8 = true;
            m.ref0  = t == 4;
        }
        return m;
    }
    if (t >= 23) return intra_type(t - 23);
    MbType m;
    m.valid = true;
    m.cls   = MBC_INTER;
    if (t == 0) {
        m.direct16 = true;
        m.pred[0] = m.pred[1] = PRED_DIRECT;
    } else if (t <= 3) {
        m.pred[0] = m.pred[1] = t - 1;
    } else if (t == 22) {
        m.part  = PART_8X8;
        m.is8x8 = true;
    } else {
        // B_X_Y_16x8 / 8x16 for X, Y in (L0 L0) (L1 L1) (L0 L1) (L1 L0) (L0 Bi) (L1 Bi) (Bi L0) (Bi L1) (Bi Bi)
        static const int pairs[9][2] = {{0, 0}, {1, 1}, {0, 1}, {1, 0}, {0, 2}, {1, 2}, {2, 0}, {2, 1}, {2, 2}};
        m.part    = (t % 2 == 0) ? PART_16X8 : PART_8X16;
        m.pred[0] = pairs[(t - 4) / 2][0];
        m.pred[1] = pairs[(t - 4) / 2][1];
    }
    return m;
}

struct SubType {
    bool valid = false, direct = false;
    int  pred = PRED_L0, shape = SUB_8X8, count = 1;
};

SubType sub_type_of(bool b_slice, uint32_t t) {
    SubType s;
    if (!b_slice) {
        s.valid = t <= 3;
        s.shape = int(t & 3);
    } else {
        s.valid = t <= 12;
        static const int tab[13][2] = {{PRED_DIRECT, SUB_8X8}, {PRED_L0, SUB_8X8}, {PRED_L1, SUB_8X8},
                                       {PRED_BI, SUB_8X8},     {PRED_L0, SUB_8X4}, {PRED_L0, SUB_4X8},
                                       {PRED_L1, SUB_8X4},     {PRED_L1, SUB_4X8}, {PRED_BI, SUB_8X4},
                                       {PRED_BI, SUB_4X8},     {PRED_L0, SUB_4X4}, {PRED_L1, SUB_4X4},
                                       {PRED_BI, SUB_4X4}};
        if (s.valid) {
            s.pred   = tab[t][0];
            s.shape  = tab[t][1];
            s.direct = t == 0;
        }
    }
    s.count = s.shape == SUB_8X8 ? 1 : s.shape == SUB_4X4 ? 4 : 2;
    return s;
}

bool uses(int pred, int list) { return pred == PRED_BI || pred == list; }

// 4x4 blocks (standard index) of partition p or of sub-partition s of quadrant q
uint16_t part_blocks(int part, int p) {
    int quads = part == PART_16X16 ? 0xf : part == PART_16X8 ? (p ? 0xc : 0x3) : part == PART_8X16 ? (p ? 0xa : 0x5) : 1 << p;
    uint16_t b = 0;
    for (int q = 0; q < 4; ++q)
        if (quads >> q & 1) b |= uint16_t(0xf << (4 * q));
    return b;
}

uint16_t sub_blocks(int q, int shape, int s) {
    int m = shape == SUB_8X8 ? 0xf : shape == SUB_8X4 ? (s ? 0xc : 0x3) : shape == SUB_4X8 ? (s ? 0xa : 0x5) : 1 << s;
    return uint16_t(m << (4 * q));
}

// Position of luma block b in 4x4 units, and back
int bx(int b) { return (b & 1) | ((b >> 1) & 2); }
int by(int b) { return ((b >> 1) & 1) | ((b >> 2) & 2); }
int blk(int x, int y) { return (x & 1) | ((y & 1) << 1) | ((x & 2) << 1) | ((y & 2) << 2); }

class Decoder {
public:
    Decoder(Reader &r, const SliceCfg &cfg, const NbFn &nb, SliceOut &out) : r_(r), cfg_(cfg), nb_(nb), out_(out) {}

    void run();

private:
    Reader         &r_;
    const SliceCfg &cfg_;
    const NbFn     &nb_;
    SliceOut       &out_;
    int             curr_       = 0;
    bool            pair_field_ = false;
    bool            hold_       = false;
    int             hold_addr_  = 0;
    NbCtx           ctx_;

    void    push_skip(int addr, bool field);
    void    macroblock(bool field);
    int     nc_luma(const MbRec &m, int b) const;
    int     nc_chroma(const MbRec &m, int c, int k) const;
    int     residual_block(int nc, int maxc, int start, int32_t *coef);
};

void Decoder::push_skip(int addr, bool field) {
    MbRec m;
    m.mb_addr = addr;
    m.field   = field;
    m.cls     = cfg_.slice_type == SLICE_B ? MBC_B_SKIP : MBC_P_SKIP;
    m.part    = PART_16X16;
    for (auto &p : m.part_pred) p = cfg_.slice_type == SLICE_B ? PRED_DIRECT : PRED_L0;
    out_.mbs.push_back(m);
}

int Decoder::nc_luma(const MbRec &m, int b) const {
    int  x = bx(b), y = by(b);
    bool av_a, av_b;
    int  na, nbv;
    if (x > 0) {
        av_a = true;
        na   = m.tc_luma[blk(x - 1, y)];
    } else {
        av_a = ctx_.a_avail[y];
        na   = ctx_.a_tc[y];
    }
    if (y > 0) {
        av_b = true;
        nbv  = m.tc_luma[blk(x, y - 1)];
    } else {
        av_b = ctx_.b_avail[x];
        nbv  = ctx_.b_tc[x];
    }
    if (av_a && av_b) return (na + nbv + 1) >> 1;
    if (av_a) return na;
    if (av_b) return nbv;
    return 0;
}

int Decoder::nc_chroma(const MbRec &m, int c, int k) const {
    int  x = k & 1, y = k >> 1;
    bool av_a, av_b;
    int  na, nbv;
    if (x > 0) {
        av_a = true;
        na   = m.tc_chroma[c][y * 2];
    } else {
        av_a = ctx_.a_cavail[c][y];
        na   = ctx_.a_ctc[c][y];
    }
    if (y > 0) {
        av_b = true;
        nbv  = m.tc_chroma[c][x];
    } else {
        av_b = ctx_.b_cavail[c][x];
        nbv  = ctx_.b_ctc[c][x];
    }
    if (av_a && av_b) return (na + nbv + 1) >> 1;
    if (av_a) return na;
    if (av_b) return nbv;
    return 0;
}

// residual_block_cavlc(), clause 7.3.5.3.2 with clause 9.2
int Decoder::residual_block(int nc, int maxc, int start, int32_t *coef) {
    const size_t begin = r_.pos();
    uint64_t     w     = r_.window();
    int      av = r_.avail();
    int      tc = 0, t1 = 0, len = 0, max_len;
    bool     hit = false;
    if (nc >= 8) {
        max_len   = 6;
        len       = 6;
        int code6 = int(w >> 58);
        if (code6 == 3) {
            hit = true;
        } else {
            tc  = (code6 >> 2) + 1;
            t1  = code6 & 3;
            hit = t1 <= tc;
        }
    } else {
        const uint8_t *lens, *bits;
        int            count;
        if (nc < 0) {
            lens    = ids::kChromaDcCoeffTokenLen;
            bits    = ids::kChromaDcCoeffTokenBits;
            count   = 4 * 5;
            max_len = 8;
        } else {
            int t   = nc < 2 ? 0 : nc < 4 ? 1 : 2;
            lens    = ids::kCoeffTokenLen[t];
            bits    = ids::kCoeffTokenBits[t];
            count   = 4 * 17;
            max_len = 16;
        }
        for (int i = 0; i < count && !hit; ++i) {
            if (lens[i] && (w >> (64 - lens[i])) == bits[i]) {
                hit = true;
                len = lens[i];
                tc  = i >> 2;
                t1  = i & 3;
            }
        }
    }
    if (!hit) fail(av < max_len ? ERR_TRUNC : ERR_SYNTAX);
    if (len + t1 > av) fail(ERR_TRUNC);
    if (tc > maxc) fail(ERR_SYNTAX);
    int64_t level[16] = {};
    for (int i = 0; i < t1; ++i) level[i] = (w >> (63 - len - i) & 1) ? -1 : 1;
    r_.skip(len + t1);
    if (tc == 0) {
        if (g_block_hook) g_block_hook(BlockEvent{&r_.data(), begin, r_.pos(), nc, maxc, 0, coef + start});
        return 0;
    }

    int suffix_length = (tc > 10 && t1 < 3) ? 1 : 0;
    for (int i = t1; i < tc; ++i) {
        w          = r_.window();
        av         = r_.avail();
        int prefix = lz64(w);
        if (prefix > 32) fail(prefix >= av ? ERR_TRUNC : ERR_SYNTAX);
        int size = (prefix == 14 && suffix_length == 0) ? 4 : prefix >= 15 ? prefix - 3 : suffix_length;
        int n    = prefix + 1 + size;
        if (n > av) fail(ERR_TRUNC);
        int64_t suffix = size ? int64_t((w << (prefix + 1)) >> (64 - size)) : 0;
        int64_t code   = (int64_t(std::min(prefix, 15)) << suffix_length) + suffix;
        if (prefix >= 15 && suffix_length == 0) code += 15;
        if (prefix >= 16) code += (int64_t(1) << (prefix - 3)) - 4096;
        if (i == t1 && t1 < 3) code += 2;
        int64_t mag = (code >> 1) + 1;
        level[i]    = (code & 1) ? -mag : mag;
        if (suffix_length == 0) suffix_length = 1;
        if (mag > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
        r_.skip(n);
    }

    int zeros_left = 0;
    if (tc < maxc) {
        w  = r_.window();
        av = r_.avail();
        const uint8_t *lens, *bits;
        int            count;
        if (maxc == 4) {
            lens  = ids::kChromaDcTotalZerosLen[tc - 1];
            bits  = ids::kChromaDcTotalZerosBits[tc - 1];
            count = 4 - tc + 1;
        } else {
            lens  = ids::kTotalZerosLen[tc - 1];
            bits  = ids::kTotalZerosBits[tc - 1];
            count = 16 - tc + 1;
        }
        int tz = -1, n = 0;
        for (int i = 0; i < count && tz < 0; ++i)
            if (lens[i] && (w >> (64 - lens[i])) == bits[i]) {
                tz = i;
                n  = lens[i];
            }
        if (tz < 0) fail(av < 9 ? ERR_TRUNC : ERR_SYNTAX);
        if (n > av) fail(ERR_TRUNC);
        if (tc + tz > maxc) fail(ERR_SYNTAX);
        r_.skip(n);
        zeros_left = tz;
    }

    int run[16] = {};
    for (int i = 0; i < tc - 1 && zeros_left > 0; ++i) {
        w         = r_.window();
        av        = r_.avail();
        int table = std::min(zeros_left, 7) - 1;
        int count = zeros_left > 6 ? 15 : zeros_left + 1;
        int rv = -1, n = 0;
        for (int k = 0; k < count && rv < 0; ++k)
            if (ids::kRunLen[table][k] && (w >> (64 - ids::kRunLen[table][k])) == ids::kRunBits[table][k]) {
                rv = k;
                n  = ids::kRunLen[table][k];
            }
        if (rv < 0) fail(av < 11 ? ERR_TRUNC : ERR_SYNTAX);
        if (n > av) fail(ERR_TRUNC);
        if (rv > zeros_left) fail(ERR_SYNTAX);
        r_.skip(n);
        run[i] = rv;
        zeros_left -= rv;
    }
    run[tc - 1] = zeros_left;

    int pos = -1;
    for (int i = tc - 1; i >= 0; --i) {
        pos += run[i] + 1;
        int64_t v = level[i];
        if (v > 32767 || v < -32768) {
            ++out_.range_count;
            v = v > 0 ? 32767 : -32768;
        }
        coef[start + pos] = int32_t(v);
    }
    if (g_block_hook) g_block_hook(BlockEvent{&r_.data(), begin, r_.pos(), nc, maxc, tc, coef + start});
    return tc;
}

void Decoder::macroblock(bool field) {
    const bool b_slice = cfg_.slice_type == SLICE_B;
    MbRec      m;
    m.mb_addr = curr_;
    m.field   = field;

    uint32_t t  = r_.ue();
    MbType   mt = t > 63 ? MbType{} : mb_type_of(cfg_.slice_type, int(t));
    if (!mt.valid) fail(ERR_SYNTAX);
    m.mb_type  = int(t);
    m.cls      = mt.cls;
    m.part     = mt.part;
    m.i16_mode = mt.i16_mode;
    m.cbp      = mt.cbp_chroma << 4 | mt.cbp_luma;
    for (int q = 0; q < 4; ++q) {
        int p          = mt.part == PART_16X8 ? q / 2 : mt.part == PART_8X16 ? q % 2 : 0;
        m.part_pred[q] = mt.is8x8 ? PRED_L0 : (mt.cls == MBC_INTER ? mt.pred[p] : PRED_L0);
    }

    if (mt.pcm) {
        int pad = (8 - int(r_.pos() % 8)) % 8;
        if (pad > r_.avail()) fail(ERR_TRUNC);
        if (pad && (r_.window() >> (64 - pad)) != 0) fail(ERR_SYNTAX);
        r_.skip(pad);
        for (auto &v : m.tc_luma) v = 16;
        for (auto &c : m.tc_chroma)
            for (auto &v : c) v = 16;
        for (auto &v : m.cbf_luma) v = true;
        for (auto &c : m.cbf_chroma)
            for (auto &v : c) v = true;
        m.cbf_dc = 7;
        m.cbp    = 0x2f;
        for (int step = 0; step < 96; ++step) {
            if (r_.avail() < 32) fail(ERR_TRUNC);
            uint64_t w     = r_.window();
            int      n     = step / 4;
            int      chunk = n < 16 ? n : n + 3;
            for (int k = 0; k < 4; ++k) m.chunk[chunk][(step % 4) * 4 + k] = int32_t(w >> (56 - 8 * k) & 0xff);
            r_.skip(32);
        }
        m.mask  = kPcmMask;
        m.pcm   = true;
        m.resid = true;
        out_.mbs.push_back(m);
        return;
    }

    bool    no_sub8x8 = true;
    SubType sub[4];
    if (mt.i_nxn) {
        if (cfg_.t8mode) m.t8 = r_.bit();
        int groups = m.t8 ? 1 : 4;
        for (int g = 0; g < groups; ++g) {
            uint64_t w   = r_.window();
            int      off = 0;
            int      flag[4], rem[4];
            for (int k = 0; k < 4; ++k) {
                uint64_t s = w << off;
                flag[k]    = int(s >> 63);
                rem[k]     = int(s >> 60 & 7);
                off += flag[k] ? 1 : 4;
            }
            if (off > r_.avail()) fail(ERR_TRUNC);
            r_.skip(off);
            for (int k = 0; k < 4; ++k) {
                int b          = m.t8 ? 4 * k : 4 * g + k;
                m.prev_flag[b] = flag[k];
                m.rem[b]       = flag[k] ? 0 : rem[k];
            }
        }
    }
    if (mt.i_nxn || mt.i16) {
        uint32_t c = r_.ue();
        if (c > 3) fail(ERR_SYNTAX);
        m.chroma_mode = int(c);
    }

    if (mt.cls == MBC_INTER && !mt.direct16) {
        const bool multi[2] = {cfg_.nref0 > 0 || field, cfg_.nref1 > 0 || field};
        const int  nparts   = mt.is8x8 ? 4 : mt.part == PART_16X16 ? 1 : 2;
        if (mt.is8x8) {
            for (int q = 0; q < 4; ++q) {
                uint32_t st = r_.ue();
                sub[q]      = sub_type_of(b_slice, st);
                if (!sub[q].valid) fail(ERR_SYNTAX);
                m.sub_part[q]  = sub[q].shape;
                m.part_pred[q] = sub[q].pred;
                if (sub[q].direct ? !cfg_.direct8x8 : sub[q].count > 1) no_sub8x8 = false;
            }
        }
        for (int l = 0; l < 2; ++l)
            for (int p = 0; p < nparts; ++p) {
                bool present = mt.is8x8 ? (multi[l] && !mt.ref0 && !sub[p].direct && uses(sub[p].pred, l))
                                        : (multi[l] && uses(mt.pred[p], l));
                if (!present) continue;
                int n    = l ? cfg_.nref1 : cfg_.nref0;
                int cmax = field ? 2 * n + 1 : n;
                int v;
                if (cmax == 1) {
                    v = !r_.bit();
                } else {
                    uint32_t u = r_.ue();
                    if (int64_t(u) > cmax) fail(ERR_SYNTAX);
                    v = int(u);
                }
                uint16_t bl = mt.is8x8 ? uint16_t(0xf << (4 * p)) : part_blocks(mt.part, p);
                for (int q = 0; q < 4; ++q)
                    if (bl >> (4 * q) & 1) m.ref_idx[l][q] = v;
            }
        for (int l = 0; l < 2; ++l)
            for (int p = 0; p < nparts; ++p) {
                int count;
                if (mt.is8x8) count = (!sub[p].direct && uses(sub[p].pred, l)) ? sub[p].count : 0;
                else count = uses(mt.pred[p], l) ? 1 : 0;
                for (int s = 0; s < count; ++s) {
                    uint16_t bl = mt.is8x8 ? sub_blocks(p, sub[p].shape, s) : part_blocks(mt.part, p);
                    for (int c = 0; c < 2; ++c) {
                        int32_t v = r_.se();
                        if (v > 32767 || v < -32768) fail(ERR_SYNTAX);
                        for (int b = 0; b < 16; ++b)
                            if (bl >> b & 1) m.mvd[l][b][c] = v;
                    }
                }
            }
    }
    if (mt.direct16 && !cfg_.direct8x8) no_sub8x8 = false;

    if (!mt.i16) {
        uint32_t c = r_.ue();
        if (c > 47) fail(ERR_SYNTAX);
        m.cbp = mt.i_nxn ? ids::kCbpIntraMe[c] : ids::kCbpInterMe[c];
        if ((m.cbp & 15) && cfg_.t8mode && !mt.i_nxn && no_sub8x8 && (!mt.direct16 || cfg_.direct8x8))
            m.t8 = r_.bit();
    }

    if (m.cbp != 0 || mt.i16) {
        int32_t dq = r_.se();
        if (dq > 25 || dq < -26) fail(ERR_SYNTAX);
        m.qp_delta = dq;

        if (mt.i16) {
            int tc = residual_block(nc_luma(m, 0), 16, 0, m.chunk[16]);
            if (tc) {
                m.mask |= 1u << 16;
                m.cbf_dc |= 1;
            }
        }
        for (int b = 0; b < 16; ++b) {
            if (!(m.cbp >> (b / 4) & 1)) continue;
            int tc = residual_block(nc_luma(m, b), mt.i16 ? 15 : 16, mt.i16 ? 1 : 0, m.chunk[b]);
            m.tc_luma[b] = tc;
            if (tc) m.mask |= 1u << b;
        }
        if (m.cbp >> 4) {
            for (int c = 0; c < 2; ++c) {
                int tc = residual_block(-1, 4, 0, m.chunk[17 + c]);
                if (tc) {
                    m.mask |= 1u << (17 + c);
                    m.cbf_dc |= 2 << c;
                }
            }
        }
        if ((m.cbp >> 4) == 2) {
            for (int c = 0; c < 2; ++c)
                for (int k = 0; k < 4; ++k) {
                    int tc = residual_block(nc_chroma(m, c, k), 15, 1, m.chunk[19 + 4 * c + k]);
                    m.tc_chroma[c][k] = tc;
                    if (tc) m.mask |= 1u << (19 + 4 * c + k);
                }
        }
    }

    for (int b = 0; b < 16; ++b) {
        int q         = b / 4;
        m.cbf_luma[b] = m.t8 ? (m.tc_luma[4 * q] || m.tc_luma[4 * q + 1] || m.tc_luma[4 * q + 2] ||
                                m.tc_luma[4 * q + 3])
                             : m.tc_luma[b] != 0;
    }
    for (int c = 0; c < 2; ++c)
        for (int k = 0; k < 4; ++k) m.cbf_chroma[c][k] = m.tc_chroma[c][k] != 0;
    m.resid = m.mask != 0;
    out_.mbs.push_back(m);
}

void Decoder::run() {
    const int pic_size = cfg_.width * cfg_.height;
    curr_              = cfg_.first_mb;
    try {
        for (;;) {
            if (cfg_.slice_type != SLICE_I) {
                uint32_t skip = r_.ue();
                if (skip > 0) {
                    for (uint32_t left = skip; left > 0;) {
                        if (curr_ >= pic_size) fail(ERR_MB_COUNT);
                        if (cfg_.mbaff && curr_ % 2 == 0) {
                            ctx_         = nb_(curr_, out_.mbs);
                            bool infer   = ctx_.pair_a_avail ? ctx_.pair_a_field : (ctx_.pair_b_avail && ctx_.pair_b_field);
                            pair_field_  = infer;
                            if (left >= 2) {
                                push_skip(curr_, infer);
                            } else {
                                hold_      = true;
                                hold_addr_ = curr_;
                            }
                        } else {
                            push_skip(curr_, cfg_.mbaff && pair_field_);
                        }
                        ++curr_;
                        --left;
                    }
                    if (r_.avail() == 0) break;
                }
            }
            if (curr_ >= pic_size) fail(ERR_MB_COUNT);
            bool field = cfg_.mbaff && pair_field_;
            if (cfg_.mbaff && (curr_ % 2 == 0 || hold_)) {
                field       = r_.bit();
                pair_field_ = field;
                if (hold_) {
                    push_skip(hold_addr_, field);
                    hold_ = false;
                }
            }
            ctx_ = nb_(curr_, out_.mbs);
            macroblock(field);
            if (r_.avail() == 0) break;
            ++curr_;
        }
    } catch (const Fail &f) {
        out_.err     = f.err;
        out_.next_mb = curr_;
    }
    if (hold_) push_skip(hold_addr_, pair_field_);
    out_.end_pos = r_.pos();
}

}  // namespace

SliceOut decode_slice(const std::vector<uint8_t> &rbsp, size_t start_bit, size_t stop_bit, const SliceCfg &cfg,
                      const NbFn &nb) {
    SliceOut out;
    Reader   r(rbsp, start_bit, stop_bit);
    Decoder  d(r, cfg, nb, out);
    d.run();
    return out;
}

std::string diff(const MbRec &a, const MbRec &b) {
    std::ostringstream os;
#define CMP(f)                                                   \
    if (a.f != b.f) os << " " #f " " << a.f << "/" << b.f;
    CMP(mb_addr) CMP(field) CMP(cls) CMP(mb_type) CMP(part) CMP(t8) CMP(i16_mode) CMP(chroma_mode) CMP(cbp)
    CMP(qp_delta) CMP(resid) CMP(cbf_dc) CMP(mask) CMP(pcm)
#undef CMP
    for (int i = 0; i < 4; ++i) {
        if (a.part_pred[i] != b.part_pred[i]) os << " part_pred[" << i << "]";
        if (a.sub_part[i] != b.sub_part[i]) os << " sub_part[" << i << "]";
        for (int l = 0; l < 2; ++l)
            if (a.ref_idx[l][i] != b.ref_idx[l][i])
                os << " ref_idx[" << l << "][" << i << "] " << a.ref_idx[l][i] << "/" << b.ref_idx[l][i];
    }
    for (int i = 0; i < 16; ++i) {
        if (a.prev_flag[i] != b.prev_flag[i] || a.rem[i] != b.rem[i]) os << " intra_mode[" << i << "]";
        if (a.tc_luma[i] != b.tc_luma[i]) os << " tc_luma[" << i << "] " << a.tc_luma[i] << "/" << b.tc_luma[i];
        if (a.cbf_luma[i] != b.cbf_luma[i]) os << " cbf_luma[" << i << "]";
        for (int l = 0; l < 2; ++l)
            for (int c = 0; c < 2; ++c)
                if (a.mvd[l][i][c] != b.mvd[l][i][c])
                    os << " mvd[" << l << "][" << i << "][" << c << "] " << a.mvd[l][i][c] << "/" << b.mvd[l][i][c];
    }
    for (int c = 0; c < 2; ++c)
        for (int k = 0; k < 4; ++k) {
            if (a.tc_chroma[c][k] != b.tc_chroma[c][k]) os << " tc_chroma[" << c << "][" << k << "]";
            if (a.cbf_chroma[c][k] != b.cbf_chroma[c][k]) os << " cbf_chroma[" << c << "][" << k << "]";
        }
    for (int c = 0; c < 27; ++c) {
        if (!((a.mask | b.mask) >> c & 1)) continue;
        for (int i = 0; i < 16; ++i)
            if (a.chunk[c][i] != b.chunk[c][i]) {
                os << " chunk[" << c << "][" << i << "] " << a.chunk[c][i] << "/" << b.chunk[c][i];
                break;
            }
    }
    return os.str();
}

}  // namespace cavlc
