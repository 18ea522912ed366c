// ============================================================================
// tb_cmd.cpp : ids_cmd unit test, host driver, memory and unit stubs
// ============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vids_cmd_tb.h"
#include "verilated.h"

namespace {

// ============================================================================
// Helpers
// ============================================================================
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  bool chance(uint32_t percent) { return below(100) < percent; }
};

int failures = 0;
uint64_t now = 0;

#define CHECK(cond, ...)                                            \
  do {                                                              \
    if (!(cond)) {                                                  \
      if (failures < 30) {                                          \
        std::printf("FAIL cycle %llu: ", (unsigned long long)now); \
        std::printf(__VA_ARGS__);                                   \
        std::printf("\n");                                          \
      }                                                             \
      failures++;                                                   \
    }                                                               \
  } while (0)

// Bit ranges of a wide port
uint64_t bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    value |= static_cast<uint64_t>((words[b / 32] >> (b % 32)) & 1) << i;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    words[b / 32] = (words[b / 32] & ~(1u << (b % 32))) | (((value >> i) & 1) << (b % 32));
  }
}

// Packed struct layout, fields listed MSB first as declared
struct Layout {
  std::map<std::string, std::pair<int, int>> fields;
  int total = 0;
  Layout(std::initializer_list<std::pair<const char*, int>> list) {
    for (auto& f : list) total += f.second;
    int msb = total;
    for (auto& f : list) {
      msb -= f.second;
      fields[f.first] = {msb, f.second};
    }
  }
  uint64_t get(const uint32_t* w, const char* name, int base = 0) const {
    auto& f = fields.at(name);
    return bits(w, base + f.first, f.second);
  }
};

const Layout params_layout{{"width_mbs", 9},
                           {"height_mbs", 9},
                           {"pitch", 16},
                           {"frame_mbs_only", 1},
                           {"mbaff", 1},
                           {"direct_8x8_inference", 1},
                           {"log2_max_frame_num_minus4", 4},
                           {"poc_type", 2},
                           {"log2_max_poc_lsb_minus4", 4},
                           {"delta_poc_always_zero", 1},
                           {"offset_for_non_ref_pic", 32},
                           {"offset_for_top_to_bottom_field", 32},
                           {"num_ref_frames_in_poc_cycle", 8},
                           {"expected_delta_per_poc_cycle", 32},
                           {"max_num_ref_frames", 5},
                           {"entropy_coding_mode", 1},
                           {"bottom_field_pic_order_present", 1},
                           {"num_ref_idx_l0_default_minus1", 5},
                           {"num_ref_idx_l1_default_minus1", 5},
                           {"weighted_pred", 1},
                           {"weighted_bipred_idc", 2},
                           {"pic_init_qp_minus26", 7},
                           {"chroma_qp_index_offset", 5},
                           {"second_chroma_qp_index_offset", 5},
                           {"deblocking_filter_control_present", 1},
                           {"constrained_intra_pred", 1},
                           {"redundant_pic_cnt_present", 1},
                           {"transform_8x8_mode", 1},
                           {"poc_cycle_table", 40},
                           {"spill_base", 40}};

const Layout desc_layout{{"stream_addr", 40},  {"stream_len", 32},   {"param_addr", 40},
                         {"dpb_addr", 40},     {"status_addr", 40},  {"cur_slot", 5},
                         {"prev_poc_msb", 32}, {"prev_poc_lsb", 32}, {"prev_frame_num_offset", 32},
                         {"prev_frame_num", 16}, {"tag", 32}};

const Layout slot_layout{{"valid", 1},    {"long_term", 1},  {"ref_top", 1},
                         {"ref_bottom", 1}, {"frame_num", 16}, {"poc_top", 32},
                         {"poc_bottom", 32}, {"luma_base", 40}, {"chroma_base", 40},
                         {"motion_base", 40}};

constexpr int NUM_SLOTS = 17;
constexpr int NUM_ERR = 10;
constexpr int UNIT_MBP = 2;
constexpr int UNIT_AXI = 5;
constexpr int ERR_SLICE_DROP = 8;
constexpr int ERR_AXI = 5;
constexpr int ERR_REJECT = 6;

// ============================================================================
// Registers and memory formats, written from the interface specification
// ============================================================================
enum : uint32_t {
  REG_ID = 0x000,
  REG_BUILD = 0x004,
  REG_CTRL = 0x008,
  REG_STATUS = 0x00C,
  REG_BASE_LO = 0x010,
  REG_BASE_HI = 0x014,
  REG_TAIL = 0x018,
  REG_HEAD = 0x01C,
  REG_IRQ_STATUS = 0x020,
  REG_IRQ_ENABLE = 0x024,
  REG_DESC_ERROR = 0x028,
  REG_BUSY = 0x030,
  REG_MBS = 0x034,
  REG_PICS = 0x038,
  REG_ERR0 = 0x040,
};

enum : uint32_t { IRQ_DONE = 1, IRQ_ERROR = 2, IRQ_DESC = 4, IRQ_SRST = 8 };

struct Slot {
  bool valid = false, long_term = false, ref_top = false, ref_bottom = false;
  uint32_t frame_num = 0;
  int32_t poc_top = 0, poc_bottom = 0;
  uint64_t luma = 0, chroma = 0, motion = 0;
};

struct Setup {
  // Descriptor
  uint64_t stream_addr = 0;
  uint32_t stream_len = 0;
  uint32_t cur_slot = 0;
  uint64_t param_addr = 0, dpb_addr = 0, status_addr = 0;
  int32_t prev_poc_msb = 0;
  uint32_t prev_poc_lsb = 0, prev_frame_num_offset = 0, prev_frame_num = 0, tag = 0;
  // Parameter block
  uint32_t width = 0, height = 0, pitch = 0;
  uint32_t seq = 0, poc_cycle = 0;
  int32_t off_non_ref = 0, off_t2b = 0, expected_delta = 0;
  uint32_t pic = 0, qp = 0;
  uint64_t spill = 0;
  uint8_t list4[6][16];
  uint8_t list8[2][64];
  Slot slots[NUM_SLOTS];
};

struct Memory {
  std::unordered_map<uint64_t, uint8_t> bytes;
  std::set<uint64_t> error_lines;  // 64-byte lines that answer with an error
  uint8_t get(uint64_t a) const {
    auto it = bytes.find(a);
    return it == bytes.end() ? 0 : it->second;
  }
  void put(uint64_t a, uint64_t v, int n) {
    for (int i = 0; i < n; i++) bytes[a + i] = static_cast<uint8_t>(v >> (8 * i));
  }
  uint64_t word(uint64_t a, int n) const {
    uint64_t v = 0;
    for (int i = 0; i < n; i++) v |= static_cast<uint64_t>(get(a + i)) << (8 * i);
    return v;
  }
  bool error_in(uint64_t a, int len) const {
    for (uint64_t l = a & ~63ULL; l < a + len; l += 64)
      if (error_lines.count(l)) return true;
    return false;
  }
};

void write_setup(Memory& m, uint64_t entry, const Setup& s) {
  m.put(entry + 0x00, s.stream_addr, 8);
  m.put(entry + 0x08, s.stream_len, 4);
  m.put(entry + 0x0C, s.cur_slot, 4);
  m.put(entry + 0x10, s.param_addr, 8);
  m.put(entry + 0x18, s.dpb_addr, 8);
  m.put(entry + 0x20, s.status_addr, 8);
  m.put(entry + 0x28, static_cast<uint32_t>(s.prev_poc_msb), 4);
  m.put(entry + 0x2C, s.prev_poc_lsb, 4);
  m.put(entry + 0x30, s.prev_frame_num_offset, 4);
  m.put(entry + 0x34, s.prev_frame_num, 4);
  m.put(entry + 0x38, s.tag, 4);
  m.put(entry + 0x3C, 0, 4);

  uint64_t p = s.param_addr;
  m.put(p + 0x00, s.width | (s.height << 16), 4);
  m.put(p + 0x04, s.pitch, 4);
  m.put(p + 0x08, s.seq, 4);
  m.put(p + 0x0C, s.poc_cycle, 4);
  m.put(p + 0x10, static_cast<uint32_t>(s.off_non_ref), 4);
  m.put(p + 0x14, static_cast<uint32_t>(s.off_t2b), 4);
  m.put(p + 0x18, static_cast<uint32_t>(s.expected_delta), 4);
  m.put(p + 0x1C, s.pic, 4);
  m.put(p + 0x20, s.qp, 4);
  m.put(p + 0x24, 0, 4);
  m.put(p + 0x28, s.spill, 8);
  for (int i = 0; i < 6; i++)
    for (int k = 0; k < 16; k++) m.put(p + 0x40 + 16 * i + k, s.list4[i][k], 1);
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < 64; k++) m.put(p + 0xA0 + 64 * i + k, s.list8[i][k], 1);

  for (int slot = 0; slot < NUM_SLOTS; slot++) {
    const Slot& d = s.slots[slot];
    uint64_t a = s.dpb_addr + 64 * slot;
    m.put(a + 0x00, d.valid | (d.long_term << 1) | (d.ref_top << 2) | (d.ref_bottom << 3), 4);
    m.put(a + 0x04, d.frame_num, 4);
    m.put(a + 0x08, static_cast<uint32_t>(d.poc_top), 4);
    m.put(a + 0x0C, static_cast<uint32_t>(d.poc_bottom), 4);
    m.put(a + 0x10, d.luma, 8);
    m.put(a + 0x18, d.chroma, 8);
    m.put(a + 0x20, d.motion, 8);
    for (int i = 0x28; i < 0x40; i += 8) m.put(a + i, 0, 8);
  }
}

