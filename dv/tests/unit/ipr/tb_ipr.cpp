// ============================================================================
// tb_ipr.cpp : ids_ipr unit test against a reconstruction model
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_ipr.h"
#include "verilated.h"

namespace {

// ============================================================================
// Stimulus records
// ============================================================================
enum MbClass { I_NXN = 0, I_16X16 = 1, I_PCM = 2, P_SKIP = 3, B_SKIP = 4, INTER = 5, CONCEAL = 6 };

struct Mb {
    int     addr = 0, x = 0, y = 0, cls = 0;
    bool    intra = false, t8 = false, resid = false, last = false;
    int     modes[16] = {};
    int     i16 = 0, cmode = 0;
    bool    a = false, b = false, c = false, d = false;
    bool    field = false, bottom = false, a_bot = false, a_field = false, b_field = false;
    int16_t res[24][16] = {};
    bool    coded[24] = {};
    uint8_t pred[24][16] = {};
    uint8_t expect[24][16] = {};
};

struct Frame {
    int  w = 0, h = 0;
    bool mbaff = false;
    std::vector<uint8_t> plane[3];
    void init(int wm, int hm) {
        w = wm;
        h = hm;
        plane[0].assign(size_t(w) * 16 * h * 16, 0);
        plane[1].assign(size_t(w) * 8 * h * 8, 0);
        plane[2].assign(size_t(w) * 8 * h * 8, 0);
    }
    uint8_t &at(int c, int x, int y) { return plane[c][size_t(y) * (c ? w * 8 : w * 16) + x]; }
};

std::mt19937 rng;
std::mt19937 illegal_rng;  // own stream, so the other draws stay as they were

// Mode coverage: [0] 4x4, [1] 8x8, [2] 16x16, [3] chroma
long g_mode_hits[4][9] = {};
long g_subst_hits      = 0;
long g_mixed_hits      = 0;
long g_illegal_hits    = 0;
long g_right_only_hits = 0;
int rnd(int n) { return std::uniform_int_distribution<int>(0, n - 1)(rng); }
int rnd_range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
int rnd_illegal(int n) { return std::uniform_int_distribution<int>(0, n - 1)(illegal_rng); }
int clip1(int v) { return v < 0 ? 0 : v > 255 ? 255 : v; }

// Luma 4x4 block in the standard's order to position in samples
int blk_x(int b) { return ((b >> 2) & 1) * 8 + (b & 1) * 4; }
int blk_y(int b) { return ((b >> 3) & 1) * 8 + ((b >> 1) & 1) * 4; }
int blk_of(int x, int y) { return (y / 8) * 8 + (x / 8) * 4 + ((y / 4) & 1) * 2 + ((x / 4) & 1); }

// ============================================================================
// Neighbour availability (ITU-T H.264, clauses 6.4.11 and 6.4.12)
// ============================================================================
// Picture row of row y of a macroblock, y = -1 included. In an MBAFF frame the
// neighbours of table 6-4 are the samples beside and above in the frame,
// within the macroblock's own field for a field macroblock.
int pic_row(const Frame &f, const Mb &mb, int c, int y) {
    int n = c ? 8 : 16;
    if (!f.mbaff) return mb.y * n + y;
    int base = (mb.y >> 1) * 2 * n;
    return mb.field ? base + mb.bottom + 2 * y : base + mb.bottom * n + y;
}

// Left sample of row y: the left pair's top or bottom macroblock holds it
bool left_avail(const Frame &f, const Mb &mb, int c, int y) {
    int n = c ? 8 : 16;
    if (!f.mbaff) return mb.a;
    int  r   = pic_row(f, mb, c, y) - (mb.y >> 1) * 2 * n;
    bool bot = mb.a_field ? (r & 1) != 0 : r >= n;
    return bot ? mb.a_bot : mb.a;
}

// A sample inside the current macroblock is available once the block holding
// it has been decoded.
bool luma_avail(const Frame &f, const Mb &mb, int xn, int yn, int cur_blk, bool size8) {
    if (xn < 0 && yn < 0) return mb.d;
    if (xn < 0) return yn < 16 && left_avail(f, mb, 0, yn);
    if (yn < 0) return xn < 16 ? mb.b : mb.c;
    if (xn > 15 || yn > 15) return false;
    int n = blk_of(xn, yn);
    return size8 ? (n / 4) < (cur_blk / 4) : n < cur_blk;
}

// ============================================================================
// Intra NxN prediction (clauses 8.3.1.2 and 8.3.2.2)
// ============================================================================
// A sample that is not available reads as 128, for the illegal modes that
// a damaged stream can carry.
struct Nbr {
    int  top[16] = {128, 128, 128, 128, 128, 128, 128, 128, 128, 128, 128, 128, 128, 128, 128, 128};
    int  left[8] = {128, 128, 128, 128, 128, 128, 128, 128};
    int  corner  = 128;
    bool top_ok = false, right_ok = false, left_ok = false, corner_ok = false;
};

// An 8x8 block without its top row keeps its whole top line, top-right
// included, at 128.
void filter8(Nbr &p) {
    Nbr f = p;
    if (p.top_ok) {
        f.top[0] = p.corner_ok ? (p.corner + 2 * p.top[0] + p.top[1] + 2) >> 2
                               : (3 * p.top[0] + p.top[1] + 2) >> 2;
        for (int x = 1; x < 15; ++x) f.top[x] = (p.top[x - 1] + 2 * p.top[x] + p.top[x + 1] + 2) >> 2;
        f.top[15] = (p.top[14] + 3 * p.top[15] + 2) >> 2;
    } else {
        std::fill(f.top, f.top + 16, 128);
    }
    if (p.corner_ok) {
        if (!p.top_ok || !p.left_ok) {
            if (p.top_ok)
                f.corner = (3 * p.corner + p.top[0] + 2) >> 2;
            else if (p.left_ok)
                f.corner = (3 * p.corner + p.left[0] + 2) >> 2;
            else
                f.corner = p.corner;
        } else {
            f.corner = (p.top[0] + 2 * p.corner + p.left[0] + 2) >> 2;
        }
    }
    if (p.left_ok) {
        f.left[0] = p.corner_ok ? (p.corner + 2 * p.left[0] + p.left[1] + 2) >> 2
                                : (3 * p.left[0] + p.left[1] + 2) >> 2;
        for (int y = 1; y < 7; ++y) f.left[y] = (p.left[y - 1] + 2 * p.left[y] + p.left[y + 1] + 2) >> 2;
        f.left[7] = (p.left[6] + 3 * p.left[7] + 2) >> 2;
    }
    p = f;
}

void pred_nxn(const Nbr &p, int n, int mode, int out[8][8]) {
    auto T = [&](int x) { return x < 0 ? p.corner : p.top[x]; };
    auto L = [&](int y) { return y < 0 ? p.corner : p.left[y]; };
    int  dc = 128;
    {
        int st = 0, sl = 0;
        for (int k = 0; k < n; ++k) {
            st += p.top[k];
            sl += p.left[k];
        }
        int sh = n == 4 ? 2 : 3;
        if (p.top_ok && p.left_ok)
            dc = (st + sl + n) >> (sh + 1);
        else if (p.left_ok)
            dc = (sl + n / 2) >> sh;
        else if (p.top_ok)
            dc = (st + n / 2) >> sh;
    }
    for (int y = 0; y < n; ++y) {
        for (int x = 0; x < n; ++x) {
            int v = 0;
            switch (mode) {
            case 0: v = T(x); break;
            case 1: v = L(y); break;
            case 2: v = dc; break;
            case 3:
                v = (x == n - 1 && y == n - 1) ? (T(2 * n - 2) + 3 * T(2 * n - 1) + 2) >> 2
                                               : (T(x + y) + 2 * T(x + y + 1) + T(x + y + 2) + 2) >> 2;
                break;
            case 4:
                if (x > y)
                    v = (T(x - y - 2) + 2 * T(x - y - 1) + T(x - y) + 2) >> 2;
                else if (x < y)
                    v = (L(y - x - 2) + 2 * L(y - x - 1) + L(y - x) + 2) >> 2;
                else
                    v = (T(0) + 2 * T(-1) + L(0) + 2) >> 2;
                break;
            case 5: {
                int z = 2 * x - y;
                if (z >= 0 && z % 2 == 0)
                    v = (T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 1) >> 1;
                else if (z > 0)
                    v = (T(x - (y >> 1) - 2) + 2 * T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 2) >> 2;
                else if (z == -1)
                    v = (L(0) + 2 * L(-1) + T(0) + 2) >> 2;
                else if (n == 4)
                    v = (L(y - 1) + 2 * L(y - 2) + L(y - 3) + 2) >> 2;
                else
                    v = (L(y - 2 * x - 1) + 2 * L(y - 2 * x - 2) + L(y - 2 * x - 3) + 2) >> 2;
                break;
            }
            case 6: {
                int z = 2 * y - x;
                if (z >= 0 && z % 2 == 0)
                    v = (L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 1) >> 1;
                else if (z > 0)
                    v = (L(y - (x >> 1) - 2) + 2 * L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 2) >> 2;
                else if (z == -1)
                    v = (L(0) + 2 * L(-1) + T(0) + 2) >> 2;
                else if (n == 4)
                    v = (T(x - 1) + 2 * T(x - 2) + T(x - 3) + 2) >> 2;
                else
                    v = (T(x - 2 * y - 1) + 2 * T(x - 2 * y - 2) + T(x - 2 * y - 3) + 2) >> 2;
                break;
            }
            case 7:
                if (y % 2 == 0)
                    v = (T(x + (y >> 1)) + T(x + (y >> 1) + 1) + 1) >> 1;
                else
                    v = (T(x + (y >> 1)) + 2 * T(x + (y >> 1) + 1) + T(x + (y >> 1) + 2) + 2) >> 2;
                break;
            default: {
                int z = x + 2 * y;
                if (z < 2 * n - 3 && z % 2 == 0)
                    v = (L(y + (x >> 1)) + L(y + (x >> 1) + 1) + 1) >> 1;
                else if (z < 2 * n - 3)
                    v = (L(y + (x >> 1)) + 2 * L(y + (x >> 1) + 1) + L(y + (x >> 1) + 2) + 2) >> 2;
                else if (z == 2 * n - 3)
                    v = (L(n - 2) + 3 * L(n - 1) + 2) >> 2;
                else
                    v = L(n - 1);
                break;
            }
            }
            out[y][x] = v;
        }
    }
}

// Modes whose samples are all available
bool nxn_legal(const Nbr &p, int mode) {
    switch (mode) {
    case 0: case 3: case 7: return p.top_ok;
    case 1: case 8: return p.left_ok;
    case 2: return true;
    default: return p.top_ok && p.left_ok && p.corner_ok;
    }
}

// ============================================================================
// Intra 16x16 and chroma prediction (clauses 8.3.3 and 8.3.4)
// ============================================================================
struct MbNbr {
    int  top[16] = {}, left[16] = {}, corner = 0;
    bool top_ok = false, left_ok[2] = {false, false};
};

int plane_pred(const MbNbr &p, int n, int x, int y) {
    int h = 0, v = 0, half = n / 2;
    for (int k = 0; k < half; ++k) {
        int tl = (half - 2 - k) < 0 ? p.corner : p.top[half - 2 - k];
        int ll = (half - 2 - k) < 0 ? p.corner : p.left[half - 2 - k];
        h += (k + 1) * (p.top[half + k] - tl);
        v += (k + 1) * (p.left[half + k] - ll);
    }
    int a = 16 * (p.left[n - 1] + p.top[n - 1]);
    int b = n == 16 ? (5 * h + 32) >> 6 : (34 * h + 32) >> 6;
    int c = n == 16 ? (5 * v + 32) >> 6 : (34 * v + 32) >> 6;
    int o = half - 1;
    return clip1((a + b * (x - o) + c * (y - o) + 16) >> 5);
}

int pred_16x16(const MbNbr &p, const Mb &mb, int x, int y) {
    switch (mb.i16) {
    case 0: return p.top[x];
    case 1: return p.left[y];
    case 2: {
        int st = 0, sl = 0;
        for (int k = 0; k < 16; ++k) {
            st += p.top[k];
            sl += p.left[k];
        }
        bool a = p.left_ok[0] && p.left_ok[1];
        if (a && p.top_ok) return (st + sl + 16) >> 5;
        if (a) return (sl + 8) >> 4;
        if (p.top_ok) return (st + 8) >> 4;
        return 128;
    }
    default: return plane_pred(p, 16, x, y);
    }
}

int pred_chroma(const MbNbr &p, const Mb &mb, int x, int y) {
    switch (mb.cmode) {
    case 0: {
        int xo = x & 4, yo = y & 4, st = 0, sl = 0;
        for (int k = 0; k < 4; ++k) {
            st += p.top[xo + k];
            sl += p.left[yo + k];
        }
        bool a = p.left_ok[yo / 4], b = p.top_ok;
        if ((xo == 0 && yo == 0) || (xo > 0 && yo > 0)) {
            if (a && b) return (st + sl + 4) >> 3;
            if (a) return (sl + 2) >> 2;
            if (b) return (st + 2) >> 2;
        } else if (xo > 0) {
            if (b) return (st + 2) >> 2;
            if (a) return (sl + 2) >> 2;
        } else {
            if (a) return (sl + 2) >> 2;
            if (b) return (st + 2) >> 2;
        }
        return 128;
    }
    case 1: return p.left[y];
    case 2: return p.top[x];
    default: return plane_pred(p, 8, x, y);
    }
}

// ============================================================================
// Macroblock generation and reconstruction
// ============================================================================
void random_residual(Mb &mb, int blk) {
    int kind     = rnd(5);
    mb.coded[blk] = kind != 0;
    for (int k = 0; k < 16; ++k) {
        int v = 0;
        if (kind == 1) v = rnd_range(-8, 8);
        if (kind == 2) v = rnd_range(-160, 160);
        if (kind == 3) v = rnd_range(-300, 300);
        if (kind == 4) v = rnd(8) == 0 ? rnd_range(-32768, 32767) : rnd_range(-40, 40);
        mb.res[blk][k] = int16_t(v);
    }
    if (kind != 0) {
        bool any = false;
        for (int k = 0; k < 16; ++k) any |= mb.res[blk][k] != 0;
        if (!any) mb.res[blk][rnd(16)] = 1;
    }
}

void gather_nxn(Frame &f, const Mb &mb, int blk, bool size8, Nbr &p) {
    int n  = size8 ? 8 : 4;
    int x0 = blk_x(blk), y0 = blk_y(blk);
    auto s = [&](int xn, int yn) { return f.at(0, mb.x * 16 + xn, pic_row(f, mb, 0, yn)); };
    p.top_ok    = luma_avail(f, mb, x0, y0 - 1, blk, size8);
    p.right_ok  = luma_avail(f, mb, x0 + n, y0 - 1, blk, size8);
    p.left_ok   = true;
    for (int k = 0; k < n; ++k) p.left_ok = p.left_ok && luma_avail(f, mb, x0 - 1, y0 + k, blk, size8);
    p.corner_ok = luma_avail(f, mb, x0 - 1, y0 - 1, blk, size8);
    for (int k = 0; k < n; ++k) {
        if (p.top_ok) p.top[k] = s(x0 + k, y0 - 1);
        if (p.right_ok) p.top[n + k] = s(x0 + n + k, y0 - 1);
        if (p.left_ok) p.left[k] = s(x0 - 1, y0 + k);
    }
    if (p.corner_ok) p.corner = s(x0 - 1, y0 - 1);
    if (p.top_ok && !p.right_ok)
        for (int k = 0; k < n; ++k) p.top[n + k] = p.top[n - 1];
    if (size8) filter8(p);
}

void store_block(Frame &f, Mb &mb, int blk, const int pred[4][4]) {
    int c  = blk < 16 ? 0 : (blk < 20 ? 1 : 2);
    int x0 = c == 0 ? blk_x(blk) : (blk & 1) * 4;
    int y0 = c == 0 ? blk_y(blk) : ((blk >> 1) & 1) * 4;
    int mx = mb.x * (c ? 8 : 16);
    for (int j = 0; j < 4; ++j) {
        for (int i = 0; i < 4; ++i) {
            int r   = mb.resid ? mb.res[blk][j * 4 + i] : 0;
            int v   = mb.cls == I_PCM ? r : clip1(pred[j][i] + r);
            mb.expect[blk][j * 4 + i] = uint8_t(v);
            f.at(c, mx + x0 + i, pic_row(f, mb, c, y0 + j)) = uint8_t(v);
        }
    }
}

// In an MBAFF frame y is the macroblock row, 2 x pair row + bottom, and the
// left pair's field mode is given.
void make_mb(Frame &f, Mb &mb, int x, int y, int addr, bool field = false, bool left_field = false) {
    bool top_row   = f.mbaff ? y < 2 : y == 0;
    bool frame_bot = f.mbaff && !field && (y & 1);
    mb             = Mb();
    mb.addr        = addr;
    mb.x           = x;
    mb.y           = y;
    mb.field       = f.mbaff && field;
    mb.bottom      = f.mbaff && (y & 1);
    mb.a_field     = f.mbaff && x > 0 && left_field;
    mb.a           = x > 0 && rnd(6) != 0;
    mb.a_bot       = f.mbaff ? x > 0 && rnd(6) != 0 : mb.a;
    mb.b           = (frame_bot || !top_row) && rnd(6) != 0;
    mb.c           = !frame_bot && !top_row && x < f.w - 1 && rnd(6) != 0;
    mb.d           = x > 0 && (frame_bot || !top_row) && rnd(6) != 0;

    int pick = rnd(20);
    if (pick < 6) {
        mb.cls = I_NXN;
        mb.t8  = false;
    } else if (pick < 11) {
        mb.cls = I_NXN;
        mb.t8  = true;
    } else if (pick < 14) {
        mb.cls = I_16X16;
    } else if (pick < 15) {
        mb.cls = I_PCM;
    } else {
        static const int inter[4] = {P_SKIP, B_SKIP, INTER, CONCEAL};
        mb.cls = inter[rnd(4)];
        mb.t8  = rnd(2);
    }
    mb.intra = mb.cls <= I_PCM;
    mb.resid = mb.cls == I_PCM ? true : rnd(4) != 0;
    for (int k = 0; k < 16; ++k) mb.modes[k] = rnd(16);

    // Residual or samples
    for (int blk = 0; blk < 24; ++blk) {
        if (mb.cls == I_PCM) {
            mb.coded[blk] = true;
            for (int k = 0; k < 16; ++k) mb.res[blk][k] = int16_t(rnd(256));
        } else if (mb.resid) {
            random_residual(mb, blk);
        }
        if (!mb.intra)
            for (int k = 0; k < 16; ++k) mb.pred[blk][k] = uint8_t(rnd(256));
    }

    // Macroblock-level neighbours; each half of the left column is an edge
    MbNbr luma, chroma[2];
    luma.top_ok     = mb.b;
    luma.left_ok[0] = luma.left_ok[1] = true;
    for (int k = 0; k < 16; ++k) {
        luma.left_ok[0] = luma.left_ok[0] && left_avail(f, mb, 0, k);
        if (mb.b) luma.top[k] = f.at(0, x * 16 + k, pic_row(f, mb, 0, -1));
    }
    luma.left_ok[1] = luma.left_ok[0];
    for (int k = 0; k < 16; ++k)
        if (luma.left_ok[0]) luma.left[k] = f.at(0, x * 16 - 1, pic_row(f, mb, 0, k));
    if (mb.d) luma.corner = f.at(0, x * 16 - 1, pic_row(f, mb, 0, -1));
    for (int c = 0; c < 2; ++c) {
        chroma[c].top_ok = mb.b;
        for (int h = 0; h < 2; ++h) {
            chroma[c].left_ok[h] = true;
            for (int k = 4 * h; k < 4 * h + 4; ++k)
                chroma[c].left_ok[h] = chroma[c].left_ok[h] && left_avail(f, mb, 1, k);
        }
        for (int k = 0; k < 8; ++k) {
            if (mb.b) chroma[c].top[k] = f.at(1 + c, x * 8 + k, pic_row(f, mb, 1, -1));
            if (chroma[c].left_ok[k / 4]) chroma[c].left[k] = f.at(1 + c, x * 8 - 1, pic_row(f, mb, 1, k));
        }
        if (mb.d) chroma[c].corner = f.at(1 + c, x * 8 - 1, pic_row(f, mb, 1, -1));
    }
    bool left_all   = luma.left_ok[0];
    bool left_c_all = chroma[0].left_ok[0] && chroma[0].left_ok[1];
    g_mixed_hits += mb.intra && left_c_all != (chroma[0].left_ok[0] || chroma[0].left_ok[1]);

    if (mb.cls == I_16X16) {
        std::vector<int> ok = {2};
        if (mb.b) ok.push_back(0);
        if (left_all) ok.push_back(1);
        if (left_all && mb.b && mb.d) ok.push_back(3);
        mb.i16 = ok[rnd(int(ok.size()))];
    }
    if (mb.intra && mb.cls != I_PCM) {
        std::vector<int> ok = {0};
        if (left_c_all) ok.push_back(1);
        if (mb.b) ok.push_back(2);
        if (left_c_all && mb.b && mb.d) ok.push_back(3);
        mb.cmode = ok[rnd(int(ok.size()))];
        ++g_mode_hits[3][mb.cmode];
        if (mb.cls == I_16X16) ++g_mode_hits[2][mb.i16];
    } else {
        mb.i16   = rnd(4);
        mb.cmode = rnd(4);
    }

    // Luma in decoding order
    for (int blk = 0; blk < 16; ++blk) {
        int pred[4][4] = {};
        int x0 = blk_x(blk), y0 = blk_y(blk);
        if (mb.cls == I_NXN) {
            bool size8 = mb.t8;
            int  base  = size8 ? blk & ~3 : blk;
            int  full[8][8];
            Nbr  p;
            gather_nxn(f, mb, base, size8, p);
            if (!size8 || (blk & 3) == 0) {
                std::vector<int> ok;
                for (int m = 0; m < 9; ++m)
                    if (nxn_legal(p, m)) ok.push_back(m);
                mb.modes[base] = ok[rnd(int(ok.size()))];
                // Without the top row, an 8x8 block must not filter the
                // top-right samples into p[7, -1], which these modes read
                static const int kLastTopModes[5] = {0, 3, 4, 5, 7};
                bool right_only = size8 && !p.top_ok && p.right_ok;
                if (rnd_illegal(8) == 0) mb.modes[base] = rnd_illegal(9);
                if (right_only) mb.modes[base] = kLastTopModes[rnd_illegal(5)];
                bool illegal = !nxn_legal(p, mb.modes[base]);
                g_illegal_hits += illegal;
                g_right_only_hits += illegal && right_only;
            }
            pred_nxn(p, size8 ? 8 : 4, mb.modes[base], full);
            if (!size8 || (blk & 3) == 0) {
                ++g_mode_hits[size8 ? 1 : 0][mb.modes[base]];
                g_subst_hits += p.top_ok && !p.right_ok;
            }
            int ox = size8 ? x0 - blk_x(base) : 0, oy = size8 ? y0 - blk_y(base) : 0;
            for (int j = 0; j < 4; ++j)
                for (int i = 0; i < 4; ++i) pred[j][i] = full[oy + j][ox + i];
        } else if (mb.cls == I_16X16) {
            for (int j = 0; j < 4; ++j)
                for (int i = 0; i < 4; ++i) pred[j][i] = pred_16x16(luma, mb, x0 + i, y0 + j);
        } else if (!mb.intra) {
            for (int k = 0; k < 16; ++k) pred[k / 4][k % 4] = mb.pred[blk][k];
        }
        store_block(f, mb, blk, pred);
    }

    // Chroma
    for (int blk = 16; blk < 24; ++blk) {
        int pred[4][4] = {};
        int c = blk < 20 ? 0 : 1, x0 = (blk & 1) * 4, y0 = ((blk >> 1) & 1) * 4;
        for (int j = 0; j < 4; ++j) {
            for (int i = 0; i < 4; ++i) {
                if (!mb.intra)
                    pred[j][i] = mb.pred[blk][j * 4 + i];
                else if (mb.cls != I_PCM)
                    pred[j][i] = pred_chroma(chroma[c], mb, x0 + i, y0 + j);
            }
        }
        store_block(f, mb, blk, pred);
    }
}

// ============================================================================
// Port driving
// ============================================================================
struct ResidItem {
    int     addr, blk;
    bool    coded, pcm;
    int16_t res[16];
};
struct PredItem {
    int     addr, blk;
    uint8_t pix[16];
};
struct ReconItem {
    int       addr, blk;
    uint8_t   pix[16];
    const Mb *mb;
};

struct Stim {
    std::deque<const Mb *> info;
    std::deque<ResidItem>  resid;
    std::deque<PredItem>   pred;
    std::deque<ReconItem>  expect;
    void clear() {
        info.clear();
        resid.clear();
        pred.clear();
        expect.clear();
    }
    void add(const Mb &mb) {
        info.push_back(&mb);
        for (int blk = 0; blk < 24; ++blk) {
            if (mb.resid) {
                ResidItem r{mb.addr, blk, mb.coded[blk], mb.cls == I_PCM, {}};
                std::memcpy(r.res, mb.res[blk], sizeof r.res);
                resid.push_back(r);
            }
            if (!mb.intra) {
                PredItem p{mb.addr, blk, {}};
                std::memcpy(p.pix, mb.pred[blk], sizeof p.pix);
                pred.push_back(p);
            }
            ReconItem e{mb.addr, blk, {}, &mb};
            std::memcpy(e.pix, mb.expect[blk], sizeof e.pix);
            expect.push_back(e);
        }
    }
};

struct Picture {
    Frame           frame;
    std::vector<Mb> mbs;
};

class Bench {
  public:
    explicit Bench(VerilatedContext *ctx) : top(new Vtb_ipr(ctx)) {}

