// ============================================================================
// tb_bsr.cpp : ids_bsr unit test on x264 and project-made streams
// ============================================================================
#include <cinttypes>
#include <cstdio>
#include <cstring>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vids_bsr_tb.h"
#include "verilated.h"
#include "tb_h264.h"

using namespace tb;

static const int      NUM_SLOTS  = 17;
static const int      PARAMS_W   = 273;
static const int      DESC_W     = 341;
static const int      SLOT_BITS  = 204;
static const int      HDR_W      = 165;
static const int      ENTRY_W    = 122;
static const uint64_t STREAM_TAB = 4;
static const uint64_t TIMEOUT    = 400000;

// Coverage of the expected behaviour, printed at the end
struct Coverage {
    int slices[3] = {0, 0, 0};
    int mods = 0, long_mods = 0, explicit_wp = 0, implicit_wp = 0, mmco = 0, mmco_overflow = 0;
    int missing = 0, no_ref = 0, swap = 0, long_term = 0, poc_type[3] = {0, 0, 0}, mbaff = 0;
    int escapes = 0, zero_words = 0, truncated = 0, skipped_nals = 0, errors[10] = {};
    int early_done = 0, late_done = 0, table_reads = 0, axi_errors = 0;
    int zero_runs = 0, run_stalls = 0;
};
static Coverage cov;
static int      cov_header_cuts = 0;

static std::mt19937_64 rng(20261220);
static int             failures = 0;
static int             checks   = 0;

static uint32_t rnd(uint32_t n) { return n ? uint32_t(rng() % n) : 0; }
static bool     chance(uint32_t pct) { return rnd(100) < pct; }

#define CHECK(cond, ...)                                   \
    do {                                                   \
        ++checks;                                          \
        if (!(cond)) {                                     \
            ++failures;                                    \
            std::printf("FAIL %s:%d: ", __FILE__, __LINE__); \
            std::printf(__VA_ARGS__);                      \
            std::printf("\n");                             \
            if (failures > 20) std::exit(1);               \
        }                                                  \
    } while (0)

// ============================================================================
// Packed struct helpers (first field at the most significant end)
// ============================================================================
struct Packer {
    std::vector<uint32_t> words;
    int                   pos;
    explicit Packer(int total) : words(size_t((total + 31) / 32), 0), pos(total) {}
    void put(int width, uint64_t v) {
        pos -= width;
        for (int i = 0; i < width; ++i)
            if ((v >> i) & 1) words[size_t((pos + i) / 32)] |= 1u << ((pos + i) % 32);
    }
};

struct Unpacker {
    const uint32_t *w;
    int             pos;
    Unpacker(const uint32_t *words, int total) : w(words), pos(total) {}
    uint64_t get(int width) {
        pos -= width;
        uint64_t v = 0;
        for (int i = 0; i < width; ++i) v |= uint64_t((w[(pos + i) / 32] >> ((pos + i) % 32)) & 1) << i;
        return v;
    }
    int64_t sget(int width) {
        uint64_t v = get(width);
        if (width < 64 && ((v >> (width - 1)) & 1)) v |= ~uint64_t(0) << width;
        return int64_t(v);
    }
};

template <class W> static void load(W &port, const Packer &p) {
    for (size_t i = 0; i < p.words.size(); ++i) port[i] = p.words[i];
}

// ============================================================================
// Expected broadcasts
// ============================================================================
struct HdrFields {
    int64_t v[24];
};

static const int HDR_FIELDS = 24;
static const int HDR_WIDTHS[24] = {16, 1, 2, 16, 16, 1, 2, 1, 1, 5, 5, 2, 6, 2, 5, 5, 2, 3, 3, 32, 32, 5, 1, 1};
static const bool HDR_SIGNED[24] = {0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 1, 1, 0, 0, 0};
static const char *HDR_NAMES[24] = {"slice_num", "bank", "slice_type", "first_mb", "frame_num", "idr",
                                    "nal_ref_idc", "mbaff_frame", "direct_spatial", "num_l0", "num_l1",
                                    "cabac_init_idc", "slice_qp", "disable_deblocking_idc",
                                    "filter_offset_a", "filter_offset_b", "weight_mode", "luma_log2_wd",
                                    "chroma_log2_wd", "poc_top", "poc_bottom", "col_slot", "col_valid",
                                    "no_reference"};

static HdrFields unpack_hdr(const uint32_t *w) {
    HdrFields h;
    Unpacker  u(w, HDR_W);
    for (int i = 0; i < HDR_FIELDS; ++i) h.v[i] = HDR_SIGNED[i] ? u.sget(HDR_WIDTHS[i]) : int64_t(u.get(HDR_WIDTHS[i]));
    return h;
}

struct TabEntry {
    int64_t v[11];
};
static const int  ENTRY_WIDTHS[11] = {1, 5, 1, 32, 32, 9, 8, 9, 8, 9, 8};
static const char *ENTRY_NAMES[11] = {"valid", "slot", "long_term", "poc_top", "poc_bottom", "luma_weight",
                                      "luma_offset", "cb_weight", "cb_offset", "cr_weight", "cr_offset"};

static TabEntry unpack_entry(const uint32_t *w) {
    TabEntry e;
    Unpacker u(w, ENTRY_W);
    for (int i = 0; i < 11; ++i) e.v[i] = (i < 3) ? int64_t(u.get(ENTRY_WIDTHS[i])) : u.sget(ENTRY_WIDTHS[i]);
    return e;
}

struct ExpSlice {
    HdrFields             hdr;
    std::vector<TabEntry> tab[2];
    std::vector<uint8_t>  rbsp;
    size_t                data_bit = 0;
    size_t                stop     = 0;
};

struct Expect {
    std::vector<ExpSlice> slices;
    unsigned              err = 0;
    bool                  have_status = false;
    Slice                 first;
    Poc                   first_poc;
};

struct Picture {
    std::vector<uint8_t> stream;
    uint32_t             stream_len = 0;
    Params               params;
    Desc                 desc;
    std::vector<Slot>    dpb;
    bool                 axi_errors = false;
    int64_t              stream_addr = -1;  // drawn at random when negative
    uint64_t             min_latency = 0;
    std::vector<size_t>  zero_runs;  // stream positions of runs that end a NAL unit
};

