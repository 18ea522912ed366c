// ============================================================================
// tb_dbf_thresh.cpp : edge thresholds against the model's tables
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <memory>

#include "Vids_dbf_thresh.h"
#include "ids_tables.h"
#include "verilated.h"

namespace {

int clip_qp(int v) { return std::clamp(v, 0, 51); }

}  // namespace

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    auto dut = std::make_unique<Vids_dbf_thresh>();
    long errors = 0, checked = 0;
    bool index_seen[52] = {};

    // Every QP pair, chroma offset and filter offset of the standard's ranges
    for (int chroma = 0; chroma < 2; ++chroma) {
        for (int chroma_offset = -12; chroma_offset <= 12; ++chroma_offset) {
            if (!chroma && chroma_offset != 0) continue;
            for (int offset_a = -12; offset_a <= 12; offset_a += 2) {
                for (int offset_b = -12; offset_b <= 12; offset_b += 2) {
                    for (int qp_p = 0; qp_p < 52; ++qp_p) {
                        for (int qp_q = 0; qp_q < 52; ++qp_q) {
                            dut->qp_p          = qp_p;
                            dut->qp_q          = qp_q;
                            dut->chroma        = chroma;
                            dut->chroma_offset = chroma_offset & 0x1f;
                            dut->offset_a      = offset_a & 0x1f;
                            dut->offset_b      = offset_b & 0x1f;
                            dut->eval();

                            int p = chroma ? ids::kChromaQp[clip_qp(qp_p + chroma_offset)] : qp_p;
                            int q = chroma ? ids::kChromaQp[clip_qp(qp_q + chroma_offset)] : qp_q;
                            int average = (p + q + 1) >> 1;
                            int index_a = clip_qp(average + offset_a);
                            int index_b = clip_qp(average + offset_b);
                            index_seen[index_a] = true;

                            unsigned tc0 = dut->tc0;
                            bool ok = dut->alpha == ids::kAlpha[index_a] &&
                                      dut->beta == ids::kBeta[index_b];
                            for (int bs = 0; bs < 3; ++bs)
                                ok &= ((tc0 >> (5 * bs)) & 0x1f) == ids::kTc0[index_a][bs];
                            ++checked;
                            if (!ok && errors++ < 10)
                                std::printf("FAIL qp %d/%d chroma %d offsets %d %d %d: alpha %d beta %d "
                                            "tc0 0x%04x, expected %d %d {%d %d %d}\n",
                                            qp_p, qp_q, chroma, chroma_offset, offset_a, offset_b,
                                            dut->alpha, dut->beta, tc0, ids::kAlpha[index_a],
                                            ids::kBeta[index_b], ids::kTc0[index_a][0],
                                            ids::kTc0[index_a][1], ids::kTc0[index_a][2]);
                        }
                    }
                }
            }
        }
    }
    int indices = int(std::count(index_seen, index_seen + 52, true));
    if (indices != 52) {
        std::printf("FAIL only %d of 52 indices driven\n", indices);
        ++errors;
    }
    dut->final();
    std::printf("ids_dbf_thresh: %ld edges checked, %d indices, %ld failures\n", checked, indices, errors);
    std::printf("%s\n", errors ? "TEST FAILED" : "TEST PASSED");
    return errors ? 1 : 0;
}
