// ============================================================================
// ids_cabac.cpp : CABAC arithmetic decoding engine
// ============================================================================
#include "ids_cabac.h"
#include "ids_tables.h"
#include <algorithm>

namespace ids {

void CabacEngine::init_contexts(int model, int slice_qp) {
    int qp = std::clamp(slice_qp, 0, 51);
    for (int i = 0; i < 1024; ++i) {
        int row;
        if (i < 460)
            row = i;
        else if (i >= 1012 && i < 1016)
            row = 460 + (i - 1012);
        else {
            ctx[i] = CabacContext{};
            continue;
        }
        int m     = kCabacInitMn[model][row][0];
        int n     = kCabacInitMn[model][row][1];
        int state = std::clamp(((m * qp) >> 4) + n, 1, 126);
        if (state <= 63) {
            ctx[i].state = uint8_t(63 - state);
            ctx[i].mps   = 0;
        } else {
            ctx[i].state = uint8_t(state - 64);
            ctx[i].mps   = 1;
        }
    }
}

void CabacEngine::init_engine(BitReader *reader) {
    reader_ = reader;
    range_  = 510;
    offset_ = reader_->u(9);
}

int CabacEngine::decode_decision(int ctx_idx) {
    CabacContext &c    = ctx[ctx_idx];
    uint32_t      lps  = kRangeTabLps[c.state][(range_ >> 6) & 3];
    int           bin;
    range_ -= lps;
    if (offset_ >= range_) {
        bin = !c.mps;
        offset_ -= range_;
        range_ = lps;
        if (c.state == 0) c.mps = uint8_t(1 - c.mps);
        c.state = kTransIdxLps[c.state];
    } else {
        bin     = c.mps;
        c.state = kTransIdxMps[c.state];
    }

    // renormalization
    while (range_ < 256) {
        range_  <<= 1;
        offset_ = (offset_ << 1) | reader_->bit();
    }
    ++counts.regular;
    if (bin_trace) fprintf(bin_trace, "BIN ctx=%d bin=%d range=%u offset=%u\n", ctx_idx, bin, range_, offset_);
    return bin;
}

int CabacEngine::decode_bypass() {
    offset_ = (offset_ << 1) | reader_->bit();
    int bin = 0;
    if (offset_ >= range_) {
        bin = 1;
        offset_ -= range_;
    }
    ++counts.bypass;
    if (bin_trace) fprintf(bin_trace, "BIN ctx=bypass bin=%d range=%u offset=%u\n", bin, range_, offset_);
    return bin;
}

int CabacEngine::decode_terminate() {
    range_ -= 2;
    int bin = 0;
    if (offset_ >= range_) {
        bin = 1;
    } else {
        while (range_ < 256) {
            range_  <<= 1;
            offset_ = (offset_ << 1) | reader_->bit();
        }
    }
    ++counts.terminate;
    if (bin_trace) fprintf(bin_trace, "BIN ctx=276 bin=%d range=%u offset=%u\n", bin, range_, offset_);
    return bin;
}

}  // namespace ids