// Set-up checks of the specification, section 5.2
uint32_t expected_reject(const Setup& s, const Memory& m, bool small) {
  uint32_t reason = 0;
  bool slot_bad = s.cur_slot >= NUM_SLOTS;
  bool addr_bad = (s.param_addr % 64) || (s.dpb_addr % 64);
  if (slot_bad) reason |= 1u << 6;
  if (addr_bad) reason |= 1u << 5;
  if (slot_bad || addr_bad) return reason;
  bool param_err = m.error_in(s.param_addr, 0x120);
  bool dpb_err = m.error_in(s.dpb_addr, 64 * NUM_SLOTS);
  if (param_err) reason |= 1u << 0;
  if (dpb_err) reason |= 1u << 1;
  if (!param_err) {
    uint32_t max_w = small ? 128 : 256;
    bool frame_mbs_only = s.seq & 1;
    if (s.width == 0 || s.width > max_w) reason |= 1u << 2;
    if (s.height == 0 || s.height > 256 || (!frame_mbs_only && (s.height & 1))) reason |= 1u << 3;
    if (s.pitch < 16 * s.width || s.pitch % 64) reason |= 1u << 4;
    if (small && (s.spill % 4096)) reason |= 1u << 5;
  }
  if (!dpb_err) {
    for (int i = 0; i < NUM_SLOTS; i++) {
      const Slot& d = s.slots[i];
      if (!d.valid && i != static_cast<int>(s.cur_slot)) continue;
      if (d.luma % 64 || d.chroma % 64 || d.motion % 256) reason |= 1u << 5;
    }
    const Slot& c = s.slots[s.cur_slot];
    if (c.valid && (c.ref_top || c.ref_bottom)) reason |= 1u << 7;
  }
  return reason;
}

// ============================================================================
// Read and write servers, standing in for ids_axi
// ============================================================================
struct ReadServer {
  Rng rng{0x51};
  Memory* mem;
  struct Burst {
    uint32_t tag;
    uint64_t addr;
    int beats, beat;
    uint64_t ready_at;
  };
  std::vector<Burst> open;
  std::vector<uint64_t> log;  // request addresses
  bool stop = false;
  explicit ReadServer(Memory* m) : mem(m) {}
  void reset() { open.clear(); }

  void drive(Vids_cmd_tb* t) {
    t->rd_req_ready = !stop && rng.chance(60);
    t->rd_rsp_valid = 0;
    std::vector<size_t> ready;
    for (size_t i = 0; i < open.size(); i++)
      if (open[i].ready_at <= now) ready.push_back(i);
    if (!ready.empty() && rng.chance(80)) {
      Burst& b = open[ready[rng.below(ready.size())]];
      uint64_t a = b.addr + 16 * b.beat;
      for (int w = 0; w < 4; w++) t->rd_rsp_data[w] = static_cast<uint32_t>(mem->word(a + 4 * w, 4));
      t->rd_rsp_valid = 1;
      t->rd_rsp_tag = b.tag;
      t->rd_rsp_last = (b.beat == b.beats - 1);
      t->rd_rsp_err = mem->error_in(b.addr, 16 * b.beats);
    }
  }

  void sample(Vids_cmd_tb* t) {
    if (t->rd_req_valid && t->rd_req_ready) {
      for (auto& b : open) CHECK(b.tag != t->rd_req_tag, "read tag %d reused", t->rd_req_tag);
      open.push_back({t->rd_req_tag, t->rd_req_addr, t->rd_req_len + 1, 0, now + 3 + rng.below(60)});
      log.push_back(t->rd_req_addr);
    }
    if (t->rd_rsp_valid) {
      for (size_t i = 0; i < open.size(); i++) {
        if (open[i].tag != t->rd_rsp_tag) continue;
        if (++open[i].beat == open[i].beats) open.erase(open.begin() + i);
        break;
      }
    }
  }
};

struct WriteServer {
  Rng rng{0x52};
  Memory* mem;
  struct Req {
    uint32_t tag;
    uint64_t addr;
    int beats, beat;
  };
  std::deque<Req> reqs;
  struct Rsp {
    uint32_t tag;
    bool err;
    uint64_t ready_at;
  };
  std::deque<Rsp> rsps;
  std::set<uint64_t> error_addrs;
  bool stop = false;
  int records = 0;
  explicit WriteServer(Memory* m) : mem(m) {}
  void reset() {
    reqs.clear();
    rsps.clear();
  }

  void drive(Vids_cmd_tb* t) {
    t->wr_req_ready = !stop && rng.chance(60);
    t->wr_dat_ready = rng.chance(70);
    t->wr_rsp_valid = 0;
    if (!rsps.empty() && rsps.front().ready_at <= now && rng.chance(80)) {
      t->wr_rsp_valid = 1;
      t->wr_rsp_tag = rsps.front().tag;
      t->wr_rsp_err = rsps.front().err;
    }
  }

  void sample(Vids_cmd_tb* t) {
    if (t->wr_req_valid && t->wr_req_ready) reqs.push_back({t->wr_req_tag, t->wr_req_addr, t->wr_req_len + 1, 0});
    if (t->wr_dat_valid && t->wr_dat_ready) {
      CHECK(!reqs.empty(), "write data before its request");
      if (!reqs.empty()) {
        Req& r = reqs.front();
        for (int i = 0; i < 16; i++) {
          if ((t->wr_dat_strb >> i) & 1)
            mem->put(r.addr + 16 * r.beat + i, t->wr_dat_data[i / 4] >> (8 * (i % 4)), 1);
        }
        r.beat++;
        CHECK(t->wr_dat_last == (r.beat == r.beats), "write dat_last");
        if (r.beat == r.beats) {
          rsps.push_back({r.tag, error_addrs.count(r.addr) > 0, now + 3 + rng.below(40)});
          records++;
          reqs.pop_front();
        }
      }
    }
    if (t->wr_rsp_valid) rsps.pop_front();
  }

  bool empty() const { return reqs.empty() && rsps.empty(); }
};

// ============================================================================
// Decoding unit stubs
// ============================================================================
struct Status {
  int32_t poc_top = 0, poc_bottom = 0;
  uint32_t frame_num = 0, nal_ref_idc = 0, idr = 0, slices = 0, marking = 0, mmco_count = 0;
  uint32_t op[12] = {}, arg0[12] = {}, arg1[12] = {};
  uint32_t concealed = 0;
  uint32_t dropped = 0;  // SLICE_DROP pulses from ids_mbp
};

// Slices that ids_mbp drops after the last macroblock. Their SLICE_DROP
// reports follow the front end, co-located and write-back completions, the
// first one `first` cycles after the last of those and then every `gap`
// cycles, and the picture end of ids_mbp follows the last one after `end`.
struct LateDrops {
  int drops = 0;
  int first = 0, gap = 1, end = 1;
  uint32_t slices = 0;
};

// Co-located reads still out at the picture end. Their completion follows
// the picture end of ids_mbp after `wait` cycles, and an AXI error of
// ids_axi comes `err_lead` cycles before it, as an error burst's last beat
// does.
struct LateReads {
  int wait = 0;
  int err_lead = -1;
};

struct Units {
  Rng rng{0x53};
  // Drawn apart, so the other reports do not depend on the picture end
  Rng end_rng{0x54};
  Rng read_rng{0x55};
  bool active = false;
  uint64_t fe_at = 0, col_at = 0, wb_at = 0, slices_at = 0, reads_at = 0;
  bool fe_sent = false, col_sent = false, wb_sent = false, slices_sent = false;
  bool reads_sent = false;
  LateReads late_reads;
  Status status;
  uint32_t err_flags = 0;
  uint64_t err_counts[NUM_ERR] = {};
  int starts = 0;
  bool emit_errors = true;
  LateDrops late;
  uint64_t others_at = 0;
  int late_sent = 0;

