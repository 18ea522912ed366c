// ============================================================================
// ids_dsp.cpp : transforms, prediction and loop filter kernels
// ============================================================================
#include "ids_dsp.h"
#include "ids_tables.h"
#include <algorithm>
#include <cstdlib>

namespace ids {

thread_local int g_range_error = 0;

int sat16(int64_t v) {
    if (v < -32768) {
        g_range_error = 1;
        return -32768;
    }
    if (v > 32767) {
        g_range_error = 1;
        return 32767;
    }
    return int(v);
}

// ============================================================================
// Inverse quantization and transforms
// ============================================================================
int level_scale4x4(const uint8_t weight[16], int m, int pos) {
    int i = pos >> 2, j = pos & 3;
    int v = ((i & 1) == 0 && (j & 1) == 0) ? kNormAdjust4x4[m][0]
          : ((i & 1) == 1 && (j & 1) == 1) ? kNormAdjust4x4[m][2]
                                           : kNormAdjust4x4[m][1];
    return weight[pos] * v;
}

int level_scale8x8(const uint8_t weight[64], int m, int pos) {
    int i = pos >> 3, j = pos & 7;
    int k;
    if (i % 4 == 0 && j % 4 == 0)
        k = 0;
    else if (i % 2 == 1 && j % 2 == 1)
        k = 1;
    else if (i % 4 == 2 && j % 4 == 2)
        k = 2;
    else if ((i % 4 == 0 && j % 2 == 1) || (i % 2 == 1 && j % 4 == 0))
        k = 3;
    else if ((i % 4 == 0 && j % 4 == 2) || (i % 4 == 2 && j % 4 == 0))
        k = 4;
    else
        k = 5;
    return weight[pos] * kNormAdjust8x8[m][k];
}

void dequant4x4(int coeff[16], const uint8_t weight[16], int qp, bool skip_dc) {
    for (int pos = skip_dc ? 1 : 0; pos < 16; ++pos) {
        int64_t v = int64_t(coeff[pos]) * level_scale4x4(weight, qp % 6, pos);
        if (qp >= 24)
            v = v * (int64_t(1) << (qp / 6 - 4));
        else
            v = (v + (int64_t(1) << (3 - qp / 6))) >> (4 - qp / 6);
        coeff[pos] = sat16(v);
    }
}

void dequant8x8(int coeff[64], const uint8_t weight[64], int qp) {
    for (int pos = 0; pos < 64; ++pos) {
        int64_t v = int64_t(coeff[pos]) * level_scale8x8(weight, qp % 6, pos);
        if (qp >= 36)
            v = v * (int64_t(1) << (qp / 6 - 6));
        else
            v = (v + (int64_t(1) << (5 - qp / 6))) >> (6 - qp / 6);
        coeff[pos] = sat16(v);
    }
}

void idct4x4(const int coeff[16], int residual[16]) {
    int f[16];
    for (int i = 0; i < 4; ++i) {
        const int *d = coeff + 4 * i;
        int e0 = sat16(d[0] + d[2]);
        int e1 = sat16(d[0] - d[2]);
        int e2 = sat16((d[1] >> 1) - d[3]);
        int e3 = sat16(d[1] + (d[3] >> 1));
        f[4 * i + 0] = sat16(e0 + e3);
        f[4 * i + 1] = sat16(e1 + e2);
        f[4 * i + 2] = sat16(e1 - e2);
        f[4 * i + 3] = sat16(e0 - e3);
    }
    for (int j = 0; j < 4; ++j) {
        int g0 = sat16(f[j] + f[8 + j]);
        int g1 = sat16(f[j] - f[8 + j]);
        int g2 = sat16((f[4 + j] >> 1) - f[12 + j]);
        int g3 = sat16(f[4 + j] + (f[12 + j] >> 1));
        residual[j]      = (sat16(g0 + g3) + 32) >> 6;
        residual[4 + j]  = (sat16(g1 + g2) + 32) >> 6;
        residual[8 + j]  = (sat16(g1 - g2) + 32) >> 6;
        residual[12 + j] = (sat16(g0 - g3) + 32) >> 6;
    }
}

namespace {

void idct8_1d(const int *in, int step, int *out, int out_step) {
    int d[8];
    for (int k = 0; k < 8; ++k) d[k] = in[k * step];
    // Every intermediate the standard bounds is saturated, as in the RTL
    int a0 = sat16(d[0] + d[4]);
    int a4 = sat16(d[0] - d[4]);
    int a2 = sat16((d[2] >> 1) - d[6]);
    int a6 = sat16(d[2] + (d[6] >> 1));
    int b0 = sat16(a0 + a6);
    int b2 = sat16(a4 + a2);
    int b4 = sat16(a4 - a2);
    int b6 = sat16(a0 - a6);
    int a1 = sat16(-d[3] + d[5] - d[7] - (d[7] >> 1));
    int a3 = sat16(d[1] + d[7] - d[3] - (d[3] >> 1));
    int a5 = sat16(-d[1] + d[7] + d[5] + (d[5] >> 1));
    int a7 = sat16(d[3] + d[5] + d[1] + (d[1] >> 1));
    int b1 = sat16(a1 + (a7 >> 2));
    int b7 = sat16(a7 - (a1 >> 2));
    int b3 = sat16(a3 + (a5 >> 2));
    int b5 = sat16((a3 >> 2) - a5);
    out[0 * out_step] = sat16(b0 + b7);
    out[1 * out_step] = sat16(b2 + b5);
    out[2 * out_step] = sat16(b4 + b3);
    out[3 * out_step] = sat16(b6 + b1);
    out[4 * out_step] = sat16(b6 - b1);
    out[5 * out_step] = sat16(b4 - b3);
    out[6 * out_step] = sat16(b2 - b5);
    out[7 * out_step] = sat16(b0 - b7);
}

}  // namespace

void idct8x8(const int coeff[64], int residual[64]) {
    int g[64], m[64];
    for (int i = 0; i < 8; ++i) idct8_1d(coeff + 8 * i, 1, g + 8 * i, 1);
    for (int j = 0; j < 8; ++j) idct8_1d(g + j, 8, m + j, 8);
    for (int k = 0; k < 64; ++k) residual[k] = (m[k] + 32) >> 6;
}

void luma_dc_transform(int dc[16], const uint8_t weight[16], int qp) {
    int t[16], f[16];
    for (int i = 0; i < 4; ++i) {
        const int *c = dc + 4 * i;
        t[4 * i + 0] = c[0] + c[1] + c[2] + c[3];
        t[4 * i + 1] = c[0] + c[1] - c[2] - c[3];
        t[4 * i + 2] = c[0] - c[1] - c[2] + c[3];
        t[4 * i + 3] = c[0] - c[1] + c[2] - c[3];
    }
    for (int j = 0; j < 4; ++j) {
        f[j]      = sat16(t[j] + t[4 + j] + t[8 + j] + t[12 + j]);
        f[4 + j]  = sat16(t[j] + t[4 + j] - t[8 + j] - t[12 + j]);
        f[8 + j]  = sat16(t[j] - t[4 + j] - t[8 + j] + t[12 + j]);
        f[12 + j] = sat16(t[j] - t[4 + j] + t[8 + j] - t[12 + j]);
    }
    int scale = level_scale4x4(weight, qp % 6, 0);
    for (int k = 0; k < 16; ++k) {
        int64_t v = int64_t(f[k]) * scale;
        if (qp >= 36)
            v = v * (int64_t(1) << (qp / 6 - 6));
        else
            v = (v + (int64_t(1) << (5 - qp / 6))) >> (6 - qp / 6);
        dc[k] = sat16(v);
    }
}

void chroma_dc_transform(int dc[4], const uint8_t weight[16], int qp) {
    int f[4];
    f[0]      = sat16(dc[0] + dc[1] + dc[2] + dc[3]);
    f[1]      = sat16(dc[0] - dc[1] + dc[2] - dc[3]);
    f[2]      = sat16(dc[0] + dc[1] - dc[2] - dc[3]);
    f[3]      = sat16(dc[0] - dc[1] - dc[2] + dc[3]);
    int scale = level_scale4x4(weight, qp % 6, 0);
    for (int k = 0; k < 4; ++k) dc[k] = sat16((int64_t(f[k]) * scale * (int64_t(1) << (qp / 6))) >> 5);
}

// ============================================================================
// Intra prediction
// ============================================================================
void intra_pred_nxn(IntraRefs refs, int n, int mode, uint8_t *pred, int stride) {
    int *top  = refs.top();
    int *left = refs.left();

    // top-right substitution
    if (refs.top_ok && !refs.topright_ok)
        for (int x = n; x < 2 * n; ++x) top[x] = top[n - 1];

    // reference filter for 8x8 (clause 8.3.2.2.1); a part that is not
    // available stays 128, as it entered
    if (n == 8) {
        int t[17], l[9];
        std::fill(t, t + 17, 128);
        std::fill(l, l + 9, 128);
        int *tf = t + 1, *lf = l + 1;
        if (refs.top_ok) {
            tf[0] = refs.topleft_ok ? (top[-1] + 2 * top[0] + top[1] + 2) >> 2 : (3 * top[0] + top[1] + 2) >> 2;
            for (int x = 1; x < 15; ++x) tf[x] = (top[x - 1] + 2 * top[x] + top[x + 1] + 2) >> 2;
            tf[15] = (top[14] + 3 * top[15] + 2) >> 2;
        }
        if (refs.topleft_ok) {
            if (!refs.top_ok && refs.left_ok)
                tf[-1] = (3 * top[-1] + left[0] + 2) >> 2;
            else if (refs.top_ok && !refs.left_ok)
                tf[-1] = (3 * top[-1] + top[0] + 2) >> 2;
            else if (refs.top_ok && refs.left_ok)
                tf[-1] = (top[0] + 2 * top[-1] + left[0] + 2) >> 2;
            else
                tf[-1] = top[-1];
        }
        if (refs.left_ok) {
            lf[0] = refs.topleft_ok ? (top[-1] + 2 * left[0] + left[1] + 2) >> 2 : (3 * left[0] + left[1] + 2) >> 2;
            for (int y = 1; y < 7; ++y) lf[y] = (left[y - 1] + 2 * left[y] + left[y + 1] + 2) >> 2;
            lf[7] = (left[6] + 3 * left[7] + 2) >> 2;
        }
        for (int x = -1; x < 16; ++x) top[x] = tf[x];
        for (int y = 0; y < 8; ++y) left[y] = lf[y];
        left[-1] = top[-1];
    }

    auto T = [&](int x) { return top[x]; };
    auto L = [&](int y) { return y < 0 ? top[-1] : left[y]; };

    for (int y = 0; y < n; ++y) {
        for (int x = 0; x < n; ++x) {
            int v = 0;
            switch (mode) {
            case 0: v = T(x); break;
            case 1: v = L(y); break;
            case 2: {
                int sum = 0;
                int sh  = (n == 4) ? 2 : 3;
                if (refs.top_ok && refs.left_ok) {
                    for (int k = 0; k < n; ++k) sum += T(k) + L(k);
                    v = (sum + n) >> (sh + 1);
                } else if (refs.left_ok) {
                    for (int k = 0; k < n; ++k) sum += L(k);
                    v = (sum + n / 2) >> sh;
                } else if (refs.top_ok) {
                    for (int k = 0; k < n; ++k) sum += T(k);
                    v = (sum + n / 2) >> sh;
                } else {
                    v = 128;
                }
                break;
            }
            case 3:
                if (x == n - 1 && y == n - 1)
                    v = (T(2 * n - 2) + 3 * T(2 * n - 1) + 2) >> 2;
                else
                    v = (T(x + y) + 2 * T(x + y + 1) + T(x + y + 2) + 2) >> 2;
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
                if (z >= 0 && (z & 1) == 0)
                    v = (T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 1) >> 1;
                else if (z >= 0)
                    v = (T(x - (y >> 1) - 2) + 2 * T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 2) >> 2;
                else if (z == -1)
                    v = (L(0) + 2 * L(-1) + T(0) + 2) >> 2;
                else
                    v = (L(y - 2 * x - 1) + 2 * L(y - 2 * x - 2) + L(y - 2 * x - 3) + 2) >> 2;
                break;
            }
            case 6: {
                int z = 2 * y - x;
                if (z >= 0 && (z & 1) == 0)
                    v = (L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 1) >> 1;
                else if (z >= 0)
                    v = (L(y - (x >> 1) - 2) + 2 * L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 2) >> 2;
                else if (z == -1)
                    v = (L(0) + 2 * L(-1) + T(0) + 2) >> 2;
                else
                    v = (T(x - 2 * y - 1) + 2 * T(x - 2 * y - 2) + T(x - 2 * y - 3) + 2) >> 2;
                break;
            }
            case 7:
                if ((y & 1) == 0)
                    v = (T(x + (y >> 1)) + T(x + (y >> 1) + 1) + 1) >> 1;
                else
                    v = (T(x + (y >> 1)) + 2 * T(x + (y >> 1) + 1) + T(x + (y >> 1) + 2) + 2) >> 2;
                break;
            case 8: {
                int z   = x + 2 * y;
                int lim = 2 * n - 3;
                if (z < lim && (z & 1) == 0)
                    v = (L(y + (x >> 1)) + L(y + (x >> 1) + 1) + 1) >> 1;
                else if (z < lim)
                    v = (L(y + (x >> 1)) + 2 * L(y + (x >> 1) + 1) + L(y + (x >> 1) + 2) + 2) >> 2;
                else if (z == lim)
                    v = (L(n - 2) + 3 * L(n - 1) + 2) >> 2;
                else
                    v = L(n - 1);
                break;
            }
            }
            pred[y * stride + x] = uint8_t(v);
        }
    }
}

