// ============================================================================
// tb_cabac_engine.cpp : two-bin engine against the reference model engine
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstdint>
#include <random>
#include <vector>
#include <memory>
#include "Vids_cabac_engine.h"
#include "verilated.h"
#include "ids_cabac.h"

namespace {

constexpr int KIND_DECISION  = 0;
constexpr int KIND_BYPASS    = 1;
constexpr int KIND_TERMINATE = 2;

struct Stream {
    std::vector<uint8_t> bytes;
    uint64_t window(size_t pos) const {
        uint64_t w = 0;
        for (int i = 0; i < 64; ++i) {
            size_t p = pos + i;
            uint64_t b = (p / 8 < bytes.size()) ? (bytes[p / 8] >> (7 - p % 8)) & 1 : 0;
            w = (w << 1) | b;
        }
        return w;
    }
};

int decode(ids::CabacEngine &m, int kind, int ctx) {
    if (kind == KIND_BYPASS) return m.decode_bypass();
    if (kind == KIND_TERMINATE) return m.decode_terminate();
    return m.decode_decision(ctx);
}

}  // namespace

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    const uint32_t seed  = 20261220;
    const int      steps = 200000;
    std::mt19937   rng(seed);

    Stream s;
    s.bytes.resize(steps * 4 + 64);
    for (auto &b : s.bytes) b = uint8_t(rng());
    s.bytes[0] &= 0x7f;

    ids::BitReader reader(s.bytes.data(), s.bytes.size());
    ids::CabacEngine model;
    model.init_engine(&reader);

    auto dut = std::make_unique<Vids_cabac_engine>();
    size_t pos = 0;
    auto tick = [&]() {
        dut->bits_window = s.window(pos);
        dut->eval();
        if (dut->bits_advance) pos += dut->bits_advance_len;
        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
    };

    dut->bits_valid = 1;
    dut->rst_n = 0;
    tick();
    tick();
    dut->rst_n = 1;
    dut->init = 1;
    tick();
    dut->init = 0;

    long errors = 0, bins = 0, cycles = 0, reinits = 0;
    for (int step = 0; step < steps && errors < 10; ++step) {
        int kind1 = (rng() % 20 == 0) ? KIND_TERMINATE : (rng() % 4 == 0) ? KIND_BYPASS : KIND_DECISION;
        int kind2_if0 = (rng() % 4 == 0) ? KIND_BYPASS : (rng() % 16 == 0) ? KIND_TERMINATE : KIND_DECISION;
        int kind2_if1 = (rng() % 4 == 0) ? KIND_BYPASS : (rng() % 16 == 0) ? KIND_TERMINATE : KIND_DECISION;
        bool two_if0 = (rng() % 4) != 0, two_if1 = (rng() % 4) != 0;
        bool same0 = (rng() % 5) == 0, same1 = (rng() % 5) == 0;
        ids::CabacContext c0{uint8_t(rng() % 63), uint8_t(rng() & 1)};
        ids::CabacContext c1{uint8_t(rng() % 63), uint8_t(rng() & 1)};
        ids::CabacContext c2{uint8_t(rng() % 63), uint8_t(rng() & 1)};

        dut->req_valid      = 1;
        dut->req_kind1      = kind1;
        dut->req_state1     = (c0.mps << 6) | c0.state;
        dut->req_two_if0    = two_if0;
        dut->req_two_if1    = two_if1;
        dut->req_kind2_if0  = kind2_if0;
        dut->req_kind2_if1  = kind2_if1;
        dut->req_state2_if0 = (c1.mps << 6) | c1.state;
        dut->req_state2_if1 = (c2.mps << 6) | c2.state;
        dut->req_same2_if0  = same0;
        dut->req_same2_if1  = same1;

        // Reference, sequential
        model.ctx[0] = c0;
        model.ctx[1] = c1;
        model.ctx[2] = c2;
        int b1 = decode(model, kind1, 0);
        ids::CabacContext after1 = model.ctx[0];
        int b2 = -1, ctx2 = 0;
        int kind2 = b1 ? kind2_if1 : kind2_if0;
        bool ref_two = (b1 ? two_if1 : two_if0) && kind1 != KIND_TERMINATE;
        if (ref_two) {
            ctx2 = b1 ? (same1 ? 0 : 2) : (same0 ? 0 : 1);
            b2 = decode(model, kind2, ctx2);
        }

        tick();
        ++cycles;
        dut->req_valid = 0;
        if (!dut->rsp_valid) {
            printf("FAIL step %d: no response\n", step);
            ++errors;
            continue;
        }
        bins += ref_two ? 2 : 1;
        if (!ref_two && dut->rsp_two) {
            printf("FAIL step %d: second bin reported\n", step);
            ++errors;
        }
        bool bad = dut->rsp_bin1 != b1 || dut->range_q != model.range() || dut->offset_q != model.offset() ||
                   pos != reader.pos();
        if (kind1 == KIND_DECISION)
            bad |= dut->rsp_state1 != uint32_t((after1.mps << 6) | after1.state);
        if (ref_two) {
            bad |= dut->rsp_bin2 != uint32_t(b2) || !dut->rsp_two;
            if (kind2 == KIND_DECISION)
                bad |= dut->rsp_state2 != uint32_t((model.ctx[ctx2].mps << 6) | model.ctx[ctx2].state);
        }
        if (bad) {
            printf("FAIL step %d kind %d/%d two %d: bins %d,%d expected %d,%d range %u/%u offset %u/%u pos %zu/%zu\n",
                   step, kind1, kind2, int(ref_two), dut->rsp_bin1, dut->rsp_bin2, b1, b2, dut->range_q, model.range(),
                   dut->offset_q, model.offset(), pos, reader.pos());
            ++errors;
        }

        // A terminate bin of 1 ends the arithmetic code, so restart both
        if ((kind1 == KIND_TERMINATE && b1 == 1) || (ref_two && kind2 == KIND_TERMINATE && b2 == 1)) {
            model.init_engine(&reader);
            dut->init = 1;
            tick();
            dut->init = 0;
            ++reinits;
        }
    }
    dut->final();
    printf("cabac engine: %ld bins in %ld request cycles, %ld re-initializations, seed %u\n", bins, cycles,
           reinits, seed);
    if (errors) {
        printf("cabac engine: FAILED, %ld mismatches\n", errors);
        return 1;
    }
    printf("cabac engine: PASSED\n");
    return 0;
}
