// ============================================================================
// ids_cavlc.cpp : CAVLC residual block parser
// ============================================================================
#include "ids_cavlc.h"
#include "ids_tables.h"

namespace ids {

namespace {

// Returns index of the matching code or -1
int match_code(BitReader &reader, const uint8_t *len, const uint8_t *bits, int count) {
    for (int n = 1; n <= 16; ++n) {
        uint32_t value = reader.peek(n);
        for (int i = 0; i < count; ++i) {
            if (len[i] == n && bits[i] == value) {
                reader.skip(n);
                return i;
            }
        }
    }
    return -1;
}

}  // namespace

bool cavlc_residual_block(BitReader &reader, int nc, int start_idx, int end_idx, int max_num_coeff,
                          int *levels, int *total_coeff) {
    for (int i = 0; i < max_num_coeff; ++i) levels[i] = 0;

    // coeff_token
    int token;
    if (nc == -1) {
        token = match_code(reader, kChromaDcCoeffTokenLen, kChromaDcCoeffTokenBits, 4 * 5);
    } else {
        int table = nc < 2 ? 0 : nc < 4 ? 1 : nc < 8 ? 2 : 3;
        token     = match_code(reader, kCoeffTokenLen[table], kCoeffTokenBits[table], 4 * 17);
    }
    // An unmatched code takes the longest code of its table, so that it counts
    // as truncated when those bits reach the stop bit
    if (token < 0) {
        reader.skip(nc == -1 ? 8 : nc >= 8 ? 6 : 16);
        return false;
    }
    int tc = token >> 2;
    int t1 = token & 3;
    *total_coeff = tc;
    if (tc == 0) return true;
    if (tc > max_num_coeff) return false;

    // levels
    int level_val[16];
    int suffix_length = (tc > 10 && t1 < 3) ? 1 : 0;
    for (int i = 0; i < tc; ++i) {
        if (i < t1) {
            level_val[i] = reader.bit() ? -1 : 1;
            continue;
        }
        // 64 zeros pass the bits in view of the decoder
        int prefix = 0;
        while (reader.bit() == 0) {
            if (++prefix == 64) {
                reader.set_pos(reader.size_bits() + 1);
                return false;
            }
        }
        if (prefix > 32) return false;
        int level_code = (prefix < 15 ? prefix : 15) << suffix_length;
        int suffix_size = (prefix == 14 && suffix_length == 0) ? 4 : (prefix >= 15) ? prefix - 3 : suffix_length;
        if (suffix_size > 0) level_code += int(reader.u(suffix_size));
        if (prefix >= 15 && suffix_length == 0) level_code += 15;
        if (prefix >= 16) level_code += (1 << (prefix - 3)) - 4096;
        if (i == t1 && t1 < 3) level_code += 2;
        level_val[i] = (level_code % 2 == 0) ? (level_code + 2) >> 1 : (-level_code - 1) >> 1;
        if (suffix_length == 0) suffix_length = 1;
        int magnitude = level_val[i] < 0 ? -level_val[i] : level_val[i];
        if (magnitude > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
    }

    // total_zeros
    int zeros_left = 0;
    if (tc < end_idx - start_idx + 1) {
        int idx;
        if (nc == -1)
            idx = match_code(reader, kChromaDcTotalZerosLen[tc - 1], kChromaDcTotalZerosBits[tc - 1], 4 - tc + 1);
        else
            idx = match_code(reader, kTotalZerosLen[tc - 1], kTotalZerosBits[tc - 1], 16 - tc + 1);
        if (idx < 0) {
            reader.skip(9);
            return false;
        }
        zeros_left = idx;
    }

    // run_before
    int run_val[16];
    for (int i = 0; i < tc - 1; ++i) {
        if (zeros_left > 0) {
            int table = zeros_left > 6 ? 6 : zeros_left - 1;
            int count = zeros_left > 6 ? 15 : zeros_left + 1;
            int run   = match_code(reader, kRunLen[table], kRunBits[table], count);
            if (run < 0) {
                reader.skip(11);
                return false;
            }
            if (run > zeros_left) return false;
            run_val[i] = run;
        } else {
            run_val[i] = 0;
        }
        zeros_left -= run_val[i];
    }
    run_val[tc - 1] = zeros_left;

    int coeff_num = -1;
    for (int i = tc - 1; i >= 0; --i) {
        coeff_num += run_val[i] + 1;
        if (start_idx + coeff_num > end_idx) return false;
        levels[start_idx + coeff_num] = level_val[i];
    }
    return !reader.overrun();
}

}  // namespace ids