// Builds the expected behaviour from the independent parse
static Expect expect_picture(const Picture &pic) {
    Expect  ex;
    std::vector<uint8_t> bytes(pic.stream.begin(), pic.stream.begin() + pic.stream_len);
    auto nals = split(bytes);
    int  slice_num = 0;
    for (const Nal &n : nals) {
        for (size_t i = 3; i < n.raw.size(); ++i)
            cov.escapes += n.raw[i] == 3 && n.raw[i - 1] == 0 && n.raw[i - 2] == 0;
        if (n.type == 1 || n.type == 5) {
            size_t z = n.rbsp.size();
            while (z > 0 && n.rbsp[z - 1] == 0) --z;
            cov.zero_words += n.rbsp.size() - z >= 2;
        } else {
            cov.skipped_nals++;
        }
        if (n.forbidden) {
            ex.err |= 1u << E_SYNTAX;
            continue;
        }
        if (n.type >= 2 && n.type <= 4) ex.err |= 1u << E_UNSUPPORTED;
        if (n.type != 1 && n.type != 5) continue;
        Slice s;
        parse_slice(n, pic.params, s);
        ex.err |= s.err;
        if (!s.parsed) continue;
        Poc   poc     = compute_poc(s, pic.params, pic.desc);
        int64_t cur   = std::min<int64_t>(poc.top, poc.bottom);
        Lists ls      = init_lists(s, pic.params, pic.dpb, pic.desc.cur_slot, cur);
        if (!modify_lists(s, pic.params, pic.dpb, pic.desc.cur_slot, ls)) {
            std::printf("model and parse disagree on list modification\n");
            std::exit(2);
        }
        finish_lists(s, ls);
        if (!ex.have_status) {
            ex.have_status = true;
            ex.first       = s;
            ex.first_poc   = poc;
        }
        if (s.inter() && (!ls.any_ref || ls.missing)) ex.err |= 1u << E_REF_MISSING;
        cov.slices[s.type]++;
        cov.mods += int(s.mods[0].size() + s.mods[1].size());
        for (int l = 0; l < 2; ++l)
            for (auto &m : s.mods[l]) cov.long_mods += m.first == 2;
        cov.explicit_wp += s.weight_mode(pic.params) == 1;
        cov.implicit_wp += s.weight_mode(pic.params) == 2;
        cov.mmco += int(s.mmco.size());
        cov.mmco_overflow += s.mmco.size() > 12;
        cov.missing += s.inter() && ls.any_ref && ls.missing;
        cov.no_ref += s.inter() && !ls.any_ref;
        cov.poc_type[pic.params.poc_type]++;
        cov.mbaff += pic.params.mbaff;
        for (int l = 0; l < 2; ++l)
            for (auto &e : ls.list[l]) cov.long_term += e.valid && e.long_term;
        if (s.is_b() && ls.list[1].size() > 1) {
            Lists plain = init_lists(s, pic.params, pic.dpb, pic.desc.cur_slot, cur);
            cov.swap += plain.list[1].size() > 1 && plain.list[0][0] == plain.list[1][1] &&
                        !(plain.list[0][0] == plain.list[1][0]);
        }
        ExpSlice e;
        int wm  = s.weight_mode(pic.params);
        int lwd  = wm == 1 ? int(s.luma_log2) : wm == 2 ? 5 : 0;
        int cwd  = wm == 1 ? int(s.chroma_log2) : wm == 2 ? 5 : 0;
        int64_t h[24] = {slice_num, slice_num & 1, s.type, int64_t(s.first_mb) << pic.params.mbaff,
                         s.frame_num, s.idr, s.ref_idc, pic.params.mbaff, s.direct_spatial,
                         s.num_l0, s.num_l1, s.cabac_init_idc, s.slice_qp, s.dbf_idc, s.alpha * 2,
                         s.beta * 2, wm, lwd, cwd, poc.top, poc.bottom,
                         s.is_b() ? ls.list[1][0].slot : 0, s.is_b() ? ls.list[1][0].valid : 0,
                         s.inter() && !ls.any_ref};
        std::memcpy(e.hdr.v, h, sizeof(h));
        for (int l = 0; l < 2; ++l) {
            for (size_t k = 0; k < ls.list[l].size(); ++k) {
                const Entry &x = ls.list[l][k];
                const Slot  &d = pic.dpb[size_t(x.slot)];
                Weight w;
                if (wm == 1) {
                    w = s.weights[l][k];
                } else {
                    w.lw = 1 << lwd;
                    w.cbw = w.crw = 1 << cwd;
                }
                TabEntry t;
                int64_t  v[11] = {x.valid, x.slot, x.long_term, d.poc_top, d.poc_bottom,
                                  w.lw, w.lo, w.cbw, w.cbo, w.crw, w.cro};
                std::memcpy(t.v, v, sizeof(v));
                e.tab[l].push_back(t);
            }
        }
        e.rbsp     = n.rbsp;
        e.data_bit = s.data_bit;
        e.stop     = BitReader::stop_bit(n.rbsp);
        ex.slices.push_back(e);
        ++slice_num;
    }
    cov.truncated += pic.stream_len < pic.stream.size();
    for (int e = 0; e < 10; ++e) cov.errors[e] += (ex.err >> e) & 1;
    return ex;
}

// ============================================================================
// Simulation of one picture
// ============================================================================
struct Burst {
    uint64_t addr;
    int      beats, tag, sent;
    uint64_t ready_at;
};

struct Sim {
    std::unique_ptr<VerilatedContext> ctx;
    std::unique_ptr<Vids_bsr_tb>      top;
    uint64_t                          cycle = 0;

    Sim() {
        ctx = std::make_unique<VerilatedContext>();
        ctx->assertOn(true);
        top = std::make_unique<Vids_bsr_tb>(ctx.get());
        top->clk   = 0;
        top->rst_n = 0;
        for (int i = 0; i < 5; ++i) step();
        top->rst_n = 1;
        step();
    }
    ~Sim() { top->final(); }
    void step() {
        top->clk = 0;
        top->eval();
        top->clk = 1;
        top->eval();
        ctx->timeInc(1);
        ++cycle;
    }
};

static uint64_t g_total_cycles = 0;