void intra_pred_16x16(IntraRefs &refs, int mode, uint8_t *pred, int stride) {
    int *top  = refs.top();
    int *left = refs.left();
    for (int y = 0; y < 16; ++y) {
        for (int x = 0; x < 16; ++x) {
            int v = 128;
            if (mode == 0)
                v = top[x];
            else if (mode == 1)
                v = left[y];
            else if (mode == 2) {
                int sum = 0;
                if (refs.top_ok && refs.left_ok) {
                    for (int k = 0; k < 16; ++k) sum += top[k] + left[k];
                    v = (sum + 16) >> 5;
                } else if (refs.left_ok) {
                    for (int k = 0; k < 16; ++k) sum += left[k];
                    v = (sum + 8) >> 4;
                } else if (refs.top_ok) {
                    for (int k = 0; k < 16; ++k) sum += top[k];
                    v = (sum + 8) >> 4;
                }
            } else {
                int h = 0, vv = 0;
                for (int k = 0; k < 8; ++k) {
                    h += (k + 1) * (top[8 + k] - (6 - k >= 0 ? top[6 - k] : top[-1]));
                    vv += (k + 1) * (left[8 + k] - (6 - k >= 0 ? left[6 - k] : top[-1]));
                }
                int a = 16 * (left[15] + top[15]);
                int b = (5 * h + 32) >> 6;
                int c = (5 * vv + 32) >> 6;
                v     = clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
            }
            pred[y * stride + x] = uint8_t(v);
        }
    }
}

