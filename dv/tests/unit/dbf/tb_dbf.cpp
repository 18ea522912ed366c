// ============================================================================
// tb_dbf.cpp : ids_dbf unit test against a picture deblocking model
// ============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <tuple>
#include <vector>

#include "Vtb_dbf.h"
#include "verilated.h"

namespace {

std::mt19937 rng;
int rnd(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng); }
int rnd_range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
int clip1(int v) { return clip3(0, 255, v); }

// ============================================================================
// Tables of ITU-T H.264, clause 8.7.2.2
// ============================================================================
const int kAlpha[52] = {0,  0,  0,  0,  0,  0,  0,  0,  0,   0,   0,   0,   0,   0,   0,   0,   4,   4,
                        5,  6,  7,  8,  9,  10, 12, 13, 15,  17,  20,  22,  25,  28,  32,  36,  40,  45,
                        50, 56, 63, 71, 80, 90, 101, 113, 127, 144, 162, 182, 203, 226, 255, 255};
const int kBeta[52]  = {0, 0, 0, 0, 0, 0, 0, 0, 0,  0,  0,  0,  0,  0,  0,  0,  2,  2,
                        2, 3, 3, 3, 3, 4, 4, 4, 6,  6,  7,  7,  8,  8,  9,  9,  10, 10,
                        11, 11, 12, 12, 13, 13, 14, 14, 15, 15, 16, 16, 17, 17, 18, 18};
const int kTc0[52][3] = {
    {0, 0, 0},  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},
    {0, 0, 0},  {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},   {0, 0, 0},
    {0, 0, 0},  {0, 0, 0},   {0, 0, 0},   {0, 0, 1},   {0, 0, 1},   {0, 0, 1},   {0, 0, 1},
    {0, 1, 1},  {0, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 1},   {1, 1, 2},
    {1, 1, 2},  {1, 1, 2},   {1, 1, 2},   {1, 2, 3},   {1, 2, 3},   {2, 2, 3},   {2, 2, 4},
    {2, 3, 4},  {2, 3, 4},   {3, 3, 5},   {3, 4, 6},   {3, 4, 6},   {4, 5, 7},   {4, 5, 8},
    {4, 6, 9},  {5, 7, 10},  {6, 8, 11},  {6, 8, 13},  {7, 10, 14}, {8, 11, 16}, {9, 12, 18},
    {10, 13, 20}, {11, 15, 23}, {13, 17, 25}};
const int kChromaQp[22] = {29, 30, 31, 32, 32, 33, 34, 34, 35, 35, 36,
                           36, 37, 37, 37, 38, 38, 38, 39, 39, 39, 39};

int chroma_qp(int qpy, int offset) {
    int qpi = clip3(0, 51, qpy + offset);
    return qpi < 30 ? qpi : kChromaQp[qpi - 30];
}

// ============================================================================
// Picture model
// ============================================================================
struct Ref {
    bool used   = false;
    int  slot   = 0;
    int  parity = 0;
};

struct MbPar {
    int      addr = 0, x = 0, y = 0;
    bool     intra = false, t8 = false, last = false;
    bool     field = false, bottom = false;
    uint8_t  rec[24][16] = {};         // unfiltered blocks in the port's order
    int      qp = 0, slice = 0, idc = 0, off_a = 0, off_b = 0;
    uint16_t nz = 0;
    Ref      ref[2][4];
    int      mv[2][16][2] = {};  // [list][block][x, y]
};

struct Picture {
    int                  w = 0, h = 0, cb_off = 0, cr_off = 0;
    bool                 mbaff = false;
    std::vector<MbPar>   mbs;
    std::vector<uint8_t> plane[3];   // unfiltered
    std::vector<uint8_t> out[3];     // filtered
    int stride(int c) const { return c ? w * 8 : w * 16; }
    uint8_t &at(std::vector<uint8_t> *p, int c, int x, int y) { return p[c][size_t(y) * stride(c) + x]; }
};

int blk_of(int x4, int y4) { return (y4 / 2) * 8 + (x4 / 2) * 4 + (y4 % 2) * 2 + (x4 % 2); }

bool coded(const MbPar &m, int blk) {
    if (m.t8) return ((m.nz >> (blk & ~3)) & 15) != 0;
    return (m.nz >> blk) & 1;
}

bool far(const int *a, const int *b) { return std::abs(a[0] - b[0]) >= 4 || std::abs(a[1] - b[1]) >= 4; }

// Boundary strength of the luma edge between sample p0 in block pb of mp and
// q0 in block qb of mq (clause 8.7.2.1, frame macroblocks)
int strength(const MbPar &mp, int pb, const MbPar &mq, int qb, bool mb_edge) {
    if (mp.intra || mq.intra) return mb_edge ? 4 : 3;
    if (coded(mp, pb) || coded(mq, qb)) return 2;
    std::vector<std::pair<int, int>> rp, rq;
    std::vector<const int *>         vp, vq;
    for (int l = 0; l < 2; ++l) {
        const Ref &a = mp.ref[l][pb / 4], &b = mq.ref[l][qb / 4];
        if (a.used) {
            rp.push_back({a.slot, a.parity});
            vp.push_back(mp.mv[l][pb]);
        }
        if (b.used) {
            rq.push_back({b.slot, b.parity});
            vq.push_back(mq.mv[l][qb]);
        }
    }
    if (rp.size() != rq.size()) return 1;
    if (rp.size() == 1) return (rp[0] != rq[0] || far(vp[0], vq[0])) ? 1 : 0;
    auto sp = rp, sq = rq;
    std::sort(sp.begin(), sp.end());
    std::sort(sq.begin(), sq.end());
    if (sp != sq) return 1;
    if (rp[0] != rp[1]) {
        // Each vector against the one of the same picture
        int j = rq[0] == rp[0] ? 0 : 1;
        return (far(vp[0], vq[j]) || far(vp[1], vq[1 - j])) ? 1 : 0;
    }
    bool straight = far(vp[0], vq[0]) || far(vp[1], vq[1]);
    bool crossed  = far(vp[0], vq[1]) || far(vp[1], vq[0]);
    return (straight && crossed) ? 1 : 0;
}