    std::unique_ptr<Vtb_ipr> top;
    uint64_t                 cycles = 0;
    long                     blocks = 0;
    int                      errors = 0;
    int                      stall_pct = 30;

    void drive(Stim &s) {
        // Inputs are held until accepted, as the handshake requires
        if (!top->info_valid && !s.info.empty() && rnd(100) >= stall_pct) {
            const Mb *mb          = s.info.front();
            top->info_valid       = 1;
            top->info_mb_addr     = mb->addr;
            top->info_mb_x        = mb->x;
            top->info_mb_y        = mb->y;
            top->info_field       = mb->field;
            top->info_bottom      = mb->bottom;
            top->info_mb_class    = mb->cls;
            top->info_intra       = mb->intra;
            top->info_transform_8x8 = mb->t8;
            uint64_t modes        = 0;
            for (int k = 0; k < 16; ++k) modes |= uint64_t(mb->modes[k] & 15) << (4 * k);
            top->info_intra_mode  = modes;
            top->info_i16_mode    = mb->i16;
            top->info_chroma_mode = mb->cmode;
            top->info_resid       = mb->resid;
            top->info_last        = mb->last;
            top->info_avail       = (mb->a ? 1 : 0) | (mb->b ? 2 : 0) | (mb->c ? 4 : 0) | (mb->d ? 8 : 0) |
                              (mb->a_bot ? 16 : 0) | (mb->a_field ? 32 : 0) | (mb->b_field ? 64 : 0);
        }
        if (!top->resid_valid && !s.resid.empty() && rnd(100) >= stall_pct) {
            const ResidItem &r = s.resid.front();
            top->resid_valid   = 1;
            top->resid_mb_addr = r.addr;
            top->resid_blk     = r.blk;
            top->resid_coded   = r.coded;
            top->resid_pcm     = r.pcm;
            for (int w = 0; w < 8; ++w)
                top->resid_res[w] = uint32_t(uint16_t(r.res[2 * w])) | (uint32_t(uint16_t(r.res[2 * w + 1])) << 16);
        }
        if (!top->pred_valid && !s.pred.empty() && rnd(100) >= stall_pct) {
            const PredItem &p = s.pred.front();
            top->pred_valid   = 1;
            top->pred_mb_addr = p.addr;
            top->pred_blk     = p.blk;
            for (int w = 0; w < 4; ++w) {
                uint32_t v = 0;
                for (int k = 0; k < 4; ++k) v |= uint32_t(p.pix[4 * w + k]) << (8 * k);
                top->pred_pix[w] = v;
            }
        }
        top->recon_ready = rnd(100) >= stall_pct;
    }

