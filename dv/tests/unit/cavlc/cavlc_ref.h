// ============================================================================
// cavlc_ref.h : macroblock layer records, reference decoder and generator
// ============================================================================
#pragma once
#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace cavlc {

enum SliceType { SLICE_P = 0, SLICE_B = 1, SLICE_I = 2 };
enum MbClass { MBC_I_NXN = 0, MBC_I_16X16 = 1, MBC_I_PCM = 2, MBC_P_SKIP = 3, MBC_B_SKIP = 4, MBC_INTER = 5 };
enum Part { PART_16X16 = 0, PART_16X8 = 1, PART_8X16 = 2, PART_8X8 = 3 };
enum Pred { PRED_L0 = 0, PRED_L1 = 1, PRED_BI = 2, PRED_DIRECT = 3 };
enum SubShape { SUB_8X8 = 0, SUB_8X4 = 1, SUB_4X8 = 2, SUB_4X4 = 3 };
enum ErrBit { ERR_TRUNC = 0, ERR_SYNTAX = 1, ERR_MB_COUNT = 2, ERR_RANGE = 4 };

struct SliceCfg {
    int  slice_type = SLICE_I;
    bool mbaff      = false;
    int  nref0      = 0;  // num_ref_idx_l0_active_minus1
    int  nref1      = 0;
    int  first_mb   = 0;  // first_mb_in_slice * (1 + MbaffFrameFlag)
    bool t8mode     = false;
    bool direct8x8  = true;
    int  width      = 1;  // macroblocks
    int  height     = 1;  // frame macroblocks
};

// Neighbour context as ids_mbp answers it, already resolved
struct NbCtx {
    bool pair_a_avail = false, pair_a_field = false, pair_b_avail = false, pair_b_field = false;
    bool a_avail[4]       = {};
    int  a_tc[4]          = {};
    bool a_cavail[2][2]   = {};
    int  a_ctc[2][2]      = {};
    bool b_avail[4]       = {};
    int  b_tc[4]          = {};
    bool b_cavail[2][2]   = {};
    int  b_ctc[2][2]      = {};
};

struct MbRec {
    int  mb_addr = 0;
    bool field   = false;
    int  cls     = 0;
    int  mb_type = 0;
    int  part    = 0;
    int  part_pred[4] = {};
    int  sub_part[4]  = {};
    bool t8           = false;
    int  i16_mode     = 0;
    int  chroma_mode  = 0;
    bool prev_flag[16] = {};
    int  rem[16]       = {};
    int  ref_idx[2][4] = {};
    int  mvd[2][16][2] = {};   // [list][block][x, y]
    int  cbp           = 0;
    int  qp_delta      = 0;
    bool resid         = false;
    int  tc_luma[16]      = {};
    int  tc_chroma[2][4]  = {};
    bool cbf_luma[16]     = {};
    bool cbf_chroma[2][4] = {};
    int  cbf_dc           = 0;   // bit 0 luma DC, 1 Cb DC, 2 Cr DC

    // Residual slot: chunks written and their contents
    uint32_t mask = 0;
    bool     pcm  = false;
    int32_t  chunk[27][16] = {};
};

// Differences between two records, empty when equal
std::string diff(const MbRec &a, const MbRec &b);

struct SliceOut {
    std::vector<MbRec> mbs;
    uint32_t           err         = 0;
    int                next_mb     = 0;
    int                range_count = 0;
    size_t             end_pos     = 0;   // bit position when the slice closed
};

// Context of the macroblock at mb_addr, given the records decoded before it
using NbFn = std::function<NbCtx(int mb_addr, const std::vector<MbRec> &decoded)>;

// Slice data from start_bit, rbsp_stop_one_bit at stop_bit. byte_phase of the
// window is the bit position modulo 8.
SliceOut decode_slice(const std::vector<uint8_t> &rbsp, size_t start_bit, size_t stop_bit,
                      const SliceCfg &cfg, const NbFn &nb);

// Called after every residual block the reference decoder reads without error:
// bit positions before and after, nC, maxNumCoeff, TotalCoeff and the levels
// (saturated) from index 0 of the block
struct BlockEvent {
    const std::vector<uint8_t> *rbsp;
    size_t                      begin, end;
    int                         nc, max_coeff, total_coeff;
    const int32_t              *levels;
};
extern std::function<void(const BlockEvent &)> g_block_hook;

// ----------------------------------------------------------------------------
// Random slice generator
// ----------------------------------------------------------------------------
struct GenOptions {
    int  mbs          = 20;      // macroblocks in the slice, skips included
    int  skip_pct     = 20;
    int  pcm_pct      = 3;
    int  big_level    = 0;       // percent of levels with large magnitudes
    bool huge_levels  = false;   // levels past the 16-bit range
};

struct GenSlice {
    SliceCfg             cfg;
    std::vector<uint8_t> rbsp;
    size_t               start_bit = 0;
    size_t               stop_bit  = 0;
    std::vector<MbRec>   mbs;
    std::map<int, NbCtx> nb;
    int                  range_count = 0;
};

GenSlice generate_slice(std::mt19937 &rng, const SliceCfg &cfg, const GenOptions &opt);

// I_PCM chunk mask and chroma QP
constexpr uint32_t kPcmMask = 0x7f8ffffu;

}  // namespace cavlc