// Clause 8.7.2.3 and 8.7.2.4 on one line; s[0..3] = p0..p3, t[0..3] = q0..q3
void filter(uint8_t *s[4], uint8_t *t[4], bool chroma, int bs, int qp_avg, const MbPar &mq) {
    if (bs == 0) return;
    int ia = clip3(0, 51, qp_avg + mq.off_a), ib = clip3(0, 51, qp_avg + mq.off_b);
    int alpha = kAlpha[ia], beta = kBeta[ib];
    int p0 = *s[0], p1 = *s[1], p2 = *s[2], p3 = *s[3];
    int q0 = *t[0], q1 = *t[1], q2 = *t[2], q3 = *t[3];
    if (!(std::abs(p0 - q0) < alpha && std::abs(p1 - p0) < beta && std::abs(q1 - q0) < beta)) return;
    int ap = std::abs(p2 - p0), aq = std::abs(q2 - q0);
    if (bs < 4) {
        int tc0 = kTc0[ia][bs - 1];
        int tc  = chroma ? tc0 + 1 : tc0 + (ap < beta ? 1 : 0) + (aq < beta ? 1 : 0);
        int d   = clip3(-tc, tc, (((q0 - p0) << 2) + (p1 - q1) + 4) >> 3);
        *s[0]   = uint8_t(clip1(p0 + d));
        *t[0]   = uint8_t(clip1(q0 - d));
        if (!chroma && ap < beta) *s[1] = uint8_t(p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1));
        if (!chroma && aq < beta) *t[1] = uint8_t(q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1));
        return;
    }
    bool small_gap = std::abs(p0 - q0) < ((alpha >> 2) + 2);
    if (!chroma && ap < beta && small_gap) {
        *s[0] = uint8_t((p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
        *s[1] = uint8_t((p2 + p1 + p0 + q0 + 2) >> 2);
        *s[2] = uint8_t((2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
    } else {
        *s[0] = uint8_t((2 * p1 + p0 + q1 + 2) >> 2);
    }
    if (!chroma && aq < beta && small_gap) {
        *t[0] = uint8_t((p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
        *t[1] = uint8_t((p0 + q0 + q1 + q2 + 2) >> 2);
        *t[2] = uint8_t((2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3);
    } else {
        *t[0] = uint8_t((2 * q1 + q0 + p1 + 2) >> 2);
    }
}

long g_bs_hits[5] = {};
long g_changed     = 0;
long g_samples     = 0;

void deblock(Picture &pic) {
    for (int c = 0; c < 3; ++c) pic.out[c] = pic.plane[c];
    for (const MbPar &mb : pic.mbs) {
        bool inner = mb.idc != 1;
        bool left  = mb.x > 0 && inner && !(mb.idc == 2 && pic.mbs[mb.addr - 1].slice != mb.slice);
        bool top   = mb.y > 0 && inner && !(mb.idc == 2 && pic.mbs[mb.addr - pic.w].slice != mb.slice);

        // Luma then chroma, vertical edges then horizontal ones
        for (int c = 0; c < 3; ++c) {
            int n = c ? 8 : 16, edges = c ? 2 : 4;
            for (int dir = 0; dir < 2; ++dir) {
                for (int e = 0; e < edges; ++e) {
                    int luma_e = c ? 2 * e : e;
                    if (luma_e == 0 && !(dir == 0 ? left : top)) continue;
                    if (luma_e > 0 && !inner) continue;
                    if (c == 0 && mb.t8 && (luma_e & 1)) continue;
                    for (int k = 0; k < n; ++k) {
                        int xq = dir == 0 ? 4 * e : k, yq = dir == 0 ? k : 4 * e;
                        int xl = c ? 2 * xq : xq, yl = c ? 2 * yq : yq;   // luma position of q0
                        int xp = dir == 0 ? xl - 1 : xl, yp = dir == 0 ? yl : yl - 1;
                        const MbPar &mq = mb;
                        const MbPar &mp = xp < 0 ? pic.mbs[mb.addr - 1] : yp < 0 ? pic.mbs[mb.addr - pic.w] : mb;
                        int pb = blk_of(((xp + 16) % 16) / 4, ((yp + 16) % 16) / 4);
                        int qb = blk_of(xl / 4, yl / 4);
                        int bs = strength(mp, pb, mq, qb, luma_e == 0);
                        if (c == 0) ++g_bs_hits[bs];
                        int qpp = c ? chroma_qp(mp.qp, c == 1 ? pic.cb_off : pic.cr_off) : mp.qp;
                        int qpq = c ? chroma_qp(mq.qp, c == 1 ? pic.cb_off : pic.cr_off) : mq.qp;
                        uint8_t *s[4], *t[4];
                        int      gx = mb.x * n + xq, gy = mb.y * n + yq;
                        for (int i = 0; i < 4; ++i) {
                            int ps = c && i > 1 ? 1 : i;   // chroma never reads p2, p3
                            s[i] = dir == 0 ? &pic.at(pic.out, c, gx - 1 - ps, gy) : &pic.at(pic.out, c, gx, gy - 1 - ps);
                            t[i] = dir == 0 ? &pic.at(pic.out, c, gx + ps, gy) : &pic.at(pic.out, c, gx, gy + ps);
                        }
                        filter(s, t, c != 0, bs, (qpp + qpq + 1) >> 1, mq);
                    }
                }
            }
        }
    }
}

// ============================================================================
// Stimulus
// ============================================================================
struct SliceCfg {
    int idc = 0, off_a = 0, off_b = 0;
};

void make_picture(Picture &pic, int w, int h) {
    pic.w      = w;
    pic.h      = h;
    pic.cb_off = rnd_range(-12, 12);
    pic.cr_off = rnd(3) == 0 ? pic.cb_off : rnd_range(-12, 12);
    for (int c = 0; c < 3; ++c) pic.plane[c].assign(size_t(pic.stride(c)) * (c ? h * 8 : h * 16), 0);
    pic.mbs.resize(size_t(w) * h);

    SliceCfg cfg;
    int      slice = 0;
    int      qp_base = rnd_range(18, 46);
    for (int addr = 0; addr < w * h; ++addr) {
        if (addr == 0 || rnd(12) == 0) {
            ++slice;
            int pick  = rnd(10);
            cfg.idc   = pick < 6 ? 0 : pick < 8 ? 2 : 1;
            cfg.off_a = 2 * rnd_range(-6, 6);
            cfg.off_b = 2 * rnd_range(-6, 6);
        }
        MbPar &m = pic.mbs[addr];
        m.addr   = addr;
        m.x      = addr % w;
        m.y      = addr / w;
        m.slice  = slice;
        m.idc    = cfg.idc;
        m.off_a  = cfg.off_a;
        m.off_b  = cfg.off_b;
        m.intra  = rnd(6) == 0;
        m.t8     = rnd(3) == 0;
        m.qp     = rnd(10) == 0 ? rnd(52) : clip3(0, 51, qp_base + rnd_range(-4, 4));
        for (int b = 0; b < 16; ++b)
            if (rnd(4) == 0) m.nz |= uint16_t(1u << b);
        int base[2] = {rnd_range(-40, 40), rnd_range(-40, 40)};
        for (int q = 0; q < 4; ++q) {
            int kind = rnd(3);
            for (int l = 0; l < 2; ++l) {
                m.ref[l][q].used   = !m.intra && (kind == 2 || kind == l);
                m.ref[l][q].slot   = rnd(3);
                m.ref[l][q].parity = 0;
            }
        }
        bool flat = rnd(2);
        for (int l = 0; l < 2; ++l)
            for (int b = 0; b < 16; ++b)
                for (int k = 0; k < 2; ++k) m.mv[l][b][k] = flat ? base[k] : base[k] + rnd_range(-5, 5);

        // Smooth texture with block steps, sometimes sharp
        int mb_base = rnd_range(16, 240), gx = rnd_range(-2, 2), gy = rnd_range(-2, 2);
        bool sharp  = rnd(8) == 0;
        for (int c = 0; c < 3; ++c) {
            int n = c ? 8 : 16;
            int step[4][4];
            for (auto &r : step)
                for (int &v : r) v = rnd_range(-8, 8);
            int cb = c ? rnd_range(60, 190) : mb_base;
            for (int y = 0; y < n; ++y)
                for (int x = 0; x < n; ++x) {
                    int v = sharp ? rnd(256) : cb + gx * x + gy * y + step[y / 4][x / 4] + rnd_range(-2, 2);
                    pic.at(pic.plane, c, m.x * n + x, m.y * n + y) = uint8_t(clip1(v));
                }
        }
    }
    pic.mbs.back().last = true;
    for (MbPar &m : pic.mbs)
        for (int blk = 0; blk < 24; ++blk) {
            int c  = blk < 16 ? 0 : blk < 20 ? 1 : 2;
            int n  = c ? 8 : 16;
            int bx = c ? (blk & 1) : ((blk >> 2) & 1) * 2 + (blk & 1);
            int by = c ? ((blk >> 1) & 1) : ((blk >> 3) & 1) * 2 + ((blk >> 1) & 1);
            for (int k = 0; k < 16; ++k) m.rec[blk][k] = pic.at(pic.plane, c, m.x * n + bx * 4 + k % 4, m.y * n + by * 4 + k / 4);
        }
    deblock(pic);
    for (int c = 0; c < 3; ++c)
        for (size_t k = 0; k < pic.out[c].size(); ++k) {
            g_changed += pic.out[c][k] != pic.plane[c][k];
            ++g_samples;
        }
}

// ============================================================================
// Reference model traces
// ============================================================================
// Pictures of an x264 stream as the reference model decoded them: the
// deblocking parameters of every macroblock, its samples before deblocking
// and the picture after it. A field macroblock of an MBAFF frame refers to
// the field of parity (ref_idx & 1) ^ bottom of frame RefPicList[ref_idx / 2].
struct TraceSlice {
    int              idc = 0, alpha = 0, beta = 0;
    std::vector<int> slots[2];
};

struct TraceMb {
    int  slice = 0, qp = 0, qpcb = 0, qpcr = 0;
    bool intra = false, pcm = false, t8 = false, field = false;
    uint16_t nz = 0;
    int  ref_idx[2][16] = {}, mv[2][16][2] = {};
};

struct TraceStats {
    long pictures = 0, mbs = 0, field_mbs = 0, frame_mbs = 0, mixed_left = 0, frame_under_field = 0,
         field_under_frame = 0, parity_edges = 0, idc2_pair_edges = 0;
    // Field pairs past the first column, whose left pair leaves by parity
    long split = 0, split_frame = 0, split_intra = 0, split_slice = 0, split_last = 0;
};

int chroma_offset_of(const std::vector<TraceMb> &mbs, bool cr) {
    for (int off = -12; off <= 12; ++off) {
        bool ok = true;
        for (const TraceMb &m : mbs)
            if (!m.pcm) ok &= chroma_qp(m.qp, off) == (cr ? m.qpcr : m.qpcb);
        if (ok) return off;
    }
    return 99;
}

// Two blocks of one field macroblock whose single references name one frame
// with different parities and whose vectors are close: bS 1 only because the
// parity differs.
bool parity_decided(const MbPar &m, int pb, int qb) {
    if (m.intra || coded(m, pb) || coded(m, qb)) return false;
    int np = 0, nq = 0, lp = 0, lq = 0;
    for (int l = 0; l < 2; ++l) {
        if (m.ref[l][pb / 4].used) ++np, lp = l;
        if (m.ref[l][qb / 4].used) ++nq, lq = l;
    }
    if (np != 1 || nq != 1) return false;
    const Ref &a = m.ref[lp][pb / 4], &b = m.ref[lq][qb / 4];
    return a.slot == b.slot && a.parity != b.parity && std::abs(m.mv[lp][pb][0] - m.mv[lq][qb][0]) < 4 &&
           std::abs(m.mv[lp][pb][1] - m.mv[lq][qb][1]) < 2;
}

bool read_trace(const char *path, int w, int h, std::vector<std::unique_ptr<Picture>> &pics, TraceStats &st) {
    FILE *f = std::fopen(path, "r");
    if (!f) {
        std::printf("ERROR: cannot open %s\n", path);
        return false;
    }
    std::map<int, TraceSlice> slices;
    std::vector<TraceMb>      mbs(size_t(w) * h);
    std::vector<int>          seen(size_t(w) * h, 0);
    auto                      pic = std::make_unique<Picture>();
    int                       last_slice = -1;
    bool                      ok = true;
    char                      line[65536];

    auto new_picture = [&]() {
        pic        = std::make_unique<Picture>();
        pic->w     = w;
        pic->h     = h;
        for (int c = 0; c < 3; ++c) {
            pic->plane[c].assign(size_t(pic->stride(c)) * (c ? h * 8 : h * 16), 0);
            pic->out[c] = pic->plane[c];
        }
        pic->mbs.assign(size_t(w) * h, MbPar());
        std::fill(seen.begin(), seen.end(), 0);
        slices.clear();
    };
    // Sample position of row r, column x of plane c of macroblock addr
    auto place = [&](int addr, int c, int blk, int k, int &x, int &y) {
        const MbPar &m = pic->mbs[addr];
        int bx = c ? (blk & 1) : ((blk >> 2) & 1) * 2 + (blk & 1);
        int by = c ? ((blk >> 1) & 1) : ((blk >> 3) & 1) * 2 + ((blk >> 1) & 1);
        int n = c ? 8 : 16, r = by * 4 + k / 4;
        x = m.x * n + bx * 4 + k % 4;
        if (!pic->mbaff) y = m.y * n + r;
        else if (m.field) y = (m.y >> 1) * 2 * n + m.bottom + 2 * r;
        else y = (m.y >> 1) * 2 * n + (m.bottom ? n : 0) + r;
    };
    new_picture();

    while (ok && std::fgets(line, sizeof line, f)) {
        int  a = 0, b = 0, c = 0, n = 0;
        char word[64];
        if (std::sscanf(line, "SLICE %d", &a) == 1) {
            TraceSlice sl;
            const char *d = std::strstr(line, " disable_deblocking=");
            ok &= d && std::sscanf(d, " disable_deblocking=%d alpha_offset=%d beta_offset=%d", &sl.idc, &sl.alpha,
                                   &sl.beta) == 3;
            slices[a]  = sl;
            last_slice = a;
        } else if (std::sscanf(line, "MBAFF first_addr=%d", &a) == 1) {
            pic->mbaff = true;
        } else if (std::sscanf(line, "REFLIST list=%d idx=%d slot=%d", &a, &b, &c) == 3) {
            auto &v = slices[last_slice].slots[a];
            if (int(v.size()) <= b) v.resize(b + 1, -1);
            v[b] = c;
        } else if (std::sscanf(line, "MB %d slice=%d type=%63s", &a, &b, word) == 3) {
            TraceMb &m = mbs[a];
            m          = TraceMb();
            m.slice    = b;
            m.intra    = word[0] == 'I';
            m.pcm      = !std::strcmp(word, "I_PCM");
            const char *t = std::strstr(line, " t8x8=");
            ok &= t && std::sscanf(t, " t8x8=%d", &c) == 1;
            m.t8 = c;
            seen[a] |= 1;
        } else if (std::sscanf(line, "MBS %d qpy=%d qpcb=%d qpcr=%d", &a, &b, &c, &n) == 4) {
            TraceMb &m = mbs[a];
            m.qp       = b;
            m.qpcb     = c;
            m.qpcr     = n;
            for (int l = 0; l < 2; ++l) {
                char key[8];
                std::snprintf(key, sizeof key, " l%d=", l);
                const char *p = std::strstr(line, key);
                if (p) p += 4;
                for (int k = 0; k < 16; ++k) {
                    m.ref_idx[l][k] = -1;
                    if (!p) continue;
                    int used = 0;
                    ok &= std::sscanf(p, "%d:%d:%d%n", &m.ref_idx[l][k], &m.mv[l][k][0], &m.mv[l][k][1], &used) == 3;
                    p += used;
                    if (*p == ',') ++p;
                }
            }
            seen[a] |= 2;
        } else if (std::sscanf(line, "PAIR %d field=%d", &a, &b) == 2) {
            mbs[a].field = b;
        } else if (std::sscanf(line, "COEF %d %63s %d", &a, word, &b) == 3) {
            bool luma4 = !std::strcmp(word, "luma4x4"), luma8 = !std::strcmp(word, "luma8x8");
            if (!luma4 && !luma8) continue;
            const char *p = line;
            for (int k = 0; k < 4; ++k) p = std::strchr(p, ' ') + 1;
            bool any = false;
            for (int k = 0; k < (luma8 ? 64 : 16); ++k) {
                int v = 0, used = 0;
                ok &= std::sscanf(p, "%d%n", &v, &used) == 1;
                p += used;
                any |= v != 0;
            }
            if (any) mbs[a].nz |= uint16_t(luma8 ? (15u << (4 * b)) : (1u << b));
        } else if (std::sscanf(line, "REC %d %d %d", &a, &b, &c) == 3 ||
                   std::sscanf(line, "DBF %d %d %d", &a, &b, &c) == 3) {
            bool rec = line[0] == 'R';
            MbPar &m = pic->mbs[a];
            if (rec && b == 0 && c == 0) {
                // First sample line of the macroblock: its parameters are complete
                const TraceMb &t = mbs[a];
                ok &= seen[a] == 3 && slices.count(t.slice);
                if (!ok) {
                    std::printf("ERROR: %s: macroblock %d has no complete record\n", path, a);
                    break;
                }
                const TraceSlice &sl = slices[t.slice];
                m.addr   = a;
                m.field  = pic->mbaff && t.field;
                m.bottom = pic->mbaff && (a & 1);
                m.x      = pic->mbaff ? (a / 2) % w : a % w;
                m.y      = pic->mbaff ? 2 * ((a / 2) / w) + (a & 1) : a / w;
                m.intra  = t.intra;
                m.t8     = t.t8;
                m.qp     = t.pcm ? 0 : t.qp;
                m.slice  = t.slice;
                m.idc    = sl.idc;
                m.off_a  = 2 * sl.alpha;
                m.off_b  = 2 * sl.beta;
                m.nz     = t.intra ? 0xffff : t.nz;
                m.last   = a == w * h - 1;
                for (int l = 0; l < 2; ++l) {
                    for (int q = 0; q < 4; ++q) {
                        int r = t.ref_idx[l][4 * q];
                        int i = m.field ? r >> 1 : r;
                        m.ref[l][q].used   = r >= 0;
                        m.ref[l][q].slot   = (r >= 0 && i < int(sl.slots[l].size())) ? sl.slots[l][i] : 0;
                        m.ref[l][q].parity = m.field && r >= 0 ? ((r & 1) ^ int(m.bottom)) : 0;
                        ok &= r < 0 || (i < int(sl.slots[l].size()) && sl.slots[l][i] >= 0);
                    }
                    for (int k = 0; k < 16; ++k) {
                        m.mv[l][k][0] = t.mv[l][k][0];
                        m.mv[l][k][1] = t.mv[l][k][1];
                    }
                }
            }
            const char *p = line;
            for (int k = 0; k < 4; ++k) p = std::strchr(p, ' ') + 1;
            for (int k = 0; k < 16; ++k) {
                int v = 0, used = 0, x = 0, y = 0;
                ok &= std::sscanf(p, "%d%n", &v, &used) == 1;
                p += used;
                place(a, b, c, k, x, y);
                if (rec) {
                    m.rec[b ? 12 + 4 * b + c : c][k] = uint8_t(v);
                    pic->at(pic->plane, b, x, y)    = uint8_t(v);
                } else {
                    pic->at(pic->out, b, x, y) = uint8_t(v);
                }
            }
        } else if (std::strncmp(line, "PIC ", 4) == 0) {
            pic->cb_off = chroma_offset_of(mbs, false);
            pic->cr_off = chroma_offset_of(mbs, true);
            ok &= pic->cb_off != 99 && pic->cr_off != 99;
            // Edge statistics
            for (const MbPar &m : pic->mbs) {
                ++st.mbs;
                (m.field ? st.field_mbs : st.frame_mbs) += 1;
                if (!pic->mbaff || m.bottom) continue;
                const MbPar *left  = m.x > 0 ? &pic->mbs[m.addr - 2] : nullptr;
                const MbPar *above = m.y > 0 ? &pic->mbs[m.addr - 2 * w + 1] : nullptr;
                if (left && left->field != m.field) ++st.mixed_left;
                if (above && above->field && !m.field) ++st.frame_under_field;
                if (above && !above->field && m.field) ++st.field_under_frame;
                if (m.idc == 2 && ((left && left->slice != m.slice) || (above && above->slice != m.slice)))
                    ++st.idc2_pair_edges;
                if (!left || !m.field) continue;
                const MbPar &bottom = pic->mbs[m.addr + 1];
                ++st.split;
                st.split_frame += !left->field;
                st.split_intra += m.intra && !bottom.intra;
                st.split_slice += left->slice != m.slice;
                st.split_last += m.y + 2 >= pic->h;
            }
            for (const MbPar &m : pic->mbs) {
                if (!m.field) continue;
                for (int e = 1; e < 4; ++e)
                    for (int k = 0; k < 4; ++k) {
                        st.parity_edges += parity_decided(m, blk_of(e - 1, k), blk_of(e, k));
                        st.parity_edges += parity_decided(m, blk_of(k, e - 1), blk_of(k, e));
                    }
            }
            ++st.pictures;
            pics.push_back(std::move(pic));
            new_picture();
        } else if (std::strncmp(line, "CONCEAL", 7) == 0 || std::strncmp(line, "ERR", 3) == 0) {
            std::printf("ERROR: %s: concealed or damaged macroblocks are not expected\n", path);
            ok = false;
        }
    }
    std::fclose(f);
    if (!ok) std::printf("ERROR: %s: unreadable trace line: %s", path, line);
    return ok && !pics.empty();
}

// ============================================================================
// Port driving
// ============================================================================
using SegKey = std::tuple<int, int, int>;   // plane, y, mb_x

struct Bench {
    explicit Bench(VerilatedContext *ctx) : top(new Vtb_dbf(ctx)) {}

    std::unique_ptr<Vtb_dbf>                 top;
    uint64_t                                 cycles = 0;
    int                                      errors = 0;
    int                                      stall_pct = 30;
    std::deque<const MbPar *>                info_q;
    std::deque<std::pair<const MbPar *, int>> recon_q;
    Picture                                 *pic = nullptr;
    std::map<SegKey, std::vector<uint8_t>>   expect;
    long                                     segs = 0;
    long                                     odd_segs = 0;
    bool                                     saw_last = false;

    void load(Picture &p) {
        pic = &p;
        expect.clear();
        segs     = 0;
        odd_segs = 0;
        saw_last = false;
        top->pic_width_mbs  = p.w;
        top->pic_height_mbs = p.h;
        top->pic_cb_offset  = p.cb_off & 31;
        top->pic_cr_offset  = p.cr_off & 31;
        top->pic_mbaff      = p.mbaff;
        for (int mb_y = 0; mb_y < p.h; ++mb_y)
            for (int mb_x = 0; mb_x < p.w; ++mb_x) {
                for (int r = 0; r < 16; ++r)
                    expect[{0, mb_y * 16 + r, mb_x}] = std::vector<uint8_t>(
                        &p.at(p.out, 0, mb_x * 16, mb_y * 16 + r), &p.at(p.out, 0, mb_x * 16, mb_y * 16 + r) + 16);
                for (int r = 0; r < 8; ++r) {
                    std::vector<uint8_t> v(16);
                    for (int k = 0; k < 8; ++k) {
                        v[2 * k]     = p.at(p.out, 1, mb_x * 8 + k, mb_y * 8 + r);
                        v[2 * k + 1] = p.at(p.out, 2, mb_x * 8 + k, mb_y * 8 + r);
                    }
                    expect[{1, mb_y * 8 + r, mb_x}] = v;
                }
            }
        for (const MbPar &m : p.mbs) {
            info_q.push_back(&m);
            for (int b = 0; b < 24; ++b) recon_q.push_back({&m, b});
        }
    }

    void drive_info() {
        const MbPar *m            = info_q.front();
        top->info_valid           = 1;
        top->info_mb_addr         = m->addr;
        top->info_mb_x            = m->x;
        top->info_mb_y            = m->y;
        top->info_field           = m->field;
        top->info_bottom          = m->bottom;
        top->info_intra           = m->intra;
        top->info_transform_8x8   = m->t8;
        top->info_qp_y            = m->qp;
        top->info_slice_num       = m->slice;
        top->info_idc             = m->idc;
        top->info_offset_a        = m->off_a & 31;
        top->info_offset_b        = m->off_b & 31;
        top->info_nonzero         = m->nz;
        top->info_last            = m->last;
        uint64_t refs             = 0;
        for (int l = 0; l < 2; ++l)
            for (int q = 0; q < 4; ++q) {
                const Ref &r = m->ref[l][q];
                uint64_t   v = (uint64_t(r.used) << 6) | (uint64_t(r.slot & 31) << 1) | uint64_t(r.parity & 1);
                refs |= v << (7 * (l * 4 + q));
            }
        top->info_ref_id = refs;
        for (int w = 0; w < 32; ++w) top->info_mv[w] = 0;
        for (int l = 0; l < 2; ++l)
            for (int b = 0; b < 16; ++b)
                for (int k = 0; k < 2; ++k) {
                    int      bit = ((l * 16 + b) * 2 + k) * 16;
                    uint32_t v   = uint32_t(uint16_t(int16_t(m->mv[l][b][k])));
                    top->info_mv[bit / 32] |= v << (bit % 32);
                }
    }

    void drive_recon() {
        const MbPar *m     = recon_q.front().first;
        int          blk   = recon_q.front().second;
        top->recon_valid   = 1;
        top->recon_mb_addr = m->addr;
        top->recon_blk     = blk;
        for (int w = 0; w < 4; ++w) {
            uint32_t v = 0;
            for (int k = 0; k < 4; ++k) v |= uint32_t(m->rec[blk][4 * w + k]) << (8 * k);
            top->recon_pix[w] = v;
        }
    }

    void check_pix() {
        SegKey key{int(top->pix_plane), int(top->pix_y), int(top->pix_mb_x)};
        auto   it = expect.find(key);
        if (it == expect.end()) {
            if (errors < 10)
                std::printf("ERROR: segment plane %d y %d mb_x %d unexpected or repeated\n", std::get<0>(key),
                            std::get<1>(key), std::get<2>(key));
            ++errors;
            return;
        }
        bool ok = true;
        for (int k = 0; k < 16; ++k) ok &= uint8_t(top->pix_data[k / 4] >> (8 * (k % 4))) == it->second[k];
        if (!ok) {
            if (errors < 10) {
                std::printf("ERROR: cycle %llu plane %d y %d mb_x %d\n  got ", (unsigned long long)cycles,
                            std::get<0>(key), std::get<1>(key), std::get<2>(key));
                for (int k = 0; k < 16; ++k) std::printf("%3d ", int(uint8_t(top->pix_data[k / 4] >> (8 * (k % 4)))));
                std::printf("\n  exp ");
                for (int k = 0; k < 16; ++k) std::printf("%3d ", int(it->second[k]));
                std::printf("\n");
            }
            ++errors;
        }
        expect.erase(it);
        ++segs;
        odd_segs += top->pix_y & 1;
        if (top->pix_last) {
            if (saw_last || !expect.empty()) {
                std::printf("ERROR: last flag with %zu segments outstanding\n", expect.size());
                ++errors;
            }
            saw_last = true;
        }
    }

    void step(bool check) {
        top->clk = 0;
        top->eval();
        if (top->rst_n) {
            if (!top->info_valid && !info_q.empty() && rnd(100) >= stall_pct) drive_info();
            if (!top->recon_valid && !recon_q.empty() && rnd(100) >= stall_pct) drive_recon();
        }
        top->pix_ready = rnd(100) >= stall_pct;
        top->eval();
        bool info_fire  = top->info_valid && top->info_ready;
        bool recon_fire = top->recon_valid && top->recon_ready;
        if (top->pix_valid && top->pix_ready && check) check_pix();
        top->clk = 1;
        top->eval();
        ++cycles;
        if (info_fire) {
            info_q.pop_front();
            top->info_valid = 0;
        }
        if (recon_fire) {
            recon_q.pop_front();
            top->recon_valid = 0;
        }
    }

    void reset(int n) {
        info_q.clear();
        recon_q.clear();
        top->rst_n       = 0;
        top->info_valid  = 0;
        top->recon_valid = 0;
        for (int k = 0; k < n; ++k) step(false);
        top->rst_n = 1;
    }
};

}  // namespace

// ============================================================================
// Test sequence
// ============================================================================
int main(int argc, char **argv) {
    auto ctx = std::make_unique<VerilatedContext>();
    ctx->commandArgs(argc, argv);
    ctx->assertOn(true);

    int         small = 0, trace_w = 0, trace_h = 0;
    double      budget = 0.0;
    const char *trace = nullptr;
    for (int k = 1; k < argc; ++k) {
        if (!std::strcmp(argv[k], "+small")) small = 1;
        if (!std::strncmp(argv[k], "+trace=", 7)) trace = argv[k] + 7;
        if (!std::strncmp(argv[k], "+width=", 7)) trace_w = std::atoi(argv[k] + 7);
        if (!std::strncmp(argv[k], "+height=", 8)) trace_h = std::atoi(argv[k] + 8);
        if (!std::strncmp(argv[k], "+budget=", 8)) budget = std::atof(argv[k] + 8);
    }
    rng.seed(small ? 0x5d1 : 0x6e3);
    int max_w = small ? 16 : 256;

    std::vector<std::unique_ptr<Picture>> pics;
    int                                   missing = 0;
    TraceStats                            st;
    if (trace) {
        if (trace_w <= 0 || trace_h <= 0 || trace_w > max_w || !read_trace(trace, trace_w, trace_h, pics, st)) {
            std::printf("ERROR: no pictures from trace %s\n", trace);
            std::printf("FAIL\n");
            return 1;
        }
        // The bench's frame model must read the same parameters the
        // reference model used
        for (auto &pp : pics) {
            if (pp->mbaff) continue;
            Picture copy = *pp;
            deblock(copy);
            for (int c = 0; c < 3; ++c) missing += copy.out[c] != pp->out[c];
        }
        if (missing) std::printf("ERROR: the bench frame model disagrees with the trace\n");
        std::printf("trace: %ld pictures, %ld MBs (%ld field, %ld frame), pairs beside the other kind %ld, "
                    "frame under field %ld, field under frame %ld, idc 2 pair edges %ld, parity-decided edges %ld, "
                    "split passes %ld, split beside frame %ld, split intra top %ld, split slice edge %ld, "
                    "split last row %ld\n",
                    st.pictures, st.mbs, st.field_mbs, st.frame_mbs, st.mixed_left, st.frame_under_field,
                    st.field_under_frame, st.idc2_pair_edges, st.parity_edges, st.split, st.split_frame,
                    st.split_intra, st.split_slice, st.split_last);
    } else {
        int sizes[][2] = {{4, 3}, {1, 1}, {1, 4}, {5, 1}, {2, 2}, {max_w, 2}, {7, 5}, {small ? 16 : 45, 3}, {3, 6}};
        for (auto &sz : sizes) {
            auto p = std::make_unique<Picture>();
            make_picture(*p, sz[0], sz[1]);
            pics.push_back(std::move(p));
        }
        std::printf("luma bS drawn: %ld %ld %ld %ld %ld\n", g_bs_hits[0], g_bs_hits[1], g_bs_hits[2], g_bs_hits[3],
                    g_bs_hits[4]);
        std::printf("samples changed by the filter: %ld of %ld\n", g_changed, g_samples);
        missing = g_changed * 10 < g_samples;
        for (long h : g_bs_hits) missing += h == 0;
        if (missing) std::printf("ERROR: a boundary strength was never drawn\n");
    }

    Bench bench(ctx.get());
    bench.errors = missing;

    // Traffic cut by a reset part-way through a picture
    bench.reset(4);
    bench.load(*pics[0]);
    for (int k = 0; k < 300; ++k) bench.step(false);
    bench.reset(3);

    // Traffic cut once 20 segments have left. In an all-field MBAFF picture
    // these are the even rows of the first pair, sent by the top macroblock
    // of the second pair, so the reset falls between the two passes that
    // fill the line store word.
    bool all_field = pics[0]->mbaff && pics[0]->w > 1;
    for (const MbPar &m : pics[0]->mbs) all_field &= m.field;
    bench.load(*pics[0]);
    for (int k = 0; k < 4000 && bench.segs < 20; ++k) bench.step(true);
    std::printf("reset after %ld segments, %ld of odd rows\n", bench.segs, bench.odd_segs);
    if (all_field && (bench.segs != 20 || bench.odd_segs != 0)) {
        std::printf("ERROR: the reset missed the gap between the passes of a field pair\n");
        ++bench.errors;
    }
    bench.reset(3);

    // With a budget every picture runs without stalls, and the stream's
    // cycles per macroblock are held against it
    long     total = 0;
    long     budget_mbs = 0;
    uint64_t budget_cycles = 0;
    for (size_t p = 0; p < pics.size(); ++p) {
        bench.stall_pct = (budget > 0.0 || p % 3 == 2) ? 0 : 30;
        bench.load(*pics[p]);
        uint64_t start = bench.cycles;
        uint64_t limit = bench.cycles + 300 * pics[p]->mbs.size() + 2000;
        while (!bench.saw_last && bench.cycles < limit && !ctx->gotFinish()) bench.step(true);
        if (!bench.saw_last || !bench.expect.empty()) {
            std::printf("ERROR: picture %zu (%dx%d) incomplete, %zu segments missing\n", p, pics[p]->w, pics[p]->h,
                        bench.expect.size());
            ++bench.errors;
            break;
        }
        total += bench.segs;
        budget_mbs += long(pics[p]->mbs.size());
        budget_cycles += bench.cycles - start;
        std::printf("picture %zu: %dx%d MBs, stalls %d%%, %.1f cycles per MB\n", p, pics[p]->w, pics[p]->h,
                    bench.stall_pct, double(bench.cycles - start) / double(pics[p]->mbs.size()));
    }
    for (int k = 0; k < 50; ++k) bench.step(true);
    if (budget > 0.0) {
        double per_mb = budget_mbs ? double(budget_cycles) / double(budget_mbs) : 0.0;
        std::printf("budget: %ld MBs, %.1f cycles per MB without stalls, budget %.1f\n", budget_mbs, per_mb, budget);
        if (budget_mbs == 0) {
            std::printf("ERROR: no picture completed, so the budget cannot be checked\n");
            ++bench.errors;
        } else if (per_mb > budget) {
            std::printf("ERROR: %.1f cycles per MB exceed the budget of %.1f\n", per_mb, budget);
            ++bench.errors;
        }
    }

    bench.top->final();
    std::printf("tb_dbf %s: %zu pictures, %ld segments, %llu cycles, %d errors\n", small ? "small" : "large",
                pics.size(), total, (unsigned long long)bench.cycles, bench.errors);
    if (trace) std::printf("reference trace: %zu pictures, %d errors\n", pics.size(), bench.errors);
    if (bench.errors || ctx->gotError()) {
        std::printf("FAIL\n");
        return 1;
    }
    std::printf("PASS\n");
    return 0;
}
