// ============================================================================
// ids_sg_synth.h : macroblock-level writer for synthesized pictures
// ============================================================================
#pragma once
#include <array>
#include <cstdint>
#include <vector>

#include "ids_sg_bits.h"
#include "ids_sg_cabac.h"
#include "ids_sg_syntax.h"

namespace ids_sg {

enum MbKind { kMbSkip, kMbPcm, kMbI16, kMbI4, kMbInter };

// ----------------------------------------------------------------------------
// One macroblock as the case wants it coded
// ----------------------------------------------------------------------------
struct Mb {
    MbKind kind = kMbSkip;

    // intra modes, -1 picks a mode the neighbours allow
    int i16_mode    = -1;
    int chroma_mode = -1;
    int i4_mode[16] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};

    // inter: P mb_type 0..3, sub_mb_type per 8x8, ref_idx per partition,
    // mvd per (sub-)partition in syntax order
    int                             part       = 0;
    int                             sub[4]     = {0, 0, 0, 0};
    int                             ref_idx[4] = {0, 0, 0, 0};
    std::vector<std::array<int, 2>> mvd;

    // residual; I16 uses luma bits 0..3 all set or all clear
    int     cbp      = 0;
    int     qp_delta = 0;
    int     luma[16][16]         = {};
    int     luma_dc[16]          = {};
    int     chroma_dc[2][4]      = {};
    int     chroma_ac[2][4][16]  = {};
    uint8_t pcm[384]             = {};
};

struct SliceDesc {
    int first_mb           = 0;
    int end_mb             = 0;  // exclusive, may run past the picture
    int qp_delta           = 0;
    int disable_deblocking = 0;
    int alpha_offset_div2  = 0;
    int beta_offset_div2   = 0;
    int end_flag_at        = -1;  // CABAC: end_of_slice_flag of 1 after this macroblock
    int extra_bytes        = 0;   // bytes appended after the slice data
};

struct PictureDesc {
    int                    type        = kSliceI;
    bool                   idr         = false;
    int                    nal_ref_idc = 1;
    int                    frame_num   = 0;
    int                    idr_pic_id  = 0;
    int                    num_ref_active = 1;
    int                    num_ref_active_l1 = 1;
    int                    poc_lsb        = 0;
    int                    delta_poc0     = 0;
    bool                   long_term_reference = false;
    std::vector<ListMod>   mods[2];
    std::vector<Mmco>      mmco;
    std::vector<SliceDesc> slices;
    std::vector<Mb>        mbs;
};

// Bit positions of one coded macroblock, inside the slice RBSP
struct MbBits {
    int                 addr           = 0;
    size_t              start          = 0;
    size_t              end            = 0;
    size_t              residual_start = 0;
    std::vector<size_t> mvd_start;
    std::vector<size_t> mvd_end;
};

struct SliceOut {
    int                  nal_type = 1;
    int                  ref_idc  = 1;
    std::vector<uint8_t> rbsp;
    std::vector<MbBits>  mbs;
};

// ----------------------------------------------------------------------------
// Writer
// ----------------------------------------------------------------------------
class SynthWriter {
public:
    SynthWriter(const Sps &sps, const Pps &pps) : sps_(sps), pps_(pps) {}
    std::vector<SliceOut> encode(const PictureDesc &pic);

private:
    struct State {
        bool   done  = false;
        int    slice = -1;
        MbKind kind  = kMbSkip;
        int    total[16]       = {};
        int    total_c[2][4]   = {};
        int    i4[16]          = {};
        int    cbp             = 0;
        int    chroma_mode     = 0;
        int    i16_dc_coded    = 0;
        int    mvd_abs[16][2]  = {};
    };

    // neighbours
    const State *neighbour(int addr, int dx, int dy) const;
    int          nc_luma(int addr, int blk, const State &cur) const;
    int          nc_chroma(int addr, int comp, int blk, const State &cur) const;
    int          pick_i16(int addr, int wanted) const;
    int          pick_chroma(int addr, int wanted) const;
    int          pick_i4(int addr, int blk, int wanted, const State &cur) const;
    int          pred_i4(int addr, int blk, const State &cur) const;

    // CAVLC
    void write_mb_cavlc(BitWriter &w, int addr, const Mb &mb, MbBits &bits);
    void write_residual(BitWriter &w, int addr, const Mb &mb, State &st, MbBits &bits);

    // CABAC
    void write_mb_cabac(BitWriter &w, int addr, const Mb &mb, MbBits &bits);
    void cabac_mvd(int addr, int comp, int value);

    const Sps         &sps_;
    const Pps         &pps_;
    const PictureDesc *pic_       = nullptr;
    int                slice_idx_ = 0;
    int                width_     = 0;
    std::vector<State> state_;
    CabacWriter        cabac_;
};

// Number of mvd pairs the partitioning of a macroblock codes
int mvd_count(const Mb &mb);

}  // namespace ids_sg
