// ============================================================================
// ids_streamgen.cpp : command line of the stream generator
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "ids_sg_bits.h"
#include "ids_sg_cabac.h"
#include "ids_sg_cases.h"
#include "ids_sg_cavlc.h"
#include "ids_sg_cut.h"
#include "ids_sg_damage.h"
#include "ids_sg_frame.h"
#include "ids_sg_rewrite.h"
#include "ids_sg_yuv.h"

using namespace ids_sg;

namespace {

void usage() {
    fprintf(stderr,
            "usage: ids_streamgen rewrite EDITS IN.264 OUT.264\n"
            "       ids_streamgen synth [--seed N] CASE OUT.264 [KNOWN.yuv]\n"
            "       ids_streamgen damage SEED KINDS IN.264 OUT.264\n"
            "       ids_streamgen frame RULES IN.264 OUT.264\n"
            "       ids_streamgen cut trunc|corrupt TRACE IN.264 OUT.264\n"
            "       ids_streamgen dump IN.264\n"
            "       ids_streamgen yuvdiff A.yuv B.yuv WIDTH HEIGHT\n"
            "       ids_streamgen mbcmp A.yuv FRAME_A B.yuv FRAME_B WIDTH HEIGHT FIRST_MB END_MB\n"
            "       ids_streamgen list\n"
            "       ids_streamgen selftest\n");
}

// ----------------------------------------------------------------------------
// Self test: code tables and a CABAC round trip through a plain decoder
// ----------------------------------------------------------------------------
struct RoundTripDecoder {
    BitReader reader;
    uint32_t  range = 510, offset = 0;
    uint8_t   state[16] = {}, mps[16] = {};

    RoundTripDecoder(const std::vector<uint8_t> &data, size_t start) : reader(data.data(), data.size()) {
        while (reader.pos() < start) reader.bit();
        offset = reader.u(9);
    }
    int decision(int ctx) {
        uint32_t lps = kCabacRangeLps[state[ctx]][(range >> 6) & 3];
        int      bin;
        range -= lps;
        if (offset >= range) {
            bin = !mps[ctx];
            offset -= range;
            range = lps;
            if (!state[ctx]) mps[ctx] ^= 1;
            state[ctx] = kCabacNextLps[state[ctx]];
        } else {
            bin = mps[ctx];
            if (state[ctx] < 62) ++state[ctx];
        }
        while (range < 256) {
            range <<= 1;
            offset = (offset << 1) | reader.bit();
        }
        return bin;
    }
    int bypass() {
        offset = (offset << 1) | reader.bit();
        if (offset >= range) {
            offset -= range;
            return 1;
        }
        return 0;
    }
    int terminate() {
        range -= 2;
        if (offset >= range) return 1;
        while (range < 256) {
            range <<= 1;
            offset = (offset << 1) | reader.bit();
        }
        return 0;
    }
};

int selftest() {
    std::string fault;
    if (!cavlc_tables_ok(fault)) {
        fprintf(stderr, "selftest: %s is not prefix-free\n", fault.c_str());
        return 1;
    }

    // Contexts 60 to 62 start in a known state at QP 26 (m 0, n 41 and 63).
    for (int trial = 0; trial < 200; ++trial) {
        Random           rng(uint64_t(trial) + 1);
        BitWriter        w;
        CabacWriter      enc;
        std::vector<int> kind, bins;
        w.put(0x5, 3);
        enc.init_contexts(true, 26);
        enc.start(&w);
        int count = rng.range(1, 400);
        for (int i = 0; i < count; ++i) {
            int k   = rng.range(0, 4);
            int bin = rng.chance(k == 0 ? 90 : 50);
            if (k == 4) bin = 0;
            kind.push_back(k);
            bins.push_back(bin);
            if (k < 3)
                enc.decision(60 + k, bin);
            else if (k == 3)
                enc.bypass(bin);
            else
                enc.terminate(0);
        }
        enc.terminate(1);
        size_t end = w.bits();

        RoundTripDecoder dec(w.data(), 3);
        dec.state[0] = 63 - 41;
        dec.state[1] = dec.state[2] = 0;
        for (int i = 0; i < count; ++i) {
            int k = kind[size_t(i)], got;
            if (k < 3)
                got = dec.decision(k);
            else if (k == 3)
                got = dec.bypass();
            else
                got = dec.terminate();
            if (got != bins[size_t(i)]) {
                fprintf(stderr, "selftest: CABAC trial %d bin %d decoded %d, coded %d\n", trial, i, got,
                        bins[size_t(i)]);
                return 1;
            }
        }
        if (!dec.terminate() || dec.reader.pos() != end) {
            fprintf(stderr, "selftest: CABAC trial %d ends at bit %zu, flush wrote %zu\n", trial, dec.reader.pos(),
                    end);
            return 1;
        }
    }
    printf("selftest: code tables prefix-free, 200 CABAC round trips exact\n");
    return 0;
}

}  // namespace