    void check_recon(Stim &s) {
        if (s.expect.empty()) {
            std::printf("ERROR: recon block with nothing expected (mb %d blk %d)\n", int(top->recon_mb_addr),
                        int(top->recon_blk));
            ++errors;
            return;
        }
        const ReconItem &e = s.expect.front();
        bool             ok = int(top->recon_mb_addr) == e.addr && int(top->recon_blk) == e.blk;
        for (int k = 0; k < 16; ++k) ok &= uint8_t(top->recon_pix[k / 4] >> (8 * (k % 4))) == e.pix[k];
        if (!ok) {
            if (errors < 10) {
                std::printf("ERROR: cycle %llu mb %d blk %d, expected mb %d blk %d\n  got ",
                            (unsigned long long)cycles, int(top->recon_mb_addr), int(top->recon_blk), e.addr, e.blk);
                for (int k = 0; k < 16; ++k) std::printf("%3d ", int(uint8_t(top->recon_pix[k / 4] >> (8 * (k % 4)))));
                std::printf("\n  exp ");
                for (int k = 0; k < 16; ++k) std::printf("%3d ", int(e.pix[k]));
                const Mb *m = e.mb;
                std::printf("\n  mb (%d,%d) class %d t8 %d resid %d avail a%d/%d b%d c%d d%d i16 %d chroma %d mode %d"
                            " field %d bottom %d left field %d\n",
                            m->x, m->y, m->cls, m->t8, m->resid, m->a, m->a_bot, m->b, m->c, m->d, m->i16, m->cmode,
                            m->modes[m->t8 ? e.blk & 12 : e.blk & 15], m->field, m->bottom, m->a_field);
            }
            ++errors;
        }
        s.expect.pop_front();
        ++blocks;
    }

