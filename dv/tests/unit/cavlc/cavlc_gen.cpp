// ============================================================================
// cavlc_gen.cpp : random CAVLC slice data with its expected records
// ============================================================================
#include <algorithm>
#include <cstdio>

#include "cavlc_ref.h"
#include "ids_tables.h"

namespace cavlc {

namespace {

class BitWriter {
public:
    void put(uint64_t v, int n) {
        for (int i = n - 1; i >= 0; --i) {
            if (bits_ % 8 == 0) buf_.push_back(0);
            if (v >> i & 1) buf_.back() |= uint8_t(0x80 >> (bits_ % 8));
            ++bits_;
        }
    }
    void ue(uint32_t v) {
        uint64_t code = uint64_t(v) + 1;
        int      n    = 0;
        while ((code >> n) > 1) ++n;
        put(0, n);
        put(code, n + 1);
    }
    void se(int32_t v) { ue(v > 0 ? uint32_t(2 * v - 1) : uint32_t(-2 * int64_t(v))); }

    size_t                      bits() const { return bits_; }
    const std::vector<uint8_t> &buf() const { return buf_; }

private:
    std::vector<uint8_t> buf_;
    size_t               bits_ = 0;
};

class Gen {
public:
    Gen(std::mt19937 &rng, const SliceCfg &cfg, const GenOptions &opt) : rng_(rng), cfg_(cfg), opt_(opt) {}

    GenSlice run();

private:
    std::mt19937     &rng_;
    const SliceCfg   &cfg_;
    const GenOptions &opt_;
    BitWriter         w_;
    GenSlice          out_;
    NbCtx             ctx_;

    int  rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
    bool chance(int pct) { return rnd(0, 99) < pct; }

