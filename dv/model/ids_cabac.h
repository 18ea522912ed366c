// ============================================================================
// ids_cabac.h : CABAC arithmetic decoding engine
// ============================================================================
#pragma once
#include <cstdint>
#include <cstdio>
#include "ids_bits.h"

namespace ids {

struct CabacContext {
    uint8_t state = 0;
    uint8_t mps   = 0;
};

struct BinCounts {
    uint64_t regular   = 0;
    uint64_t bypass    = 0;
    uint64_t terminate = 0;
};

class CabacEngine {
public:
    // Context initialization (clause 9.3.1.1); model 0 is I/SI, 1..3 cabac_init_idc + 1
    void init_contexts(int model, int slice_qp);
    // Engine initialization (clause 9.3.1.2), reads nine bits
    void init_engine(BitReader *reader);

    int decode_decision(int ctx_idx);
    int decode_bypass();
    int decode_terminate();

    uint32_t range() const { return range_; }
    uint32_t offset() const { return offset_; }
    bool     invariant_ok() const { return range_ >= 256 && range_ <= 510 && offset_ < range_; }

    CabacContext ctx[1024];
    BinCounts    counts;
    FILE        *bin_trace = nullptr;

private:
    BitReader *reader_ = nullptr;
    uint32_t   range_  = 510;
    uint32_t   offset_ = 0;
};

}  // namespace ids
