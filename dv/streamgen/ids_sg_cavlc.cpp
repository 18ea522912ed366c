// ============================================================================
// ids_sg_cavlc.cpp : CAVLC residual block writer
// ============================================================================
#include "ids_sg_cavlc.h"

#include <cstdlib>
#include <vector>

namespace ids_sg {

namespace {

// ============================================================================
// Code tables (ITU-T H.264, tables 9-5, 9-7, 9-8, 9-9 and 9-10)
// ============================================================================
// coeff_token, entry 4 x TotalCoeff + TrailingOnes, for 0 <= nC < 2, 2 <= nC < 4
// and 4 <= nC < 8. nC >= 8 uses the six-bit fixed-length code.
const uint8_t kTokenLen[3][68] = {
    {1,  0,  0,  0,  6,  2,  0,  0,  8,  6,  3,  0,  9,  8,  7,  5,  10, 9,  8,  6,  11, 10, 9,  7,
     13, 11, 10, 8,  13, 13, 11, 9,  13, 13, 13, 10, 14, 14, 13, 11, 14, 14, 14, 13, 15, 15, 14, 14,
     15, 15, 15, 14, 16, 15, 15, 15, 16, 16, 16, 15, 16, 16, 16, 16, 16, 16, 16, 16},
    {2,  0,  0,  0,  6,  2,  0,  0,  6,  5,  3,  0,  7,  6,  6,  4,  8,  6,  6,  4,  8,  7,  7,  5,
     9,  8,  8,  6,  11, 9,  9,  6,  11, 11, 11, 7,  12, 11, 11, 9,  12, 12, 12, 11, 12, 12, 12, 11,
     13, 13, 13, 12, 13, 13, 13, 13, 13, 14, 13, 13, 14, 14, 14, 13, 14, 14, 14, 14},
    {4,  0,  0,  0,  6,  4,  0,  0,  6,  5,  4,  0,  6,  5,  5,  4,  7,  5,  5,  4,  7,  5,  5,  4,
     7,  6,  6,  4,  7,  6,  6,  4,  8,  7,  7,  5,  8,  8,  7,  6,  9,  8,  8,  7,  9,  9,  8,  8,
     9,  9,  9,  8,  10, 9,  9,  9,  10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10, 10},
};
const uint8_t kTokenCode[3][68] = {
    {1,  0,  0,  0,  5,  1,  0,  0,  7,  4,  1,  0,  7,  6,  5,  3,  7,  6,  5,  3,  7,  6,  5,  4,
     15, 6,  5,  4,  11, 14, 5,  4,  8,  10, 13, 4,  15, 14, 9,  4,  11, 10, 13, 12, 15, 14, 9,  12,
     11, 10, 13, 8,  15, 1,  9,  12, 11, 14, 13, 8,  7,  10, 9,  12, 4,  6,  5,  8},
    {3,  0,  0,  0,  11, 2,  0,  0,  7,  7,  3,  0,  7,  10, 9,  5,  7,  6,  5,  4,  4,  6,  5,  6,
     7,  6,  5,  8,  15, 6,  5,  4,  11, 14, 13, 4,  15, 10, 9,  4,  11, 14, 13, 12, 8,  10, 9,  8,
     15, 14, 13, 12, 11, 10, 9,  12, 7,  11, 6,  8,  9,  8,  10, 1,  7,  6,  5,  4},
    {15, 0,  0,  0,  15, 14, 0,  0,  11, 15, 13, 0,  8,  12, 14, 12, 15, 10, 11, 11, 11, 8,  9,  10,
     9,  14, 13, 9,  8,  10, 9,  8,  15, 14, 13, 13, 11, 14, 10, 12, 15, 10, 13, 12, 11, 14, 9,  12,
     8,  10, 13, 8,  13, 7,  9,  12, 9,  12, 11, 10, 5,  8,  7,  6,  1,  4,  3,  2},
};

// coeff_token for the 4:2:0 chroma DC block (nC = -1)
const uint8_t kChromaDcTokenLen[20]  = {2, 0, 0, 0, 6, 1, 0, 0, 6, 6, 3, 0, 6, 7, 7, 6, 6, 8, 8, 7};
const uint8_t kChromaDcTokenCode[20] = {1, 0, 0, 0, 7, 1, 0, 0, 4, 6, 1, 0, 3, 3, 2, 5, 2, 3, 2, 0};

// total_zeros, row TotalCoeff - 1, column total_zeros
const uint8_t kZerosLen[15][16] = {
    {1, 3, 3, 4, 4, 5, 5, 6, 6, 7, 7, 8, 8, 9, 9, 9}, {3, 3, 3, 3, 3, 4, 4, 4, 4, 5, 5, 6, 6, 6, 6},
    {4, 3, 3, 3, 4, 4, 3, 3, 4, 5, 5, 6, 5, 6},       {5, 3, 4, 4, 3, 3, 3, 4, 3, 4, 5, 5, 5},
    {4, 4, 4, 3, 3, 3, 3, 3, 4, 5, 4, 5},             {6, 5, 3, 3, 3, 3, 3, 3, 4, 3, 6},
    {6, 5, 3, 3, 3, 2, 3, 4, 3, 6},                   {6, 4, 5, 3, 2, 2, 3, 3, 6},
    {6, 6, 4, 2, 2, 3, 2, 5},                         {5, 5, 3, 2, 2, 2, 4},
    {4, 4, 3, 3, 1, 3},                               {4, 4, 2, 1, 3},
    {3, 3, 1, 2},                                     {2, 2, 1},
    {1, 1},
};
const uint8_t kZerosCode[15][16] = {
    {1, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 3, 2, 1}, {7, 6, 5, 4, 3, 5, 4, 3, 2, 3, 2, 3, 2, 1, 0},
    {5, 7, 6, 5, 4, 3, 4, 3, 2, 3, 2, 1, 1, 0},       {3, 7, 5, 4, 6, 5, 4, 3, 3, 2, 2, 1, 0},
    {5, 4, 3, 7, 6, 5, 4, 3, 2, 1, 1, 0},             {1, 1, 7, 6, 5, 4, 3, 2, 1, 1, 0},
    {1, 1, 5, 4, 3, 3, 2, 1, 1, 0},                   {1, 1, 1, 3, 3, 2, 2, 1, 0},
    {1, 0, 1, 3, 2, 1, 1, 1},                         {1, 0, 1, 3, 2, 1, 1},
    {0, 1, 1, 2, 1, 3},                               {0, 1, 1, 1, 1},
    {0, 1, 1, 1},                                     {0, 1, 1},
    {0, 1},
};

// total_zeros of the 4:2:0 chroma DC block
const uint8_t kChromaDcZerosLen[3][4]  = {{1, 2, 3, 3}, {1, 2, 2, 0}, {1, 1, 0, 0}};
const uint8_t kChromaDcZerosCode[3][4] = {{1, 1, 1, 0}, {1, 1, 0, 0}, {1, 0, 0, 0}};

// run_before, row min(zerosLeft, 7) - 1
const uint8_t kRunLen[7][15] = {
    {1, 1}, {1, 2, 2}, {2, 2, 2, 2}, {2, 2, 2, 3, 3}, {2, 2, 3, 3, 3, 3}, {2, 3, 3, 3, 3, 3, 3},
    {3, 3, 3, 3, 3, 3, 3, 4, 5, 6, 7, 8, 9, 10, 11},
};
const uint8_t kRunCode[7][15] = {
    {1, 0}, {1, 1, 0}, {3, 2, 1, 0}, {3, 2, 1, 1, 0}, {3, 2, 3, 2, 1, 0}, {3, 0, 1, 3, 2, 5, 4},
    {7, 6, 5, 4, 3, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1},
};

// ----------------------------------------------------------------------------
// level_prefix and level_suffix (clause 9.2.2.1)
// ----------------------------------------------------------------------------
void write_level(BitWriter &w, int level_code, int suffix_length) {
    int prefix, suffix = 0, suffix_size = suffix_length;
    if (suffix_length == 0 && level_code < 14) {
        prefix      = level_code;
        suffix_size = 0;
    } else if (suffix_length == 0 && level_code < 30) {
        prefix      = 14;
        suffix      = level_code - 14;
        suffix_size = 4;
    } else if (suffix_length > 0 && level_code < (15 << suffix_length)) {
        prefix = level_code >> suffix_length;
        suffix = level_code & ((1 << suffix_length) - 1);
    } else {
        int rest = level_code - (15 << suffix_length) - (suffix_length == 0 ? 15 : 0);
        prefix   = 15;
        while (rest >= (1 << (prefix - 3)) + ((prefix >= 16) ? (1 << (prefix - 3)) - 4096 : 0)) ++prefix;
        if (prefix >= 16) rest -= (1 << (prefix - 3)) - 4096;
        suffix      = rest;
        suffix_size = prefix - 3;
    }
    w.put(0, prefix);
    w.bit(1);
    if (suffix_size) w.put(uint32_t(suffix), suffix_size);
}

bool prefix_free(const uint8_t *len, const uint8_t *code, int n) {
    for (int i = 0; i < n; ++i) {
        for (int j = 0; j < n; ++j) {
            if (i == j || !len[i] || !len[j] || len[i] > len[j]) continue;
            if ((code[j] >> (len[j] - len[i])) == code[i]) return false;
        }
    }
    return true;
}

}  // namespace

// ============================================================================
// residual_block_cavlc (clause 7.3.5.3.2)
// ============================================================================
int write_residual_cavlc(BitWriter &w, const int *levels, int max_coeff, int nc) {
    // levels from the highest frequency down
    std::vector<int> value, run;
    int              highest = -1, last = -1;
    for (int i = max_coeff - 1; i >= 0; --i) {
        if (!levels[i]) continue;
        if (last >= 0) run.push_back(last - i - 1);
        if (highest < 0) highest = i;
        value.push_back(levels[i]);
        last = i;
    }
    int total = int(value.size());
    int ones  = 0;
    while (ones < total && ones < 3 && std::abs(value[size_t(ones)]) == 1) ++ones;

    // coeff_token
    int entry = 4 * total + ones;
    if (nc == -1)
        w.put(kChromaDcTokenCode[entry], kChromaDcTokenLen[entry]);
    else if (nc >= 8)
        w.put(total ? uint32_t(((total - 1) << 2) | ones) : 3u, 6);
    else {
        int table = nc < 2 ? 0 : nc < 4 ? 1 : 2;
        w.put(kTokenCode[table][entry], kTokenLen[table][entry]);
    }
    if (!total) return 0;

    // levels
    int suffix_length = (total > 10 && ones < 3) ? 1 : 0;
    for (int i = 0; i < total; ++i) {
        int v = value[size_t(i)];
        if (i < ones) {
            w.bit(v < 0);
            continue;
        }
        int code = v > 0 ? 2 * v - 2 : -2 * v - 1;
        if (i == ones && ones < 3) code -= 2;
        write_level(w, code, suffix_length);
        if (suffix_length == 0) suffix_length = 1;
        if (std::abs(v) > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
    }

    // total_zeros and run_before
    int zeros = highest + 1 - total;
    if (total < max_coeff) {
        if (max_coeff == 4)
            w.put(kChromaDcZerosCode[total - 1][zeros], kChromaDcZerosLen[total - 1][zeros]);
        else
            w.put(kZerosCode[total - 1][zeros], kZerosLen[total - 1][zeros]);
    }
    for (int i = 0; i + 1 < total && zeros > 0; ++i) {
        int r   = run[size_t(i)];
        int row = (zeros > 7 ? 7 : zeros) - 1;
        w.put(kRunCode[row][r], kRunLen[row][r]);
        zeros -= r;
    }
    return total;
}

bool cavlc_tables_ok(std::string &fault) {
    for (int t = 0; t < 3; ++t)
        if (!prefix_free(kTokenLen[t], kTokenCode[t], 68)) fault = "coeff_token table " + std::to_string(t);
    if (!prefix_free(kChromaDcTokenLen, kChromaDcTokenCode, 20)) fault = "chroma DC coeff_token";
    for (int t = 0; t < 15; ++t)
        if (!prefix_free(kZerosLen[t], kZerosCode[t], 16 - t)) fault = "total_zeros row " + std::to_string(t + 1);
    for (int t = 0; t < 3; ++t)
        if (!prefix_free(kChromaDcZerosLen[t], kChromaDcZerosCode[t], 4)) fault = "chroma DC total_zeros";
    for (int t = 0; t < 7; ++t)
        if (!prefix_free(kRunLen[t], kRunCode[t], 15)) fault = "run_before row " + std::to_string(t + 1);
    return fault.empty();
}

}  // namespace ids_sg