static void run_picture(Sim &sim, const Picture &pic, const char *label, uint64_t reset_at = 0) {
    Expect ex = expect_picture(pic);
    auto  *t  = sim.top.get();
    const char *trace_env = std::getenv("TB_TRACE");
    bool trace = trace_env && std::strcmp(trace_env, label) == 0;
    if (trace) {
        std::printf("%s: %zu slices expected, errors %03x\n", label, ex.slices.size(), ex.err);
        std::vector<uint8_t> bytes(pic.stream.begin(), pic.stream.begin() + pic.stream_len);
        for (const Nal &n : split(bytes)) {
            Slice s;
            if (n.type == 1 || n.type == 5) parse_slice(n, pic.params, s);
            std::printf("  nal type %d ref %d size %zu parsed %d err %03x first_mb %u type %d\n", n.type, n.ref_idc,
                        n.rbsp.size(), s.parsed, s.err, s.first_mb, s.type_raw);
            if (n.type == 1 || n.type == 5) {
                std::printf("    frame_num %u num %u/%u override %d mods %zu/%zu wp %d denoms %u/%u mmco %zu adaptive %d qp %d dbf %u %d %d\n",
                            s.frame_num, s.num_l0, s.num_l1, s.override, s.mods[0].size(), s.mods[1].size(),
                            s.explicit_wp(pic.params), s.luma_log2, s.chroma_log2, s.mmco.size(), s.adaptive,
                            s.slice_qp, s.dbf_idc, s.alpha, s.beta);
                for (int l = 0; l < 2; ++l)
                    for (auto &m : s.mods[l]) std::printf("    mod l%d idc %d value %u\n", l, m.first, m.second);
                std::printf("    params: log2fn %d poc %d mbaff %d redundant %d wp %d bipred %d cabac %d\n",
                            pic.params.log2_max_frame_num, pic.params.poc_type, pic.params.mbaff,
                            pic.params.redundant_pic_cnt_present, pic.params.weighted_pred,
                            pic.params.weighted_bipred_idc, pic.params.entropy_coding_mode);
            }
        }
    }

    // Context
    const Params &p = pic.params;
    Packer pp(PARAMS_W);
    pp.put(9, uint64_t(p.width_mbs));
    pp.put(9, uint64_t(p.height_mbs));
    pp.put(16, uint64_t(p.width_mbs) * 16);
    pp.put(1, uint64_t(p.frame_mbs_only));
    pp.put(1, uint64_t(p.mbaff));
    pp.put(1, uint64_t(p.direct_8x8));
    pp.put(4, uint64_t(p.log2_max_frame_num - 4));
    pp.put(2, uint64_t(p.poc_type));
    pp.put(4, uint64_t(p.log2_max_poc_lsb - 4));
    pp.put(1, uint64_t(p.delta_poc_always_zero));
    pp.put(32, uint32_t(p.offset_for_non_ref_pic));
    pp.put(32, uint32_t(p.offset_for_top_to_bottom_field));
    pp.put(8, uint64_t(p.num_ref_frames_in_poc_cycle));
    pp.put(32, uint32_t(p.expected_delta()));
    pp.put(5, uint64_t(p.max_num_ref_frames));
    pp.put(1, uint64_t(p.entropy_coding_mode));
    pp.put(1, uint64_t(p.bottom_field_pic_order_present));
    pp.put(5, uint64_t(p.num_ref_idx_l0_default_minus1));
    pp.put(5, uint64_t(p.num_ref_idx_l1_default_minus1));
    pp.put(1, uint64_t(p.weighted_pred));
    pp.put(2, uint64_t(p.weighted_bipred_idc));
    pp.put(7, uint32_t(p.pic_init_qp_minus26) & 0x7f);
    pp.put(5, uint32_t(p.chroma_qp_index_offset) & 0x1f);
    pp.put(5, uint32_t(p.chroma_qp_index_offset) & 0x1f);
    pp.put(1, uint64_t(p.deblocking_filter_control_present));
    pp.put(1, uint64_t(p.constrained_intra_pred));
    pp.put(1, uint64_t(p.redundant_pic_cnt_present));
    pp.put(1, uint64_t(p.transform_8x8_mode));
    pp.put(40, p.poc_cycle_table);
    pp.put(40, 0);  // spill_base, not read by ids_bsr
    load(t->params_bits, pp);

    uint64_t stream_addr = 0x12340000ull + uint64_t(rnd(64)) * 0x1000 + 0x1000 - rnd(96);
    if (pic.stream_addr >= 0) stream_addr = uint64_t(pic.stream_addr);
    Packer   dp(DESC_W);
    dp.put(40, stream_addr);
    dp.put(32, pic.stream_len);
    dp.put(40, 0x1000000);
    dp.put(40, 0x2000000);
    dp.put(40, 0x3000000);
    dp.put(5, uint64_t(pic.desc.cur_slot));
    dp.put(32, uint32_t(pic.desc.prev_poc_msb));
    dp.put(32, pic.desc.prev_poc_lsb);
    dp.put(32, pic.desc.prev_frame_num_offset);
    dp.put(16, uint64_t(pic.desc.prev_frame_num));
    dp.put(32, 0x7a6);
    load(t->desc_bits, dp);

    Packer sp(NUM_SLOTS * SLOT_BITS);
    for (int s = NUM_SLOTS - 1; s >= 0; --s) {
        const Slot &d = pic.dpb[size_t(s)];
        sp.put(1, uint64_t(d.valid));
        sp.put(1, uint64_t(d.long_term));
        sp.put(1, uint64_t(d.ref_top));
        sp.put(1, uint64_t(d.ref_bottom));
        sp.put(16, uint64_t(d.frame_num));
        sp.put(32, uint32_t(d.poc_top));
        sp.put(32, uint32_t(d.poc_bottom));
        sp.put(40, 0x40000000ull + uint64_t(s) * 0x100000);
        sp.put(40, 0x50000000ull + uint64_t(s) * 0x100000);
        sp.put(40, 0x60000000ull + uint64_t(s) * 0x100000);
    }
    load(t->dpb_bits, sp);

    // Memory
    auto mem_byte = [&](uint64_t a) -> uint8_t {
        if (a >= stream_addr && a < stream_addr + pic.stream.size()) return pic.stream[size_t(a - stream_addr)];
        if (a >= p.poc_cycle_table && a < p.poc_cycle_table + 1024) {
            int      i = int((a - p.poc_cycle_table) / 4);
            uint32_t v = i < p.num_ref_frames_in_poc_cycle ? uint32_t(p.cycle_entry(i)) : 0xdeadbeefu;
            return uint8_t(v >> (8 * ((a - p.poc_cycle_table) % 4)));
        }
        return uint8_t(0xa5 ^ a);
    };

    std::vector<Burst> bursts;
    int                cur_burst = -1;
    size_t             next_slice = 0;
    bool               in_slice   = false;
    size_t             pos = 0, end_pos = 0;
    const ExpSlice    *es = nullptr;
    std::vector<TabEntry> tab[2][2];
    std::deque<std::pair<uint64_t, int>> mbp_rel, mci_rel;
    unsigned err_seen = 0;
    bool     pic_end  = false;
    bool     done     = false;
    bool     axi_inj  = false;
    int      lat_max  = 1 + int(rnd(4)) * 40;
    size_t   scan_pos = 0;
    std::vector<bool> run_stalled(pic.zero_runs.size(), false);

    t->pic_start = 1;
    t->bits_advance = 0;
    t->bits_done = 0;
    t->mbp_release = 0;
    t->mci_release = 0;
    t->req_ready = 0;
    t->rsp_valid = 0;
    sim.step();
    t->pic_start = 0;

    uint64_t start_cycle = sim.cycle;
    while (!done) {
        if (sim.cycle - start_cycle > TIMEOUT) {
            CHECK(false, "%s: picture did not finish", label);
            return;
        }

        // Hardware reset in mid-picture drops every read in flight, as the fabric does
        if (reset_at && sim.cycle - start_cycle == reset_at) {
            t->bits_advance = 0;
            t->bits_done    = 0;
            t->mbp_release  = 0;
            t->mci_release  = 0;
            t->req_ready    = 0;
            t->rsp_valid    = 0;
            t->rst_n        = 0;
            for (int i = 0; i < 3; ++i) sim.step();
            t->rst_n = 1;
            return;
        }

        // Outputs of the last edge
        err_seen |= t->bsr_err;
        if (trace && t->bsr_err) std::printf("  cycle %" PRIu64 ": bsr_err %03x\n", sim.cycle, unsigned(t->bsr_err));
        if (trace && t->hdr_valid) std::printf("  cycle %" PRIu64 ": hdr_valid\n", sim.cycle);
        if (t->bits_pic_end) {
            CHECK(!in_slice, "%s: pic_end inside a slice", label);
            pic_end = true;
        }
        if (t->tab_valid) {
            tab[t->tab_bank][t->tab_list].push_back(unpack_entry(&t->tab_entry[0]));
            CHECK(t->tab_idx == tab[t->tab_bank][t->tab_list].size() - 1, "%s: tab_idx order", label);
        }
        if (t->hdr_valid) {
            CHECK(next_slice < ex.slices.size(), "%s: unexpected slice header", label);
            if (next_slice < ex.slices.size()) {
                const ExpSlice &e = ex.slices[next_slice];
                HdrFields       h = unpack_hdr(&t->slice_hdr[0]);
                int             b = int(h.v[1]);
                for (int i = 0; i < 23; ++i) {
                    CHECK(h.v[i] == e.hdr.v[i], "%s slice %zu: hdr.%s = %" PRId64 ", expected %" PRId64,
                          label, next_slice, HDR_NAMES[i], h.v[i], e.hdr.v[i]);
                    if (h.v[i] != e.hdr.v[i]) break;
                }
                for (int l = 0; l < 2; ++l) {
                    CHECK(tab[b][l].size() == e.tab[l].size(), "%s slice %zu: list %d has %zu entries, expected %zu",
                          label, next_slice, l, tab[b][l].size(), e.tab[l].size());
                    bool same = true;
                    for (size_t k = 0; k < std::min(tab[b][l].size(), e.tab[l].size()) && same; ++k)
                        for (int f = 0; f < 11 && same; ++f) {
                            CHECK(tab[b][l][k].v[f] == e.tab[l][k].v[f],
                                  "%s slice %zu: list %d[%zu].%s = %" PRId64 ", expected %" PRId64, label,
                                  next_slice, l, k, ENTRY_NAMES[f], tab[b][l][k].v[f], e.tab[l][k].v[f]);
                            same = tab[b][l][k].v[f] == e.tab[l][k].v[f];
                        }
                    tab[b][l].clear();
                }
            }
        }
        if (t->bits_start) {
            CHECK(!in_slice && next_slice < ex.slices.size(), "%s: unexpected bits.start", label);
            if (next_slice < ex.slices.size()) {
                es = &ex.slices[next_slice];
                HdrFields h = unpack_hdr(&t->bits_hdr[0]);
                for (int i = 0; i < HDR_FIELDS; ++i)
                    CHECK(h.v[i] == es->hdr.v[i], "%s: bits.hdr.%s differs", label, HDR_NAMES[i]);
                in_slice = true;
                pos      = es->data_bit;
                int r    = int(rnd(100));
                if (es->hdr.v[23]) end_pos = pos;
                else if (r < 8) end_pos = pos + rnd(uint32_t(es->stop - pos + 1));
                else if (r < 16) end_pos = es->stop + rnd(80);
                else end_pos = es->stop;
                cov.early_done += end_pos < es->stop;
                cov.late_done += end_pos > es->stop;
                ++next_slice;
            }
        }
        if (t->fe_done) done = true;

        // Inputs for the next edge
        t->bits_advance = 0;
        t->bits_done    = 0;
        if (in_slice && t->bits_valid) {
            uint64_t expect_window = 0;
            BitReader br(es->rbsp);
            for (int i = 0; i < 64; ++i) expect_window = (expect_window << 1) | uint64_t(br.peek_bit(pos + size_t(i)));
            size_t avail = es->stop > pos ? std::min<size_t>(64, es->stop - pos) : 0;
            CHECK(t->bits_window == expect_window, "%s: window at bit %zu is %016" PRIx64 ", expected %016" PRIx64,
                  label, pos, uint64_t(t->bits_window), expect_window);
            CHECK(t->bits_avail == avail, "%s: avail at bit %zu is %d, expected %zu", label, pos, t->bits_avail, avail);
            CHECK(t->bits_byte_phase == (pos & 7), "%s: byte_phase at bit %zu", label, pos);
            if (pos >= end_pos) {
                t->bits_done = 1;
                in_slice     = false;
                int bank     = int(es->hdr.v[1]);
                mbp_rel.push_back({sim.cycle + 1 + (chance(15) ? 400 + rnd(2000) : rnd(60)), bank});
                mci_rel.push_back({sim.cycle + 1 + (chance(25) ? 400 + rnd(3000) : rnd(90)), bank});
            } else if (chance(85)) {
                // Up to 63 bits, and now and then none
                size_t n = chance(10) ? rnd(64) : 1 + rnd(32);
                if (pos + n > end_pos && chance(70)) n = end_pos - pos;
                t->bits_advance     = 1;
                t->bits_advance_len = uint8_t(n);
                pos += n;
            }
        }

        t->mbp_release = 0;
        t->mci_release = 0;
        if (!mbp_rel.empty() && mbp_rel.front().first <= sim.cycle) {
            t->mbp_release      = 1;
            t->mbp_release_bank = uint8_t(mbp_rel.front().second);
            mbp_rel.pop_front();
        }
        if (!mci_rel.empty() && mci_rel.front().first <= sim.cycle) {
            t->mci_release      = 1;
            t->mci_release_bank = uint8_t(mci_rel.front().second);
            mci_rel.pop_front();
        }

        // Read requests
        t->req_ready = chance(70);
        if (t->req_valid && t->req_ready) {
            uint64_t a     = t->req_addr;
            int      beats = t->req_len + 1;
            int      tag   = t->req_tag;
            if (uint64_t(tag) == STREAM_TAB) {
                cov.table_reads++;
                CHECK(beats == 1 && a >= p.poc_cycle_table && a < p.poc_cycle_table + 1024,
                      "%s: table read at %" PRIx64, label, a);
            } else {
                uint64_t lo = stream_addr & ~uint64_t(15);
                uint64_t hi = (stream_addr + pic.stream_len + 15) & ~uint64_t(15);
                CHECK(tag < 4 && a >= lo && a + uint64_t(beats) * 16 <= hi,
                      "%s: stream read %" PRIx64 "+%d outside %" PRIx64 "..%" PRIx64, label, a, beats, lo, hi);
            }
            bursts.push_back(Burst{a, beats, tag, 0, sim.cycle + 2 + pic.min_latency + rnd(uint32_t(lat_max))});
        }

        // Responses, bursts of different tags interleaved
        t->rsp_valid = 0;
        if (cur_burst < 0 || chance(20)) {
            std::vector<int> ready;
            for (size_t i = 0; i < bursts.size(); ++i)
                if (bursts[i].ready_at <= sim.cycle) ready.push_back(int(i));
            cur_burst = ready.empty() ? -1 : ready[rnd(uint32_t(ready.size()))];
        }
        if (cur_burst >= 0 && chance(80)) {
            Burst &b = bursts[size_t(cur_burst)];
            uint64_t a = b.addr + uint64_t(b.sent) * 16;
            for (int i = 0; i < 16; ++i) {
                uint32_t &w = t->rsp_data[i / 4];
                if (i % 4 == 0) w = 0;
                w |= uint32_t(mem_byte(a + uint64_t(i))) << (8 * (i % 4));
            }
            t->rsp_valid = 1;
            t->rsp_tag   = uint8_t(b.tag);
            t->rsp_err   = pic.axi_errors && chance(10);
            axi_inj |= bool(t->rsp_err);
            t->rsp_last  = (b.sent + 1 == b.beats);
            if (++b.sent == b.beats) {
                bursts.erase(bursts.begin() + cur_burst);
                cur_burst = -1;
            }
        }

        // Byte stream waiting on a read inside a zero run
        t->eval();
        if (t->scan_take) {
            ++scan_pos;
        } else if (!t->scan_valid) {
            for (size_t r = 0; r < pic.zero_runs.size(); ++r)
                if (scan_pos > pic.zero_runs[r] && scan_pos < pic.zero_runs[r] + 3) run_stalled[r] = true;
        }
        sim.step();
    }
    for (bool stalled : run_stalled) cov.run_stalls += stalled;
    cov.zero_runs += int(pic.zero_runs.size());

    // Releases still owed go out before the next picture
    while (!mbp_rel.empty() || !mci_rel.empty()) {
        t->mbp_release = 0;
        t->mci_release = 0;
        if (!mbp_rel.empty()) {
            t->mbp_release      = 1;
            t->mbp_release_bank = uint8_t(mbp_rel.front().second);
            mbp_rel.pop_front();
        }
        if (!mci_rel.empty()) {
            t->mci_release      = 1;
            t->mci_release_bank = uint8_t(mci_rel.front().second);
            mci_rel.pop_front();
        }
        sim.step();
    }
    t->mbp_release = 0;
    t->mci_release = 0;
    for (int i = 0; i < 3; ++i) {
        sim.step();
        err_seen |= t->bsr_err;
    }
    g_total_cycles += sim.cycle - start_cycle;

    // Picture checks
    // AXI error responses are reported by ids_axi, and the unit goes on with the data
    unsigned expect_err = ex.err;
    cov.axi_errors += axi_inj;
    CHECK(pic_end, "%s: no pic_end", label);
    CHECK(next_slice == ex.slices.size(), "%s: %zu of %zu slices broadcast", label, next_slice, ex.slices.size());
    CHECK(bursts.empty(), "%s: reads outstanding at fe_done", label);
    CHECK(err_seen == expect_err, "%s: errors %03x, expected %03x", label, err_seen, expect_err);
    CHECK(t->st_slice_count == ex.slices.size(), "%s: slice_count %d", label, t->st_slice_count);
    if (ex.have_status) {
        const Slice &s = ex.first;
        CHECK(int32_t(t->st_poc_top) == ex.first_poc.top, "%s: status poc_top %d expected %d", label,
              int32_t(t->st_poc_top), ex.first_poc.top);
        CHECK(int32_t(t->st_poc_bottom) == ex.first_poc.bottom, "%s: status poc_bottom %d expected %d", label,
              int32_t(t->st_poc_bottom), ex.first_poc.bottom);
        CHECK(t->st_frame_num == s.frame_num, "%s: status frame_num", label);
        CHECK(t->st_nal_ref_idc == s.ref_idc && t->st_idr == s.idr, "%s: status nal_ref_idc/idr", label);
        unsigned flags = unsigned(s.no_output) | unsigned(s.long_term_ref) << 1 | unsigned(s.adaptive) << 2 |
                         unsigned(s.mmco.size() > 12) << 3;
        CHECK(t->st_marking_flags == flags, "%s: marking flags %x expected %x", label, t->st_marking_flags, flags);
        size_t count = std::min<size_t>(12, s.mmco.size());
        CHECK(t->st_mmco_count == count, "%s: mmco_count %d expected %zu", label, t->st_mmco_count, count);
        for (size_t k = 0; k < count; ++k) {
            uint64_t op   = (uint64_t(t->st_mmco_op) >> (3 * k)) & 7;
            uint32_t arg0 = t->st_mmco_arg0[k];
            uint32_t arg1 = (t->st_mmco_arg1[k / 4] >> (8 * (k % 4))) & 0xff;
            CHECK(op == uint64_t(s.mmco[k].op) && arg0 == s.mmco[k].arg0 && arg1 == s.mmco[k].arg1,
                  "%s: mmco %zu is %d/%u/%u, expected %d/%u/%u", label, k, int(op), arg0, arg1,
                  s.mmco[k].op, s.mmco[k].arg0, s.mmco[k].arg1);
        }
    } else {
        CHECK(t->st_frame_num == 0 && t->st_poc_top == 0 && t->st_mmco_count == 0, "%s: status not cleared", label);
    }
}