void intra_pred_chroma(IntraRefs &refs, int mode, uint8_t *pred, int stride) {
    int *top  = refs.top();
    int *left = refs.left();
    for (int y = 0; y < 8; ++y) {
        for (int x = 0; x < 8; ++x) {
            int v = 128;
            if (mode == 0) {
                int xo = x & 4, yo = y & 4;
                int st = 0, sl = 0;
                for (int k = 0; k < 4; ++k) {
                    st += top[xo + k];
                    sl += left[yo + k];
                }
                bool corner  = (xo == 0 && yo == 0) || (xo == 4 && yo == 4);
                bool left_ok = refs.left_ok || refs.left_half_only == yo / 4;
                if (corner) {
                    if (refs.top_ok && left_ok)
                        v = (st + sl + 4) >> 3;
                    else if (left_ok)
                        v = (sl + 2) >> 2;
                    else if (refs.top_ok)
                        v = (st + 2) >> 2;
                } else if (xo == 4) {
                    if (refs.top_ok)
                        v = (st + 2) >> 2;
                    else if (left_ok)
                        v = (sl + 2) >> 2;
                } else {
                    if (left_ok)
                        v = (sl + 2) >> 2;
                    else if (refs.top_ok)
                        v = (st + 2) >> 2;
                }
            } else if (mode == 1) {
                v = left[y];
            } else if (mode == 2) {
                v = top[x];
            } else {
                int h = 0, vv = 0;
                for (int k = 0; k < 4; ++k) {
                    h += (k + 1) * (top[4 + k] - (2 - k >= 0 ? top[2 - k] : top[-1]));
                    vv += (k + 1) * (left[4 + k] - (2 - k >= 0 ? left[2 - k] : top[-1]));
                }
                int a = 16 * (left[7] + top[7]);
                int b = (34 * h + 32) >> 6;
                int c = (34 * vv + 32) >> 6;
                v     = clip1((a + b * (x - 3) + c * (y - 3) + 16) >> 5);
            }
            pred[y * stride + x] = uint8_t(v);
        }
    }
}