// ============================================================================
// Main
// ============================================================================
int main(int argc, char **argv) {
    if (argc < 2) {
        usage();
        return 2;
    }
    std::string cmd = argv[1];

    if (cmd == "selftest") return selftest();

    if (cmd == "list") {
        for (const CaseEntry &c : synth_cases()) printf("%-22s %s\n", c.name, c.summary);
        return 0;
    }

    if (cmd == "dump" && argc == 3) {
        std::vector<uint8_t> in;
        if (!read_file(argv[2], in)) {
            fprintf(stderr, "ids_streamgen: cannot read %s\n", argv[2]);
            return 1;
        }
        dump_stream(in, stdout);
        return 0;
    }

    if (cmd == "yuvdiff" && argc == 6) {
        Yuv a, b;
        int w = atoi(argv[4]), h = atoi(argv[5]), frame, mb;
        if (w % 16 || h % 16 || !load_yuv(argv[2], w, h, a) || !load_yuv(argv[3], w, h, b)) {
            fprintf(stderr, "ids_streamgen: cannot compare %s and %s\n", argv[2], argv[3]);
            return 2;
        }
        if (!first_difference(a, b, frame, mb)) {
            printf("identical, %d frames\n", a.frames());
            return 0;
        }
        printf("differ, %d and %d frames, first at frame %d macroblock %d\n", a.frames(), b.frames(), frame, mb);
        return 1;
    }

    if (cmd == "mbcmp" && argc == 10) {
        Yuv a, b;
        int fa = atoi(argv[3]), fb = atoi(argv[5]), w = atoi(argv[6]), h = atoi(argv[7]);
        int first = atoi(argv[8]), end = atoi(argv[9]);
        if (w % 16 || h % 16 || !load_yuv(argv[2], w, h, a) || !load_yuv(argv[4], w, h, b) || fa >= a.frames() ||
            fb >= b.frames() || end > (w / 16) * (h / 16)) {
            fprintf(stderr, "ids_streamgen: cannot compare %s and %s\n", argv[2], argv[4]);
            return 2;
        }
        for (int mb = first; mb < end; ++mb) {
            if (!a.mb_equal(fa, b, fb, mb)) {
                printf("macroblock %d differs\n", mb);
                return 1;
            }
        }
        return 0;
    }

    if (cmd == "rewrite" && argc == 5) {
        std::vector<uint8_t> in, out;
        std::string          error;
        if (!read_file(argv[3], in)) {
            fprintf(stderr, "ids_streamgen: cannot read %s\n", argv[3]);
            return 1;
        }
        if (!rewrite_stream(argv[2], in, out, error)) {
            fprintf(stderr, "ids_streamgen: %s\n", error.c_str());
            return 1;
        }
        if (!write_file(argv[4], out)) {
            fprintf(stderr, "ids_streamgen: cannot write %s\n", argv[4]);
            return 1;
        }
        return 0;
    }

    if (cmd == "frame" && argc == 5) {
        std::vector<uint8_t> in, out;
        std::string          info, error;
        if (!read_file(argv[3], in)) {
            fprintf(stderr, "ids_streamgen: cannot read %s\n", argv[3]);
            return 1;
        }
        if (!frame_stream(argv[2], in, out, info, error)) {
            fprintf(stderr, "ids_streamgen: %s\n", error.c_str());
            return 1;
        }
        if (!write_file(argv[4], out)) {
            fprintf(stderr, "ids_streamgen: cannot write %s\n", argv[4]);
            return 1;
        }
        fputs(info.c_str(), stdout);
        return 0;
    }

    if (cmd == "damage" && argc == 6) {
        std::vector<uint8_t> in, out;
        std::string          log, error;
        if (!read_file(argv[4], in)) {
            fprintf(stderr, "ids_streamgen: cannot read %s\n", argv[4]);
            return 1;
        }
        if (!damage_stream(strtoull(argv[2], nullptr, 0), argv[3], in, out, log, error)) {
            fprintf(stderr, "ids_streamgen: %s\n", error.c_str());
            return 1;
        }
        if (!write_file(argv[5], out)) {
            fprintf(stderr, "ids_streamgen: cannot write %s\n", argv[5]);
            return 1;
        }
        fputs(log.c_str(), stdout);
        return 0;
    }

    if (cmd == "cut" && argc == 6) {
        std::vector<uint8_t> trace, in, out;
        std::string          info, error;
        if (!read_file(argv[3], trace) || !read_file(argv[4], in)) {
            fprintf(stderr, "ids_streamgen: cannot read %s or %s\n", argv[3], argv[4]);
            return 1;
        }
        if (!cut_field_bottom(argv[2], std::string(trace.begin(), trace.end()), in, out, info, error)) {
            fprintf(stderr, "ids_streamgen: %s\n", error.c_str());
            return 1;
        }
        if (!write_file(argv[5], out)) {
            fprintf(stderr, "ids_streamgen: cannot write %s\n", argv[5]);
            return 1;
        }
        fputs(info.c_str(), stdout);
        return 0;
    }

    if (cmd == "synth" && argc > 3 && strcmp(argv[2], "--seed") == 0) {
        set_seed_offset(strtoull(argv[3], nullptr, 0));
        argv += 2;
        argc -= 2;
    }
    if (cmd == "synth" && (argc == 4 || argc == 5)) {
        for (const CaseEntry &c : synth_cases()) {
            if (strcmp(c.name, argv[2]) != 0) continue;
            CaseResult result;
            if (!c.build(result)) {
                fprintf(stderr, "ids_streamgen: case %s could not be built\n", c.name);
                return 1;
            }
            if (!write_file(argv[3], result.stream)) {
                fprintf(stderr, "ids_streamgen: cannot write %s\n", argv[3]);
                return 1;
            }
            if (argc == 5) {
                if (result.known_frame.empty()) {
                    fprintf(stderr, "ids_streamgen: case %s has no known frame\n", c.name);
                    return 1;
                }
                if (!write_file(argv[4], result.known_frame)) {
                    fprintf(stderr, "ids_streamgen: cannot write %s\n", argv[4]);
                    return 1;
                }
            }
            fputs(result.info.c_str(), stdout);
            return 0;
        }
        fprintf(stderr, "ids_streamgen: no case %s\n", argv[2]);
        return 1;
    }

    usage();
    return 2;
}
