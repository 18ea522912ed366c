// ============================================================================
// ids_dsp.h : transforms, prediction and loop filter kernels
// ============================================================================
#pragma once
#include <cstdint>

namespace ids {

inline int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
inline int clip1(int v) { return v < 0 ? 0 : v > 255 ? 255 : v; }

// Set when a value left the 16-bit range of clause 8.5.12 and was saturated
extern thread_local int g_range_error;

int sat16(int64_t v);

// ----------------------------------------------------------------------------
// Inverse quantization and transforms (clause 8.5)
// ----------------------------------------------------------------------------
int  level_scale4x4(const uint8_t weight[16], int m, int pos);
int  level_scale8x8(const uint8_t weight[64], int m, int pos);
void dequant4x4(int coeff[16], const uint8_t weight[16], int qp, bool skip_dc);
void dequant8x8(int coeff[64], const uint8_t weight[64], int qp);
void idct4x4(const int coeff[16], int residual[16]);
void idct8x8(const int coeff[64], int residual[64]);
void luma_dc_transform(int dc[16], const uint8_t weight[16], int qp);
void chroma_dc_transform(int dc[4], const uint8_t weight[16], int qp);

// ----------------------------------------------------------------------------
// Intra prediction (clause 8.3); top[-1] and left[-1] hold p[-1,-1]
// ----------------------------------------------------------------------------
struct IntraRefs {
    int  top_buf[33];
    int  left_buf[17];
    bool top_ok      = false;
    bool left_ok     = false;
    bool topleft_ok  = false;
    bool topright_ok = false;
    // chroma DC only: 0 or 1 when just the upper or lower half of an
    // unavailable left column is available
    int  left_half_only = -1;
    int *top() { return top_buf + 1; }
    int *left() { return left_buf + 1; }
};

// size 4 or 8; filter applies the intra 8x8 reference filter first
void intra_pred_nxn(IntraRefs refs, int size, int mode, uint8_t *pred, int stride);
void intra_pred_16x16(IntraRefs &refs, int mode, uint8_t *pred, int stride);
void intra_pred_chroma(IntraRefs &refs, int mode, uint8_t *pred, int stride);

// ----------------------------------------------------------------------------
// Inter prediction (clause 8.4.2)
// ----------------------------------------------------------------------------
struct PlaneRef {
    const uint8_t *data   = nullptr;
    int            stride = 0;
    int            width  = 0;
    int            height = 0;
    int at(int x, int y) const {
        x = clip3(0, width - 1, x);
        y = clip3(0, height - 1, y);
        return data[y * stride + x];
    }
};

// x, y in integer samples of the block origin; mv in quarter (luma) or
// eighth (chroma) samples
void luma_interp(const PlaneRef &ref, int x, int y, int mvx, int mvy, int w, int h, uint8_t *out,
                 int stride);
void chroma_interp(const PlaneRef &ref, int x, int y, int mvx, int mvy, int w, int h, uint8_t *out,
                   int stride);

// Weighted sample prediction (clause 8.4.2.3); flags 1 = L0, 2 = L1, 3 = both
void weighted_pred(const uint8_t *p0, const uint8_t *p1, int flags, int explicit_mode, int log_wd,
                   int w0, int w1, int o0, int o1, int w, int h, int stride, uint8_t *out);

// ----------------------------------------------------------------------------
// Loop filter (clause 8.7.2)
// ----------------------------------------------------------------------------
// Boundary strength inputs of one p/q 4x4 block pair (clause 8.7.2.1)
struct BsInputs {
    bool    mb_edge;
    bool    intra[2];
    bool    nonzero[2];
    int     ref_pic[2][2];  // [p, q][list], -1 when the list is unused
    int16_t mv[2][2][2];    // [p, q][list][x, y]
    bool    vertical;       // vertical edge
    bool    field[2];       // [p, q] in a field macroblock (MBAFF)
    bool    mixed_edge;     // between a frame and a field macroblock pair
    bool    mbaff;          // edge of an MBAFF frame
};
int derive_bs(const BsInputs &in);

// pix points at q0; step moves across the edge (1 for vertical edges)
void filter_line(uint8_t *pix, int step, bool chroma, int bs, int index_a, int index_b);

}  // namespace ids
