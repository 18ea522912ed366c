// ============================================================================
// ids_sg_cabac.h : CABAC arithmetic encoder for synthesized slices
// ============================================================================
#pragma once
#include <cstdint>
#include <cstdlib>

#include "ids_sg_bits.h"

namespace ids_sg {

extern const uint8_t kCabacRangeLps[64][4];
extern const uint8_t kCabacNextLps[64];

class CabacWriter {
public:
    // Contexts of the I table or of cabac_init_idc 0 (the only ones written)
    void init_contexts(bool intra_slice, int slice_qp);
    void start(BitWriter *out);

    void decision(int ctx, int bin);
    void bypass(int bin);
    // A terminate bin of 1 flushes the engine; the last bit written is a 1.
    void terminate(int bin);

private:
    void put_bit(int bit);
    void renorm();
    void flush();

    BitWriter *out_           = nullptr;
    uint32_t   low_           = 0;
    uint32_t   range_         = 510;
    int        outstanding_   = 0;
    bool       first_bit_     = true;
    uint8_t    state_[1024]   = {};
    uint8_t    mps_[1024]     = {};
    bool       ready_[1024]   = {};
};

}  // namespace ids_sg
