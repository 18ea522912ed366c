// ============================================================================
// tb_itq.cpp : ids_itq against a transform model written from the standard
// ============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <deque>
#include <fstream>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_itq_top.h"
#include "ids_model_api.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Reference: ITU-T H.264 clauses 8.5.6 to 8.5.14 with the project's rule that
// every value bounded by the transform clauses saturates to 16 bits
// ----------------------------------------------------------------------------
// Table 8-13, scan index to (row i, column j)
const int kZigzag4[16][2] = {{0, 0}, {0, 1}, {1, 0}, {2, 0}, {1, 1}, {0, 2}, {0, 3}, {1, 2},
                             {2, 1}, {3, 0}, {3, 1}, {2, 2}, {1, 3}, {2, 3}, {3, 2}, {3, 3}};
const int kField4[16][2]  = {{0, 0}, {1, 0}, {0, 1}, {2, 0}, {3, 0}, {1, 1}, {2, 1}, {3, 1},
                             {0, 2}, {1, 2}, {2, 2}, {3, 2}, {0, 3}, {1, 3}, {2, 3}, {3, 3}};

// Table 8-14 field scan, x + 8 * y
const int kField8[64] = {
    0 + 0 * 8, 0 + 1 * 8, 0 + 2 * 8, 1 + 0 * 8, 1 + 1 * 8, 0 + 3 * 8, 0 + 4 * 8, 1 + 2 * 8,
    2 + 0 * 8, 1 + 3 * 8, 0 + 5 * 8, 0 + 6 * 8, 0 + 7 * 8, 1 + 4 * 8, 2 + 1 * 8, 3 + 0 * 8,
    2 + 2 * 8, 1 + 5 * 8, 1 + 6 * 8, 1 + 7 * 8, 2 + 3 * 8, 3 + 1 * 8, 4 + 0 * 8, 3 + 2 * 8,
    2 + 4 * 8, 2 + 5 * 8, 2 + 6 * 8, 2 + 7 * 8, 3 + 3 * 8, 4 + 1 * 8, 5 + 0 * 8, 4 + 2 * 8,
    3 + 4 * 8, 3 + 5 * 8, 3 + 6 * 8, 3 + 7 * 8, 4 + 3 * 8, 5 + 1 * 8, 6 + 0 * 8, 5 + 2 * 8,
    4 + 4 * 8, 4 + 5 * 8, 4 + 6 * 8, 4 + 7 * 8, 5 + 3 * 8, 6 + 1 * 8, 6 + 2 * 8, 5 + 4 * 8,
    5 + 5 * 8, 5 + 6 * 8, 5 + 7 * 8, 6 + 3 * 8, 7 + 0 * 8, 7 + 1 * 8, 6 + 4 * 8, 6 + 5 * 8,
    6 + 6 * 8, 6 + 7 * 8, 7 + 2 * 8, 7 + 3 * 8, 7 + 4 * 8, 7 + 5 * 8, 7 + 6 * 8, 7 + 7 * 8};

int g_zigzag8[64];  // x + 8 * y, built by walking the anti-diagonals

void build_zigzag8() {
    int n = 0;
    for (int s = 0; s < 15; ++s) {
        for (int k = 0; k < 8; ++k) {
            int x = (s % 2 == 0) ? k : s - k;
            int y = s - x;
            if (x < 0 || y < 0 || x > 7 || y > 7) continue;
            g_zigzag8[n++] = x + 8 * y;
        }
    }
}

// Clause 8.5.9
const int kNorm4[6][3] = {{10, 16, 13}, {11, 18, 14}, {13, 20, 16},
                          {14, 23, 18}, {16, 25, 20}, {18, 29, 23}};
const int kNorm8[6][6] = {{20, 18, 32, 19, 25, 24}, {22, 19, 35, 21, 28, 26},
                          {26, 23, 42, 24, 33, 31}, {28, 25, 45, 26, 35, 33},
                          {32, 28, 51, 30, 40, 38}, {36, 32, 58, 34, 46, 43}};

int norm4(int m, int i, int j) {
    if (i % 2 == 0 && j % 2 == 0) return kNorm4[m][0];
    if (i % 2 == 1 && j % 2 == 1) return kNorm4[m][1];
    return kNorm4[m][2];
}

int norm8(int m, int i, int j) {
    if (i % 4 == 0 && j % 4 == 0) return kNorm8[m][0];
    if (i % 2 == 1 && j % 2 == 1) return kNorm8[m][1];
    if (i % 4 == 2 && j % 4 == 2) return kNorm8[m][2];
    if ((i % 4 == 0 && j % 2 == 1) || (i % 2 == 1 && j % 4 == 0)) return kNorm8[m][3];
    if ((i % 4 == 0 && j % 4 == 2) || (i % 4 == 2 && j % 4 == 0)) return kNorm8[m][4];
    return kNorm8[m][5];
}

struct Scaling {
    int w4[6][16];  // raster, lists Intra Y, Cb, Cr, Inter Y, Cb, Cr
    int w8[2][64];  // raster, Intra Y, Inter Y
};

struct Sat {
    bool over = false;
    int64_t operator()(int64_t v) {
        if (v > 32767) {
            over = true;
            return 32767;
        }
        if (v < -32768) {
            over = true;
            return -32768;
        }
        return v;
    }
};

int64_t rshift(int64_t v, int n) { return v >> n; }  // arithmetic on this host