// ============================================================================
// Stream assembly
// ============================================================================
static void append_nal(std::vector<uint8_t> &out, const std::vector<uint8_t> &raw) {
    if (chance(50)) out.push_back(0);
    out.push_back(0);
    out.push_back(0);
    out.push_back(1);
    out.insert(out.end(), raw.begin(), raw.end());
    if (chance(10)) out.insert(out.end(), rnd(3), 0);
}

static std::vector<uint8_t> read_file(const std::string &path) {
    std::ifstream f(path, std::ios::binary);
    if (!f) {
        std::printf("FAIL: cannot read %s\n", path.c_str());
        std::exit(1);
    }
    return std::vector<uint8_t>((std::istreambuf_iterator<char>(f)), std::istreambuf_iterator<char>());
}

static uint32_t first_mb_of(const Nal &n) {
    BitReader r(n.rbsp);
    return r.ue();
}

// Host-side reference marking, sliding window and MMCO
static void mark_picture(std::vector<Slot> &dpb, int cur, const Slice &s, const Poc &poc, const Params &p,
                         Desc &d) {
    uint32_t max_fn = 1u << p.log2_max_frame_num;
    Slot    &c      = dpb[size_t(cur)];
    c       = Slot{};
    bool mmco5 = false;
    if (s.ref_idc) {
        c.valid = 1;
        c.ref_top = c.ref_bottom = 1;
        c.frame_num = int(s.frame_num);
        c.poc_top   = poc.top;
        c.poc_bottom = poc.bottom;
        if (s.idr) {
            for (int k = 0; k < NUM_SLOTS; ++k)
                if (k != cur) dpb[size_t(k)] = Slot{};
            if (s.long_term_ref) {
                c.long_term = 1;
                c.frame_num = 0;
            }
        } else if (s.adaptive) {
            for (const Mmco &m : s.mmco) {
                int pic = int(s.frame_num) - int(m.arg0 + 1);
                for (int k = 0; k < NUM_SLOTS; ++k) {
                    Slot &x = dpb[size_t(k)];
                    if (k == cur || !x.is_ref()) continue;
                    if (m.op == 1 && !x.long_term && pic_num(x, s.frame_num, max_fn) == pic) x = Slot{};
                    if (m.op == 2 && x.long_term && uint32_t(x.frame_num) == m.arg0) x = Slot{};
                    if (m.op == 3 && x.long_term && uint32_t(x.frame_num) == m.arg1) x = Slot{};
                    if (m.op == 4 && x.long_term && uint32_t(x.frame_num) >= m.arg1) x = Slot{};
                    if (m.op == 5 || (m.op == 6 && x.long_term && uint32_t(x.frame_num) == m.arg1)) x = Slot{};
                }
                if (m.op == 3) {
                    for (int k = 0; k < NUM_SLOTS; ++k) {
                        Slot &x = dpb[size_t(k)];
                        if (k != cur && x.is_ref() && !x.long_term && pic_num(x, s.frame_num, max_fn) == pic) {
                            x.long_term = 1;
                            x.frame_num = int(m.arg1);
                        }
                    }
                }
                if (m.op == 5) mmco5 = true;
                if (m.op == 6) {
                    c.long_term = 1;
                    c.frame_num = int(m.arg1);
                }
            }
        } else {
            int shorts = 0, total = 0, oldest = -1;
            for (int k = 0; k < NUM_SLOTS; ++k) {
                const Slot &x = dpb[size_t(k)];
                if (k == cur || !x.is_ref()) continue;
                ++total;
                if (x.long_term) continue;
                ++shorts;
                if (oldest < 0 || pic_num(x, s.frame_num, max_fn) < pic_num(dpb[size_t(oldest)], s.frame_num, max_fn))
                    oldest = k;
            }
            if (total >= std::max(1, p.max_num_ref_frames) && oldest >= 0) dpb[size_t(oldest)] = Slot{};
        }
    }

    // POC state for the next descriptor
    if (mmco5) {
        int32_t temp = std::min(poc.top, poc.bottom);
        c.poc_top -= temp;
        c.poc_bottom -= temp;
        c.frame_num = 0;
        d.prev_poc_msb = 0;
        d.prev_poc_lsb = uint32_t(c.poc_top);
        d.prev_frame_num_offset = 0;
        d.prev_frame_num = 0;
    } else {
        if (s.ref_idc) {
            d.prev_poc_msb = poc.msb;
            d.prev_poc_lsb = s.poc_lsb;
        }
        d.prev_frame_num_offset = poc.frame_num_offset;
        d.prev_frame_num        = int(s.frame_num);
    }
}