// ============================================================================
// Inter prediction
// ============================================================================
namespace {

inline int tap6(int a, int b, int c, int d, int e, int f) { return a - 5 * b + 20 * c + 20 * d - 5 * e + f; }

// Unrounded horizontal half sample between (x, y) and (x + 1, y)
inline int half_h1(const PlaneRef &r, int x, int y) {
    return tap6(r.at(x - 2, y), r.at(x - 1, y), r.at(x, y), r.at(x + 1, y), r.at(x + 2, y), r.at(x + 3, y));
}
inline int half_v1(const PlaneRef &r, int x, int y) {
    return tap6(r.at(x, y - 2), r.at(x, y - 1), r.at(x, y), r.at(x, y + 1), r.at(x, y + 2), r.at(x, y + 3));
}
inline int half_h(const PlaneRef &r, int x, int y) { return clip1((half_h1(r, x, y) + 16) >> 5); }
inline int half_v(const PlaneRef &r, int x, int y) { return clip1((half_v1(r, x, y) + 16) >> 5); }
inline int half_c(const PlaneRef &r, int x, int y) {
    int j1 = tap6(half_v1(r, x - 2, y), half_v1(r, x - 1, y), half_v1(r, x, y), half_v1(r, x + 1, y),
                  half_v1(r, x + 2, y), half_v1(r, x + 3, y));
    return clip1((j1 + 512) >> 10);
}

int luma_sample(const PlaneRef &r, int xi, int yi, int xf, int yf) {
    int G = r.at(xi, yi);
    switch (yf * 4 + xf) {
    case 0: return G;
    case 1: return (G + half_h(r, xi, yi) + 1) >> 1;
    case 2: return half_h(r, xi, yi);
    case 3: return (r.at(xi + 1, yi) + half_h(r, xi, yi) + 1) >> 1;
    case 4: return (G + half_v(r, xi, yi) + 1) >> 1;
    case 5: return (half_h(r, xi, yi) + half_v(r, xi, yi) + 1) >> 1;
    case 6: return (half_h(r, xi, yi) + half_c(r, xi, yi) + 1) >> 1;
    case 7: return (half_h(r, xi, yi) + half_v(r, xi + 1, yi) + 1) >> 1;
    case 8: return half_v(r, xi, yi);
    case 9: return (half_v(r, xi, yi) + half_c(r, xi, yi) + 1) >> 1;
    case 10: return half_c(r, xi, yi);
    case 11: return (half_c(r, xi, yi) + half_v(r, xi + 1, yi) + 1) >> 1;
    case 12: return (r.at(xi, yi + 1) + half_v(r, xi, yi) + 1) >> 1;
    case 13: return (half_v(r, xi, yi) + half_h(r, xi, yi + 1) + 1) >> 1;
    case 14: return (half_c(r, xi, yi) + half_h(r, xi, yi + 1) + 1) >> 1;
    default: return (half_v(r, xi + 1, yi) + half_h(r, xi, yi + 1) + 1) >> 1;
    }
}

}  // namespace