    NbCtx random_ctx();
    void  coded_mb(MbRec &m, bool field);
    int   nc_luma(const MbRec &m, int b) const;
    int   nc_chroma(const MbRec &m, int c, int k) const;
    int   block(int nc, int maxc, int start, int32_t *coef, bool allow_zero);
    void  write_level(int64_t v, int &suffix_length, bool adjust);
};

int bx(int b) { return (b & 1) | ((b >> 1) & 2); }
int by(int b) { return ((b >> 1) & 1) | ((b >> 2) & 2); }
int blk(int x, int y) { return (x & 1) | ((y & 1) << 1) | ((x & 2) << 1) | ((y & 2) << 2); }

NbCtx Gen::random_ctx() {
    NbCtx c;
    auto  tc = [&]() { return chance(50) ? rnd(0, 3) : chance(70) ? rnd(0, 8) : rnd(0, 16); };
    c.pair_a_avail = chance(60);
    c.pair_a_field = chance(50);
    c.pair_b_avail = chance(60);
    c.pair_b_field = chance(50);
    bool a = chance(75), b = chance(75);
    for (int i = 0; i < 4; ++i) {
        c.a_avail[i] = a;
        c.a_tc[i]    = tc();
        c.b_avail[i] = b;
        c.b_tc[i]    = tc();
    }
    for (int k = 0; k < 2; ++k)
        for (int i = 0; i < 2; ++i) {
            c.a_cavail[k][i] = a;
            c.a_ctc[k][i]    = tc();
            c.b_cavail[k][i] = b;
            c.b_ctc[k][i]    = tc();
        }
    return c;
}

int Gen::nc_luma(const MbRec &m, int b) const {
    int  x = bx(b), y = by(b);
    bool av_a = x > 0 ? true : ctx_.a_avail[y];
    int  na   = x > 0 ? m.tc_luma[blk(x - 1, y)] : ctx_.a_tc[y];
    bool av_b = y > 0 ? true : ctx_.b_avail[x];
    int  nbv  = y > 0 ? m.tc_luma[blk(x, y - 1)] : ctx_.b_tc[x];
    if (av_a && av_b) return (na + nbv + 1) >> 1;
    return av_a ? na : av_b ? nbv : 0;
}

int Gen::nc_chroma(const MbRec &m, int c, int k) const {
    int  x = k & 1, y = k >> 1;
    bool av_a = x > 0 ? true : ctx_.a_cavail[c][y];
    int  na   = x > 0 ? m.tc_chroma[c][y * 2] : ctx_.a_ctc[c][y];
    bool av_b = y > 0 ? true : ctx_.b_cavail[c][x];
    int  nbv  = y > 0 ? m.tc_chroma[c][x] : ctx_.b_ctc[c][x];
    if (av_a && av_b) return (na + nbv + 1) >> 1;
    return av_a ? na : av_b ? nbv : 0;
}

// level_prefix and level_suffix for one level, clause 9.2.2.1 run backwards
void Gen::write_level(int64_t v, int &suffix_length, bool adjust) {
    int64_t code = v > 0 ? 2 * v - 2 : -2 * v - 1;
    if (adjust) code -= 2;
    int     prefix, size;
    int64_t suffix;
    int64_t base = suffix_length == 0 ? 30 : (int64_t(15) << suffix_length);
    if (suffix_length == 0 && code < 14) {
        prefix = int(code);
        size   = 0;
        suffix = 0;
    } else if (suffix_length == 0 && code < 30) {
        prefix = 14;
        size   = 4;
        suffix = code - 14;
    } else if (suffix_length > 0 && code < base) {
        prefix = int(code >> suffix_length);
        size   = suffix_length;
        suffix = code & ((int64_t(1) << suffix_length) - 1);
    } else {
        int64_t rem = code - base;
        if (rem < 4096) {
            prefix = 15;
            size   = 12;
            suffix = rem;
        } else {
            int p3 = 0;
            while ((int64_t(1) << (p3 + 1)) <= rem + 4096) ++p3;
            prefix = p3 + 3;
            size   = prefix - 3;
            suffix = rem + 4096 - (int64_t(1) << p3);
        }
    }
    w_.put(0, prefix);
    w_.put(1, 1);
    if (size) w_.put(uint64_t(suffix), size);
    int64_t mag = v < 0 ? -v : v;
    if (suffix_length == 0) suffix_length = 1;
    if (mag > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
}

// One residual block with random coefficients; returns TotalCoeff
int Gen::block(int nc, int maxc, int start, int32_t *coef, bool allow_zero) {
    int64_t c[16] = {};
    int     tc;
    int     r = rnd(0, 99);
    if (r < 15 && allow_zero) tc = 0;
    else if (r < 25) tc = maxc;
    else if (r < 60) tc = rnd(1, std::min(maxc, 3));
    else tc = rnd(1, maxc);
    std::vector<int> idx(maxc);
    for (int i = 0; i < maxc; ++i) idx[i] = i;
    std::shuffle(idx.begin(), idx.end(), rng_);
    if (chance(30)) std::sort(idx.begin(), idx.begin() + tc);  // low frequencies first
    for (int k = 0; k < tc; ++k) {
        int64_t mag;
        int     q = rnd(0, 99);
        if (q < 55) mag = 1;
        else if (q < 80) mag = rnd(2, 4);
        else if (q < 100 - opt_.big_level) mag = rnd(5, 40);
        else if (opt_.huge_levels && chance(40)) mag = rnd(30000, 200000);
        else mag = rnd(40, 3000);
        c[idx[k]] = chance(50) ? mag : -mag;
    }

    // Levels from the highest frequency down, with their runs
    int64_t level[16];
    int     run[16];
    int     n = 0, zeros = 0, last = -1;
    for (int i = maxc - 1; i >= 0; --i) {
        if (c[i]) {
            if (last < 0) last = i;
            level[n] = c[i];
            int z    = 0;
            for (int j = i - 1; j >= 0 && !c[j]; --j) ++z;
            run[n++] = z;
        }
    }
    zeros  = last + 1 - tc;
    int t1 = 0;
    while (t1 < std::min(tc, 3) && (level[t1] == 1 || level[t1] == -1)) ++t1;

    // coeff_token
    if (nc >= 8) {
        w_.put(tc == 0 ? 3 : uint64_t(((tc - 1) << 2) | t1), 6);
    } else if (nc < 0) {
        w_.put(ids::kChromaDcCoeffTokenBits[tc * 4 + t1], ids::kChromaDcCoeffTokenLen[tc * 4 + t1]);
    } else {
        int t = nc < 2 ? 0 : nc < 4 ? 1 : 2;
        w_.put(ids::kCoeffTokenBits[t][tc * 4 + t1], ids::kCoeffTokenLen[t][tc * 4 + t1]);
    }
    if (tc == 0) return 0;
    for (int i = 0; i < t1; ++i) w_.put(level[i] < 0, 1);
    int suffix_length = (tc > 10 && t1 < 3) ? 1 : 0;
    for (int i = t1; i < tc; ++i) write_level(level[i], suffix_length, i == t1 && t1 < 3);
    if (tc < maxc) {
        if (maxc == 4)
            w_.put(ids::kChromaDcTotalZerosBits[tc - 1][zeros], ids::kChromaDcTotalZerosLen[tc - 1][zeros]);
        else
            w_.put(ids::kTotalZerosBits[tc - 1][zeros], ids::kTotalZerosLen[tc - 1][zeros]);
    }
    int zl = zeros;
    for (int i = 0; i < tc - 1 && zl > 0; ++i) {
        int table = std::min(zl, 7) - 1;
        w_.put(ids::kRunBits[table][run[i]], ids::kRunLen[table][run[i]]);
        zl -= run[i];
    }
    for (int i = 0; i < maxc; ++i) {
        int64_t v = c[i];
        if (v > 32767 || v < -32768) {
            ++out_.range_count;
            v = v > 0 ? 32767 : -32768;
        }
        coef[start + i] = int32_t(v);
    }
    return tc;
}

void Gen::coded_mb(MbRec &m, bool field) {
    const int  st      = cfg_.slice_type;
    const bool b_slice = st == SLICE_B;
    int        base    = st == SLICE_I ? 0 : st == SLICE_P ? 5 : 23;
    int        t;
    int        r = rnd(0, 99);
    if (r < opt_.pcm_pct) t = base + 25;
    else if (st != SLICE_I && r < 70) t = b_slice ? rnd(0, 22) : rnd(0, 4);
    else if (chance(50)) t = base;
    else t = base + rnd(1, 24);
    w_.ue(uint32_t(t));
    m.mb_type = t;

    int  it       = t - base;
    bool intra    = t >= base;
    bool i_nxn    = intra && it == 0;
    bool i16      = intra && it >= 1 && it <= 24;
    bool pcm      = intra && it == 25;
    bool direct16 = b_slice && t == 0;
    bool is8x8    = !intra && (b_slice ? t == 22 : t >= 3);
    bool ref0     = !intra && !b_slice && t == 4;
    int  part     = PART_16X16;
    int  pred[2]  = {PRED_L0, PRED_L0};
    if (!intra) {
        if (is8x8) part = PART_8X8;
        else if (b_slice) {
            static const int pairs[9][2] = {{0, 0}, {1, 1}, {0, 1}, {1, 0}, {0, 2},
                                            {1, 2}, {2, 0}, {2, 1}, {2, 2}};
            if (t == 0) pred[0] = pred[1] = PRED_DIRECT;
            else if (t <= 3) pred[0] = pred[1] = t - 1;
            else {
                part    = t % 2 == 0 ? PART_16X8 : PART_8X16;
                pred[0] = pairs[(t - 4) / 2][0];
                pred[1] = pairs[(t - 4) / 2][1];
            }
        } else {
            part = t == 1 ? PART_16X8 : t == 2 ? PART_8X16 : PART_16X16;
        }
    }
    m.cls  = pcm ? MBC_I_PCM : i16 ? MBC_I_16X16 : intra ? MBC_I_NXN : MBC_INTER;
    m.part = part;
    for (int q = 0; q < 4; ++q) {
        int p          = part == PART_16X8 ? q / 2 : part == PART_8X16 ? q % 2 : 0;
        m.part_pred[q] = intra || is8x8 ? PRED_L0 : pred[p];
    }
    if (i16) {
        m.i16_mode = (it - 1) % 4;
        m.cbp      = (((it - 1) / 4) % 3) << 4 | (it >= 13 ? 15 : 0);
    }

    if (pcm) {
        while (w_.bits() % 8) w_.put(0, 1);
        for (int s = 0; s < 384; ++s) {
            int v     = rnd(0, 255);
            int n     = s / 16;
            int chunk = n < 16 ? n : n + 3;
            m.chunk[chunk][s % 16] = v;
            w_.put(uint64_t(v), 8);
        }
        for (auto &v : m.tc_luma) v = 16;
        for (auto &c : m.tc_chroma)
            for (auto &v : c) v = 16;
        for (auto &v : m.cbf_luma) v = true;
        for (auto &c : m.cbf_chroma)
            for (auto &v : c) v = true;
        m.cbf_dc = 7;
        m.cbp    = 0x2f;
        m.mask   = kPcmMask;
        m.pcm    = true;
        m.resid  = true;
        return;
    }

    bool no_sub8x8 = true;
    if (i_nxn) {
        if (cfg_.t8mode) {
            m.t8 = chance(50);
            w_.put(m.t8, 1);
        }
        for (int k = 0; k < (m.t8 ? 4 : 16); ++k) {
            int b          = m.t8 ? 4 * k : k;
            m.prev_flag[b] = chance(50);
            w_.put(m.prev_flag[b], 1);
            if (!m.prev_flag[b]) {
                m.rem[b] = rnd(0, 7);
                w_.put(uint64_t(m.rem[b]), 3);
            }
        }
    }
    if (i_nxn || i16) {
        m.chroma_mode = rnd(0, 3);
        w_.ue(uint32_t(m.chroma_mode));
    }

    if (!intra && !direct16) {
        const bool multi[2] = {cfg_.nref0 > 0 || field, cfg_.nref1 > 0 || field};
        int        nparts   = is8x8 ? 4 : part == PART_16X16 ? 1 : 2;
        int        sub_pred[4], sub_shape[4], sub_count[4];
        bool       sub_direct[4] = {};
        if (is8x8) {
            for (int q = 0; q < 4; ++q) {
                int s;
                if (b_slice) {
                    static const int tab[13][2] = {{3, 0}, {0, 0}, {1, 0}, {2, 0}, {0, 1}, {0, 2}, {1, 1},
                                                   {1, 2}, {2, 1}, {2, 2}, {0, 3}, {1, 3}, {2, 3}};
                    s             = rnd(0, 12);
                    sub_pred[q]   = tab[s][0];
                    sub_shape[q]  = tab[s][1];
                    sub_direct[q] = s == 0;
                } else {
                    s            = rnd(0, 3);
                    sub_pred[q]  = PRED_L0;
                    sub_shape[q] = s;
                }
                sub_count[q]   = sub_shape[q] == SUB_8X8 ? 1 : sub_shape[q] == SUB_4X4 ? 4 : 2;
                m.sub_part[q]  = sub_shape[q];
                m.part_pred[q] = sub_pred[q];
                if (sub_direct[q] ? !cfg_.direct8x8 : sub_count[q] > 1) no_sub8x8 = false;
                w_.ue(uint32_t(s));
            }
        }
        auto uses = [](int p, int l) { return p == PRED_BI || p == l; };
        auto part_quads = [&](int p) {
            return part == PART_16X16 ? 0xf : part == PART_16X8 ? (p ? 0xc : 0x3) : part == PART_8X16 ? (p ? 0xa : 0x5) : 1 << p;
        };
        for (int l = 0; l < 2; ++l)
            for (int p = 0; p < nparts; ++p) {
                bool present = is8x8 ? (multi[l] && !ref0 && !sub_direct[p] && uses(sub_pred[p], l))
                                     : (multi[l] && uses(pred[p], l));
                if (!present) continue;
                int n    = l ? cfg_.nref1 : cfg_.nref0;
                int cmax = field ? 2 * n + 1 : n;
                int v    = rnd(0, cmax);
                if (cmax == 1) w_.put(!v, 1);
                else w_.ue(uint32_t(v));
                for (int q = 0; q < 4; ++q)
                    if (part_quads(p) >> q & 1) m.ref_idx[l][q] = v;
            }
        for (int l = 0; l < 2; ++l)
            for (int p = 0; p < nparts; ++p) {
                int count = is8x8 ? ((!sub_direct[p] && uses(sub_pred[p], l)) ? sub_count[p] : 0)
                                  : (uses(pred[p], l) ? 1 : 0);
                for (int s = 0; s < count; ++s) {
                    uint16_t bl;
                    if (is8x8) {
                        int sh = sub_shape[p];
                        int mm = sh == SUB_8X8 ? 0xf : sh == SUB_8X4 ? (s ? 0xc : 0x3) : sh == SUB_4X8 ? (s ? 0xa : 0x5) : 1 << s;
                        bl     = uint16_t(mm << (4 * p));
                    } else {
                        bl = 0;
                        for (int q = 0; q < 4; ++q)
                            if (part_quads(p) >> q & 1) bl |= uint16_t(0xf << (4 * q));
                    }
                    for (int c = 0; c < 2; ++c) {
                        int v = chance(80) ? rnd(-64, 64) : chance(80) ? rnd(-2048, 2048) : rnd(-32768, 32767);
                        w_.se(v);
                        for (int b = 0; b < 16; ++b)
                            if (bl >> b & 1) m.mvd[l][b][c] = v;
                    }
                }
            }
    }
    if (direct16 && !cfg_.direct8x8) no_sub8x8 = false;

    if (!i16) {
        int code = rnd(0, 47);
        w_.ue(uint32_t(code));
        m.cbp = i_nxn ? ids::kCbpIntraMe[code] : ids::kCbpInterMe[code];
        if ((m.cbp & 15) && cfg_.t8mode && !i_nxn && no_sub8x8 && (!direct16 || cfg_.direct8x8)) {
            m.t8 = chance(50);
            w_.put(m.t8, 1);
        }
    }

    if (m.cbp != 0 || i16) {
        m.qp_delta = rnd(-26, 25);
        w_.se(m.qp_delta);
        if (i16) {
            if (block(nc_luma(m, 0), 16, 0, m.chunk[16], true)) {
                m.mask |= 1u << 16;
                m.cbf_dc |= 1;
            }
        }
        for (int b = 0; b < 16; ++b) {
            if (!(m.cbp >> (b / 4) & 1)) continue;
            int tc       = block(nc_luma(m, b), i16 ? 15 : 16, i16 ? 1 : 0, m.chunk[b], true);
            m.tc_luma[b] = tc;
            if (tc) m.mask |= 1u << b;
        }
        if (m.cbp >> 4) {
            for (int c = 0; c < 2; ++c)
                if (block(-1, 4, 0, m.chunk[17 + c], true)) {
                    m.mask |= 1u << (17 + c);
                    m.cbf_dc |= 2 << c;
                }
        }
        if ((m.cbp >> 4) == 2) {
            for (int c = 0; c < 2; ++c)
                for (int k = 0; k < 4; ++k) {
                    int tc            = block(nc_chroma(m, c, k), 15, 1, m.chunk[19 + 4 * c + k], true);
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
}

GenSlice Gen::run() {
    out_.cfg           = cfg_;
    const int pic_size = cfg_.width * cfg_.height;
    int       first    = cfg_.first_mb;
    int       last     = std::min(pic_size, first + std::max(opt_.mbs, cfg_.mbaff ? 2 : 1));
    if (cfg_.mbaff) last -= (last - first) % 2;

    for (int a = first; a < last; ++a) out_.nb[a] = random_ctx();

    // Skip pattern; a skipped macroblock needs a P or B slice
    std::vector<bool> skip(size_t(last - first), false);
    if (cfg_.slice_type != SLICE_I)
        for (auto &&s : skip) s = chance(opt_.skip_pct);

    int  run         = 0;
    bool pair_field  = false;
    bool prev_skip   = false;
    for (int a = first; a < last; ++a) {
        bool s = skip[size_t(a - first)];
        if (cfg_.mbaff && a % 2 == 0) {
            bool s_bottom = skip[size_t(a + 1 - first)];
            if (s && s_bottom) {
                const NbCtx &c = out_.nb[a];
                pair_field     = c.pair_a_avail ? c.pair_a_field : (c.pair_b_avail && c.pair_b_field);
            } else {
                pair_field = chance(50);
            }
        }
        bool field = cfg_.mbaff && pair_field;
        if (s) {
            MbRec m;
            m.mb_addr = a;
            m.field   = field;
            m.cls     = cfg_.slice_type == SLICE_B ? MBC_B_SKIP : MBC_P_SKIP;
            m.part    = PART_16X16;
            for (auto &p : m.part_pred) p = cfg_.slice_type == SLICE_B ? PRED_DIRECT : PRED_L0;
            out_.mbs.push_back(m);
            ++run;
            continue;
        }
        if (cfg_.slice_type != SLICE_I) {
            w_.ue(uint32_t(run));
            prev_skip = run > 0;
            run       = 0;
        }
        if (cfg_.mbaff && (a % 2 == 0 || prev_skip)) w_.put(field, 1);
        ctx_ = out_.nb[a];
        MbRec m;
        m.mb_addr = a;
        m.field   = field;
        coded_mb(m, field);
        out_.mbs.push_back(m);
    }
    if (run > 0) w_.ue(uint32_t(run));

    // rbsp_slice_trailing_bits
    out_.stop_bit = w_.bits();
    w_.put(1, 1);
    while (w_.bits() % 8) w_.put(0, 1);
    out_.rbsp      = w_.buf();
    out_.start_bit = 0;
    return out_;
}

}  // namespace

GenSlice generate_slice(std::mt19937 &rng, const SliceCfg &cfg, const GenOptions &opt) {
    Gen g(rng, cfg, opt);
    return g.run();
}

}  // namespace cavlc