static int free_slot(const std::vector<Slot> &dpb) {
    std::vector<int> f;
    for (int k = 0; k < NUM_SLOTS; ++k)
        if (!dpb[size_t(k)].valid) f.push_back(k);
    return f.empty() ? 0 : f[rnd(uint32_t(f.size()))];
}

static void random_dpb(Picture &pic, int32_t around) {
    uint32_t max_fn = 1u << pic.params.log2_max_frame_num;
    pic.dpb.assign(NUM_SLOTS, Slot{});
    pic.desc.cur_slot = int(rnd(NUM_SLOTS));
    int shared_poc = around + int(rnd(40)) - 20;
    int shape      = int(rnd(100));
    int fill       = shape < 8 ? 0 : shape < 30 ? 12 : 60;
    int side       = shape >= 30 && shape < 50 ? -1 : shape >= 50 && shape < 60 ? 1 : 0;
    for (int k = 0; k < NUM_SLOTS; ++k) {
        if (k == pic.desc.cur_slot || !chance(uint32_t(fill))) continue;
        Slot &x = pic.dpb[size_t(k)];
        x.valid = 1;
        int r = int(rnd(10));
        x.ref_top    = r != 0;
        x.ref_bottom = r != 1;
        if (r == 2) x.ref_top = x.ref_bottom = 0;
        x.long_term = chance(20);
        x.frame_num = x.long_term ? int(rnd(16)) : int(rnd(max_fn));
        x.poc_top   = chance(15) ? shared_poc : around + int(rnd(400)) - 200;
        if (side) x.poc_top = around + side * (1 + int(rnd(200)));
        x.poc_bottom = x.poc_top + int(rnd(3)) - 1;
    }
}

static void random_desc(Picture &pic) {
    uint32_t max_fn = 1u << pic.params.log2_max_frame_num;
    pic.desc.prev_poc_msb = int32_t(rnd(4)) * (1 << pic.params.log2_max_poc_lsb) - (1 << pic.params.log2_max_poc_lsb);
    pic.desc.prev_poc_lsb = rnd(1u << pic.params.log2_max_poc_lsb);
    pic.desc.prev_frame_num_offset = rnd(4) * max_fn;
    pic.desc.prev_frame_num = int(rnd(max_fn));
}

static int32_t frame_poc_of(const Slice &s, const Params &p, const Desc &d) {
    Poc poc = compute_poc(s, p, d);
    return std::min(poc.top, poc.bottom);
}

enum Mode { MODE_HOST, MODE_RANDOM, MODE_POC1 };