    // One clock cycle; returns false when the simulation has stopped
    void step(Stim &s, bool check) {
        top->clk = 0;
        top->eval();
        drive(s);
        top->eval();
        bool info_fire  = top->info_valid && top->info_ready;
        bool resid_fire = top->resid_valid && top->resid_ready;
        bool pred_fire  = top->pred_valid && top->pred_ready;
        bool recon_fire = top->recon_valid && top->recon_ready && top->rst_n;
        if (recon_fire && check) check_recon(s);
        top->clk = 1;
        top->eval();
        ++cycles;
        if (info_fire) {
            s.info.pop_front();
            top->info_valid = 0;
        }
        if (resid_fire) {
            s.resid.pop_front();
            top->resid_valid = 0;
        }
        if (pred_fire) {
            s.pred.pop_front();
            top->pred_valid = 0;
        }
    }

    void reset(Stim &s, int cycles_low) {
        top->rst_n       = 0;
        top->info_valid  = 0;
        top->resid_valid = 0;
        top->pred_valid  = 0;
        for (int k = 0; k < cycles_low; ++k) step(s, false);
        top->rst_n = 1;
    }
};

// ============================================================================
// Reference model traces
// ============================================================================
// Macroblock records, residuals, inter predictions and the samples before
// deblocking of every picture come from the reference model's trace. The
// intra availability is derived here as ids_mbp derives it, from slices,
// pair field modes and, under constrained intra prediction, intra flags.
struct TraceMb {
    bool seen = false, conceal = false, intra = false, field = false, t8 = false;
    int  slice = -1, cls = INTER, i16 = 0, cmode = 0;
    int  modes[16] = {};
    int  pred[24][16] = {}, res[24][16] = {}, rec[24][16] = {};
};

struct TracePicture {
    std::vector<TraceMb> mbs;
};

int trace_class(const std::string &kind) {
    if (kind == "I_NxN") return I_NXN;
    if (kind == "I_16x16") return I_16X16;
    if (kind == "I_PCM") return I_PCM;
    if (kind == "P_Skip") return P_SKIP;
    if (kind == "B_Skip") return B_SKIP;
    return INTER;
}

int trace_blk(int plane, int b) { return plane == 0 ? b : 16 + (plane - 1) * 4 + b; }

std::string field_of(const std::string &line, const char *key) {
    std::string k = std::string(" ") + key + "=";
    size_t      p = line.find(k);
    if (p == std::string::npos) return "";
    p += k.size();
    return line.substr(p, line.find(' ', p) - p);
}

bool read_trace(const char *path, int num_mbs, bool &mbaff, std::vector<TracePicture> &pics) {
    std::ifstream in(path);
    if (!in) return false;
    std::string line;
    TracePicture pic;
    pic.mbs.resize(size_t(num_mbs));
    auto at = [&](int addr) -> TraceMb * { return addr >= 0 && addr < num_mbs ? &pic.mbs[size_t(addr)] : nullptr; };
    while (std::getline(in, line)) {
        std::istringstream ls(line);
        std::string        tag;
        int                addr = -1;
        ls >> tag;
        if (tag == "MBAFF") {
            mbaff = true;
        } else if (tag == "MB") {
            ls >> addr;
            TraceMb *m = at(addr);
            if (!m) return false;
            m->seen  = true;
            m->slice = std::stoi(field_of(line, "slice"));
            m->cls   = trace_class(field_of(line, "type"));
            m->intra = m->cls <= I_PCM;
            m->t8    = field_of(line, "t8x8") == "1";
            m->i16   = std::stoi(field_of(line, "i16_mode"));
            m->cmode = std::stoi(field_of(line, "chroma_mode"));
        } else if (tag == "MBS") {
            ls >> addr;
            TraceMb    *m     = at(addr);
            std::string modes = field_of(line, "ipred");
            if (!m) return false;
            for (int k = 0; k < 16 && !modes.empty(); ++k) {
                size_t used = 0;
                m->modes[k] = std::stoi(modes, &used);
                modes       = used < modes.size() ? modes.substr(used + 1) : "";
            }
        } else if (tag == "PAIR") {
            ls >> addr;
            TraceMb *m = at(addr);
            if (!m) return false;
            m->field = field_of(line, "field") == "1";
        } else if (tag == "CONCEAL") {
            ls >> addr;
            TraceMb *m = at(addr);
            if (!m) return false;
            m->seen    = true;
            m->conceal = true;
        } else if (tag == "PRED" || tag == "RES" || tag == "REC") {
            int plane = 0, b = 0;
            ls >> addr >> plane >> b;
            TraceMb *m = at(addr);
            if (!m || plane < 0 || plane > 2 || b < 0 || b > 15) return false;
            int *dst = (tag == "PRED") ? m->pred[trace_blk(plane, b)]
                       : (tag == "RES") ? m->res[trace_blk(plane, b)]
                                        : m->rec[trace_blk(plane, b)];
            for (int k = 0; k < 16; ++k)
                if (!(ls >> dst[k])) return false;
        } else if (tag == "PIC") {
            pics.push_back(pic);
            pic = TracePicture();
            pic.mbs.resize(size_t(num_mbs));
        }
    }
    return !pics.empty();
}

// Macroblock records of one traced picture in decoding order
void trace_mbs(const TracePicture &tp, int w, bool mbaff, bool constrained, std::vector<Mb> &out) {
    int  n = int(tp.mbs.size());
    auto usable = [&](int addr, int cur) {
        return addr >= 0 && tp.mbs[size_t(addr)].slice == tp.mbs[size_t(cur)].slice;
    };
    auto intra_ok = [&](int addr) { return addr >= 0 && (!constrained || tp.mbs[size_t(addr)].intra); };
    out.assign(size_t(n), Mb());
    for (int addr = 0; addr < n; ++addr) {
        const TraceMb &t  = tp.mbs[size_t(addr)];
        Mb            &mb = out[size_t(addr)];
        mb.addr           = addr;
        if (!mbaff) {
            int x = addr % w, y = addr / w;
            mb.x  = x;
            mb.y  = y;
            int a = x > 0 ? addr - 1 : -1, b = y > 0 ? addr - w : -1;
            int c = (y > 0 && x < w - 1) ? addr - w + 1 : -1, d = (x > 0 && y > 0) ? addr - w - 1 : -1;
            mb.a = mb.a_bot = usable(a, addr) && intra_ok(a);
            mb.b            = usable(b, addr) && intra_ok(b);
            mb.c            = usable(c, addr) && intra_ok(c);
            mb.d            = usable(d, addr) && intra_ok(d);
        } else {
            int  pair = addr / 2, px = pair % w, py = pair / w;
            bool top = (addr & 1) == 0, fld = tp.mbs[size_t(addr)].field;
            auto pair_at = [&](int dx, int dy) {
                int x = px + dx, y = py + dy;
                if (x < 0 || x >= w || y < 0) return -1;
                int p = 2 * (y * w + x);
                return usable(p, addr) ? p : -1;
            };
            int  pa = pair_at(-1, 0), pb = pair_at(0, -1), pc = pair_at(1, -1), pd = pair_at(-1, -1);
            // Table 6-4: the macroblock of the pair above that holds row -1
            auto above = [&](int p) {
                if (p < 0) return -1;
                if (fld && top && tp.mbs[size_t(p)].field) return p;
                return p + 1;
            };
            mb.x       = px;
            mb.y       = 2 * py + (addr & 1);
            mb.field   = fld;
            mb.bottom  = !top;
            mb.a       = pa >= 0 && intra_ok(pa);
            mb.a_bot   = pa >= 0 && intra_ok(pa + 1);
            mb.a_field = pa >= 0 && tp.mbs[size_t(pa)].field;
            mb.b_field = pb >= 0 && tp.mbs[size_t(pb)].field;
            if (!fld && !top) {
                int d = pa < 0 ? -1 : (tp.mbs[size_t(pa)].field ? pa + 1 : pa);
                mb.b  = intra_ok(addr - 1);
                mb.c  = false;
                mb.d  = intra_ok(d);
            } else {
                mb.b = intra_ok(above(pb));
                mb.c = intra_ok(above(pc));
                mb.d = intra_ok(above(pd));
            }
        }
        mb.cls   = t.conceal ? CONCEAL : t.cls;
        mb.intra = !t.conceal && t.intra;
        mb.t8    = t.t8;
        mb.i16   = t.i16;
        mb.cmode = t.cmode;
        mb.last  = addr == n - 1;
        for (int k = 0; k < 16; ++k) mb.modes[k] = t.modes[k] & 15;
        for (int blk = 0; blk < 24; ++blk) {
            for (int k = 0; k < 16; ++k) {
                int res = t.conceal ? 0 : t.res[blk][k];
                if (mb.cls == I_PCM) res = t.pred[blk][k];
                mb.res[blk][k]    = int16_t(res);
                mb.pred[blk][k]   = uint8_t(t.conceal ? t.rec[blk][k] : t.pred[blk][k]);
                mb.expect[blk][k] = uint8_t(t.rec[blk][k]);
                mb.coded[blk]     = mb.coded[blk] || res != 0 || mb.cls == I_PCM;
            }
            mb.resid = mb.resid || mb.coded[blk];
        }
    }
}

}  // namespace