void idct4(int64_t d[4][4], int out[4][4], Sat &sat) {
    int64_t f[4][4], h[4][4];
    for (int i = 0; i < 4; ++i) {
        int64_t e0 = sat(d[i][0] + d[i][2]);
        int64_t e1 = sat(d[i][0] - d[i][2]);
        int64_t e2 = sat(rshift(d[i][1], 1) - d[i][3]);
        int64_t e3 = sat(d[i][1] + rshift(d[i][3], 1));
        f[i][0]    = sat(e0 + e3);
        f[i][1]    = sat(e1 + e2);
        f[i][2]    = sat(e1 - e2);
        f[i][3]    = sat(e0 - e3);
    }
    for (int j = 0; j < 4; ++j) {
        int64_t g0 = sat(f[0][j] + f[2][j]);
        int64_t g1 = sat(f[0][j] - f[2][j]);
        int64_t g2 = sat(rshift(f[1][j], 1) - f[3][j]);
        int64_t g3 = sat(f[1][j] + rshift(f[3][j], 1));
        h[0][j]    = sat(g0 + g3);
        h[1][j]    = sat(g1 + g2);
        h[2][j]    = sat(g1 - g2);
        h[3][j]    = sat(g0 - g3);
    }
    for (int i = 0; i < 4; ++i)
        for (int j = 0; j < 4; ++j) out[i][j] = int(rshift(h[i][j] + 32, 6));
}

void idct8_1d(const int64_t *d, int64_t *out, Sat &sat) {
    int64_t e[8], f[8];
    e[0] = sat(d[0] + d[4]);
    e[1] = sat(-d[3] + d[5] - d[7] - rshift(d[7], 1));
    e[2] = sat(d[0] - d[4]);
    e[3] = sat(d[1] + d[7] - d[3] - rshift(d[3], 1));
    e[4] = sat(rshift(d[2], 1) - d[6]);
    e[5] = sat(-d[1] + d[7] + d[5] + rshift(d[5], 1));
    e[6] = sat(d[2] + rshift(d[6], 1));
    e[7] = sat(d[3] + d[5] + d[1] + rshift(d[1], 1));
    f[0] = sat(e[0] + e[6]);
    f[1] = sat(e[1] + rshift(e[7], 2));
    f[2] = sat(e[2] + e[4]);
    f[3] = sat(e[3] + rshift(e[5], 2));
    f[4] = sat(e[2] - e[4]);
    f[5] = sat(rshift(e[3], 2) - e[5]);
    f[6] = sat(e[0] - e[6]);
    f[7] = sat(e[7] - rshift(e[1], 2));
    out[0] = sat(f[0] + f[7]);
    out[1] = sat(f[2] + f[5]);
    out[2] = sat(f[4] + f[3]);
    out[3] = sat(f[6] + f[1]);
    out[4] = sat(f[6] - f[1]);
    out[5] = sat(f[4] - f[3]);
    out[6] = sat(f[2] - f[5]);
    out[7] = sat(f[0] - f[7]);
}

enum MbClass { MBC_I_NXN = 0, MBC_I_16X16 = 1, MBC_I_PCM = 2, MBC_P_SKIP = 3, MBC_INTER = 5 };

struct Mb {
    int      mb_addr = 0;
    int      cls     = MBC_INTER;
    bool     field   = false;
    bool     intra   = false;
    bool     t8      = false;
    bool     resid   = false;
    int      qp_y = 0, qp_cb = 0, qp_cr = 0;
    int32_t  chunk[27][16];   // levels in scan order
    uint32_t mask  = 0;       // coded chunks
    uint32_t dirty = 0;       // chunks written with garbage, left out of the mask
    // expected output
    int  res[24][16];
    bool range = false;
};