void luma_interp(const PlaneRef &ref, int x, int y, int mvx, int mvy, int w, int h, uint8_t *out, int stride) {
    int xf = mvx & 3, yf = mvy & 3;
    int x0 = x + (mvx >> 2), y0 = y + (mvy >> 2);
    for (int j = 0; j < h; ++j)
        for (int i = 0; i < w; ++i) out[j * stride + i] = uint8_t(luma_sample(ref, x0 + i, y0 + j, xf, yf));
}

void chroma_interp(const PlaneRef &ref, int x, int y, int mvx, int mvy, int w, int h, uint8_t *out, int stride) {
    int xf = mvx & 7, yf = mvy & 7;
    int x0 = x + (mvx >> 3), y0 = y + (mvy >> 3);
    for (int j = 0; j < h; ++j) {
        for (int i = 0; i < w; ++i) {
            int a = ref.at(x0 + i, y0 + j), b = ref.at(x0 + i + 1, y0 + j);
            int c = ref.at(x0 + i, y0 + j + 1), d = ref.at(x0 + i + 1, y0 + j + 1);
            out[j * stride + i] =
                uint8_t(((8 - xf) * (8 - yf) * a + xf * (8 - yf) * b + (8 - xf) * yf * c + xf * yf * d + 32) >> 6);
        }
    }
}