// ============================================================================
// Trace sequence
// ============================================================================
int run_trace(VerilatedContext *ctx, const char *path, int w, int h, bool constrained) {
    bool                      mbaff = false;
    std::vector<TracePicture> traced;
    if (w <= 0 || h <= 0 || !read_trace(path, w * h, mbaff, traced)) {
        std::printf("ERROR: cannot read trace %s for %dx%d MBs\nFAIL\n", path, w, h);
        return 1;
    }
    std::vector<std::vector<Mb>> pics(traced.size());
    long                         field_mbs = 0, intra_mbs = 0, mixed_left = 0;
    for (size_t p = 0; p < traced.size(); ++p) {
        for (auto &t : traced[p].mbs) {
            if (!t.seen) {
                std::printf("ERROR: picture %zu has macroblocks missing from the trace\nFAIL\n", p);
                return 1;
            }
        }
        trace_mbs(traced[p], w, mbaff, constrained, pics[p]);
        for (auto &mb : pics[p]) {
            field_mbs += mb.field;
            intra_mbs += mb.intra;
            mixed_left += mb.intra && mb.a != mb.a_bot;
        }
    }

    Bench bench(ctx);
    Stim  stim;
    long  total_mbs = 0;
    bench.top->mbaff = mbaff;
    bench.reset(stim, 4);
    for (size_t p = 0; p < pics.size(); ++p) {
        bench.stall_pct = (p % 2) ? 0 : 30;
        for (auto &mb : pics[p]) stim.add(mb);
        total_mbs += long(pics[p].size());
        uint64_t limit = bench.cycles + 400 * pics[p].size() + 1000;
        while (!stim.expect.empty() && bench.cycles < limit && !ctx->gotFinish()) bench.step(stim, true);
        if (!stim.expect.empty()) {
            std::printf("ERROR: picture %zu timed out with %zu blocks outstanding\n", p, stim.expect.size());
            ++bench.errors;
            break;
        }
    }
    for (int k = 0; k < 20; ++k) bench.step(stim, true);
    bench.top->final();
    if (bench.blocks != total_mbs * 24) {
        std::printf("ERROR: %ld blocks checked, %ld expected\n", bench.blocks, total_mbs * 24);
        ++bench.errors;
    }
    std::printf("reference trace: %s, %zu pictures, %ld macroblocks (%ld intra, %ld field, %ld intra beside a mixed "
                "pair), %ld blocks, %d errors\n",
                mbaff ? "MBAFF" : "frame", pics.size(), total_mbs, intra_mbs, field_mbs, mixed_left, bench.blocks,
                bench.errors);
    if (bench.errors || ctx->gotError()) {
        std::printf("FAIL\n");
        return 1;
    }
    std::printf("PASS\n");
    return 0;
}