  void reset() { active = false; }

  void on_start() {
    active = true;
    starts++;
    fe_at = now + 200 + rng.below(300);
    col_at = fe_at + rng.below(50);
    wb_at = now + 200 + rng.below(400);
    // ids_mbp takes the picture end after ids_bsr has sent it, and at times
    // after the co-located and write-back completions
    slices_at = fe_at + 1 + end_rng.below(120);
    fe_sent = col_sent = wb_sent = slices_sent = false;
    reads_sent = false;
    reads_at = 0;
    others_at = 0;
    late_sent = 0;
    err_flags = 0;
    status = Status();
    status.poc_top = static_cast<int32_t>(rng.next());
    status.poc_bottom = static_cast<int32_t>(rng.next());
    status.frame_num = rng.below(65536);
    status.nal_ref_idc = rng.below(4);
    status.idr = rng.below(2);
    status.slices = 1 + rng.below(100);
    status.marking = rng.below(16);
    status.mmco_count = rng.below(13);
    for (uint32_t k = 0; k < status.mmco_count; k++) {
      status.op[k] = 1 + rng.below(6);
      status.arg0[k] = static_cast<uint32_t>(rng.next());
      status.arg1[k] = rng.below(256);
    }
    status.concealed = rng.below(1 << 17);
    if (late.drops) status.slices = late.slices;
  }

  void drive(Vids_cmd_tb* t) {
    t->fe_done = t->col_done = t->col_rd_done = t->wb_done = t->slices_done = 0;
    t->unit_err = 0;
    if (!active) return;
    if (!fe_sent && now >= fe_at) {
      t->fe_done = 1;
      fe_sent = true;
      t->poc_top = status.poc_top;
      t->poc_bottom = status.poc_bottom;
      t->frame_num = status.frame_num;
      t->nal_ref_idc = status.nal_ref_idc;
      t->idr = status.idr;
      t->slice_count = status.slices;
      t->marking_flags = status.marking;
      t->mmco_count = status.mmco_count;
      // Entries past the count carry junk, which the record must not show
      uint64_t ops = 0;
      for (int k = 0; k < 12; k++) {
        bool used = static_cast<uint32_t>(k) < status.mmco_count;
        uint32_t op = used ? status.op[k] : rng.below(8);
        ops |= static_cast<uint64_t>(op) << (3 * k);
        t->mmco_arg0[k] = used ? status.arg0[k] : static_cast<uint32_t>(rng.next());
        set_bits(t->mmco_arg1.data(), 8 * k, 8, used ? status.arg1[k] : rng.below(256));
      }
      t->mmco_op = ops;
    } else {
      // Stale values between reports must not reach the record
      t->poc_top = static_cast<uint32_t>(rng.next());
      t->frame_num = rng.below(65536);
    }
    if (!col_sent && now >= col_at) {
      t->col_done = 1;
      col_sent = true;
      t->concealed_mbs = status.concealed;
    } else {
      t->concealed_mbs = rng.below(1 << 17);
    }
    if (!wb_sent && now >= wb_at) {
      t->wb_done = 1;
      wb_sent = true;
    }
    if (emit_errors && rng.chance(2)) {
      int unit = rng.below(6);
      int cls = rng.below(NUM_ERR);
      int bit = unit * NUM_ERR + cls;
      t->unit_err |= 1ULL << bit;
      if (unit == UNIT_MBP && cls == ERR_SLICE_DROP) status.dropped++;
      err_flags |= 1u << cls;
      err_counts[cls]++;
    }
    bool others = fe_sent && col_sent && wb_sent;
    if (late.drops == 0) {
      if (!slices_sent && now >= slices_at) {
        t->slices_done = 1;
        slices_sent = true;
      }
    } else if (others) {
      if (!others_at) others_at = now;
      uint64_t after = now - others_at;
      uint64_t next = late.first + static_cast<uint64_t>(late_sent) * late.gap;
      if (late_sent < late.drops && after == next) {
        t->unit_err |= 1ULL << (UNIT_MBP * NUM_ERR + ERR_SLICE_DROP);
        status.dropped++;
        err_flags |= 1u << ERR_SLICE_DROP;
        err_counts[ERR_SLICE_DROP]++;
        late_sent++;
      } else if (late_sent == late.drops && !slices_sent && after >= next - late.gap + late.end) {
        t->slices_done = 1;
        slices_sent = true;
      }
    }
    // ids_mbp completes its co-located reads after its picture end, at
    // times thousands of cycles later
    if (slices_sent && !reads_at) {
      uint32_t wait = late_reads.wait ? late_reads.wait
                      : read_rng.chance(10) ? 1000 + read_rng.below(3000)
                                            : 1 + read_rng.below(40);
      reads_at = now + wait;
    }
    if (reads_at && !reads_sent && late_reads.err_lead >= 0 &&
        now + late_reads.err_lead == reads_at) {
      t->unit_err |= 1ULL << (UNIT_AXI * NUM_ERR + ERR_AXI);
      err_flags |= 1u << ERR_AXI;
      err_counts[ERR_AXI]++;
    }
    if (reads_at && !reads_sent && now >= reads_at) {
      t->col_rd_done = 1;
      reads_sent = true;
    }
    if (others && slices_sent && reads_sent) active = false;
  }

  bool reads_open() const { return active && !reads_sent; }
};