// Residual of one macroblock as the standard derives it
void reference(const Mb &mb, const Scaling &sc, int res[24][16], bool &range) {
    Sat sat;
    int luma[16][16] = {}, cb[8][8] = {}, cr[8][8] = {};
    auto level = [&](int chunk, int i) { return (mb.mask >> chunk & 1) ? mb.chunk[chunk][i] : 0; };

    if (mb.cls == MBC_I_PCM) {
        for (int y = 0; y < 16; ++y)
            for (int x = 0; x < 16; ++x) luma[y][x] = level(y, x);
        for (int y = 0; y < 8; ++y)
            for (int x = 0; x < 8; ++x) {
                cb[y][x] = level(19 + y / 2, (y % 2) * 8 + x);
                cr[y][x] = level(23 + y / 2, (y % 2) * 8 + x);
            }
    } else {
        const int(*scan4)[2] = mb.field ? kField4 : kZigzag4;
        int       qp         = mb.qp_y;
        int       dc_y[4][4] = {};

        // Intra16x16 DC: f = H c H, clause 8.5.10
        if (mb.cls == MBC_I_16X16) {
            int64_t c[4][4] = {}, t[4][4], f[4][4];
            for (int k = 0; k < 16; ++k) c[scan4[k][0]][scan4[k][1]] = level(16, k);
            const int H[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
            for (int i = 0; i < 4; ++i)
                for (int j = 0; j < 4; ++j) {
                    t[i][j] = 0;
                    for (int k = 0; k < 4; ++k) t[i][j] += H[i][k] * c[k][j];
                }
            for (int i = 0; i < 4; ++i)
                for (int j = 0; j < 4; ++j) {
                    int64_t v = 0;
                    for (int k = 0; k < 4; ++k) v += t[i][k] * H[k][j];
                    f[i][j] = sat(v);
                }
            int64_t ls = int64_t(sc.w4[0][0]) * norm4(qp % 6, 0, 0);
            for (int i = 0; i < 4; ++i)
                for (int j = 0; j < 4; ++j) {
                    int64_t v = (qp >= 36) ? (f[i][j] * ls) << (qp / 6 - 6)
                                           : (f[i][j] * ls + (int64_t(1) << (5 - qp / 6))) >> (6 - qp / 6);
                    dc_y[i][j] = int(sat(v));
                }
        }

        if (mb.t8) {
            int list = mb.intra ? 0 : 1;
            for (int q = 0; q < 4; ++q) {
                int64_t c[8][8] = {}, d[8][8], g[8][8], m[8][8];
                for (int k = 0; k < 4; ++k)
                    for (int i = 0; i < 16; ++i) {
                        int idx = 4 * i + k;
                        int pos = mb.field ? kField8[idx] : g_zigzag8[idx];
                        c[pos / 8][pos % 8] = level(4 * q + k, i);
                    }
                for (int i = 0; i < 8; ++i)
                    for (int j = 0; j < 8; ++j) {
                        int64_t ls = int64_t(sc.w8[list][i * 8 + j]) * norm8(qp % 6, i, j);
                        int64_t v  = (qp >= 36) ? (c[i][j] * ls) << (qp / 6 - 6)
                                                : (c[i][j] * ls + (int64_t(1) << (5 - qp / 6))) >> (6 - qp / 6);
                        d[i][j]    = sat(v);
                    }
                for (int i = 0; i < 8; ++i) idct8_1d(d[i], g[i], sat);
                for (int j = 0; j < 8; ++j) {
                    int64_t col[8], out[8];
                    for (int i = 0; i < 8; ++i) col[i] = g[i][j];
                    idct8_1d(col, out, sat);
                    for (int i = 0; i < 8; ++i) m[i][j] = out[i];
                }
                for (int i = 0; i < 8; ++i)
                    for (int j = 0; j < 8; ++j)
                        luma[(q / 2) * 8 + i][(q % 2) * 8 + j] = int(rshift(m[i][j] + 32, 6));
            }
        } else {
            int list = mb.intra ? 0 : 3;
            for (int b = 0; b < 16; ++b) {
                int     bx = (b & 1) | ((b >> 1) & 2), by = ((b >> 1) & 1) | ((b >> 2) & 2);
                int64_t c[4][4] = {}, d[4][4];
                int     out[4][4];
                for (int k = 0; k < 16; ++k) c[scan4[k][0]][scan4[k][1]] = level(b, k);
                for (int i = 0; i < 4; ++i)
                    for (int j = 0; j < 4; ++j) {
                        if (i == 0 && j == 0 && mb.cls == MBC_I_16X16) {
                            d[0][0] = dc_y[by][bx];
                            continue;
                        }
                        int64_t ls = int64_t(sc.w4[list][i * 4 + j]) * norm4(qp % 6, i, j);
                        int64_t v  = (qp >= 24) ? (c[i][j] * ls) << (qp / 6 - 4)
                                                : (c[i][j] * ls + (int64_t(1) << (3 - qp / 6))) >> (4 - qp / 6);
                        d[i][j]    = sat(v);
                    }
                idct4(d, out, sat);
                for (int i = 0; i < 4; ++i)
                    for (int j = 0; j < 4; ++j) luma[by * 4 + i][bx * 4 + j] = out[i][j];
            }
        }

        // Chroma, clause 8.5.11
        for (int comp = 0; comp < 2; ++comp) {
            int  qpc  = comp ? mb.qp_cr : mb.qp_cb;
            int  list = (mb.intra ? 1 : 4) + comp;
            int  base = comp ? 23 : 19;
            int64_t c[2][2], f[2][2];
            for (int k = 0; k < 4; ++k) c[k / 2][k % 2] = level(17 + comp, k);
            f[0][0] = sat(c[0][0] + c[0][1] + c[1][0] + c[1][1]);
            f[0][1] = sat(c[0][0] - c[0][1] + c[1][0] - c[1][1]);
            f[1][0] = sat(c[0][0] + c[0][1] - c[1][0] - c[1][1]);
            f[1][1] = sat(c[0][0] - c[0][1] - c[1][0] + c[1][1]);
            int64_t ls = int64_t(sc.w4[list][0]) * norm4(qpc % 6, 0, 0);
            int     dc[4];
            for (int k = 0; k < 4; ++k) dc[k] = int(sat(((f[k / 2][k % 2] * ls) << (qpc / 6)) >> 5));
            for (int b = 0; b < 4; ++b) {
                int64_t cc[4][4] = {}, d[4][4];
                int     out[4][4];
                for (int k = 0; k < 16; ++k) cc[scan4[k][0]][scan4[k][1]] = level(base + b, k);
                for (int i = 0; i < 4; ++i)
                    for (int j = 0; j < 4; ++j) {
                        if (i == 0 && j == 0) {
                            d[0][0] = dc[b];
                            continue;
                        }
                        int64_t lsc = int64_t(sc.w4[list][i * 4 + j]) * norm4(qpc % 6, i, j);
                        int64_t v   = (qpc >= 24) ? (cc[i][j] * lsc) << (qpc / 6 - 4)
                                                  : (cc[i][j] * lsc + (int64_t(1) << (3 - qpc / 6))) >> (4 - qpc / 6);
                        d[i][j]     = sat(v);
                    }
                idct4(d, out, sat);
                int(*plane)[8] = comp ? cr : cb;
                for (int i = 0; i < 4; ++i)
                    for (int j = 0; j < 4; ++j) plane[(b / 2) * 4 + i][(b % 2) * 4 + j] = out[i][j];
            }
        }
    }

    for (int b = 0; b < 16; ++b) {
        int bx = (b & 1) | ((b >> 1) & 2), by = ((b >> 1) & 1) | ((b >> 2) & 2);
        for (int i = 0; i < 4; ++i)
            for (int j = 0; j < 4; ++j) res[b][i * 4 + j] = luma[by * 4 + i][bx * 4 + j];
    }
    for (int b = 0; b < 4; ++b)
        for (int i = 0; i < 4; ++i)
            for (int j = 0; j < 4; ++j) {
                res[16 + b][i * 4 + j] = cb[(b / 2) * 4 + i][(b % 2) * 4 + j];
                res[20 + b][i * 4 + j] = cr[(b / 2) * 4 + i][(b % 2) * 4 + j];
            }
    range = sat.over;
}

// ----------------------------------------------------------------------------
// The same residual through the reference model's C API
// ----------------------------------------------------------------------------
void model_residual(const Mb &mb, const Scaling &sc, int res[24][16], bool &range) {
    auto level = [&](int chunk, int i) { return (mb.mask >> chunk & 1) ? mb.chunk[chunk][i] : 0; };
    int  luma[16][16] = {}, chroma[2][8][8] = {};
    (void)ids_range_error();
    if (mb.cls == MBC_I_PCM) {
        reference(mb, sc, res, range);
        return;
    }
    const int(*scan4)[2] = mb.field ? kField4 : kZigzag4;
    uint8_t w4[6][16], w8[2][64];
    for (int l = 0; l < 6; ++l)
        for (int p = 0; p < 16; ++p) w4[l][p] = uint8_t(sc.w4[l][p]);
    for (int l = 0; l < 2; ++l)
        for (int p = 0; p < 64; ++p) w8[l][p] = uint8_t(sc.w8[l][p]);
    int dc_y[16] = {};
    if (mb.cls == MBC_I_16X16) {
        for (int k = 0; k < 16; ++k) dc_y[scan4[k][0] * 4 + scan4[k][1]] = level(16, k);
        ids_luma_dc_transform(dc_y, w4[0], mb.qp_y);
    }
    if (mb.t8) {
        for (int q = 0; q < 4; ++q) {
            int c[64] = {}, r[64];
            for (int k = 0; k < 4; ++k)
                for (int i = 0; i < 16; ++i) {
                    int idx = 4 * i + k;
                    c[mb.field ? kField8[idx] : g_zigzag8[idx]] = level(4 * q + k, i);
                }
            ids_dequant8x8(c, w8[mb.intra ? 0 : 1], mb.qp_y);
            ids_idct8x8(c, r);
            for (int p = 0; p < 64; ++p) luma[(q / 2) * 8 + p / 8][(q % 2) * 8 + p % 8] = r[p];
        }
    } else {
        for (int b = 0; b < 16; ++b) {
            int bx = (b & 1) | ((b >> 1) & 2), by = ((b >> 1) & 1) | ((b >> 2) & 2);
            int c[16] = {}, r[16];
            for (int k = 0; k < 16; ++k) c[scan4[k][0] * 4 + scan4[k][1]] = level(b, k);
            bool i16 = mb.cls == MBC_I_16X16;
            ids_dequant4x4(c, w4[mb.intra ? 0 : 3], mb.qp_y, i16);
            if (i16) c[0] = dc_y[by * 4 + bx];
            ids_idct4x4(c, r);
            for (int p = 0; p < 16; ++p) luma[by * 4 + p / 4][bx * 4 + p % 4] = r[p];
        }
    }
    for (int comp = 0; comp < 2; ++comp) {
        int qpc = comp ? mb.qp_cr : mb.qp_cb;
        int list = (mb.intra ? 1 : 4) + comp;
        int dc[4];
        for (int k = 0; k < 4; ++k) dc[k] = level(17 + comp, k);
        ids_chroma_dc_transform(dc, w4[list], qpc);
        for (int b = 0; b < 4; ++b) {
            int c[16] = {}, r[16];
            for (int k = 0; k < 16; ++k) c[scan4[k][0] * 4 + scan4[k][1]] = level(19 + 4 * comp + b, k);
            ids_dequant4x4(c, w4[list], qpc, 1);
            c[0] = dc[b];
            ids_idct4x4(c, r);
            for (int p = 0; p < 16; ++p) chroma[comp][(b / 2) * 4 + p / 4][(b % 2) * 4 + p % 4] = r[p];
        }
    }
    for (int b = 0; b < 16; ++b) {
        int bx = (b & 1) | ((b >> 1) & 2), by = ((b >> 1) & 1) | ((b >> 2) & 2);
        for (int p = 0; p < 16; ++p) res[b][p] = luma[by * 4 + p / 4][bx * 4 + p % 4];
    }
    for (int comp = 0; comp < 2; ++comp)
        for (int b = 0; b < 4; ++b)
            for (int p = 0; p < 16; ++p) res[16 + 4 * comp + b][p] = chroma[comp][(b / 2) * 4 + p / 4][(b % 2) * 4 + p % 4];
    range = ids_range_error() != 0;
}

// Testbench reference against the model: must agree wherever nothing saturates
struct ModelCheck {
    int compared = 0, mismatches = 0, range_mbs = 0, range_differ = 0;

    void check(const Mb &mb, const Scaling &sc) {
        int  res[24][16];
        bool range;
        model_residual(mb, sc, res, range);
        bool same = std::memcmp(res, mb.res, sizeof(res)) == 0;
        if (mb.range || range) {
            ++range_mbs;
            if (!same || range != mb.range) ++range_differ;
            return;
        }
        ++compared;
        if (!same) {
            if (mismatches < 5) std::printf("error: model and testbench reference differ on mb %d\n", mb.mb_addr);
            ++mismatches;
        }
    }
};

ModelCheck g_model;

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
std::mt19937 rng(20261220);

int rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int percent) { return rnd(0, 99) < percent; }

