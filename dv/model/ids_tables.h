// ============================================================================
// ids_tables.h : constant tables of ITU-T H.264
// ============================================================================
#pragma once
#include <cstdint>

namespace ids {

constexpr int kCabacInitRows = 464;

extern const int8_t  kCabacInitMn[4][kCabacInitRows][2];
extern const uint8_t kRangeTabLps[64][4];
extern const uint8_t kTransIdxLps[64];
extern const uint8_t kTransIdxMps[64];

extern const uint8_t kCoeffTokenLen[4][4 * 17];
extern const uint8_t kCoeffTokenBits[4][4 * 17];
extern const uint8_t kChromaDcCoeffTokenLen[4 * 5];
extern const uint8_t kChromaDcCoeffTokenBits[4 * 5];
extern const uint8_t kTotalZerosLen[15][16];
extern const uint8_t kTotalZerosBits[15][16];
extern const uint8_t kChromaDcTotalZerosLen[3][4];
extern const uint8_t kChromaDcTotalZerosBits[3][4];
extern const uint8_t kRunLen[7][16];
extern const uint8_t kRunBits[7][16];
extern const uint8_t kCbpIntraMe[48];
extern const uint8_t kCbpInterMe[48];

extern const uint8_t kZigzag4x4[16];
extern const uint8_t kField4x4[16];
extern const uint8_t kZigzag8x8[64];
extern const uint8_t kField8x8[64];

extern const uint8_t kNormAdjust4x4[6][3];
extern const uint8_t kNormAdjust8x8[6][6];
extern const uint8_t kDefault4x4[2][16];
extern const uint8_t kDefault8x8[2][64];
extern const uint8_t kChromaQp[52];

extern const uint8_t kSigCtx8x8Frame[63];
extern const uint8_t kSigCtx8x8Field[63];
extern const uint8_t kLastCtx8x8[63];

extern const uint8_t kAlpha[52];
extern const uint8_t kBeta[52];
extern const uint8_t kTc0[52][3];

// 4x4 block index to position in 4x4-block units
extern const uint8_t kBlkX[16];
extern const uint8_t kBlkY[16];
// position (y * 4 + x) to 4x4 block index
extern const uint8_t kBlkIdx[16];

}  // namespace ids