// Compare the picture context against the set-up at start
void check_context(Vids_cmd_tb* t, const Setup& s) {
  const uint32_t* p = t->params_bits.data();
  const uint32_t* d = t->desc_bits.data();
  const uint32_t* sc = t->scaling_bits.data();
  const uint32_t* dpb = t->dpb_bits.data();
  CHECK(params_layout.get(p, "width_mbs") == s.width, "params.width_mbs");
  CHECK(params_layout.get(p, "height_mbs") == s.height, "params.height_mbs");
  CHECK(params_layout.get(p, "pitch") == s.pitch, "params.pitch");
  CHECK(params_layout.get(p, "frame_mbs_only") == (s.seq & 1), "params.frame_mbs_only");
  // MBAFF is inferred 0 when FRAME_MBS_ONLY is set
  CHECK(params_layout.get(p, "mbaff") == (((s.seq >> 1) & 1) & ~(s.seq & 1)), "params.mbaff");
  CHECK(params_layout.get(p, "direct_8x8_inference") == ((s.seq >> 2) & 1), "params.direct_8x8");
  CHECK(params_layout.get(p, "log2_max_frame_num_minus4") == ((s.seq >> 4) & 15), "params.fn");
  CHECK(params_layout.get(p, "poc_type") == ((s.seq >> 8) & 3), "params.poc_type");
  CHECK(params_layout.get(p, "log2_max_poc_lsb_minus4") == ((s.seq >> 12) & 15), "params.lsb");
  CHECK(params_layout.get(p, "delta_poc_always_zero") == ((s.seq >> 16) & 1), "params.dpaz");
  CHECK(params_layout.get(p, "max_num_ref_frames") == ((s.seq >> 24) & 31), "params.refs");
  CHECK(params_layout.get(p, "num_ref_frames_in_poc_cycle") == s.poc_cycle, "params.cycle");
  CHECK(params_layout.get(p, "offset_for_non_ref_pic") == static_cast<uint32_t>(s.off_non_ref),
        "params.off_non_ref");
  CHECK(params_layout.get(p, "offset_for_top_to_bottom_field") == static_cast<uint32_t>(s.off_t2b),
        "params.off_t2b");
  CHECK(params_layout.get(p, "expected_delta_per_poc_cycle") ==
            static_cast<uint32_t>(s.expected_delta),
        "params.expected_delta");
  CHECK(params_layout.get(p, "entropy_coding_mode") == (s.pic & 1), "params.entropy");
  CHECK(params_layout.get(p, "bottom_field_pic_order_present") == ((s.pic >> 1) & 1), "params.bf");
  CHECK(params_layout.get(p, "weighted_pred") == ((s.pic >> 2) & 1), "params.wp");
  CHECK(params_layout.get(p, "weighted_bipred_idc") == ((s.pic >> 3) & 3), "params.wbi");
  CHECK(params_layout.get(p, "deblocking_filter_control_present") == ((s.pic >> 5) & 1), "params.dfc");
  CHECK(params_layout.get(p, "constrained_intra_pred") == ((s.pic >> 6) & 1), "params.cip");
  CHECK(params_layout.get(p, "redundant_pic_cnt_present") == ((s.pic >> 7) & 1), "params.rpc");
  CHECK(params_layout.get(p, "transform_8x8_mode") == ((s.pic >> 8) & 1), "params.t8");
  CHECK(params_layout.get(p, "num_ref_idx_l0_default_minus1") == ((s.pic >> 16) & 31), "params.l0");
  CHECK(params_layout.get(p, "num_ref_idx_l1_default_minus1") == ((s.pic >> 24) & 31), "params.l1");
  CHECK(params_layout.get(p, "pic_init_qp_minus26") == (s.qp & 127), "params.qp");
  CHECK(params_layout.get(p, "chroma_qp_index_offset") == ((s.qp >> 8) & 31), "params.cqp");
  CHECK(params_layout.get(p, "second_chroma_qp_index_offset") == ((s.qp >> 16) & 31), "params.cqp2");
  CHECK(params_layout.get(p, "poc_cycle_table") == s.param_addr + 0x200, "params.poc_cycle_table");
  CHECK(params_layout.get(p, "spill_base") == (s.spill & ((1ull << 40) - 1)), "params.spill_base");

  CHECK(desc_layout.get(d, "stream_addr") == s.stream_addr, "desc.stream_addr");
  CHECK(desc_layout.get(d, "stream_len") == s.stream_len, "desc.stream_len");
  CHECK(desc_layout.get(d, "param_addr") == s.param_addr, "desc.param_addr");
  CHECK(desc_layout.get(d, "dpb_addr") == s.dpb_addr, "desc.dpb_addr");
  CHECK(desc_layout.get(d, "status_addr") == s.status_addr, "desc.status_addr");
  CHECK(desc_layout.get(d, "cur_slot") == s.cur_slot, "desc.cur_slot");
  CHECK(desc_layout.get(d, "prev_poc_msb") == static_cast<uint32_t>(s.prev_poc_msb), "desc.msb");
  CHECK(desc_layout.get(d, "prev_poc_lsb") == s.prev_poc_lsb, "desc.lsb");
  CHECK(desc_layout.get(d, "prev_frame_num_offset") == s.prev_frame_num_offset, "desc.fno");
  CHECK(desc_layout.get(d, "prev_frame_num") == s.prev_frame_num, "desc.prev_frame_num");
  CHECK(desc_layout.get(d, "tag") == s.tag, "desc.tag");

  int scaling_bad = 0;
  for (int i = 0; i < 6; i++)
    for (int k = 0; k < 16; k++) scaling_bad += bits(sc, 1024 + 128 * i + 8 * k, 8) != s.list4[i][k];
  for (int i = 0; i < 2; i++)
    for (int k = 0; k < 64; k++) scaling_bad += bits(sc, 512 * i + 8 * k, 8) != s.list8[i][k];
  CHECK(scaling_bad == 0, "%d scaling entries wrong", scaling_bad);

  int slot_bad = 0;
  for (int i = 0; i < NUM_SLOTS; i++) {
    const Slot& x = s.slots[i];
    int base = slot_layout.total * i;
    slot_bad += slot_layout.get(dpb, "valid", base) != x.valid;
    slot_bad += slot_layout.get(dpb, "long_term", base) != x.long_term;
    slot_bad += slot_layout.get(dpb, "ref_top", base) != x.ref_top;
    slot_bad += slot_layout.get(dpb, "ref_bottom", base) != x.ref_bottom;
    slot_bad += slot_layout.get(dpb, "frame_num", base) != x.frame_num;
    slot_bad += slot_layout.get(dpb, "poc_top", base) != static_cast<uint32_t>(x.poc_top);
    slot_bad += slot_layout.get(dpb, "poc_bottom", base) != static_cast<uint32_t>(x.poc_bottom);
    slot_bad += slot_layout.get(dpb, "luma_base", base) != x.luma;
    slot_bad += slot_layout.get(dpb, "chroma_base", base) != x.chroma;
    slot_bad += slot_layout.get(dpb, "motion_base", base) != x.motion;
  }
  CHECK(slot_bad == 0, "%d DPB fields wrong", slot_bad);
}

// ============================================================================
// Testbench
// ============================================================================
struct Bench {
  std::unique_ptr<Vids_cmd_tb> top{new Vids_cmd_tb};
  bool small;
  Memory mem;
  ReadServer rd{&mem};
  WriteServer wr{&mem};
  Units units;
  Rng rng{0x99};
  bool rst_n = false;
  bool prev_core_rst_n = false;
  int core_low_run = 0;
  std::vector<int> core_low_runs;
  int starts_seen = 0;
  uint64_t mbaff_seen = 0;
  struct Entry {
    Setup s;
    uint32_t reason = 0;
    bool started = false;
    Status st;
    uint32_t errs = 0;
  };
  std::deque<Entry> entries;
  Entry* current = nullptr;
  uint64_t err_counts[NUM_ERR] = {};
  // Unit reports from the old state, driven while only the core is in reset
  uint64_t stale_err = 0;
  // Cycles with the status record requested before the co-located reads
  // were done
  long early_records = 0;

  explicit Bench(bool s) : small(s) {}

  void cycle() {
    top->rst_n = rst_n;
    bool core = top->core_rst_n;
    if (rst_n && core) {
      rd.drive(top.get());
      wr.drive(top.get());
      units.drive(top.get());
    } else {
      top->rd_req_ready = 0;
      top->rd_rsp_valid = 0;
      top->wr_req_ready = 0;
      top->wr_dat_ready = 0;
      top->wr_rsp_valid = 0;
      top->fe_done = top->col_done = top->col_rd_done = top->wb_done = top->slices_done = 0;
      top->unit_err = (rst_n && !core) ? stale_err : 0;
    }
    rd.stop = wr.stop = top->quiesce;
    // ids_axi reports idle when every accepted read and every write with its
    // data complete has been answered
    top->idle = rd.open.empty() && wr.rsps.empty();
    top->clk = 0;
    top->eval();

    if (rst_n && core) {
      if (top->wr_req_valid && units.reads_open()) early_records++;
      rd.sample(top.get());
      wr.sample(top.get());
      if (top->start) {
        units.on_start();
        starts_seen++;
        mbaff_seen = params_layout.get(top->params_bits.data(), "mbaff");
        current = nullptr;
        for (Entry& e : entries) {
          if (e.reason || e.started) continue;
          e.started = true;
          current = &e;
          check_context(top.get(), e.s);
          break;
        }
        CHECK(current, "start without a queued picture");
      }
      if (current) {
        current->st = units.status;
        current->errs = units.err_flags;
        if (!units.active) current = nullptr;
      }
    }
    for (int c = 0; c < NUM_ERR; c++) {
      for (int u = 0; u < 6; u++) err_counts[c] += (top->unit_err >> (u * NUM_ERR + c)) & 1;
    }
    if (!top->core_rst_n) {
      core_low_run++;
    } else if (core_low_run) {
      core_low_runs.push_back(core_low_run);
      core_low_run = 0;
    }
    top->clk = 1;
    top->eval();
    now++;
    if (!top->core_rst_n) {
      rd.reset();
      wr.reset();
      units.reset();
      current = nullptr;
    }
  }

  void idle_cycles(int n) {
    for (int i = 0; i < n; i++) cycle();
  }

  // APB transfer with zero wait states expected
  bool apb(bool write, uint32_t addr, uint32_t data, uint32_t* rdata = nullptr, uint8_t strb = 0xf,
           int expected_wait = 0) {
    top->psel = 1;
    top->penable = 0;
    top->pwrite = write;
    top->paddr = addr;
    top->pwdata = data;
    top->pstrb = write ? strb : 0;
    cycle();
    top->penable = 1;
    int wait = 0;
    while (true) {
      top->clk = 0;
      top->eval();
      if (top->pready) break;
      cycle();
      if (++wait > 10) break;
    }
    CHECK(wait == expected_wait, "APB %s 0x%03x took %d wait states", write ? "write" : "read",
          addr, wait);
    bool err = top->pslverr;
    if (rdata) *rdata = top->prdata;
    cycle();
    top->psel = 0;
    top->penable = 0;
    return err;
  }

  uint32_t rd32(uint32_t addr) {
    uint32_t v = 0;
    bool err = apb(false, addr, 0, &v);
    CHECK(!err, "read of 0x%03x set PSLVERR", addr);
    return v;
  }