int random_level(int scale) {
    int mag;
    int r = rnd(0, 99);
    if (r < 70) mag = rnd(1, std::min(3, 1 << scale));
    else if (r < 95 || scale < 15) mag = rnd(1, 1 << scale);
    else mag = rnd(1, 32767);
    if (scale >= 15 && chance(5)) return chance(50) ? 32767 : -32768;
    return chance(50) ? mag : -mag;
}

// Levels and mask for one macroblock; scale bounds the level magnitudes
void fill_levels(Mb &mb, int scale) {
    std::memset(mb.chunk, 0, sizeof(mb.chunk));
    mb.mask  = 0;
    mb.dirty = 0;
    if (mb.cls == MBC_I_PCM) {
        for (int c = 0; c < 27; ++c) {
            if (c >= 16 && c <= 18) continue;
            for (int i = 0; i < 16; ++i) mb.chunk[c][i] = rnd(0, 255);
            mb.mask |= 1u << c;
        }
        return;
    }
    auto fill = [&](int c, int first, int last) {
        if (!chance(60)) return;
        int n = rnd(1, last - first + 1);
        for (int k = 0; k < n; ++k) mb.chunk[c][rnd(first, last)] = random_level(scale);
        bool any = false;
        for (int i = 0; i < 16; ++i) any |= mb.chunk[c][i] != 0;
        if (any) mb.mask |= 1u << c;
    };
    bool i16 = mb.cls == MBC_I_16X16;
    if (i16) fill(16, 0, 15);
    for (int c = 0; c < 16; ++c) fill(c, i16 ? 1 : 0, 15);
    fill(17, 0, 3);
    fill(18, 0, 3);
    for (int c = 19; c < 27; ++c) fill(c, 1, 15);
    for (int c = 0; c < 27; ++c)
        if (!(mb.mask >> c & 1) && chance(15)) mb.dirty |= 1u << c;
}

