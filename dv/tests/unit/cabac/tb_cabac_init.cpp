// ============================================================================
// tb_cabac_init.cpp : context initialization against the reference model
// ============================================================================
#include <cstdio>
#include <memory>

#include "Vids_cabac_init.h"
#include "ids_cabac.h"
#include "verilated.h"

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    auto dut = std::make_unique<Vids_cabac_init>();
    auto tick = [&]() {
        dut->clk = 1;
        dut->eval();
        dut->clk = 0;
        dut->eval();
    };

    dut->rst_n = 0;
    dut->start = 0;
    tick();
    tick();
    dut->rst_n = 1;
    tick();

    constexpr int kContexts = 460;
    long errors = 0, checked = 0;
    ids::CabacEngine model;
    for (int m = 0; m < 4 && errors < 10; ++m) {
        for (int qp = 0; qp < 52 && errors < 10; ++qp) {
            model.init_contexts(m, qp);
            bool written[kContexts] = {};
            dut->model = m;
            dut->qp    = qp;
            dut->start = 1;
            tick();
            dut->start = 0;
            bool done = false;
            for (int cycle = 0; cycle < 200 && !done; ++cycle) {
                dut->eval();
                if (dut->wr_valid) {
                    for (int k = 0; k < 8; ++k) {
                        int ctx = dut->wr_row * 8 + k;
                        if (ctx >= kContexts) continue;
                        uint32_t state = (dut->wr_state >> (7 * k)) & 0x7f;
                        uint32_t want  = (uint32_t(model.ctx[ctx].mps) << 6) | model.ctx[ctx].state;
                        written[ctx]   = true;
                        ++checked;
                        if (state != want && errors++ < 10)
                            printf("FAIL model %d qp %d ctx %d: state %u expected %u\n", m, qp, ctx, state, want);
                    }
                }
                done = dut->done;
                tick();
            }
            if (!done) {
                printf("FAIL model %d qp %d: no done\n", m, qp);
                ++errors;
            }
            for (int c = 0; c < kContexts; ++c) {
                if (!written[c] && errors++ < 10) printf("FAIL model %d qp %d: ctx %d not written\n", m, qp, c);
            }
        }
    }
    dut->final();
    printf("cabac init: %ld context states for 4 models and 52 QPs\n", checked);
    if (errors) {
        printf("cabac init: FAILED, %ld mismatches\n", errors);
        return 1;
    }
    printf("cabac init: PASSED\n");
    return 0;
}