void weighted_pred(const uint8_t *p0, const uint8_t *p1, int flags, int explicit_mode, int log_wd, int w0, int w1,
                   int o0, int o1, int w, int h, int stride, uint8_t *out) {
    for (int j = 0; j < h; ++j) {
        for (int i = 0; i < w; ++i) {
            int k = j * stride + i;
            int v;
            if (!explicit_mode) {
                v = (flags == 1) ? p0[k] : (flags == 2) ? p1[k] : (p0[k] + p1[k] + 1) >> 1;
            } else if (flags == 3) {
                v = clip1(((p0[k] * w0 + p1[k] * w1 + (1 << log_wd)) >> (log_wd + 1)) + ((o0 + o1 + 1) >> 1));
            } else {
                int p  = (flags == 1) ? p0[k] : p1[k];
                int wt = (flags == 1) ? w0 : w1;
                int o  = (flags == 1) ? o0 : o1;
                if (log_wd >= 1)
                    v = clip1(((p * wt + (1 << (log_wd - 1))) >> log_wd) + o);
                else
                    v = clip1(p * wt + o);
            }
            out[k] = uint8_t(v);
        }
    }
}

// ============================================================================
// Loop filter
// ============================================================================
void filter_line(uint8_t *pix, int step, bool chroma, int bs, int index_a, int index_b) {
    int alpha = kAlpha[index_a];
    int beta  = kBeta[index_b];
    int p0 = pix[-step], p1 = pix[-2 * step], q0 = pix[0], q1 = pix[step];
    if (bs == 0) return;
    if (!(std::abs(p0 - q0) < alpha && std::abs(p1 - p0) < beta && std::abs(q1 - q0) < beta)) return;

    int p2 = chroma ? 0 : pix[-3 * step];
    int q2 = chroma ? 0 : pix[2 * step];
    int ap = std::abs(p2 - p0);
    int aq = std::abs(q2 - q0);

    if (bs < 4) {
        int tc0 = kTc0[index_a][bs - 1];
        int tc  = chroma ? tc0 + 1 : tc0 + (ap < beta) + (aq < beta);
        int delta = clip3(-tc, tc, ((q0 - p0) * 4 + (p1 - q1) + 4) >> 3);
        pix[-step] = uint8_t(clip1(p0 + delta));
        pix[0]     = uint8_t(clip1(q0 - delta));
        if (!chroma) {
            if (ap < beta) pix[-2 * step] = uint8_t(p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1));
            if (aq < beta) pix[step] = uint8_t(q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1));
        }
        return;
    }

    // bS equal to 4
    if (chroma) {
        pix[-step] = uint8_t((2 * p1 + p0 + q1 + 2) >> 2);
        pix[0]     = uint8_t((2 * q1 + q0 + p1 + 2) >> 2);
        return;
    }
    int p3 = pix[-4 * step], q3 = pix[3 * step];
    bool strong = std::abs(p0 - q0) < ((alpha >> 2) + 2);
    if (ap < beta && strong) {
        pix[-step]     = uint8_t((p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
        pix[-2 * step] = uint8_t((p2 + p1 + p0 + q0 + 2) >> 2);
        pix[-3 * step] = uint8_t((2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
    } else {
        pix[-step] = uint8_t((2 * p1 + p0 + q1 + 2) >> 2);
    }
    if (aq < beta && strong) {
        pix[0]        = uint8_t((p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
        pix[step]     = uint8_t((p0 + q0 + q1 + q2 + 2) >> 2);
        pix[2 * step] = uint8_t((2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3);
    } else {
        pix[0] = uint8_t((2 * q1 + q0 + p1 + 2) >> 2);
    }
}

}  // namespace ids