static int run_x264(Sim &sim, const std::string &path, Mode mode) {
    std::vector<uint8_t> file = read_file(path);
    auto    nals = split(file);
    Params  params;
    Desc    desc;
    std::vector<Slot> dpb(NUM_SLOTS);
    std::vector<std::vector<uint8_t>> raws;
    std::vector<Nal>  pic_nals;
    int pictures = 0;

    auto flush = [&]() {
        if (pic_nals.empty()) return;
        Picture pic;
        pic.params = params;
        if (mode == MODE_POC1) {
            pic.params.poc_type = 1;
            pic.params.delta_poc_always_zero = 1;
            pic.params.num_ref_frames_in_poc_cycle = int(rnd(4)) == 0 ? 0 : 1 + int(rnd(255));
            pic.params.offset_for_ref_frame.clear();
            for (int i = 0; i < pic.params.num_ref_frames_in_poc_cycle; ++i)
                pic.params.offset_for_ref_frame.push_back(int32_t(rnd(2000)) - 500);
            pic.params.offset_for_non_ref_pic         = int32_t(rnd(200)) - 100;
            pic.params.offset_for_top_to_bottom_field = int32_t(rnd(10)) - 5;
            pic.params.poc_cycle_table                = 0x7000200ull + uint64_t(rnd(16)) * 0x10000;
        }
        for (auto &r : raws) append_nal(pic.stream, r);
        pic.stream_len = uint32_t(pic.stream.size());
        pic.desc       = desc;
        Slice first;
        for (const Nal &n : pic_nals)
            if (n.type == 1 || n.type == 5) {
                parse_slice(n, params, first);
                break;
            }
        if (mode == MODE_RANDOM) {
            random_desc(pic);
            random_dpb(pic, frame_poc_of(first, pic.params, pic.desc));
        } else {
            desc.cur_slot     = free_slot(dpb);
            pic.desc.cur_slot = desc.cur_slot;
            pic.dpb           = dpb;
        }
        char label[256];
        std::snprintf(label, sizeof(label), "%s pic %d", path.c_str(), pictures);
        run_picture(sim, pic, label);
        if (mode != MODE_RANDOM) {
            Poc poc = compute_poc(first, pic.params, pic.desc);
            mark_picture(dpb, pic.desc.cur_slot, first, poc, pic.params, desc);
        }
        ++pictures;
        raws.clear();
        pic_nals.clear();
    };

    bool have_slice = false;
    for (const Nal &n : nals) {
        if (n.type == 7) parse_sps(n, params);
        if (n.type == 8) parse_pps(n, params);
        bool slice = (n.type == 1 || n.type == 5);
        if (slice && first_mb_of(n) == 0 && have_slice) {
            flush();
            have_slice = false;
        }
        if (slice) have_slice = true;
        raws.push_back(n.raw);
        pic_nals.push_back(n);
    }
    flush();
    return pictures;
}

// ============================================================================
// Project-made pictures
// ============================================================================
static Params random_params() {
    Params p;
    p.width_mbs  = 1 + int(rnd(30));
    p.frame_mbs_only = chance(70);
    p.mbaff      = p.frame_mbs_only ? 0 : chance(70);
    p.height_mbs = (1 + int(rnd(20))) * (p.frame_mbs_only ? 1 : 2);
    p.log2_max_frame_num = 4 + int(rnd(13));
    p.poc_type   = int(rnd(3));
    p.log2_max_poc_lsb = 4 + int(rnd(13));
    p.delta_poc_always_zero = chance(30);
    p.offset_for_non_ref_pic = int32_t(rnd(100)) - 50;
    p.offset_for_top_to_bottom_field = int32_t(rnd(6)) - 3;
    p.num_ref_frames_in_poc_cycle = int(rnd(6));
    for (int i = 0; i < p.num_ref_frames_in_poc_cycle; ++i) p.offset_for_ref_frame.push_back(int32_t(rnd(20)) - 4);
    p.poc_cycle_table = 0x7000200ull;
    p.max_num_ref_frames = 1 + int(rnd(16));
    p.entropy_coding_mode = chance(50);
    p.bottom_field_pic_order_present = chance(40);
    p.num_ref_idx_l0_default_minus1 = int(rnd(16));
    p.num_ref_idx_l1_default_minus1 = int(rnd(16));
    p.weighted_pred = chance(50);
    p.weighted_bipred_idc = int(rnd(3));
    p.pic_init_qp_minus26 = int(rnd(30)) - 15;
    p.deblocking_filter_control_present = chance(60);
    p.redundant_pic_cnt_present = chance(20);
    return p;
}

static Slice random_slice(const Params &p, int first, bool idr, int ref_idc, int errors) {
    Slice s;
    s.ref_idc  = ref_idc;
    s.idr      = idr;
    s.first_mb = uint32_t(first);
    s.type     = idr ? 2 : int(rnd(3));
    s.type_raw = s.type + (chance(50) ? 5 : 0);
    s.frame_num = idr ? 0 : rnd(1u << p.log2_max_frame_num);
    s.idr_pic_id = rnd(70000);
    if (s.idr_pic_id > 65535) s.idr_pic_id = rnd(65536);
    s.poc_lsb = rnd(1u << p.log2_max_poc_lsb);
    s.delta_bottom = int32_t(rnd(20)) - 10;
    s.delta0 = chance(5) ? int32_t(0x7fffff00 + rnd(200)) : int32_t(rnd(200)) - 100;
    s.delta1 = int32_t(rnd(20)) - 10;
    s.direct_spatial = chance(50);
    s.override = chance(60);
    s.num_l0 = s.override ? rnd(16) : uint32_t(p.num_ref_idx_l0_default_minus1);
    s.num_l1 = s.override ? rnd(16) : uint32_t(p.num_ref_idx_l1_default_minus1);
    if (!s.inter()) s.num_l0 = s.num_l1 = 0;
    if (!s.is_b()) s.num_l1 = 0;
    uint32_t max_fn = 1u << p.log2_max_frame_num;
    for (int l = 0; l < (s.is_b() ? 2 : 1); ++l) {
        s.mod_flag[l] = s.inter() && chance(50);
        if (!s.mod_flag[l]) continue;
        uint32_t n = rnd((l ? s.num_l1 : s.num_l0) + 2);
        for (uint32_t k = 0; k < n; ++k) {
            int idc = int(rnd(3));
            uint32_t v = idc == 2 ? rnd(18) : (chance(70) ? rnd(4) : rnd(max_fn));
            s.mods[l].push_back({idc, v});
        }
    }
    if (s.explicit_wp(p)) {
        s.luma_log2 = rnd(8);
        s.chroma_log2 = rnd(8);
        for (int l = 0; l < (s.is_b() ? 2 : 1); ++l) {
            for (uint32_t i = 0; i <= (l ? s.num_l1 : s.num_l0); ++i) {
                Weight w;
                int f = int(rnd(4));
                w.lw = (f & 1) ? int(rnd(256)) - 128 : 1 << s.luma_log2;
                w.lo = (f & 1) ? int(rnd(256)) - 128 : 0;
                w.cbw = (f & 2) ? int(rnd(256)) - 128 : 1 << s.chroma_log2;
                w.cbo = (f & 2) ? int(rnd(256)) - 128 : 0;
                w.crw = (f & 2) ? int(rnd(256)) - 128 : 1 << s.chroma_log2;
                w.cro = (f & 2) ? int(rnd(256)) - 128 : 0;
                s.weights[l].push_back(w);
                s.weight_flags[l].push_back(f);
            }
        }
    }
    s.no_output = chance(50);
    s.long_term_ref = chance(50);
    s.adaptive = chance(50);
    if (s.adaptive) {
        uint32_t n = chance(20) ? 10 + rnd(8) : rnd(5);
        for (uint32_t k = 0; k < n; ++k) {
            Mmco m;
            m.op = 1 + int(rnd(6));
            m.arg0 = (m.op == 1 || m.op == 3) ? rnd(max_fn) : m.op == 2 ? rnd(16) : 0;
            m.arg1 = (m.op == 3 || m.op == 6) ? rnd(16) : m.op == 4 ? rnd(17) : 0;
            s.mmco.push_back(m);
        }
    }
    if (!ref_idc || idr) {
        s.adaptive = 0;
        s.mmco.clear();
    }
    if (!idr) s.no_output = s.long_term_ref = 0;
    s.cabac_init_idc = rnd(3);
    s.qp_delta = int32_t(rnd(52)) - 26 - p.pic_init_qp_minus26;
    s.dbf_idc = rnd(3);
    s.alpha = int32_t(rnd(13)) - 6;
    s.beta = int32_t(rnd(13)) - 6;
    if (s.dbf_idc == 1 || !p.deblocking_filter_control_present) s.alpha = s.beta = 0;
    if (!p.deblocking_filter_control_present) s.dbf_idc = 0;

    // Directed faults
    switch (errors) {
    case 1: s.type_raw = chance(50) ? 3 : 9; break;             // SP and SI
    case 2: s.field_pic = 1; break;                              // field picture
    case 3: s.redundant = 1 + rnd(3); break;                     // redundant slice
    case 4: s.type_raw = 10 + int(rnd(5)); break;               // illegal slice type
    case 5: s.qp_delta += 60; break;                             // QP out of range
    case 6:                                                      // too many references
        if (s.inter()) {
            s.override = 1;
            s.num_l0   = 16 + rnd(8);
        }
        break;
    default: break;
    }
    if (!p.redundant_pic_cnt_present) s.redundant = 0;
    if (p.frame_mbs_only) s.field_pic = 0;
    return s;
}