  void wr32(uint32_t addr, uint32_t v) {
    bool err = apb(true, addr, v);
    CHECK(!err, "write of 0x%03x set PSLVERR", addr);
  }

  void hw_reset() {
    rst_n = false;
    top->psel = 0;
    top->penable = 0;
    idle_cycles(5);
    rd.reset();
    wr.reset();
    units.reset();
    rst_n = true;
  }
};

// A valid picture set-up with random content inside the build limits
Setup make_setup(Rng& rng, bool small, uint64_t area, uint32_t tag) {
  Setup s;
  s.stream_addr = area + 0x10000 + rng.below(4096);
  s.stream_len = 1 + rng.below(1 << 20);
  s.cur_slot = rng.below(NUM_SLOTS);
  s.param_addr = area + 64 * (1 + rng.below(8));
  s.dpb_addr = area + 0x1000 + 64 * rng.below(8);
  s.status_addr = area + 0x3000 + 256 * rng.below(4);
  s.prev_poc_msb = static_cast<int32_t>(rng.next());
  s.prev_poc_lsb = static_cast<uint32_t>(rng.next());
  s.prev_frame_num_offset = static_cast<uint32_t>(rng.next());
  s.prev_frame_num = rng.below(65536);
  s.tag = tag;
  s.width = 1 + rng.below(small ? 128 : 256);
  s.height = 2 * (1 + rng.below(128));
  s.pitch = (s.width * 16 + 63) / 64 * 64 + 64 * rng.below(4);
  s.seq = static_cast<uint32_t>(rng.next()) & 0x1F01F3F7u;
  s.poc_cycle = rng.below(256);
  s.off_non_ref = static_cast<int32_t>(rng.next());
  s.off_t2b = static_cast<int32_t>(rng.next());
  s.expected_delta = static_cast<int32_t>(rng.next());
  s.pic = static_cast<uint32_t>(rng.next()) & 0x1F1F01FFu;
  s.qp = static_cast<uint32_t>(rng.next()) & 0x001F1F7Fu;
  s.spill = area + 0x100000;
  for (auto& l : s.list4)
    for (auto& b : l) b = static_cast<uint8_t>(rng.next());
  for (auto& l : s.list8)
    for (auto& b : l) b = static_cast<uint8_t>(rng.next());
  for (int i = 0; i < NUM_SLOTS; i++) {
    Slot& d = s.slots[i];
    d.valid = rng.chance(60);
    d.long_term = rng.chance(20);
    d.ref_top = rng.chance(70);
    d.ref_bottom = rng.chance(70);
    d.frame_num = rng.below(65536);
    d.poc_top = static_cast<int32_t>(rng.next());
    d.poc_bottom = static_cast<int32_t>(rng.next());
    d.luma = area + 0x200000 + 0x100000ULL * i;
    d.chroma = d.luma + 0x80000;
    d.motion = d.luma + 0xC0000;
  }
  Slot& c = s.slots[s.cur_slot];
  if (c.valid) c.ref_top = c.ref_bottom = false;
  return s;
}

