// ============================================================================
// tb_cavlc.cpp : ids_cavlc against the testbench's slice data decoder
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_cavlc_top.h"
#include "cavlc_ref.h"
#include "h264_stream.h"
#include "ids_model_api.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

using namespace cavlc;

namespace {

std::mt19937 rng(20261221);

int  rnd(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(int pct) { return rnd(0, 99) < pct; }

template <typename T> uint64_t bits_of(const T &v, int lsb, int width) {
    return (uint64_t(v) >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}

template <size_t N> uint64_t bits_of(const VlWide<N> &w, int lsb, int width) {
    uint64_t v = 0;
    for (int b = 0; b < width; ++b) v |= uint64_t(w[(lsb + b) / 32] >> ((lsb + b) % 32) & 1) << b;
    return v;
}

int sext(uint64_t v, int width) { return int(int64_t(v << (64 - width)) >> (64 - width)); }

enum SynKind { SYN_MB = 0, SYN_SLICE_START = 1, SYN_SLICE_END = 2, SYN_PIC_END = 3 };

struct Slot {
    uint32_t mask = 0;
    bool     pcm  = false;
    int32_t  chunk[27][16] = {};
};

// One slice as the harness plays it
struct Job {
    SliceCfg             cfg;
    std::vector<uint8_t> rbsp;
    size_t               start_bit = 0;
    size_t               stop_bit  = 0;
    std::map<int, NbCtx> nb;
    SliceOut             expect;
    std::string          name;
};

class Bench {
public:
    explicit Bench(Vtb_cavlc_top *top) : top_(top) {
#if VM_TRACE
        if (std::getenv("TB_TRACE")) {
            Verilated::traceEverOn(true);
            trace_ = new VerilatedVcdC;
            top_->trace(trace_, 99);
            trace_->open(std::getenv("TB_TRACE"));
        }
#endif
    }
#if VM_TRACE
    VerilatedVcdC *trace_      = nullptr;
    uint64_t       trace_from_ = std::getenv("TB_TRACE_FROM") ? std::strtoull(std::getenv("TB_TRACE_FROM"), nullptr, 10) : 0;
#endif

    Vtb_cavlc_top *top_;
    uint64_t       cycle_     = 0;
    int            errors_    = 0;
    int            valid_pct_ = 80;
    int            ready_pct_ = 80;
    int            slot_pct_  = 90;
    int            nb_latency_ = 2;
    uint64_t       busy_cycles_ = 0;
    uint64_t       coeffs_      = 0;

    void tick() {
        top_->clk = 0;
        top_->eval();
        top_->contextp()->timeInc(1);
#if VM_TRACE
        if (trace_ && cycle_ >= trace_from_) trace_->dump(top_->contextp()->time());
#endif
        top_->clk = 1;
        top_->eval();
        top_->contextp()->timeInc(1);
#if VM_TRACE
        if (trace_ && cycle_ >= trace_from_) trace_->dump(top_->contextp()->time());
#endif
        ++cycle_;
    }

    void reset() {
        top_->rst_n = 0;
        for (int i = 0; i < 5; ++i) tick();
        top_->rst_n = 1;
    }

    void error(const std::string &msg) {
        if (errors_ < 20) std::printf("error: cycle %llu: %s\n", (unsigned long long)cycle_, msg.c_str());
        ++errors_;
    }

    MbRec read_mb() const {
        MbRec m;
        m.mb_addr = top_->mb_addr;
        m.field   = top_->mb_field;
        m.cls     = top_->mb_class;
        m.mb_type = top_->mb_type;
        m.part    = top_->mb_part;
        for (int q = 0; q < 4; ++q) {
            m.part_pred[q] = int(bits_of(top_->mb_part_pred, 2 * q, 2));
            m.sub_part[q]  = int(bits_of(top_->mb_sub_part, 2 * q, 2));
            for (int l = 0; l < 2; ++l) m.ref_idx[l][q] = int(bits_of(top_->mb_ref_idx, (l * 4 + q) * 5, 5));
        }
        m.t8          = top_->mb_transform_8x8;
        m.i16_mode    = top_->mb_i16_mode;
        m.chroma_mode = top_->mb_chroma_mode;
        for (int b = 0; b < 16; ++b) {
            m.prev_flag[b] = top_->mb_prev_intra_flag >> b & 1;
            m.rem[b]       = int(bits_of(top_->mb_rem_intra_mode, 3 * b, 3));
            m.tc_luma[b]   = int(bits_of(top_->mb_total_coeff_luma, 5 * b, 5));
            m.cbf_luma[b]  = top_->mb_cbf_luma >> b & 1;
            for (int l = 0; l < 2; ++l)
                for (int c = 0; c < 2; ++c) m.mvd[l][b][c] = sext(bits_of(top_->mb_mvd, ((l * 16 + b) * 2 + c) * 16, 16), 16);
        }
        for (int c = 0; c < 2; ++c)
            for (int k = 0; k < 4; ++k) {
                m.tc_chroma[c][k]  = int(bits_of(top_->mb_total_coeff_chroma, (c * 4 + k) * 5, 5));
                m.cbf_chroma[c][k] = bits_of(top_->mb_cbf_chroma_ac, c * 4 + k, 1);
            }
        m.cbp      = top_->mb_cbp;
        m.qp_delta = sext(top_->mb_qp_delta, 7);
        m.resid    = top_->mb_resid;
        m.cbf_dc   = top_->mb_cbf_dc;
        return m;
    }

    // Plays a sequence of slices of one picture and compares everything seen.
    // With reset_at, the core is reset that many cycles into the first slice
    // and nothing is compared.
    void play(std::vector<Job> &jobs, bool pic_end, uint64_t reset_at = 0) {
        std::deque<Slot> slots;
        Slot             open;
        std::vector<int> kinds;
        std::vector<MbRec> mbs;
        std::vector<std::pair<uint32_t, int>> ends;
        std::deque<std::pair<uint64_t, int>> nb_pending;   // response cycle, address
        int              range_seen = 0, range_expect = 0;
        uint32_t         err_seen = 0;

        for (auto &job : jobs) range_expect += job.expect.range_count;

        size_t job_idx = 0;
        bool   in_slice = false, started = false;
        size_t pos = 0;
        bool   pic_end_sent = false;
        int    idle = 0;
        uint64_t slice_cycles = 0;
        std::vector<size_t> done_pos;
        std::vector<uint32_t> done_err;

        // Each call is a picture of its own
        top_->bits_start   = 0;
        top_->bits_pic_end = 0;
        top_->pic_start    = 1;
        tick();
        top_->pic_start    = 0;
        const uint64_t guard_max = std::getenv("TB_GUARD") ? std::strtoull(std::getenv("TB_GUARD"), nullptr, 10) : 4000000;
        for (uint64_t guard = 0; guard < guard_max; ++guard) {
            Job *job = job_idx < jobs.size() ? &jobs[job_idx] : nullptr;

            // Slice start, after the previous slice's done
            top_->bits_start = 0;
            if (!in_slice && job && !started && chance(70)) {
                const SliceCfg &c          = job->cfg;
                top_->width_mbs            = c.width;
                top_->height_mbs           = c.height;
                top_->transform_8x8_mode   = c.t8mode;
                top_->direct_8x8_inference = c.direct8x8;
                top_->slice_type           = c.slice_type;
                top_->first_mb             = c.first_mb;
                top_->mbaff_frame          = c.mbaff;
                top_->num_ref_l0_minus1    = c.nref0;
                top_->num_ref_l1_minus1    = c.nref1;
                top_->bits_start           = 1;
                in_slice                   = true;
                started                    = true;
                pos                        = job->start_bit;
            }
            top_->bits_pic_end = 0;
            if (!job && !pic_end_sent && pic_end && chance(50)) {
                top_->bits_pic_end = 1;
                pic_end_sent       = true;
            }

            // Window
            top_->bits_valid = 0;
            if (in_slice && !top_->bits_start && chance(valid_pct_)) {
                uint64_t w = 0;
                for (int i = 0; i < 64; ++i) {
                    size_t p = pos + i;
                    int    b = (p / 8 < job->rbsp.size()) ? (job->rbsp[p / 8] >> (7 - p % 8)) & 1 : 0;
                    w        = (w << 1) | uint64_t(b);
                }
                top_->bits_valid      = 1;
                top_->bits_window     = w;
                top_->bits_avail      = job->stop_bit > pos ? uint32_t(std::min<size_t>(64, job->stop_bit - pos)) : 0;
                top_->bits_byte_phase = pos % 8;
            }

            // Neighbour service with a fixed response latency
            // Like ids_mbp, a request waits while a record is offered
            top_->nb_req_ready = chance(ready_pct_) && !top_->syn_valid;
            top_->nb_rsp_valid = 0;
            if (!nb_pending.empty() && nb_pending.front().first <= cycle_) {
                int   addr = nb_pending.front().second;
                NbCtx c;
                if (job && job->nb.count(addr)) c = job->nb[addr];
                nb_pending.pop_front();
                top_->nb_rsp_valid = 1;
                top_->nb_pair      = (c.pair_a_avail << 3) | (c.pair_a_field << 2) | (c.pair_b_avail << 1) | c.pair_b_field;
                uint32_t aa = 0, ba = 0, atc = 0, btc = 0, aca = 0, bca = 0, actc = 0, bctc = 0;
                for (int i = 0; i < 4; ++i) {
                    aa |= uint32_t(c.a_avail[i]) << i;
                    ba |= uint32_t(c.b_avail[i]) << i;
                    atc |= uint32_t(c.a_tc[i]) << (5 * i);
                    btc |= uint32_t(c.b_tc[i]) << (5 * i);
                }
                for (int k = 0; k < 2; ++k)
                    for (int i = 0; i < 2; ++i) {
                        aca |= uint32_t(c.a_cavail[k][i]) << (2 * k + i);
                        bca |= uint32_t(c.b_cavail[k][i]) << (2 * k + i);
                        actc |= uint32_t(c.a_ctc[k][i]) << (5 * (2 * k + i));
                        bctc |= uint32_t(c.b_ctc[k][i]) << (5 * (2 * k + i));
                    }
                top_->nb_a_avail        = aa;
                top_->nb_b_avail        = ba;
                top_->nb_a_tc           = atc;
                top_->nb_b_tc           = btc;
                top_->nb_a_chroma_avail = aca;
                top_->nb_b_chroma_avail = bca;
                top_->nb_a_chroma_tc    = actc;
                top_->nb_b_chroma_tc    = bctc;
            }

            top_->syn_ready = chance(ready_pct_);
            top_->wr_ready  = chance(slot_pct_);
            top_->clk       = 0;
            top_->eval();

            // Sample handshakes
            bool adv = top_->bits_advance;
            int  adv_len = top_->bits_advance_len;
            if (adv && !top_->bits_valid) error("advance without a valid window");
            if (top_->nb_req_valid && top_->nb_req_ready)
                nb_pending.push_back({cycle_ + uint64_t(nb_latency_), int(top_->nb_req_mb_addr)});
            if (top_->wr_valid && top_->wr_ready) {
                int c = top_->wr_chunk;
                for (int i = 0; i < 16; ++i) open.chunk[c][i] = sext(bits_of(top_->wr_data, 16 * i, 16), 16);
                open.mask |= 1u << c;
                coeffs_ += 16;
            }
            if (top_->commit) {
                if (top_->commit_mask != (top_->commit_pcm ? kPcmMask : open.mask))
                    error("commit mask " + std::to_string(top_->commit_mask) + " after writes " + std::to_string(open.mask));
                open.pcm = top_->commit_pcm;
                slots.push_back(open);
                open = Slot();
            }
            if (top_->discard) open = Slot();
            if (top_->syn_valid && top_->syn_ready) {
                int k = top_->syn_kind;
                kinds.push_back(k);
                if (k == SYN_MB) mbs.push_back(read_mb());
                if (k == SYN_SLICE_END) ends.push_back({top_->syn_err, int(top_->syn_next_mb)});
            }
            for (int b = 0; b < 16; ++b)
                if (top_->err >> b & 1) {
                    if (b == ERR_RANGE) ++range_seen;
                    else err_seen |= 1u << b;
                }
            if (in_slice) ++slice_cycles;
            if (top_->bits_done) {
                if (!in_slice) error("done outside a slice");
                done_pos.push_back(pos + (adv ? size_t(adv_len) : 0));
                done_err.push_back(top_->bits_done_err);
                in_slice = false;
                started  = false;
                ++job_idx;
            }

            tick();
            if (adv && top_->bits_valid) pos += size_t(adv_len);
            if (reset_at && slice_cycles >= reset_at) {
                top_->bits_start   = 0;
                top_->bits_valid   = 0;
                top_->bits_pic_end = 0;
                top_->nb_rsp_valid = 0;
                reset();
                return;
            }

            bool quiet = !in_slice && job_idx >= jobs.size() && (!pic_end || pic_end_sent) && nb_pending.empty();
            idle       = quiet ? idle + 1 : 0;
            if (idle > 60) break;
        }
        busy_cycles_ += slice_cycles;

        // Expected record sequence
        std::vector<int>   want_kinds;
        std::vector<MbRec> want_mbs;
        uint32_t           want_err = 0;
        for (auto &job : jobs) {
            want_kinds.push_back(SYN_SLICE_START);
            for (auto &m : job.expect.mbs) {
                want_kinds.push_back(SYN_MB);
                want_mbs.push_back(m);
            }
            if (job.expect.err) want_kinds.push_back(SYN_SLICE_END);
            want_err |= job.expect.err;
        }
        if (pic_end) want_kinds.push_back(SYN_PIC_END);

        if (done_pos.size() != jobs.size()) error("slices closed: " + std::to_string(done_pos.size()));
        for (size_t i = 0; i < std::min(done_pos.size(), jobs.size()); ++i) {
            if (done_err[i] != jobs[i].expect.err)
                error(jobs[i].name + ": done_err " + std::to_string(done_err[i]) + " expected " +
                      std::to_string(jobs[i].expect.err));
            if (!jobs[i].expect.err && done_pos[i] != jobs[i].stop_bit)
                error(jobs[i].name + ": slice closed at bit " + std::to_string(done_pos[i]) + " of " +
                      std::to_string(jobs[i].stop_bit));
        }
        if (kinds != want_kinds) {
            std::string s = "record kinds:";
            for (int k : kinds) s += " " + std::to_string(k);
            s += " expected";
            for (int k : want_kinds) s += " " + std::to_string(k);
            error(s.substr(0, 400));
        }
        size_t n = std::min(mbs.size(), want_mbs.size());
        size_t slot_idx = 0;
        for (size_t i = 0; i < n; ++i) {
            MbRec got = mbs[i];
            if (got.resid) {
                if (slot_idx < slots.size()) {
                    got.mask = slots[slot_idx].mask;
                    got.pcm  = slots[slot_idx].pcm;
                    std::memcpy(got.chunk, slots[slot_idx].chunk, sizeof(got.chunk));
                    if (got.pcm) got.mask = kPcmMask;
                } else {
                    error("record with residual but no committed slot");
                }
                ++slot_idx;
            }
            MbRec want = want_mbs[i];
            std::string d = diff(got, want);
            if (!d.empty()) error("mb " + std::to_string(want.mb_addr) + " (got/expected):" + d.substr(0, 600));
        }
        if (slot_idx != slots.size()) error("committed slots " + std::to_string(slots.size()) + " used " + std::to_string(slot_idx));
        size_t e = 0;
        for (auto &job : jobs) {
            if (!job.expect.err) continue;
            if (e < ends.size() && (ends[e].first != job.expect.err || ends[e].second != job.expect.next_mb))
                error(job.name + ": slice end err " + std::to_string(ends[e].first) + " next " +
                      std::to_string(ends[e].second) + ", expected " + std::to_string(job.expect.err) + " next " +
                      std::to_string(job.expect.next_mb));
            ++e;
        }
        if (err_seen != want_err) error("error pulses " + std::to_string(err_seen) + " expected " + std::to_string(want_err));
        if (range_seen != range_expect)
            error("range pulses " + std::to_string(range_seen) + " expected " + std::to_string(range_expect));
    }
};

SliceCfg random_cfg() {
    SliceCfg c;
    c.slice_type = rnd(0, 2);
    c.mbaff      = chance(30);
    c.width      = rnd(1, 12);
    c.height     = rnd(1, 6) * (c.mbaff ? 2 : 1);
    c.t8mode     = chance(60);
    c.direct8x8  = chance(70);
    c.nref0      = chance(30) ? 0 : chance(50) ? 1 : rnd(2, 15);
    c.nref1      = chance(30) ? 0 : chance(50) ? 1 : rnd(2, 15);
    int pic      = c.width * c.height;
    c.first_mb   = rnd(0, pic - 1);
    if (c.mbaff) c.first_mb &= ~1;
    return c;
}

Job make_job(const GenSlice &g, const std::string &name) {
    Job j;
    j.cfg       = g.cfg;
    j.rbsp      = g.rbsp;
    j.start_bit = g.start_bit;
    j.stop_bit  = g.stop_bit;
    j.nb        = g.nb;
    j.name      = name;
    auto nb     = [&](int a, const std::vector<MbRec> &) { return j.nb.count(a) ? j.nb.at(a) : NbCtx(); };
    j.expect    = decode_slice(j.rbsp, j.start_bit, j.stop_bit, j.cfg, nb);
    return j;
}

// Cut the slice data and put a stop bit after the cut
void truncate(Job &j, size_t at) {
    std::vector<uint8_t> r((at + 8) / 8 + 1, 0);
    for (size_t p = 0; p < at; ++p)
        if (j.rbsp[p / 8] >> (7 - p % 8) & 1) r[p / 8] |= uint8_t(0x80 >> (p % 8));
    r[at / 8] |= uint8_t(0x80 >> (at % 8));
    j.rbsp     = r;
    j.stop_bit = at;
}

}  // namespace

// Every residual block the testbench's decoder reads, decoded again by the
// reference model from the same bit position
struct ModelBlocks {
    long blocks = 0, mismatches = 0;

    void check(const BlockEvent &e) {
        int    levels[16] = {}, tc = -1;
        size_t pos        = e.begin;
        int    ok = ids_cavlc_block(e.rbsp->data(), e.rbsp->size(), &pos, e.nc, 0, e.max_coeff - 1, e.max_coeff,
                                    levels, &tc);
        bool   same = ok && tc == e.total_coeff && pos == e.end;
        for (int i = 0; i < e.max_coeff && same; ++i) {
            int v = std::max(-32768, std::min(32767, levels[i]));
            same  = v == e.levels[i];
        }
        ++blocks;
        if (!same) {
            if (mismatches < 5)
                std::printf("error: model residual block differs at bit %zu (nC %d, max %d): ok %d tc %d/%d end %zu/%zu\n",
                            e.begin, e.nc, e.max_coeff, ok, tc, e.total_coeff, pos, e.end);
            ++mismatches;
        }
    }
};

ModelBlocks g_model_blocks;

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    g_block_hook = [](const BlockEvent &e) { g_model_blocks.check(e); };
    const char *stream_dir = nullptr;
    const char *dump_file  = nullptr;
    int         random_slices = 400;
    for (int i = 1; i < argc; ++i) {
        if (std::strncmp(argv[i], "+streams=", 9) == 0) stream_dir = argv[i] + 9;
        if (std::strncmp(argv[i], "+dump=", 6) == 0) dump_file = argv[i] + 6;
        if (std::strncmp(argv[i], "+slices=", 8) == 0) random_slices = std::atoi(argv[i] + 8);
    }

    auto *top = new Vtb_cavlc_top;
    Bench bench(top);
    bench.reset();

    // Phase 1: random slices, generator truth against the reference decoder
    int              gen_mismatch = 0, mbs_total = 0;
    std::vector<Job> pending;
    for (int n = 0; n < random_slices; ++n) {
        SliceCfg   cfg = random_cfg();
        GenOptions opt;
        opt.mbs       = rnd(1, 40);
        opt.skip_pct  = rnd(0, 60);
        opt.pcm_pct   = rnd(0, 8);
        opt.big_level = rnd(0, 10);
        GenSlice g   = generate_slice(rng, cfg, opt);
        Job      j   = make_job(g, "random slice " + std::to_string(n));
        if (j.expect.err || j.expect.mbs.size() != g.mbs.size() || j.expect.range_count != g.range_count) {
            if (gen_mismatch < 5)
                std::printf("generator/decoder mismatch, slice %d: err %u at mb %d, %zu/%zu macroblocks\n", n,
                            j.expect.err, j.expect.next_mb, j.expect.mbs.size(), g.mbs.size());
            ++gen_mismatch;
        } else {
            for (size_t i = 0; i < g.mbs.size(); ++i) {
                std::string d = diff(j.expect.mbs[i], g.mbs[i]);
                if (!d.empty()) {
                    if (gen_mismatch < 5) std::printf("generator/decoder mismatch, mb %d:%s\n", g.mbs[i].mb_addr, d.substr(0, 300).c_str());
                    ++gen_mismatch;
                    break;
                }
            }
        }
        mbs_total += int(g.mbs.size());
        bench.valid_pct_  = n % 3 == 0 ? 100 : rnd(30, 100);
        bench.ready_pct_  = n % 3 == 0 ? 100 : rnd(30, 100);
        bench.slot_pct_   = n % 3 == 0 ? 100 : rnd(30, 100);
        bench.nb_latency_ = rnd(1, 4);
        pending.push_back(j);
        // One random slice per picture: the slices are unrelated, and a slice
        // that starts at or before a decoded macroblock is not parsed.
        if (!pending.empty()) {
            bench.play(pending, n % 5 == 0);
            pending.clear();
        }
    }
    if (gen_mismatch) {
        std::printf("error: %d generated slices disagree with the reference decoder\n", gen_mismatch);
        ++bench.errors_;
    }
    std::printf("phase 1: %d random slices, %d macroblocks, %d errors\n", random_slices, mbs_total, bench.errors_);

    // Phase 2: truncated and corrupted slices, outcome from the reference decoder
    int err_classes[8] = {};
    for (int n = 0; n < random_slices / 2; ++n) {
        SliceCfg   cfg = random_cfg();
        GenOptions opt;
        opt.mbs      = rnd(2, 30);
        opt.skip_pct = rnd(0, 40);
        opt.pcm_pct  = 4;
        GenSlice g   = generate_slice(rng, cfg, opt);
        Job      j   = make_job(g, "damaged slice " + std::to_string(n));
        int      how = rnd(0, 2);
        if (how == 0 && j.stop_bit > 1) {
            truncate(j, size_t(rnd(0, int(j.stop_bit) - 1)));
        } else if (how == 1) {
            int flips = rnd(1, 3);
            for (int f = 0; f < flips; ++f) {
                size_t p = size_t(rnd(0, int(j.stop_bit) - 1));
                j.rbsp[p / 8] ^= uint8_t(0x80 >> (p % 8));
            }
        } else {
            // Fewer macroblocks in the picture than the slice carries
            j.cfg.height = std::max(1, (j.cfg.first_mb + int(g.mbs.size()) - 1) / j.cfg.width) ;
            if (j.cfg.mbaff) j.cfg.height = (j.cfg.height + 1) & ~1;
        }
        auto nb  = [&](int a, const std::vector<MbRec> &) { return j.nb.count(a) ? j.nb.at(a) : NbCtx(); };
        j.expect = decode_slice(j.rbsp, j.start_bit, j.stop_bit, j.cfg, nb);
        for (int b = 0; b < 8; ++b)
            if (j.expect.err >> b & 1) ++err_classes[b];
        bench.valid_pct_ = rnd(40, 100);
        bench.ready_pct_ = rnd(40, 100);
        bench.slot_pct_  = rnd(40, 100);
        std::vector<Job> jobs{j};
        bench.play(jobs, false);
    }
    std::printf("phase 2: %d damaged slices (truncation %d, syntax %d, count %d), %d errors\n", random_slices / 2,
                err_classes[ERR_TRUNC], err_classes[ERR_SYNTAX], err_classes[ERR_MB_COUNT], bench.errors_);

    // Phase 3: levels past the 16-bit range
    int range_total = 0;
    for (int n = 0; n < 40; ++n) {
        SliceCfg   cfg = random_cfg();
        GenOptions opt;
        opt.mbs         = rnd(1, 10);
        opt.skip_pct    = 0;
        opt.pcm_pct     = 0;
        opt.big_level   = 30;
        opt.huge_levels = true;
        GenSlice g      = generate_slice(rng, cfg, opt);
        Job      j      = make_job(g, "range slice " + std::to_string(n));
        range_total += j.expect.range_count;
        std::vector<Job> jobs{j};
        bench.play(jobs, false);
    }
    std::printf("phase 3: %d saturated levels, %d errors\n", range_total, bench.errors_);

    // Phase 4: reset in the middle of a slice, then a clean slice
    for (int n = 0; n < 30; ++n) {
        SliceCfg   cfg = random_cfg();
        GenOptions opt;
        opt.mbs          = rnd(4, 20);
        std::vector<Job> cut{make_job(generate_slice(rng, cfg, opt), "interrupted slice " + std::to_string(n))};
        bench.valid_pct_ = rnd(50, 100);
        bench.ready_pct_ = rnd(50, 100);
        bench.play(cut, false, uint64_t(rnd(1, 300)));
        std::vector<Job> next{make_job(generate_slice(rng, random_cfg(), opt), "slice after reset " + std::to_string(n))};
        bench.play(next, true);
    }
    std::printf("phase 4: 30 resets in mid-slice, %d errors\n", bench.errors_);

    // Phase 5: encoder streams
    if (stream_dir) {
        std::vector<std::string> files = list_streams(stream_dir);
        if (files.empty()) {
            std::printf("error: no streams in %s\n", stream_dir);
            ++bench.errors_;
        }
        std::ofstream dump;
        if (dump_file) dump.open(dump_file);
        // Full flow, so that the cycle counts measure the decoder alone
        bench.valid_pct_ = 100;
        bench.ready_pct_ = 100;
        bench.slot_pct_  = 100;
        for (const auto &f : files) {
            std::vector<StreamSlice> slices;
            std::string              why;
            if (!parse_stream(f, slices, why)) {
                std::printf("error: %s: %s\n", f.c_str(), why.c_str());
                ++bench.errors_;
                continue;
            }
            int  pictures = 0, mbs = 0, slices_n = 0;
            long coeffs   = 0;
            uint64_t cycles0 = bench.busy_cycles_;
            std::vector<Job> pic;
            for (size_t s = 0; s < slices.size(); ++s) {
                StreamSlice &ss = slices[s];
                Job j;
                j.cfg       = ss.cfg;
                j.rbsp      = ss.rbsp;
                j.start_bit = ss.start_bit;
                j.stop_bit  = ss.stop_bit;
                j.name      = f + " slice " + std::to_string(s);
                j.expect    = decode_stream_slice(ss, j.nb);
                if (j.expect.err) {
                    std::printf("error: %s: reference decoder stopped (err %u at mb %d)\n", j.name.c_str(),
                                j.expect.err, j.expect.next_mb);
                    ++bench.errors_;
                }
                if (j.expect.end_pos != j.stop_bit) {
                    std::printf("error: %s: reference decoder ended at bit %zu of %zu\n", j.name.c_str(),
                                j.expect.end_pos, j.stop_bit);
                    ++bench.errors_;
                }
                mbs += int(j.expect.mbs.size());
                ++slices_n;
                for (const auto &m : j.expect.mbs)
                    if (!m.pcm)
                        for (int c = 0; c < 27; ++c)
                            for (int i = 0; i < 16; ++i) coeffs += (m.mask >> c & 1) && m.chunk[c][i] != 0;
                if (dump) write_levels(dump, ss, j.expect);
                pic.push_back(j);
                if (ss.last_in_picture) {
                    bench.play(pic, true);
                    pic.clear();
                    ++pictures;
                }
            }
            if (!pic.empty()) bench.play(pic, true);
            double cycles = double(bench.busy_cycles_ - cycles0);
            std::printf("phase 5: %s: %d pictures, %d slices, %d macroblocks, %.1f cycles per macroblock, "
                        "%.2f cycles per coefficient\n",
                        f.c_str(), pictures, slices_n, mbs, cycles / std::max(1, mbs), cycles / double(std::max(1L, coeffs)));
        }
    }

    // Phase 6: slices that run past the end of a 4096x4096 picture, whose
    // 65,536 macroblocks put the first address not decoded at 65536. The
    // slices are generated in a picture one row taller and then played in
    // the 256-row picture.
    struct EndCase {
        const char *name;
        int         slice_type;
        bool        mbaff;
        int         first_mb;
        int         mbs;
        int         skip_pct;
    };
    const EndCase end_cases[] = {
        {"P skip run past the end", SLICE_P, false, 65535, 3, 100},
        {"B skip run past the end", SLICE_B, false, 65532, 8, 100},
        {"I macroblocks past the end", SLICE_I, false, 65535, 3, 0},
        {"P macroblock, then a skip run past the end", SLICE_P, false, 65535, 2, 0},
        {"MBAFF I pairs past the end", SLICE_I, true, 65534, 4, 0},
    };
    int end_cases_played = 0;
    for (const EndCase &ec : end_cases) {
        SliceCfg cfg;
        cfg.slice_type = ec.slice_type;
        cfg.mbaff      = ec.mbaff;
        cfg.width      = 256;
        cfg.height     = ec.mbaff ? 258 : 257;
        cfg.first_mb   = ec.first_mb;
        cfg.t8mode     = true;
        cfg.nref0      = 1;
        cfg.nref1      = 1;
        GenOptions opt;
        opt.mbs      = ec.mbs;
        opt.skip_pct = ec.skip_pct;
        opt.pcm_pct  = 0;
        GenSlice g   = generate_slice(rng, cfg, opt);
        g.cfg.height = 256;
        Job j        = make_job(g, ec.name);
        if (j.expect.err != (1u << ERR_MB_COUNT) || j.expect.next_mb != 65536) {
            std::printf("error: %s: reference decoder gives err %u next %d, expected MB_COUNT at 65536\n", ec.name,
                        j.expect.err, j.expect.next_mb);
            ++bench.errors_;
            continue;
        }
        bench.valid_pct_ = 70;
        bench.ready_pct_ = 70;
        bench.slot_pct_  = 70;
        std::vector<Job> jobs{j};
        bench.play(jobs, true);
        ++end_cases_played;
    }
    std::printf("phase 6: %d slices past a 65,536-macroblock picture end, %d errors\n", end_cases_played,
                bench.errors_);

    std::printf("model check: %ld residual blocks decoded again by the reference model, %ld differ\n",
                g_model_blocks.blocks, g_model_blocks.mismatches);
    bench.errors_ += int(g_model_blocks.mismatches);

    top->final();
    delete top;
    std::printf("%s: %d errors, %llu cycles\n", bench.errors_ ? "FAIL" : "PASS", bench.errors_,
                (unsigned long long)bench.cycle_);
    return bench.errors_ ? 1 : 0;
}