static void check_parse(const Slice &want, const Slice &got, const char *label) {
    if (!got.parsed) return;
    CHECK(got.first_mb == want.first_mb && got.type_raw == want.type_raw && got.frame_num == want.frame_num &&
              got.num_l0 == want.num_l0 && got.num_l1 == want.num_l1 && got.qp_delta == want.qp_delta &&
              got.mmco.size() == want.mmco.size() && got.mods[0].size() == want.mods[0].size() &&
              got.alpha == want.alpha && got.beta == want.beta,
          "%s: testbench parse disagrees with its writer (%u/%u %d/%d %u/%u %u/%u %u/%u %d/%d %zu/%zu %zu/%zu)", label,
          got.first_mb, want.first_mb, got.type_raw, want.type_raw, got.frame_num, want.frame_num, got.num_l0,
          want.num_l0, got.num_l1, want.num_l1, got.qp_delta, want.qp_delta, got.mmco.size(), want.mmco.size(),
          got.mods[0].size(), want.mods[0].size());
}

static void run_synthetic(Sim &sim, int count, bool axi_errors, bool resets = false) {
    for (int n = 0; n < count; ++n) {
        Picture pic;
        pic.params = random_params();
        pic.axi_errors = axi_errors;
        const Params &p = pic.params;
        bool idr     = chance(20);
        int  ref_idc = idr ? 1 + int(rnd(3)) : int(rnd(4));
        int  slices  = 1 + int(rnd(4));
        int  size    = p.width_mbs * p.height_mbs / (p.mbaff ? 2 : 1);
        int  first   = 0;
        random_desc(pic);
        std::vector<uint8_t> &out = pic.stream;
        if (chance(30)) out.insert(out.end(), 1 + rnd(3), 0);
        std::vector<Slice> written;
        std::vector<std::vector<uint8_t>> written_raw;
        std::vector<bool>                 written_cut;
        for (int k = 0; k < slices; ++k) {
            // Non-slice NAL units between slices
            int extra = int(rnd(10));
            if (extra < 4) {
                static const int types[4] = {6, 9, 12, 20};
                std::vector<uint8_t> rb;
                for (uint32_t i = 0, len = rnd(40); i < len; ++i) rb.push_back(chance(30) ? 0 : uint8_t(rnd(256)));
                rb.push_back(0x80);
                std::vector<uint8_t> raw = escape(rb);
                raw.insert(raw.begin(), uint8_t(0x00 | types[extra]));
                append_nal(out, raw);
            } else if (extra == 4 && chance(50)) {
                append_nal(out, {uint8_t(0x60 | (2 + rnd(3))), 0x88, 0x80});
            } else if (extra == 5 && chance(40)) {
                append_nal(out, {0x81, 0x12, 0x80});
            } else if (extra == 6 && chance(30)) {
                std::vector<uint8_t> raw(rnd(4), 0);
                if (!raw.empty()) raw.push_back(3);
                raw.insert(raw.begin(), uint8_t(0x20 | (chance(50) ? 1 : 5)));
                append_nal(out, raw);
            }

            int  errors     = chance(15) ? 1 + int(rnd(6)) : 0;
            bool cut_header = false;
            Slice s = random_slice(p, first, idr, ref_idc, errors);
            std::vector<uint8_t> payload;
            for (uint32_t i = 0, len = rnd(60); i < len; ++i) {
                int r = int(rnd(10));
                payload.push_back(r < 4 ? 0 : r < 6 ? uint8_t(rnd(4)) : uint8_t(rnd(256)));
            }
            std::vector<uint8_t> rbsp = write_slice(s, p, payload, int(rnd(8)), rnd(256));
            if (errors == 0 && chance(6)) {
                // Stop bit placed inside the header
                Nal probe;
                probe.type    = idr ? 5 : 1;
                probe.ref_idc = ref_idc;
                probe.rbsp    = rbsp;
                Slice full;
                parse_slice(probe, p, full);
                size_t cut = rnd(uint32_t(std::max<size_t>(1, full.data_bit)));
                BitWriter w;
                BitReader br(rbsp);
                for (size_t i = 0; i < cut; ++i) w.bit(br.peek_bit(i));
                w.trailing();
                rbsp = w.data;
                cov_header_cuts++;
                cut_header = true;
            }
            if (chance(30))
                for (uint32_t i = 0, z = 1 + rnd(6); i < z; ++i) {
                    rbsp.push_back(0);
                    rbsp.push_back(0);
                }
            std::vector<uint8_t> raw = escape(rbsp);
            raw.insert(raw.begin(), uint8_t((ref_idc << 5) | (idr ? 5 : 1)));
            append_nal(out, raw);
            written.push_back(s);
            written_raw.push_back(raw);
            written_cut.push_back(cut_header);
            first += 1 + int(rnd(uint32_t(std::max(1, size / slices))));
            if (first >= size) first = size - 1;
        }
        random_dpb(pic, frame_poc_of(written[0], p, pic.desc));
        pic.stream_len = uint32_t(out.size());
        if (chance(12) && out.size() > 8) pic.stream_len = uint32_t(out.size() - 1 - rnd(uint32_t(std::min<size_t>(out.size() - 2, 40))));

        // Cross-check the testbench parse against its own writer
        std::vector<uint8_t> bytes(out.begin(), out.begin() + pic.stream_len);
        auto nals = split(bytes);
        for (const Nal &nl : nals) {
            if (nl.forbidden || (nl.type != 1 && nl.type != 5)) continue;
            Slice got;
            parse_slice(nl, p, got);
            for (size_t w = 0; w < written.size(); ++w)
                if (written_raw[w] == nl.raw && !written_cut[w]) check_parse(written[w], got, "writer");
        }
        char label[64];
        std::snprintf(label, sizeof(label), "%s %d", resets ? "reset" : "synthetic", n);
        if (resets && (n & 1) == 0) run_picture(sim, pic, label, 1 + rnd(600));
        else run_picture(sim, pic, label);
    }
}

// ============================================================================
// Zero runs that end NAL units
// ============================================================================
// Slices are cut by 0x000000 with the run placed at a chosen byte offset of a
// stream word, or across a burst boundary while reads take 3000 cycles, so
// that the scanner waits for the refill inside the run. After the run come
// stray bytes, more zeros before the next prefix, or the end of the stream.
enum Tail { TAIL_STRAY, TAIL_ZEROS, TAIL_END };

static void append_filler(std::vector<uint8_t> &out, size_t fill) {
    static const uint8_t prefix[5] = {0, 0, 0, 1, 0x0c};
    out.insert(out.end(), prefix, prefix + 5);
    out.insert(out.end(), fill, 0xff);
    out.push_back(0x80);
}