// Status record against the specification, section 6.4
void check_record(Bench& b, const Setup& s, bool rejected, uint32_t reason, uint32_t err_flags,
                  const Status* st) {
  const Memory& m = b.mem;
  uint64_t a = s.status_addr;
  uint32_t result = static_cast<uint32_t>(m.word(a, 4));
  CHECK(result == (1u | (rejected << 1) | ((err_flags != 0) << 2)), "record result 0x%x", result);
  CHECK(m.word(a + 0x04, 4) == err_flags, "record err_flags 0x%llx, expected 0x%x",
        (unsigned long long)m.word(a + 0x04, 4), err_flags);
  CHECK(m.word(a + 0x08, 4) == reason, "record reject reason 0x%llx, expected 0x%x",
        (unsigned long long)m.word(a + 0x08, 4), reason);
  CHECK(m.word(a + 0x0C, 4) == s.tag, "record tag");
  Status zero;
  const Status& x = st ? *st : zero;
  CHECK(m.word(a + 0x10, 4) == static_cast<uint32_t>(x.poc_top), "record poc_top");
  CHECK(m.word(a + 0x14, 4) == static_cast<uint32_t>(x.poc_bottom), "record poc_bottom");
  CHECK(m.word(a + 0x18, 4) == (x.frame_num | (x.nal_ref_idc << 16) | (x.idr << 18)),
        "record pic info");
  CHECK(m.word(a + 0x1C, 4) == ((x.marking & 15) | (x.mmco_count << 8)), "record marking");
  // Slices that ids_mbp dropped do not count
  CHECK(m.word(a + 0x20, 4) == ((x.slices - x.dropped) & 0xFFFF), "record slice count");
  CHECK(m.word(a + 0x24, 4) == x.concealed, "record concealed");
  uint32_t cycles = static_cast<uint32_t>(m.word(a + 0x28, 4));
  CHECK(cycles > 0 && cycles < 100000, "record cycles %u", cycles);
  int mmco_bad = 0;
  for (int k = 0; k < 12; k++) {
    bool used = static_cast<uint32_t>(k) < x.mmco_count;
    uint32_t op = used ? x.op[k] : 0, arg1 = used ? x.arg1[k] : 0, arg0 = used ? x.arg0[k] : 0;
    mmco_bad += m.word(a + 0x40 + 8 * k, 4) != (op | (arg1 << 8));
    mmco_bad += m.word(a + 0x44 + 8 * k, 4) != arg0;
  }
  CHECK(mmco_bad == 0, "%d MMCO words wrong", mmco_bad);
  int reserved_bad = 0;
  for (uint64_t o = 0x2C; o < 0x40; o++) reserved_bad += m.get(a + o) != 0;
  for (uint64_t o = 0xA0; o < 0x100; o++) reserved_bad += m.get(a + o) != 0;
  CHECK(reserved_bad == 0, "%d reserved record bytes not zero", reserved_bad);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const bool small = (argc > 1 && std::atoi(argv[1]) == 1);
  Bench b(small);
  Rng& rng = b.rng;
  auto* t = b.top.get();
  const uint64_t ring = 0x80'0000'0040ULL;

  // ==========================================================================
  // Reset values and an access in the first cycle after reset
  // ==========================================================================
  b.hw_reset();
  CHECK(b.rd32(REG_ID) == 0x49445301u, "ID value");
  uint32_t build = b.rd32(REG_BUILD);
  uint32_t build_expected = small ? (1u | (128u << 4) | (8u << 16) | (1u << 22) | (8u << 24))
                                  : ((256u << 4) | (32u << 16) | (2u << 22) | (32u << 24));
  CHECK(build == build_expected, "BUILD 0x%08x, expected 0x%08x", build, build_expected);
  CHECK(b.rd32(REG_STATUS) == 0x8, "STATUS after reset");
  for (uint32_t r : {REG_CTRL, REG_BASE_LO, REG_BASE_HI, REG_TAIL, REG_HEAD, REG_IRQ_STATUS,
                     REG_IRQ_ENABLE, REG_DESC_ERROR, REG_MBS, REG_PICS})
    CHECK(b.rd32(r) == 0, "register 0x%03x not zero after reset", r);
  uint32_t v = 0;
  CHECK(b.apb(false, 0x02C, 0, &v) && v == 0, "unmapped read");
  CHECK(b.apb(true, 0x100, 0x1234), "unmapped write");
  CHECK(b.apb(false, 0xFFC, 0, &v), "unmapped read at the top");

  // Byte strobes
  b.apb(true, REG_BASE_LO, 0xFFFFFFFF, nullptr, 0x2);
  CHECK(b.rd32(REG_BASE_LO) == 0x0000FF00, "PSTRB on QUEUE_BASE_LO");
  b.wr32(REG_BASE_LO, static_cast<uint32_t>(ring));
  b.wr32(REG_BASE_HI, static_cast<uint32_t>(ring >> 32));
  CHECK(b.rd32(REG_BASE_LO) == static_cast<uint32_t>(ring), "QUEUE_BASE_LO");
  b.wr32(REG_IRQ_ENABLE, 0xF);
  b.wr32(REG_CTRL, 1);

  // ==========================================================================
  // Pictures through the queue, with prefetch and rejections
  // ==========================================================================
  uint32_t tail = 0;
  uint32_t head = 0;
  int pics_done = 0, rejects = 0;
  uint64_t mbs_expected = 0;
  auto& queued = b.entries;

  auto queue_one = [&](const Setup& s) {
    write_setup(b.mem, ring + 64 * (tail % 4), s);
    Bench::Entry e;
    e.s = s;
    e.reason = expected_reject(s, b.mem, small);
    queued.push_back(e);
    tail = (tail + 1) % 8;
  };

  // Waits for the interrupt of the head picture and checks its record
  auto finish_one = [&]() {
    uint64_t limit = now + 20000;
    while (!t->irq && now < limit) b.cycle();
    const Bench::Entry& e = queued.front();
    const Setup& s = e.s;
    bool rejected = e.reason != 0;
    CHECK(t->irq, "no interrupt for tag %u", s.tag);
    CHECK(e.started != rejected, "tag %u: started %d, reject reason 0x%x", s.tag, e.started,
          e.reason);
    uint32_t flags = rejected ? ((1u << ERR_REJECT) | ((e.reason & 3) ? (1u << ERR_AXI) : 0))
                              : e.errs;
    check_record(b, s, rejected, e.reason, flags, rejected ? nullptr : &e.st);
    uint32_t irq = b.rd32(REG_IRQ_STATUS);
    uint32_t irq_expected = IRQ_DONE | ((rejected || flags) ? IRQ_ERROR : 0);
    CHECK(irq == irq_expected, "IRQ_STATUS 0x%x, expected 0x%x", irq, irq_expected);
    head = (head + 1) % 8;
    CHECK(b.rd32(REG_HEAD) == head, "QUEUE_HEAD not advanced to %u", head);
    b.wr32(REG_IRQ_STATUS, irq);
    CHECK(b.rd32(REG_IRQ_STATUS) == 0, "IRQ_STATUS not cleared");
    b.idle_cycles(2);
    CHECK(!t->irq, "irq still high after clear");
    if (!rejected) mbs_expected += s.width * s.height;
    if (rejected) rejects++;
    pics_done++;
    // A record written while the units still report leaves them no entry
    if (b.current == &queued.front()) b.current = nullptr;
    queued.pop_front();
  };

  uint64_t area = 0x90'0000'0000ULL;
  uint32_t tag = 100;

  // Four at once with one tail write
  for (int i = 0; i < 4; i++) {
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
  }
  b.wr32(REG_TAIL, tail);
  CHECK(b.rd32(REG_STATUS) & 0x4, "STATUS.QUEUE_FULL with four queued");
  CHECK(b.apb(true, REG_TAIL, (tail + 1) % 8), "tail write past a full queue accepted");
  CHECK(b.rd32(REG_TAIL) == tail, "refused tail write changed QUEUE_TAIL");
  CHECK(b.apb(true, REG_BASE_LO, 0), "base write while busy accepted");
  for (int i = 0; i < 4; i++) finish_one();

  // Prefetch: the next descriptor is read before the current picture ends
  {
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    b.wr32(REG_TAIL, tail);
    uint64_t second_desc = ring + 64 * ((tail + 7) % 4);
    size_t log_start = b.rd.log.size();
    while (!t->start) b.cycle();
    bool prefetched = false;
    while (t->active) {
      b.cycle();
      for (size_t i = log_start; i < b.rd.log.size(); i++) prefetched |= b.rd.log[i] == second_desc;
    }
    CHECK(prefetched, "next descriptor not fetched during the picture");
    finish_one();
    finish_one();
  }

  // Rejections, one reason at a time
  struct Breaker {
    const char* name;
    void (*apply)(Setup&, Memory&);
  };
  const Breaker breakers[] = {
      {"width", [](Setup& s, Memory&) { s.width = 300; }},
      {"width zero", [](Setup& s, Memory&) { s.width = 0; }},
      {"height", [](Setup& s, Memory&) { s.height = 0; }},
      {"odd height", [](Setup& s, Memory&) { s.seq &= ~1u; s.height = 33; }},
      {"pitch short", [](Setup& s, Memory&) { s.width = s.width < 8 ? 8 : s.width; s.pitch = (s.width * 16 - 64) / 64 * 64; }},
      {"pitch align", [](Setup& s, Memory&) { s.pitch += 16; }},
      {"luma align", [](Setup& s, Memory&) { s.slots[s.cur_slot].luma += 32; }},
      {"motion align", [](Setup& s, Memory&) { s.slots[s.cur_slot].motion += 128; }},
      {"slot", [](Setup& s, Memory&) { s.cur_slot = 17; }},
      {"param align", [](Setup& s, Memory&) { s.param_addr += 16; }},
      {"current ref", [](Setup& s, Memory&) { s.slots[s.cur_slot].valid = true; s.slots[s.cur_slot].ref_bottom = true; }},
      {"param read", [](Setup& s, Memory& m) { m.error_lines.insert(s.param_addr + 0x100); }},
      {"dpb read", [](Setup& s, Memory& m) { m.error_lines.insert(s.dpb_addr + 64 * 9); }},
  };
  for (const Breaker& br : breakers) {
    Setup s = make_setup(rng, small, area, tag++);
    area += 0x1000'0000ULL;
    br.apply(s, b.mem);
    queue_one(s);
    b.wr32(REG_TAIL, tail);
    CHECK(queued.back().reason != 0, "breaker %s produced no reject reason", br.name);
    finish_one();
  }
  CHECK(rejects == static_cast<int>(sizeof(breakers) / sizeof(breakers[0])), "rejections %d",
        rejects);

  // Four rejections queued at once, each with its own record
  for (int i = 0; i < 4; i++) {
    Setup s = make_setup(rng, small, area, tag++);
    area += 0x1000'0000ULL;
    breakers[i].apply(s, b.mem);
    queue_one(s);
  }
  b.wr32(REG_TAIL, tail);
  for (int i = 0; i < 4; i++) finish_one();

  // ==========================================================================
  // MBAFF and FRAME_MBS_ONLY
  // ==========================================================================
  // No valid SPS sets both, and the set-up checks do not reject the pair.
  // The units see MBAFF as 0 whenever FRAME_MBS_ONLY is 1.
  {
    struct SeqCase {
      uint32_t seq_bits, mbaff;
    };
    const SeqCase cases[] = {{3, 0}, {2, 1}, {1, 0}, {0, 0}};
    for (const SeqCase& sc : cases) {
      Setup s = make_setup(rng, small, area, tag++);
      area += 0x1000'0000ULL;
      s.seq = (s.seq & ~3u) | sc.seq_bits;
      queue_one(s);
      CHECK(queued.back().reason == 0, "SEQ bits %u: picture rejected, reason 0x%x", sc.seq_bits,
            queued.back().reason);
      b.wr32(REG_TAIL, tail);
      int starts = b.starts_seen;
      finish_one();
      CHECK(b.starts_seen == starts + 1, "SEQ bits %u: picture not started", sc.seq_bits);
      CHECK(b.mbaff_seen == sc.mbaff, "SEQ bits %u: units see MBAFF %llu, expected %u",
            sc.seq_bits, (unsigned long long)b.mbaff_seen, sc.mbaff);
    }
  }

  // ==========================================================================
  // PITCH against 16 x WIDTH_MBS over all 16 bits
  // ==========================================================================
  // Pitches of 8192 and above whose low 13 bits fall below the line width
  // are legal. WIDTH_MBS 511 gives the widest line the field can hold, so
  // PITCH is still checked when WIDTH rejects the picture.
  {
    const uint32_t max_w = small ? 128 : 256;
    struct PitchCase {
      uint32_t width, pitch, reason;
    };
    const PitchCase cases[] = {
        {max_w, 8192, 0},
        {max_w, 8256, 0},
        {5, 8256, 0},
        {max_w, 0xFFC0, 0},
        {max_w, 16 * max_w, 0},
        {max_w, 16 * max_w - 64, 1u << 4},
        {max_w, 8192 + 32, 1u << 4},
        {511, 8192, 1u << 2},
        {511, 8128, (1u << 2) | (1u << 4)},
    };
    for (const PitchCase& pc : cases) {
      Setup s = make_setup(rng, small, area, tag++);
      area += 0x1000'0000ULL;
      s.width = pc.width;
      s.pitch = pc.pitch;
      queue_one(s);
      CHECK(queued.back().reason == pc.reason, "pitch %u, width %u: model reason 0x%x, case 0x%x",
            pc.pitch, pc.width, queued.back().reason, pc.reason);
      b.wr32(REG_TAIL, tail);
      finish_one();
    }
  }

  // ==========================================================================
  // Descriptor fetch failures
  // ==========================================================================
  {
    Setup s = make_setup(rng, small, area, tag++);
    area += 0x1000'0000ULL;
    uint64_t entry = ring + 64 * (tail % 4);
    int desc_reads_before = 0;
    for (uint64_t a : b.rd.log) desc_reads_before += a == entry;
    b.mem.error_lines.insert(entry);
    queue_one(s);
    b.wr32(REG_TAIL, tail);
    uint64_t limit = now + 5000;
    while (!t->irq && now < limit) b.cycle();
    uint32_t derr = b.rd32(REG_DESC_ERROR);
    CHECK(derr == (0x80000000u | 0x100u | ((tail + 7) % 8)), "DESC_ERROR 0x%08x", derr);
    CHECK(b.rd32(REG_IRQ_STATUS) == IRQ_DESC, "IRQ_STATUS.DESC_ERROR");
    CHECK(b.rd32(REG_STATUS) & 0x10, "STATUS.DESC_ERROR");
    size_t reads_before = b.rd.log.size();
    b.idle_cycles(500);
    CHECK(b.rd.log.size() == reads_before, "queue not halted after a descriptor error");
    b.mem.error_lines.erase(entry);
    b.wr32(REG_IRQ_STATUS, IRQ_DESC);
    b.wr32(REG_DESC_ERROR, 0);
    CHECK(!(b.rd32(REG_STATUS) & 0x10), "STATUS.DESC_ERROR not cleared");
    finish_one();
    int total_entry_reads = 0;
    for (uint64_t a : b.rd.log) total_entry_reads += a == entry;
    CHECK(total_entry_reads == desc_reads_before + 2, "descriptor entry read %d times, expected 2",
          total_entry_reads - desc_reads_before);

    // Status address not 256-byte aligned
    Setup u = make_setup(rng, small, area, tag++);
    area += 0x1000'0000ULL;
    u.status_addr += 64;
    queue_one(u);
    b.wr32(REG_TAIL, tail);
    limit = now + 5000;
    while (!t->irq && now < limit) b.cycle();
    derr = b.rd32(REG_DESC_ERROR);
    CHECK(derr == (0x80000000u | 0x200u | ((tail + 7) % 8)), "DESC_ERROR align 0x%08x", derr);
    // Repair the descriptor in place and retry
    queued.front().s.status_addr -= 64;
    write_setup(b.mem, ring + 64 * ((tail + 7) % 4), queued.front().s);
    b.wr32(REG_IRQ_STATUS, IRQ_DESC);
    b.wr32(REG_DESC_ERROR, 1);
    finish_one();
  }

  // ==========================================================================
  // Slices dropped after the last macroblock
  // ==========================================================================
  // A 2x2 picture coded as four one-macroblock slices sent in the order 1,
  // 3, 2, 0 decodes its last macroblock in the second slice. ids_mbp drops
  // the last two once the front end, co-located and write-back completions
  // are all in, and takes the picture end after them. Their reports count in
  // SLICE_COUNT and ERR_FLAGS however late they come. The last case drops
  // three slices of five, far apart.
  {
    const LateDrops lates[] = {
        {2, 0, 1, 1, 4}, {2, 2, 1, 1, 4}, {2, 3, 4, 2, 4}, {2, 6, 2, 9, 4}, {3, 20, 15, 30, 5},
    };
    b.units.emit_errors = false;
    for (const LateDrops& late : lates) {
      Setup s = make_setup(rng, small, area, tag++);
      area += 0x1000'0000ULL;
      s.width = 2;
      s.height = 2;
      s.pitch = 64;
      b.units.late = late;
      queue_one(s);
      b.wr32(REG_TAIL, tail);
      finish_one();
      uint32_t slice_count = static_cast<uint32_t>(b.mem.word(s.status_addr + 0x20, 4));
      uint32_t flags = static_cast<uint32_t>(b.mem.word(s.status_addr + 0x04, 4));
      CHECK(slice_count == late.slices - late.drops,
            "SLICE_COUNT %u with %d slices dropped from cycle %d after the last completion, "
            "expected %u",
            slice_count, late.drops, late.first, late.slices - late.drops);
      CHECK(flags == (1u << ERR_SLICE_DROP), "ERR_FLAGS 0x%x with late drops, expected 0x%x", flags,
            1u << ERR_SLICE_DROP);
    }
    b.units.late = LateDrops();
    b.units.emit_errors = true;
  }

  // ==========================================================================
  // Co-located reads answered after the picture end
  // ==========================================================================
  // ids_mbp completes its co-located reads up to 6,000 cycles after its
  // picture end, and the error of a failed read comes with or just before
  // that completion. The status record waits for it and shows the error.
  {
    const LateReads lates[] = {{1, -1}, {1, 0}, {3, 2}, {40, 1}, {2500, 0}, {6000, 2}, {6000, 30}};
    b.units.emit_errors = false;
    for (const LateReads& late : lates) {
      Setup s = make_setup(rng, small, area, tag++);
      area += 0x1000'0000ULL;
      b.units.late_reads = late;
      long early_before = b.early_records;
      queue_one(s);
      b.wr32(REG_TAIL, tail);
      finish_one();
      uint32_t flags = static_cast<uint32_t>(b.mem.word(s.status_addr + 0x04, 4));
      uint32_t want = late.err_lead >= 0 ? (1u << ERR_AXI) : 0;
      CHECK(flags == want, "ERR_FLAGS 0x%x with the reads done %d cycles after the picture end, "
            "expected 0x%x", flags, late.wait, want);
      CHECK(b.early_records == early_before,
            "status record requested before the co-located reads were done, %d cycles after the "
            "picture end", late.wait);
    }
    b.units.late_reads = LateReads();
    b.units.emit_errors = true;
  }

  // ==========================================================================
  // Counters
  // ==========================================================================
  CHECK(b.rd32(REG_PICS) == static_cast<uint32_t>(pics_done), "PIC_COUNT %u, expected %d",
        b.rd32(REG_PICS), pics_done);
  uint32_t mb_count = b.rd32(REG_MBS);
  CHECK(mb_count == mbs_expected, "MB_COUNT %u, expected %llu", mb_count,
        (unsigned long long)mbs_expected);
  uint32_t reject_count = b.rd32(REG_ERR0 + 4 * ERR_REJECT);
  CHECK(reject_count == rejects + b.err_counts[ERR_REJECT], "ERR_COUNT6 %u, expected %llu",
        reject_count, (unsigned long long)(rejects + b.err_counts[ERR_REJECT]));
  for (int c = 0; c < NUM_ERR; c++) {
    if (c == ERR_REJECT || c == ERR_AXI) continue;
    uint32_t n = b.rd32(REG_ERR0 + 4 * c);
    CHECK(n == b.err_counts[c], "ERR_COUNT%d %u, expected %llu", c, n,
          (unsigned long long)b.err_counts[c]);
  }
  // Three failed reads (parameter, DPB, descriptor) plus unit reports
  uint32_t axi_count = b.rd32(REG_ERR0 + 4 * ERR_AXI);
  CHECK(axi_count == b.err_counts[ERR_AXI] + 3, "ERR_COUNT5 %u, expected %llu", axi_count,
        (unsigned long long)(b.err_counts[ERR_AXI] + 3));
  CHECK(b.rd32(REG_BUSY) > 1000, "BUSY_CYCLES too small");
  b.wr32(REG_PICS, 0);
  CHECK(b.rd32(REG_PICS) == 0, "PIC_COUNT not cleared");

  // ==========================================================================
  // Descriptor failure in the prefetch behind a picture in flight
  // ==========================================================================
  // DESC_ERROR.HEAD names the failed entry, one past QUEUE_HEAD, and the
  // clear fetches that entry again while the picture in flight completes.
  {
    pics_done = 0;
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    uint64_t entry = ring + 64 * (tail % 4);
    uint32_t failed = tail;
    b.mem.error_lines.insert(entry);
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    int entry_reads = 0;
    for (uint64_t a : b.rd.log) entry_reads -= a == entry;
    b.wr32(REG_TAIL, tail);
    uint64_t limit = now + 5000;
    while (!t->irq && now < limit) b.cycle();
    CHECK(t->active, "picture not in flight at the prefetch failure");
    uint32_t derr = b.rd32(REG_DESC_ERROR);
    CHECK(derr == (0x80000000u | 0x100u | failed), "prefetch DESC_ERROR 0x%08x, HEAD %u expected",
          derr, failed);
    CHECK(b.rd32(REG_HEAD) == head, "QUEUE_HEAD %u at the prefetch failure, expected %u",
          b.rd32(REG_HEAD), head);
    CHECK(b.rd32(REG_IRQ_STATUS) == IRQ_DESC, "IRQ_STATUS at the prefetch failure");
    b.mem.error_lines.erase(entry);
    b.wr32(REG_IRQ_STATUS, IRQ_DESC);
    b.wr32(REG_DESC_ERROR, 0);
    CHECK(t->active, "picture completed before the DESC_ERROR clear");
    finish_one();
    finish_one();
    for (uint64_t a : b.rd.log) entry_reads += a == entry;
    CHECK(entry_reads == 2, "failed entry read %d times, expected 2", entry_reads);
    CHECK(b.rd32(REG_PICS) == 2, "PIC_COUNT %u after the prefetch failure", b.rd32(REG_PICS));
    uint32_t axi = b.rd32(REG_ERR0 + 4 * ERR_AXI);
    CHECK(axi == b.err_counts[ERR_AXI] + 4,
          "ERR_COUNT5 %u after the prefetch failure, expected %llu", axi,
          (unsigned long long)(b.err_counts[ERR_AXI] + 4));
  }

  // ==========================================================================
  // Soft reset at several points of a picture
  // ==========================================================================
  for (int delay : {0, 60, 300, 520, 700}) {
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    b.wr32(REG_TAIL, tail);
    while (!t->start) b.cycle();
    b.idle_cycles(delay);
    b.units.emit_errors = false;
    int runs_before = static_cast<int>(b.core_low_runs.size());
    uint32_t irq_before = b.rd32(REG_IRQ_STATUS);
    if (irq_before) b.wr32(REG_IRQ_STATUS, irq_before);
    uint32_t pics_before = b.rd32(REG_PICS);
    b.wr32(REG_CTRL, 3);
    // No new AR or AW from the cycle after the write
    t->clk = 0;
    t->eval();
    CHECK(t->quiesce, "quiesce not set in the cycle after the soft reset write");
    CHECK(b.rd32(REG_STATUS) & 0x2, "STATUS.SOFT_RESET not set");
    uint64_t limit = now + 5000;
    while (!(b.rd32(REG_IRQ_STATUS) & IRQ_SRST) && now < limit) b.cycle();
    uint32_t irq = b.rd32(REG_IRQ_STATUS);
    uint32_t pics_after = b.rd32(REG_PICS);
    // A picture whose status response came before the request still counts
    CHECK((irq & IRQ_SRST) && ((irq & IRQ_DONE) != 0) == (pics_after != pics_before),
          "IRQ_STATUS 0x%x after soft reset, %u pictures completed", irq, pics_after - pics_before);
    CHECK(static_cast<int>(b.core_low_runs.size()) == runs_before + 1 &&
              b.core_low_runs.back() == 4,
          "core reset not a single four-cycle pulse");
    uint32_t status = b.rd32(REG_STATUS);
    CHECK(status == 0x8, "STATUS after soft reset 0x%x", status);
    CHECK(b.rd32(REG_HEAD) == 0 && b.rd32(REG_TAIL) == 0, "queue pointers after soft reset");
    CHECK(b.rd32(REG_CTRL) == 1, "CTRL.ENABLE lost");
    CHECK(b.rd32(REG_BASE_LO) == static_cast<uint32_t>(ring), "QUEUE_BASE lost");
    CHECK(b.rd32(REG_IRQ_ENABLE) == 0xF, "IRQ_ENABLE lost");
    b.wr32(REG_IRQ_STATUS, 0xF);
    b.units.emit_errors = true;
    pics_done = static_cast<int>(b.rd32(REG_PICS));
    queued.clear();
    tail = 0;
    head = 0;
    for (int i = 0; i < 2; i++) {
      queue_one(make_setup(rng, small, area, tag++));
      area += 0x1000'0000ULL;
    }
    b.wr32(REG_TAIL, tail);
    finish_one();
    finish_one();
  }

  // ==========================================================================
  // Hardware reset in the middle of a picture
  // ==========================================================================
  {
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    b.wr32(REG_TAIL, tail);
    while (!t->start) b.cycle();
    b.idle_cycles(20);
    b.rst_n = false;
    b.top->psel = 0;
    b.idle_cycles(1);
    b.idle_cycles(4);
    CHECK(!t->pready && !t->irq && !t->rd_req_valid && !t->wr_req_valid, "ports active in reset");
    b.rd.reset();
    b.wr.reset();
    b.units.reset();
    b.rst_n = true;
    // Setup phase in the first cycle after reset
    CHECK(b.rd32(REG_ID) == 0x49445301u, "ID right after reset");
    CHECK(b.rd32(REG_BASE_LO) == 0 && b.rd32(REG_TAIL) == 0, "registers not reset");
    queued.clear();
    tail = 0;
    head = 0;
    b.wr32(REG_BASE_LO, static_cast<uint32_t>(ring));
    b.wr32(REG_BASE_HI, static_cast<uint32_t>(ring >> 32));
    b.wr32(REG_IRQ_ENABLE, 0xF);
    b.wr32(REG_CTRL, 1);
    queue_one(make_setup(rng, small, area, tag++));
    b.wr32(REG_TAIL, tail);
    finish_one();
  }

  // ==========================================================================
  // One-edge hardware reset, units reporting from their old state
  // ==========================================================================
  // The decoding units leave reset one edge after rst_n, so every error
  // class is raised by every unit in the cycle after the reset edge. None
  // of it may reach ERR_COUNTc.
  {
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    b.wr32(REG_TAIL, tail);
    while (!t->start) b.cycle();
    b.idle_cycles(20);
    b.rst_n = false;
    b.top->psel = 0;
    b.idle_cycles(1);
    b.rst_n = true;
    b.stale_err = (1ULL << (6 * NUM_ERR)) - 1;
    CHECK(!t->core_rst_n, "core reset not asserted after a one-edge reset");
    b.idle_cycles(1);
    b.stale_err = 0;
    b.rd.reset();
    b.wr.reset();
    b.units.reset();
    b.idle_cycles(4);
    for (int c = 0; c < NUM_ERR; c++) {
      uint32_t n = b.rd32(REG_ERR0 + 4 * c);
      CHECK(n == 0, "ERR_COUNT%d %u after a one-edge reset, expected 0", c, n);
    }
    CHECK(b.rd32(REG_PICS) == 0, "PIC_COUNT not zero after a one-edge reset");
  }

  // ==========================================================================
  // One-edge hardware reset after a status record response
  // ==========================================================================
  // The status write's response reaches ids_cmd in cycle P+1. The reset edge
  // ends P+2, when QUEUE_HEAD has advanced and PIC_COUNT has not, or one of
  // the two cycles after it. The completion is neither counted nor reported
  // after the reset.
  for (int offset = 0; offset < 3; offset++) {
    b.wr32(REG_BASE_LO, static_cast<uint32_t>(ring));
    b.wr32(REG_BASE_HI, static_cast<uint32_t>(ring >> 32));
    b.wr32(REG_IRQ_ENABLE, 0xF);
    b.wr32(REG_CTRL, 1);
    queued.clear();
    tail = 0;
    head = 0;
    queue_one(make_setup(rng, small, area, tag++));
    area += 0x1000'0000ULL;
    b.wr32(REG_TAIL, tail);
    uint64_t limit = now + 20000;
    bool responded = false;
    while (!responded && now < limit) {
      b.cycle();
      responded = t->wr_rsp_valid;
    }
    CHECK(responded, "no status record response before the reset at offset %d", offset);
    b.idle_cycles(offset);
    b.rst_n = false;
    b.top->psel = 0;
    b.top->penable = 0;
    b.idle_cycles(1);
    b.rst_n = true;
    b.idle_cycles(4);
    CHECK(!t->irq, "irq after a one-edge reset at offset %d", offset);
    CHECK(b.rd32(REG_PICS) == 0, "PIC_COUNT after a one-edge reset at offset %d", offset);
    CHECK(b.rd32(REG_MBS) == 0, "MB_COUNT after a one-edge reset at offset %d", offset);
    CHECK(b.rd32(REG_HEAD) == 0, "QUEUE_HEAD after a one-edge reset at offset %d", offset);
    CHECK(b.rd32(REG_IRQ_STATUS) == 0, "IRQ_STATUS after a one-edge reset at offset %d", offset);
    CHECK(b.rd32(REG_STATUS) == 0x8, "STATUS after a one-edge reset at offset %d", offset);
  }

  CHECK(b.early_records == 0, "status record requested in %ld cycles before the co-located reads "
        "were done", b.early_records);
  std::printf("%s build: %llu cycles, %d pictures started, %d rejected, %d status records\n",
              small ? "small" : "large", (unsigned long long)now, b.starts_seen, rejects,
              b.wr.records);
  b.top->final();
  if (failures) {
    std::printf("tb_cmd: FAILED (%d checks)\n", failures);
    return 1;
  }
  std::printf("tb_cmd: PASSED\n");
  return 0;
}
