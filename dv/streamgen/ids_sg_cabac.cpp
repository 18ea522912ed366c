// ============================================================================
// ids_sg_cabac.cpp : CABAC arithmetic encoder for synthesized slices
// ============================================================================
#include "ids_sg_cabac.h"

#include <cstdio>

namespace ids_sg {

namespace {

// ============================================================================
// Tables (ITU-T H.264, clause 9.3.1.1 and tables 9-44, 9-45)
// ============================================================================
struct InitValue {
    int ctx, m, n;
};

// Only the contexts the synthesized slices use: mb_type, mb_skip_flag, mvd,
// mb_qp_delta, intra_chroma_pred_mode, coded_block_pattern and the
// coded_block_flag of the Intra16x16 DC block.
const InitValue kInitI[] = {
    {0, 20, -15},   {1, 2, 54},     {2, 3, 74},     {3, 20, -15},   {4, 2, 54},     {5, 3, 74},
    {6, -28, 127},  {7, -23, 104},  {8, -6, 53},    {9, -1, 54},    {10, 7, 51},    {60, 0, 41},
    {61, 0, 63},    {62, 0, 63},    {63, 0, 63},    {64, -9, 83},   {65, 4, 86},    {66, 0, 97},
    {67, -7, 72},   {73, -17, 127}, {74, -13, 102}, {75, 0, 82},    {76, -7, 74},   {77, -21, 107},
    {78, -27, 127}, {79, -31, 127}, {80, -24, 127}, {81, -18, 95},  {82, -27, 127}, {83, -21, 114},
    {84, -30, 127}, {85, -17, 123}, {86, -12, 115}, {87, -16, 122}, {88, -11, 115},
};

const InitValue kInitP0[] = {
    {0, 20, -15},   {1, 2, 54},     {2, 3, 74},     {3, 20, -15},   {4, 2, 54},     {5, 3, 74},
    {6, -28, 127},  {7, -23, 104},  {8, -6, 53},    {9, -1, 54},    {10, 7, 51},    {11, 23, 33},
    {12, 23, 2},    {13, 21, 0},    {14, 1, 9},     {15, 0, 49},    {16, -37, 118}, {17, 5, 57},
    {18, -13, 78},  {19, -11, 65},  {20, 1, 62},    {40, -3, 69},   {41, -6, 81},   {42, -11, 96},
    {43, 6, 55},    {44, 7, 67},    {45, -5, 86},   {46, 2, 88},    {47, 0, 58},    {48, -3, 76},
    {49, -10, 94},  {50, 5, 54},    {51, 4, 69},    {52, -3, 81},   {53, 0, 88},    {60, 0, 41},
    {61, 0, 63},    {62, 0, 63},    {63, 0, 63},    {64, -9, 83},   {65, 4, 86},    {66, 0, 97},
    {67, -7, 72},   {73, -27, 126}, {74, -28, 98},  {75, -25, 101}, {76, -23, 67},  {77, -28, 82},
    {78, -20, 94},  {79, -16, 83},  {80, -22, 110}, {81, -21, 91},  {82, -18, 102}, {83, -13, 93},
    {84, -29, 127}, {85, -7, 92},   {86, -5, 89},   {87, -7, 96},   {88, -13, 108},
};

}  // namespace

const uint8_t kCabacRangeLps[64][4] = {
    {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205}, {116, 142, 169, 195},
    {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166}, {95, 116, 137, 158},  {90, 110, 130, 150},
    {85, 104, 123, 142},  {81, 99, 117, 135},   {77, 94, 111, 128},   {73, 89, 105, 122},   {69, 85, 100, 116},
    {66, 80, 95, 110},    {62, 76, 90, 104},    {59, 72, 86, 99},     {56, 69, 81, 94},     {53, 65, 77, 89},
    {51, 62, 73, 85},     {48, 59, 69, 80},     {46, 56, 66, 76},     {43, 53, 63, 72},     {41, 50, 59, 69},
    {39, 48, 56, 65},     {37, 45, 54, 62},     {35, 43, 51, 59},     {33, 41, 48, 56},     {32, 39, 46, 53},
    {30, 37, 43, 50},     {29, 35, 41, 48},     {27, 33, 39, 45},     {26, 31, 37, 43},     {24, 30, 35, 41},
    {23, 28, 33, 39},     {22, 27, 32, 37},     {21, 26, 30, 35},     {20, 24, 29, 33},     {19, 23, 27, 31},
    {18, 22, 26, 30},     {17, 21, 25, 28},     {16, 20, 23, 27},     {15, 19, 22, 25},     {14, 18, 21, 24},
    {14, 17, 20, 23},     {13, 16, 19, 22},     {12, 15, 18, 21},     {12, 14, 17, 20},     {11, 14, 16, 19},
    {11, 13, 15, 18},     {10, 12, 15, 17},     {10, 12, 14, 16},     {9, 11, 13, 15},      {9, 11, 12, 14},
    {8, 10, 12, 14},      {8, 9, 11, 13},       {7, 9, 11, 12},       {7, 9, 10, 12},       {7, 8, 10, 11},
    {6, 8, 9, 11},        {6, 7, 9, 10},        {6, 7, 8, 9},         {2, 2, 2, 2},
};

const uint8_t kCabacNextLps[64] = {
    0,  0,  1,  2,  2,  4,  4,  5,  6,  7,  8,  9,  9,  11, 11, 12, 13, 13, 15, 15, 16, 16,
    18, 18, 19, 19, 21, 21, 22, 22, 23, 24, 24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30,
    31, 32, 32, 33, 33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63,
};

// ============================================================================
// Initialization (clauses 9.3.1.1 and 9.3.4.1)
// ============================================================================
void CabacWriter::init_contexts(bool intra_slice, int slice_qp) {
    const InitValue *table = intra_slice ? kInitI : kInitP0;
    size_t count = intra_slice ? sizeof(kInitI) / sizeof(kInitI[0]) : sizeof(kInitP0) / sizeof(kInitP0[0]);
    int    qp    = slice_qp < 0 ? 0 : slice_qp > 51 ? 51 : slice_qp;
    for (bool &r : ready_) r = false;
    for (size_t i = 0; i < count; ++i) {
        int pre = ((table[i].m * qp) >> 4) + table[i].n;
        pre     = pre < 1 ? 1 : pre > 126 ? 126 : pre;
        ready_[table[i].ctx] = true;
        if (pre <= 63) {
            state_[table[i].ctx] = uint8_t(63 - pre);
            mps_[table[i].ctx]   = 0;
        } else {
            state_[table[i].ctx] = uint8_t(pre - 64);
            mps_[table[i].ctx]   = 1;
        }
    }
}

void CabacWriter::start(BitWriter *out) {
    out_         = out;
    low_         = 0;
    range_       = 510;
    outstanding_ = 0;
    first_bit_   = true;
}

// ============================================================================
// Encoding (clause 9.3.4.2 to 9.3.4.5)
// ============================================================================
void CabacWriter::put_bit(int bit) {
    if (first_bit_)
        first_bit_ = false;
    else
        out_->bit(bit);
    for (; outstanding_ > 0; --outstanding_) out_->bit(!bit);
}

void CabacWriter::renorm() {
    while (range_ < 256) {
        if (low_ < 256) {
            put_bit(0);
        } else if (low_ >= 512) {
            low_ -= 512;
            put_bit(1);
        } else {
            low_ -= 256;
            ++outstanding_;
        }
        range_ <<= 1;
        low_ <<= 1;
    }
}

void CabacWriter::decision(int ctx, int bin) {
    // A context outside the typed-in subset would silently desynchronize.
    if (!ready_[ctx]) {
        fprintf(stderr, "ids_streamgen: CABAC context %d has no initialization value\n", ctx);
        exit(2);
    }
    int      s   = state_[ctx];
    uint32_t lps = kCabacRangeLps[s][(range_ >> 6) & 3];
    range_ -= lps;
    if (bin != mps_[ctx]) {
        low_ += range_;
        range_ = lps;
        if (s == 0) mps_[ctx] ^= 1;
        state_[ctx] = kCabacNextLps[s];
    } else if (s < 62) {
        state_[ctx] = uint8_t(s + 1);
    }
    renorm();
}

void CabacWriter::bypass(int bin) {
    low_ <<= 1;
    if (bin) low_ += range_;
    if (low_ >= 1024) {
        put_bit(1);
        low_ -= 1024;
    } else if (low_ < 512) {
        put_bit(0);
    } else {
        low_ -= 512;
        ++outstanding_;
    }
}

void CabacWriter::terminate(int bin) {
    range_ -= 2;
    if (bin) {
        low_ += range_;
        flush();
    } else {
        renorm();
    }
}

void CabacWriter::flush() {
    range_ = 2;
    renorm();
    put_bit((low_ >> 9) & 1);
    out_->put(((low_ >> 7) & 3) | 1, 2);
}

}  // namespace ids_sg