static int run_zero_runs(Sim &sim, bool refill) {
    int pictures = 0;
    for (int offset = 0; offset < (refill ? 4 : 16); ++offset) {
        for (int tail = TAIL_STRAY; tail <= TAIL_END; ++tail) {
            Picture pic;
            pic.params = random_params();
            const Params &p = pic.params;
            random_desc(pic);
            pic.stream_addr = int64_t(0x12340000ull + uint64_t(rnd(64)) * 0x1000);
            if (!refill) pic.stream_addr += int64_t(rnd(16));
            pic.min_latency = refill ? 3000 : 0;

            bool idr     = chance(20);
            int  ref_idc = idr ? 1 + int(rnd(3)) : int(rnd(4));
            int  slices  = refill ? 3 : 1 + int(rnd(3));
            int  size    = p.width_mbs * p.height_mbs / (p.mbaff ? 2 : 1);
            int  first   = 0;
            std::vector<uint8_t>             &out = pic.stream;
            std::vector<Slice>                written;
            std::vector<std::vector<uint8_t>> kept;
            size_t                            boundary = 512;
            for (int k = 0; k < slices; ++k) {
                Slice s = random_slice(p, first, idr, ref_idc, 0);
                std::vector<uint8_t> payload;
                for (uint32_t i = 0, len = 40 + rnd(160); i < len; ++i) {
                    int r = int(rnd(10));
                    payload.push_back(r < 3 ? 0 : r < 5 ? uint8_t(rnd(4)) : uint8_t(rnd(256)));
                }
                std::vector<uint8_t> raw = escape(write_slice(s, p, payload, int(rnd(8)), rnd(256)));
                raw.insert(raw.begin(), uint8_t((ref_idc << 5) | (idr ? 5 : 1)));
                size_t cut    = raw.size() / 2 + rnd(uint32_t(raw.size() / 2));
                size_t prefix = chance(50) ? 4 : 3;

                // Filler NAL unit that moves the run to its place
                size_t earliest = out.size() + 6 + prefix + cut;
                size_t fill;
                if (refill) {
                    while (boundary < earliest + size_t(offset)) boundary += 256;
                    fill     = boundary - size_t(offset) - earliest;
                    boundary += 512;
                } else {
                    uint64_t addr = uint64_t(pic.stream_addr) + earliest;
                    fill          = ((uint64_t(offset) - addr) & 15) + 16 * rnd(3);
                }
                append_filler(out, fill);
                if (prefix == 4) out.push_back(0);
                out.insert(out.end(), {0, 0, 1});
                out.insert(out.end(), raw.begin(), raw.begin() + long(cut));
                pic.zero_runs.push_back(out.size());

                // The NAL unit keeps its bytes up to the first of the zeros
                std::vector<uint8_t> head(raw.begin(), raw.begin() + long(cut));
                while (head.size() > 1 && head.back() == 0) head.pop_back();
                written.push_back(s);
                kept.push_back(head);

                bool last = (k + 1 == slices);
                if (last && tail == TAIL_END) {
                    // The stream ends inside the run or after it. Short of
                    // three zeros, they stay in the NAL unit.
                    size_t zeros = 1 + rnd(6);
                    out.insert(out.end(), zeros, 0);
                    size_t trailing = zeros;
                    for (size_t i = cut; i > 0 && raw[i - 1] == 0; --i) ++trailing;
                    if (trailing < 3) {
                        pic.zero_runs.pop_back();
                        kept.back().assign(raw.begin(), raw.begin() + long(cut));
                        kept.back().insert(kept.back().end(), zeros, 0);
                    }
                } else if (tail == TAIL_STRAY) {
                    out.insert(out.end(), {0, 0, 0});
                    if (raw[cut] < 2) out.push_back(0xff);
                    out.insert(out.end(), raw.begin() + long(cut), raw.end());
                } else {
                    out.insert(out.end(), 3 + rnd(6), 0);
                }
                first += 1 + int(rnd(uint32_t(std::max(1, size / slices))));
                if (first >= size) first = size - 1;
            }
            if (tail != TAIL_END) append_filler(out, rnd(20));
            pic.stream_len = uint32_t(out.size());
            random_dpb(pic, frame_poc_of(written[0], p, pic.desc));

            // The testbench's own split must cut each slice where it was written
            std::vector<Nal> slice_nals;
            for (const Nal &n : split(out))
                if (n.type == 1 || n.type == 5) slice_nals.push_back(n);
            CHECK(slice_nals.size() == kept.size(), "zero run %d/%d: %zu slices split, %zu written", offset, tail,
                  slice_nals.size(), kept.size());
            for (size_t k = 0; k < std::min(slice_nals.size(), kept.size()); ++k)
                CHECK(slice_nals[k].raw == kept[k], "zero run %d/%d: slice %zu split at %zu bytes, written %zu",
                      offset, tail, k, slice_nals[k].raw.size(), kept[k].size());

            char label[64];
            std::snprintf(label, sizeof(label), "zero run %s %d/%d", refill ? "refill" : "offset", offset, tail);
            run_picture(sim, pic, label);
            ++pictures;
        }
    }
    return pictures;
}

int main(int argc, char **argv) {
    Verilated::commandArgs(argc, argv);
    if (argc < 2) {
        std::printf("usage: %s stream_dir\n", argv[0]);
        return 2;
    }
    std::string dir = argv[1];
    Sim sim;
    int pics = 0;

    struct Case {
        const char *file;
        Mode        mode;
    } cases[] = {
        {"cavlc_p.264", MODE_HOST},   {"cavlc_p.264", MODE_RANDOM}, {"cavlc_p.264", MODE_POC1},
        {"cabac_b.264", MODE_HOST},   {"cabac_b.264", MODE_RANDOM}, {"weightp.264", MODE_HOST},
        {"weightp.264", MODE_RANDOM}, {"weightp.264", MODE_POC1},   {"mbaff_b.264", MODE_HOST},
        {"mbaff_b.264", MODE_RANDOM}, {"slices_b.264", MODE_HOST},  {"slices_b.264", MODE_RANDOM},
    };
    for (const Case &c : cases) {
        int before = failures;
        int n      = run_x264(sim, dir + "/" + c.file, c.mode);
        std::printf("%-14s %-6s %3d pictures  %s\n", c.file,
                    c.mode == MODE_HOST ? "host" : c.mode == MODE_RANDOM ? "random" : "poc1", n,
                    failures == before ? "ok" : "FAILED");
        pics += n;
    }

    int before = failures;
    int runs   = run_zero_runs(sim, false);
    std::printf("%-20s %4d pictures  %s\n", "zero runs at offsets", runs, failures == before ? "ok" : "FAILED");
    pics += runs;
    before = failures;
    int stalls = cov.run_stalls;
    runs       = run_zero_runs(sim, true);
    stalls     = cov.run_stalls - stalls;
    CHECK(stalls > 0, "no zero run met a refill");
    std::printf("%-20s %4d pictures  %s\n", "zero runs at refills", runs, failures == before ? "ok" : "FAILED");
    pics += runs;

    before = failures;
    run_synthetic(sim, 1500, false);
    std::printf("%-21s 1500 pictures  %s\n", "synthetic", failures == before ? "ok" : "FAILED");
    before = failures;
    run_synthetic(sim, 100, true);
    std::printf("%-21s  100 pictures  %s\n", "AXI error responses", failures == before ? "ok" : "FAILED");
    before = failures;
    run_synthetic(sim, 60, false, true);
    std::printf("%-21s   60 pictures  %s\n", "reset in mid-picture", failures == before ? "ok" : "FAILED");
    pics += 1660;

    std::printf("coverage: P %d, B %d, I %d slices; POC types %d/%d/%d; MBAFF %d\n", cov.slices[0], cov.slices[1],
                cov.slices[2], cov.poc_type[0], cov.poc_type[1], cov.poc_type[2], cov.mbaff);
    std::printf("coverage: %d list modifications (%d long-term), %d long-term entries, %d list1 swaps\n",
                cov.mods, cov.long_mods, cov.long_term, cov.swap);
    std::printf("coverage: %d explicit and %d implicit weighted slices, %d MMCO ops, %d overflows\n",
                cov.explicit_wp, cov.implicit_wp, cov.mmco, cov.mmco_overflow);
    std::printf("coverage: %d slices with missing entries, %d without any reference, %d POC table reads\n",
                cov.missing, cov.no_ref, cov.table_reads);
    std::printf("coverage: %d pictures with AXI error responses\n", cov.axi_errors);
    std::printf("coverage: %d escape bytes, %d slices with cabac_zero_words, %d truncated streams, %d non-slice NAL units\n",
                cov.escapes, cov.zero_words, cov.truncated, cov.skipped_nals);
    std::printf("coverage: %d slices closed early, %d read past the stop bit, %d headers cut by the stop bit\n",
                cov.early_done, cov.late_done, cov_header_cuts);
    std::printf("coverage: %d zero runs that end a NAL unit, %d with the byte stream waiting inside them\n",
                cov.zero_runs, cov.run_stalls);
    std::printf("coverage: pictures with error class 0..9:");
    for (int e = 0; e < 10; ++e) std::printf(" %d", cov.errors[e]);
    std::printf("\n");
    std::printf("%d pictures, %d checks, %" PRIu64 " cycles, %d failures\n", pics, checks, g_total_cycles, failures);
    if (failures) {
        std::printf("TEST FAILED\n");
        return 1;
    }
    std::printf("TEST PASSED\n");
    return 0;
}