Mb random_mb(int addr, bool allow_t8) {
    Mb  mb;
    int r      = rnd(0, 99);
    mb.mb_addr = addr;
    if (r < 25) mb.cls = MBC_I_NXN;
    else if (r < 40) mb.cls = MBC_I_16X16;
    else if (r < 44) mb.cls = MBC_I_PCM;
    else if (r < 50) mb.cls = MBC_P_SKIP;
    else mb.cls = MBC_INTER;
    mb.intra = mb.cls <= MBC_I_PCM;
    mb.field = chance(30);
    mb.t8    = allow_t8 && (mb.cls == MBC_I_NXN || mb.cls == MBC_INTER) && chance(50);
    mb.resid = mb.cls != MBC_P_SKIP && !(mb.cls != MBC_I_PCM && chance(5));
    if (mb.cls == MBC_I_PCM) {
        mb.qp_y = mb.qp_cb = mb.qp_cr = 0;
    } else {
        mb.qp_y  = rnd(0, 51);
        mb.qp_cb = rnd(0, 51);
        mb.qp_cr = rnd(0, 51);
    }
    return mb;
}

void random_scaling(Scaling &sc, int kind) {
    for (int l = 0; l < 6; ++l)
        for (int p = 0; p < 16; ++p) sc.w4[l][p] = kind == 0 ? 16 : kind == 1 ? rnd(1, 255) : rnd(6, 40);
    for (int l = 0; l < 2; ++l)
        for (int p = 0; p < 64; ++p) sc.w8[l][p] = kind == 0 ? 16 : kind == 1 ? rnd(1, 255) : rnd(6, 40);
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
template <size_t N> void set_bits(VlWide<N> &w, int lsb, int width, uint32_t value) {
    for (int b = 0; b < width; ++b) {
        int      bit  = lsb + b;
        uint32_t mask = 1u << (bit % 32);
        if (value >> b & 1) w[bit / 32] |= mask;
        else w[bit / 32] &= ~mask;
    }
}

template <size_t N> uint32_t get_bits(const VlWide<N> &w, int lsb, int width) {
    uint32_t v = 0;
    for (int b = 0; b < width; ++b) v |= uint32_t(w[(lsb + b) / 32] >> ((lsb + b) % 32) & 1) << b;
    return v;
}

struct Write {
    int      chunk;
    uint32_t data[16];
};

struct SlotJob {
    std::vector<Write> writes;
    bool               commit;   // else discard
    uint32_t           mask;
    bool               pcm;
};

class Bench {
public:
    explicit Bench(Vtb_itq_top *top) : top_(top) {}

    Vtb_itq_top *top_;
    uint64_t     cycle_     = 0;
    int          errors_    = 0;
    int          range_cnt_ = 0;
    int          blocks_    = 0;
    int          valid_pct_ = 70;   // producer and record activity
    int          ready_pct_ = 70;   // residual consumer

    std::deque<SlotJob> slots_;
    size_t              write_idx_ = 0;
    bool                wr_hold_   = false;   // a presented write stays until taken
    bool                info_hold_ = false;
    bool                closing_   = false;
    std::deque<Mb>      infos_;       // waiting for the record handshake
    int                 committed_ = 0;   // real slots committed, not yet claimed by a record
    std::deque<Mb>      expect_;      // macroblocks owed residual blocks
    int                 out_blk_   = 0;
    uint64_t            progress_  = 0;   // cycle of the last handshake

    // Cycle watchdog: pending work with no handshake for this long is a hang
    static constexpr uint64_t kWatchdog = 20000;

    Scaling scaling_;

    void set_scaling(const Scaling &sc) {
        scaling_ = sc;
        for (int l = 0; l < 2; ++l)
            for (int p = 0; p < 64; ++p) set_bits(top_->scaling, (l * 64 + p) * 8, 8, sc.w8[l][p]);
        for (int l = 0; l < 6; ++l)
            for (int p = 0; p < 16; ++p) set_bits(top_->scaling, 1024 + (l * 16 + p) * 8, 8, sc.w4[l][p]);
    }

    void reset() {
        top_->rst_n = 0;
        for (int i = 0; i < 5; ++i) tick();
        top_->rst_n = 1;
    }

    void tick() {
        top_->clk = 0;
        top_->eval();
        top_->contextp()->timeInc(1);
        top_->clk = 1;
        top_->eval();
        top_->contextp()->timeInc(1);
        ++cycle_;
    }

    void push_mb(const Mb &mb) {
        if (mb.resid) g_model.check(mb, scaling_);
        if (mb.resid) {
            // A discarded slot ahead, sometimes, with stale data for later slots
            if (chance(10)) {
                SlotJob junk{{}, false, 0, false};
                int     n = rnd(0, 6);
                for (int k = 0; k < n; ++k) {
                    Write w{rnd(0, 26), {}};
                    for (auto &d : w.data) d = rng() & 0xffff;
                    junk.writes.push_back(w);
                }
                slots_.push_back(junk);
            }
            SlotJob job{{}, true, mb.mask, mb.cls == MBC_I_PCM};
            for (int c = 0; c < 27; ++c) {
                if (mb.mask >> c & 1) {
                    Write w{c, {}};
                    for (int i = 0; i < 16; ++i) w.data[i] = uint32_t(mb.chunk[c][i]) & 0xffff;
                    job.writes.push_back(w);
                } else if (mb.dirty >> c & 1) {
                    Write w{c, {}};
                    for (auto &d : w.data) d = rng() & 0xffff;
                    job.writes.push_back(w);
                }
            }
            std::shuffle(job.writes.begin(), job.writes.end(), rng);
            slots_.push_back(job);
        }
        infos_.push_back(mb);
    }

    bool idle() const { return slots_.empty() && infos_.empty() && expect_.empty(); }

    // Core reset with traffic in flight; everything pending is dropped
    void reset_now() {
        top_->wr_valid   = 0;
        top_->commit     = 0;
        top_->discard    = 0;
        top_->info_valid = 0;
        reset();
        slots_.clear();
        infos_.clear();
        expect_.clear();
        write_idx_ = 0;
        wr_hold_   = false;
        info_hold_ = false;
        committed_ = 0;
        out_blk_   = 0;
        progress_  = cycle_;
    }

    void step() {
        // Producer
        top_->wr_valid = 0;
        top_->commit   = 0;
        top_->discard  = 0;
        bool     write_now = false, close_now = false;
        SlotJob *job       = slots_.empty() ? nullptr : &slots_.front();
        if (job) {
            if (write_idx_ < job->writes.size()) {
                if (wr_hold_ || chance(valid_pct_)) {
                    const Write &w = job->writes[write_idx_];
                    top_->wr_valid = 1;
                    top_->wr_chunk = w.chunk;
                    for (int i = 0; i < 16; ++i) set_bits(top_->wr_data, i * 16, 16, w.data[i]);
                    write_now = true;
                }
            } else if (chance(valid_pct_)) {
                close_now = true;
            }
        }

        // Records, each after its slot is committed
        top_->info_valid = 0;
        if (!infos_.empty() && (info_hold_ || chance(valid_pct_))) {
            const Mb &mb = infos_.front();
            if (!mb.resid || committed_ > 0) {
                top_->info_valid         = 1;
                top_->info_mb_addr       = mb.mb_addr;
                top_->info_mb_class      = mb.cls;
                top_->info_field         = mb.field;
                top_->info_intra         = mb.intra;
                top_->info_transform_8x8 = mb.t8;
                top_->info_qp_y          = mb.qp_y;
                top_->info_qp_cb         = mb.qp_cb;
                top_->info_qp_cr         = mb.qp_cr;
                top_->info_resid         = mb.resid;
            }
        }
        top_->resid_ready = chance(ready_pct_);
        top_->clk         = 0;
        top_->eval();

        if (close_now && job->commit && !top_->wr_ready) close_now = false;
        if (close_now) {
            top_->commit      = job->commit;
            top_->discard     = !job->commit;
            top_->commit_pcm  = job->pcm;
            top_->commit_mask = job->mask;
            top_->eval();
        }

        bool wr_fire    = write_now && top_->wr_ready;
        bool info_fire  = top_->info_valid && top_->info_ready;
        wr_hold_        = write_now && !wr_fire;
        info_hold_      = top_->info_valid && !info_fire;
        bool resid_fire = top_->resid_valid && top_->resid_ready;

        if (resid_fire) check_block();
        if (top_->range_err) ++range_cnt_;

        if (wr_fire || info_fire || close_now || resid_fire || idle()) progress_ = cycle_;
        if (cycle_ - progress_ > kWatchdog) {
            std::printf("error: watchdog, no handshake for %llu cycles at cycle %llu, %zu slots %zu records "
                        "%zu macroblocks pending\n",
                        (unsigned long long)kWatchdog, (unsigned long long)cycle_, slots_.size(), infos_.size(),
                        expect_.size());
            std::exit(1);
        }

        tick();

        if (wr_fire) ++write_idx_;
        if (close_now) {
            if (job->commit) ++committed_;
            slots_.pop_front();
            write_idx_ = 0;
        }
        if (info_fire) {
            Mb mb = infos_.front();
            infos_.pop_front();
            if (mb.resid) {
                --committed_;
                expect_.push_back(mb);
            }
        }
    }

    void check_block() {
        if (expect_.empty()) {
            std::printf("error: cycle %llu: unexpected residual block\n", (unsigned long long)cycle_);
            ++errors_;
            return;
        }
        const Mb &mb  = expect_.front();
        bool      bad = false;
        if (top_->resid_mb_addr != unsigned(mb.mb_addr) || top_->resid_blk != unsigned(out_blk_) ||
            top_->resid_pcm != (mb.cls == MBC_I_PCM))
            bad = true;
        bool any = false;
        for (int p = 0; p < 16; ++p) {
            int got = int16_t(get_bits(top_->resid_res, p * 16, 16));
            any |= got != 0;
            if (got != mb.res[out_blk_][p]) bad = true;
        }
        if (top_->resid_coded != any) bad = true;
        if (bad && errors_ < 10) {
            std::printf("error: cycle %llu: mb %d (class %d t8 %d field %d qp %d/%d/%d) blk %d "
                        "(got mb %u blk %u pcm %u)\n",
                        (unsigned long long)cycle_, mb.mb_addr, mb.cls, mb.t8, mb.field, mb.qp_y, mb.qp_cb,
                        mb.qp_cr, out_blk_, top_->resid_mb_addr, top_->resid_blk, top_->resid_pcm);
            std::printf("  got:");
            for (int p = 0; p < 16; ++p) std::printf(" %d", int16_t(get_bits(top_->resid_res, p * 16, 16)));
            std::printf("\n  exp:");
            for (int p = 0; p < 16; ++p) std::printf(" %d", mb.res[out_blk_][p]);
            std::printf("\n");
        }
        if (bad) ++errors_;
        ++blocks_;
        if (++out_blk_ == 24) {
            out_blk_ = 0;
            expect_.pop_front();
        }
    }

    bool drain(int limit = 20000) {
        for (int i = 0; i < limit && !idle(); ++i) step();
        for (int i = 0; i < 40; ++i) step();
        if (!idle()) {
            std::printf("error: no progress, %zu slots %zu records %zu macroblocks pending\n", slots_.size(),
                        infos_.size(), expect_.size());
            ++errors_;
            return false;
        }
        return true;
    }
};

// ----------------------------------------------------------------------------
// Levels from decoded streams, one macroblock a line:
// mb_addr class field intra t8 qp_y qp_cb qp_cr mask, then 27 x 16 levels
// ----------------------------------------------------------------------------
bool load_stream_mbs(const char *path, std::vector<Mb> &out) {
    std::ifstream in(path);
    if (!in) return false;
    std::string line;
    while (std::getline(in, line)) {
        std::istringstream is(line);
        Mb                 mb;
        int                field, intra, t8;
        is >> mb.mb_addr >> mb.cls >> field >> intra >> t8 >> mb.qp_y >> mb.qp_cb >> mb.qp_cr >> mb.mask;
        mb.field = field;
        mb.intra = intra;
        mb.t8    = t8;
        mb.resid = true;
        for (int c = 0; c < 27; ++c)
            for (int i = 0; i < 16; ++i) is >> mb.chunk[c][i];
        if (!is) return false;
        out.push_back(mb);
    }
    return true;
}

}  // namespace

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    build_zigzag8();
    const char *stream_file = nullptr;
    for (int i = 1; i < argc; ++i)
        if (std::strncmp(argv[i], "+stream=", 8) == 0) stream_file = argv[i] + 8;

    auto *top = new Vtb_itq_top;
    Bench bench(top);
    bench.reset();
    Scaling sc;
    int     addr = 0;

    // Phase 0: cycles per macroblock at full flow, every chunk coded
    {
        const int budget = ITQ_SMALL ? 120 : 30;
        random_scaling(sc, 0);
        bench.set_scaling(sc);
        bench.valid_pct_ = 100;
        bench.ready_pct_ = 100;
        const char *names[3] = {"inter 4x4", "inter 8x8", "Intra16x16"};
        for (int kind = 0; kind < 3; ++kind) {
            const int count = 200;
            int       blocks0 = bench.blocks_;
            uint64_t  first = 0, last = 0;
            for (int n = 0; n < count; ++n) {
                Mb mb    = random_mb(addr++, true);
                mb.cls   = kind == 2 ? MBC_I_16X16 : MBC_INTER;
                mb.intra = kind == 2;
                mb.t8    = kind == 1;
                mb.resid = true;
                mb.qp_y = mb.qp_cb = mb.qp_cr = 20;
                std::memset(mb.chunk, 0, sizeof(mb.chunk));
                mb.mask  = 0;
                mb.dirty = 0;
                for (int c = 0; c < 27; ++c) {
                    if (c == 16 && kind != 2) continue;
                    mb.chunk[c][c >= 19 || kind == 2 ? 1 : 0] = 1;
                    mb.mask |= 1u << c;
                }
                reference(mb, sc, mb.res, mb.range);
                bench.push_mb(mb);
            }
            while (!bench.idle()) {
                bench.step();
                if (bench.blocks_ == blocks0 + 24 && !first) first = bench.cycle_;
                if (bench.blocks_ == blocks0 + 24 * count && !last) last = bench.cycle_;
            }
            double per_mb = double(last - first) / (count - 1);
            std::printf("phase 0: %s, %.1f cycles per macroblock (budget %d)\n", names[kind], per_mb, budget);
            if (per_mb > budget) {
                std::printf("error: %s above the cycle budget\n", names[kind]);
                ++bench.errors_;
            }
            bench.drain();
        }
    }

    // Phase 1: in-range levels under random flow, scaling kinds in turn
    int phase1_mbs = 0;
    for (int round = 0; round < 6; ++round) {
        random_scaling(sc, round % 3);
        bench.set_scaling(sc);
        bench.valid_pct_ = round < 3 ? 100 : 60;
        bench.ready_pct_ = round < 3 ? 100 : 50;
        for (int n = 0; n < 300; ++n) {
            Mb mb = random_mb(addr++, true);
            // Smaller levels, then lower QPs, until nothing saturates
            for (int scale = 11;;) {
                fill_levels(mb, scale);
                reference(mb, sc, mb.res, mb.range);
                if (!mb.range) break;
                if (scale > 0) {
                    --scale;
                } else {
                    mb.qp_y  = std::max(0, mb.qp_y - 6);
                    mb.qp_cb = std::max(0, mb.qp_cb - 6);
                    mb.qp_cr = std::max(0, mb.qp_cr - 6);
                }
            }
            bench.push_mb(mb);
            ++phase1_mbs;
            while (bench.slots_.size() > 6) bench.step();
        }
        if (!bench.drain()) break;
    }
    if (bench.range_cnt_ != 0) {
        std::printf("error: range flag raised %d times on in-range levels\n", bench.range_cnt_);
        ++bench.errors_;
    }
    std::printf("phase 1: %d macroblocks, %d blocks compared, %d errors\n", phase1_mbs, bench.blocks_,
                bench.errors_);

    // Phase 2: one macroblock at a time, range flag against the reference
    int flagged = 0, expected_flags = 0, phase2_mbs = 0;
    random_scaling(sc, 2);
    bench.set_scaling(sc);
    bench.valid_pct_ = 80;
    bench.ready_pct_ = 80;
    for (int n = 0; n < 1500; ++n) {
        Mb mb = random_mb(addr++, true);
        if (!mb.resid || mb.cls == MBC_I_PCM) continue;
        fill_levels(mb, rnd(0, 15));
        if (chance(50)) {
            mb.qp_y  = rnd(0, 30);
            mb.qp_cb = rnd(0, 30);
            mb.qp_cr = rnd(0, 30);
        }
        reference(mb, sc, mb.res, mb.range);
        bench.range_cnt_ = 0;
        bench.push_mb(mb);
        if (!bench.drain()) break;
        bool got = bench.range_cnt_ != 0;
        expected_flags += mb.range;
        flagged += got;
        ++phase2_mbs;
        if (got != mb.range) {
            if (bench.errors_ < 10)
                std::printf("error: mb %d range flag %d, expected %d\n", mb.mb_addr, got, mb.range);
            ++bench.errors_;
        }
    }
    std::printf("phase 2: %d macroblocks, %d with range errors expected, %d flagged\n", phase2_mbs,
                expected_flags, flagged);

    // Phase 2b: core reset with macroblocks in flight, then a clean run
    {
        random_scaling(sc, 2);
        bench.set_scaling(sc);
        int blocks0 = bench.blocks_;
        for (int n = 0; n < 20; ++n) {
            for (int k = 0; k < 6; ++k) {
                Mb mb = random_mb(addr++, true);
                fill_levels(mb, 3);
                mb.qp_y = mb.qp_cb = mb.qp_cr = 20;
                reference(mb, sc, mb.res, mb.range);
                bench.push_mb(mb);
            }
            for (int c = rnd(1, 120); c > 0; --c) bench.step();
            bench.reset_now();
            for (int k = 0; k < 4; ++k) {
                Mb mb = random_mb(addr++, true);
                fill_levels(mb, 3);
                mb.qp_y = mb.qp_cb = mb.qp_cr = 20;
                reference(mb, sc, mb.res, mb.range);
                bench.push_mb(mb);
            }
            if (!bench.drain()) break;
        }
        std::printf("phase 2b: 20 resets with traffic in flight, %d blocks compared\n",
                    bench.blocks_ - blocks0);
    }

    // Phase 3: levels decoded from encoder streams
    if (stream_file) {
        std::vector<Mb> mbs;
        if (!load_stream_mbs(stream_file, mbs) || mbs.empty()) {
            std::printf("error: cannot read stream levels from %s\n", stream_file);
            ++bench.errors_;
        } else {
            // Flat lists, as the encoder streams use
            random_scaling(sc, 0);
            bench.set_scaling(sc);
            bench.valid_pct_ = 90;
            bench.ready_pct_ = 90;
            bench.range_cnt_ = 0;
            int blocks0      = bench.blocks_;
            for (auto &mb : mbs) {
                mb.mb_addr = addr++ & 0xffff;
                reference(mb, sc, mb.res, mb.range);
                bench.push_mb(mb);
                while (bench.slots_.size() > 6) bench.step();
            }
            bench.drain(2000000);
            if (bench.range_cnt_ != 0) {
                std::printf("error: range flag raised on encoder levels\n");
                ++bench.errors_;
            }
            std::printf("phase 3: %zu macroblocks from %s, %d blocks compared\n", mbs.size(), stream_file,
                        bench.blocks_ - blocks0);
        }
    }

    // Residuals must match the reference model, saturated ones included: both
    // saturate at the points the architecture specification fixes.
    std::printf("model check: %d macroblocks agree in range, %d differ; %d with saturation, %d of them differ\n",
                g_model.compared - g_model.mismatches, g_model.mismatches, g_model.range_mbs, g_model.range_differ);
    bench.errors_ += g_model.mismatches + g_model.range_differ;

    top->final();
    delete top;
    std::printf("%s: %d errors, %llu cycles\n", bench.errors_ ? "FAIL" : "PASS", bench.errors_,
                (unsigned long long)bench.cycle_);
    return bench.errors_ ? 1 : 0;
}