// ============================================================================
// Test sequence
// ============================================================================
int main(int argc, char **argv) {
    auto ctx = std::make_unique<VerilatedContext>();
    ctx->commandArgs(argc, argv);
    ctx->assertOn(true);

    int         small = 0, width = 0, height = 0, constrained = 0;
    const char *trace = nullptr;
    for (int k = 1; k < argc; ++k) {
        if (!std::strcmp(argv[k], "+small")) small = 1;
        if (!std::strncmp(argv[k], "+trace=", 7)) trace = argv[k] + 7;
        if (!std::strncmp(argv[k], "+width=", 7)) width = std::atoi(argv[k] + 7);
        if (!std::strncmp(argv[k], "+height=", 8)) height = std::atoi(argv[k] + 8);
        if (!std::strncmp(argv[k], "+constrained=", 13)) constrained = std::atoi(argv[k] + 13);
    }
    rng.seed(small ? 0x1b5 : 0x2a7);
    illegal_rng.seed(small ? 0x3c1 : 0x4d3);
    if (trace) return run_trace(ctx.get(), trace, width, height, constrained != 0);
    int max_w = small ? 16 : 256;

    // Pictures of assorted sizes, the widest filling the line store
    std::vector<std::unique_ptr<Picture>> pics;
    int sizes[][2] = {{1, 3}, {2, 2}, {5, 4}, {max_w, 2}, {3, 6}, {7, 3}, {small ? 11 : 40, 4}, {4, 5}, {9, 3}};
    for (auto &sz : sizes) {
        auto pic = std::make_unique<Picture>();
        pic->frame.init(sz[0], sz[1]);
        pic->mbs.resize(size_t(sz[0]) * sz[1]);
        for (int y = 0; y < sz[1]; ++y)
            for (int x = 0; x < sz[0]; ++x) make_mb(pic->frame, pic->mbs[y * sz[0] + x], x, y, y * sz[0] + x);
        pic->mbs.back().last = true;
        pics.push_back(std::move(pic));
    }

    // MBAFF frames with random frame and field pairs; the sizes are in pairs
    int pair_sizes[][2] = {{1, 1}, {3, 2}, {max_w, 1}, {5, 3}, {small ? 9 : 24, 2}, {2, 4}};
    for (auto &sz : pair_sizes) {
        auto pic = std::make_unique<Picture>();
        pic->frame.init(sz[0], 2 * sz[1]);
        pic->frame.mbaff = true;
        pic->mbs.resize(size_t(sz[0]) * sz[1] * 2);
        std::vector<bool> field(size_t(sz[0]) * sz[1]);
        for (int py = 0; py < sz[1]; ++py) {
            for (int px = 0; px < sz[0]; ++px) {
                int pair     = py * sz[0] + px;
                field[pair]  = rnd(2) != 0;
                bool left_fd = px > 0 && field[pair - 1];
                for (int b = 0; b < 2; ++b)
                    make_mb(pic->frame, pic->mbs[2 * pair + b], px, 2 * py + b, 2 * pair + b, field[pair], left_fd);
            }
        }
        pic->mbs.back().last = true;
        pics.push_back(std::move(pic));
    }

    // Every prediction mode must have been drawn
    static const char *kind_name[4] = {"4x4", "8x8", "16x16", "chroma"};
    int                missing      = 0;
    for (int kind = 0; kind < 4; ++kind) {
        std::printf("modes %-6s:", kind_name[kind]);
        for (int m = 0; m < (kind < 2 ? 9 : 4); ++m) {
            std::printf(" %ld", g_mode_hits[kind][m]);
            missing += g_mode_hits[kind][m] == 0;
        }
        std::printf("\n");
    }
    std::printf("top-right substitutions: %ld, intra beside a mixed MBAFF pair: %ld\n", g_subst_hits, g_mixed_hits);
    std::printf("illegal NxN modes: %ld, of them 8x8 with top-right but no top: %ld\n", g_illegal_hits,
                g_right_only_hits);
    if (g_mixed_hits == 0) ++missing;
    if (g_right_only_hits == 0) ++missing;
    if (missing) std::printf("ERROR: %d prediction modes or neighbour cases never drawn\n", missing);

    Bench bench(ctx.get());
    bench.errors = missing;
    Stim  stim;
    int   total_mbs = 0;

    // Traffic cut by a reset part-way through the first picture
    bench.reset(stim, 4);
    stim.add(pics[2]->mbs[0]);
    stim.add(pics[2]->mbs[1]);
    stim.add(pics[2]->mbs[2]);
    for (int k = 0; k < 70; ++k) bench.step(stim, false);
    stim.clear();
    bench.reset(stim, 3);

    // Every picture back to back, with and without stalls
    for (size_t p = 0; p < pics.size(); ++p) {
        // The picture context changes only between pictures
        if (bench.top->mbaff != pics[p]->frame.mbaff) {
            for (int k = 0; k < 20; ++k) bench.step(stim, true);
            bench.top->mbaff = pics[p]->frame.mbaff;
        }
        bench.stall_pct = (p % 3 == 2) ? 0 : 30;
        for (auto &mb : pics[p]->mbs) stim.add(mb);
        total_mbs += int(pics[p]->mbs.size());
        uint64_t start = bench.cycles;
        uint64_t limit = bench.cycles + 400 * pics[p]->mbs.size() + 1000;
        while ((!stim.expect.empty()) && bench.cycles < limit && !ctx->gotFinish()) bench.step(stim, true);
        if (!stim.expect.empty()) {
            std::printf("ERROR: picture %zu timed out with %zu blocks outstanding\n", p, stim.expect.size());
            ++bench.errors;
            break;
        }
        std::printf("picture %zu: %dx%d MBs%s, stalls %d%%, %.1f cycles per MB\n", p, pics[p]->frame.w,
                    pics[p]->frame.h, pics[p]->frame.mbaff ? " MBAFF" : "", bench.stall_pct,
                    double(bench.cycles - start) / double(pics[p]->mbs.size()));
    }
    for (int k = 0; k < 20; ++k) bench.step(stim, true);

    bench.top->final();
    long want = long(total_mbs) * 24;
    if (bench.blocks != want) {
        std::printf("ERROR: %ld blocks checked, %ld expected\n", bench.blocks, want);
        ++bench.errors;
    }
    std::printf("tb_ipr %s: %d macroblocks, %ld blocks, %llu cycles, %d errors\n", small ? "small" : "large",
                total_mbs, bench.blocks, (unsigned long long)bench.cycles, bench.errors);
    if (bench.errors || ctx->gotError()) {
        std::printf("FAIL\n");
        return 1;
    }
    std::printf("PASS\n");
    return 0;
}
