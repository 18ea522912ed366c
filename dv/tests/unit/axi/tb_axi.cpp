// ============================================================================
// tb_axi.cpp : ids_axi unit test, random AXI memory and random clients
// ============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <unordered_map>
#include <vector>

#include "Vids_axi_tb.h"
#include "verilated.h"

namespace {

// ============================================================================
// Helpers
// ============================================================================
struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed ? seed : 1) {}
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  bool chance(uint32_t percent) { return below(100) < percent; }
};

uint64_t mix(uint64_t x) {
  x ^= x >> 33;
  x *= 0xff51afd7ed558ccdULL;
  x ^= x >> 33;
  x *= 0xc4ceb9fe1a85ec53ULL;
  x ^= x >> 33;
  return x;
}

// Read data of the memory model and the error rule, shared by the slave and
// the client checks.
uint8_t pattern_byte(uint64_t addr) { return static_cast<uint8_t>(mix(addr >> 3) >> (8 * (addr & 7))); }
bool error_burst(uint64_t addr) { return mix(addr ^ 0x5a5a) % 41 == 0; }

int failures = 0;
uint64_t now = 0;

#define CHECK(cond, ...)                                         \
  do {                                                           \
    if (!(cond)) {                                               \
      if (failures < 20) {                                       \
        std::printf("FAIL cycle %llu: ", (unsigned long long)now); \
        std::printf(__VA_ARGS__);                                \
        std::printf("\n");                                       \
      }                                                          \
      failures++;                                                \
    }                                                            \
  } while (0)

void set_wide(VlWide<4>& w, const uint8_t* bytes) {
  for (int i = 0; i < 4; i++) {
    w[i] = bytes[4 * i] | (bytes[4 * i + 1] << 8) | (bytes[4 * i + 2] << 16) |
           (static_cast<uint32_t>(bytes[4 * i + 3]) << 24);
  }
}

void get_wide(const VlWide<4>& w, uint8_t* bytes) {
  for (int i = 0; i < 16; i++) bytes[i] = static_cast<uint8_t>(w[i / 4] >> (8 * (i % 4)));
}

// ============================================================================
// Address map of the test
// ============================================================================
// Each client reads or writes its own region, so the slave can tell the
// expected ID range from the address.
constexpr uint64_t REGION_SHIFT = 36;
enum Region { R_CMD_RD = 1, R_BSR_RD, R_COL_RD, R_REF_RD, R_CMD_WR, R_COL_WR, R_WB };

uint64_t region_base(int region) { return static_cast<uint64_t>(region) << REGION_SHIFT; }

// The byte stream client's tag 4 is its POC cycle-table read, a parameter read
// on set-up ID 0x00. Its addresses carry this bit, so the slave can tell.
constexpr int BSR_TABLE_TAG = 4;
constexpr uint64_t TABLE_BIT = 1ULL << (REGION_SHIFT - 1);

bool table_read(uint64_t addr) {
  return (addr >> REGION_SHIFT) == R_BSR_RD && (addr & TABLE_BIT);
}

bool id_in_range(uint64_t addr, uint32_t id) {
  int region = static_cast<int>(addr >> REGION_SHIFT);
  if (table_read(addr)) return id == 0x00;
  switch (region) {
    case R_CMD_RD: return id <= 0x03;
    case R_BSR_RD: return id >= 0x04 && id <= 0x07;
    case R_COL_RD: return id >= 0x10 && id <= 0x17;
    case R_REF_RD: return id >= 0x20 && id <= 0x3f;
    case R_CMD_WR: return id <= 0x03;
    case R_COL_WR: return id >= 0x10 && id <= 0x17;
    case R_WB: return id >= 0x08 && id <= 0x0f;
    default: return false;
  }
}

// ============================================================================
// AXI memory model
// ============================================================================
struct ReadBurst {
  uint32_t id;
  uint64_t addr;
  int beats;
  int beat;
  uint64_t ready_at;
};

struct WriteAddr {
  uint32_t id;
  uint64_t addr;
  int beats;
  int beat;
  uint64_t since;
};

struct WriteResp {
  uint32_t id;
  uint64_t ready_at;
  bool err;
  bool wb;
};

struct Memory {
  Rng rng{0x1234};
  std::unordered_map<uint64_t, uint8_t> bytes;
  std::unordered_map<uint64_t, int> wb_writes;
  std::deque<ReadBurst> reads;
  std::deque<WriteAddr> writes;
  std::deque<WriteResp> resps;
  int max_reads = 0;
  int read_limit = 0;
  int wb_open = 0;
  uint32_t wb_turn = 0x08;
  bool r_busy = false;
  size_t r_index = 0;
  bool b_busy = false;
  size_t b_index = 0;
  uint64_t err_events = 0;
  uint64_t ar_count = 0;
  uint64_t aw_count = 0;
  uint32_t ar_ready_pct = 70;
  uint32_t aw_ready_pct = 70;
  uint32_t w_ready_pct = 75;
  bool prev_arvalid = false;
  bool prev_awvalid = false;
  bool prev_quiesce = false;

  void reset() {
    reads.clear();
    writes.clear();
    resps.clear();
    wb_open = 0;
    wb_turn = 0x08;
    r_busy = false;
    b_busy = false;
    prev_arvalid = false;
    prev_awvalid = false;
  }

  uint64_t latency() { return 2 + rng.below(rng.chance(10) ? 200 : 40); }

  // Inputs for this cycle, before the handshakes are sampled
  void drive(Vids_axi_tb* top) {
    top->m_axi_arready = rng.chance(ar_ready_pct);
    top->m_axi_awready = rng.chance(aw_ready_pct);
    top->m_axi_wready = rng.chance(w_ready_pct);

    // R: a beat of any ready burst whose ID has no older burst, so bursts
    // of different IDs come back out of order and interleaved
    if (!r_busy && rng.chance(80)) {
      std::vector<size_t> pick;
      for (size_t i = 0; i < reads.size(); i++) {
        if (reads[i].ready_at > now) continue;
        bool older = false;
        for (size_t j = 0; j < i; j++) older |= reads[j].id == reads[i].id;
        if (!older) pick.push_back(i);
      }
      if (!pick.empty()) {
        r_index = pick[rng.below(pick.size())];
        r_busy = true;
      }
    }
    top->m_axi_rvalid = r_busy;
    if (r_busy) {
      const ReadBurst& b = reads[r_index];
      uint8_t data[16];
      uint64_t beat_addr = b.addr + 16 * b.beat;
      for (int i = 0; i < 16; i++) data[i] = pattern_byte(beat_addr + i);
      set_wide(top->m_axi_rdata, data);
      top->m_axi_rid = b.id;
      top->m_axi_rlast = (b.beat == b.beats - 1);
      top->m_axi_rresp = error_burst(b.addr) ? 2 : 0;
    }

    // B: any ready response whose ID has no older one
    if (!b_busy && rng.chance(80)) {
      std::vector<size_t> pick;
      for (size_t i = 0; i < resps.size(); i++) {
        if (resps[i].ready_at > now) continue;
        bool older = false;
        for (size_t j = 0; j < i; j++) older |= resps[j].id == resps[i].id;
        if (!older) pick.push_back(i);
      }
      if (!pick.empty()) {
        b_index = pick[rng.below(pick.size())];
        b_busy = true;
      }
    }
    top->m_axi_bvalid = b_busy;
    if (b_busy) {
      top->m_axi_bid = resps[b_index].id;
      top->m_axi_bresp = resps[b_index].err ? 2 : 0;
    }
  }

  // Handshakes of this cycle
  void sample(Vids_axi_tb* top, bool quiesce, bool in_reset) {
    if (in_reset) return;

    // Under quiesce no address may be newly shown
    if (quiesce && prev_quiesce) {
      CHECK(!(top->m_axi_arvalid && !prev_arvalid), "AR shown under quiesce");
      CHECK(!(top->m_axi_awvalid && !prev_awvalid), "AW shown under quiesce");
    }
    prev_arvalid = top->m_axi_arvalid && !top->m_axi_arready;
    prev_awvalid = top->m_axi_awvalid && !top->m_axi_awready;
    prev_quiesce = quiesce;

    if (top->m_axi_arvalid && top->m_axi_arready) {
      uint64_t addr = top->m_axi_araddr;
      int beats = top->m_axi_arlen + 1;
      int region = static_cast<int>(addr >> REGION_SHIFT);
      CHECK(id_in_range(addr, top->m_axi_arid), "AR id 0x%x outside range of region %d",
            top->m_axi_arid, region);
      CHECK(top->m_axi_arsize == 4 && top->m_axi_arburst == 1, "AR size or burst type");
      CHECK((beats & (beats - 1)) == 0 && beats <= 16, "AR length %d", beats);
      CHECK(addr % (16ULL * beats) == 0, "AR 0x%llx not aligned to its size",
            (unsigned long long)addr);
      CHECK((addr & 0xfff) + 16ULL * beats <= 0x1000, "AR crosses 4 KB");
      for (const ReadBurst& b : reads) CHECK(b.id != top->m_axi_arid, "AR id 0x%x reused", b.id);
      reads.push_back({top->m_axi_arid, addr, beats, 0, now + latency()});
      ar_count++;
      if ((int)reads.size() > max_reads) max_reads = static_cast<int>(reads.size());
      CHECK((int)reads.size() <= read_limit, "%zu reads outstanding", reads.size());
    }
    if (r_busy && top->m_axi_rready) {
      ReadBurst& b = reads[r_index];
      b.beat++;
      if (b.beat == b.beats) {
        if (error_burst(b.addr) && (b.id >= 0x04 || table_read(b.addr))) err_events++;
        reads.erase(reads.begin() + r_index);
      }
      r_busy = false;
    }

    if (top->m_axi_awvalid && top->m_axi_awready) {
      uint64_t addr = top->m_axi_awaddr;
      int beats = top->m_axi_awlen + 1;
      int region = static_cast<int>(addr >> REGION_SHIFT);
      CHECK(id_in_range(addr, top->m_axi_awid), "AW id 0x%x outside range of region %d",
            top->m_axi_awid, region);
      CHECK(top->m_axi_awsize == 4 && top->m_axi_awburst == 1, "AW size or burst type");
      CHECK((beats & (beats - 1)) == 0 && beats <= 16, "AW length %d", beats);
      CHECK(addr % (16ULL * beats) == 0, "AW not aligned to its size");
      CHECK((addr & 0xfff) + 16ULL * beats <= 0x1000, "AW crosses 4 KB");
      if (region == R_WB) {
        CHECK(beats == 4 && addr % 64 == 0, "write-back burst of %d beats", beats);
        CHECK(top->m_axi_awid == wb_turn, "write-back id 0x%x, 0x%x in turn", top->m_axi_awid,
              wb_turn);
        wb_turn = 0x08 | ((wb_turn + 1) & 7);
        wb_open++;
      } else {
        for (const WriteResp& r : resps) CHECK(r.id != top->m_axi_awid, "AW id reused");
        for (const WriteAddr& w : writes) CHECK(w.id != top->m_axi_awid, "AW id reused");
      }
      writes.push_back({top->m_axi_awid, addr, beats, 0, now});
      aw_count++;
    }
    // Whole bursts are buffered before AW, so W is never idle while a burst
    // accepted three or more cycles ago is incomplete.
    if (!writes.empty() && writes.front().since + 3 <= now) {
      CHECK(top->m_axi_wvalid, "W idle with the burst of id 0x%x pending", writes.front().id);
    }
    if (top->m_axi_wvalid && top->m_axi_wready) {
      CHECK(!writes.empty(), "W beat without AW");
      if (!writes.empty()) {
        WriteAddr& w = writes.front();
        uint8_t data[16];
        get_wide(top->m_axi_wdata, data);
        uint64_t beat_addr = w.addr + 16 * w.beat;
        bool wb = (beat_addr >> REGION_SHIFT) == R_WB;
        for (int i = 0; i < 16; i++) {
          if ((top->m_axi_wstrb >> i) & 1) {
            bytes[beat_addr + i] = data[i];
            if (wb) wb_writes[beat_addr + i]++;
          }
        }
        w.beat++;
        CHECK(top->m_axi_wlast == (w.beat == w.beats), "WLAST at beat %d of %d", w.beat, w.beats);
        if (w.beat == w.beats) {
          bool err = error_burst(w.addr);
          resps.push_back({w.id, now + latency(), err, wb});
          writes.pop_front();
        }
      }
    }
    if (b_busy && top->m_axi_bready) {
      const WriteResp& r = resps[b_index];
      if (r.wb) wb_open--;
      if (r.err && r.id >= 0x04) err_events++;
      resps.erase(resps.begin() + b_index);
      b_busy = false;
    }
  }

  bool empty() const { return reads.empty() && writes.empty() && resps.empty() && !r_busy && !b_busy; }
};

// ============================================================================
// Read clients
// ============================================================================
struct ReadClient {
  int index;
  int region;
  std::vector<int> lens;
  int tags;
  uint32_t rate;
  Rng rng;
  bool presenting = false;
  uint64_t req_addr = 0;
  int req_beats = 0;
  int req_tag = 0;
  uint64_t since = 0;
  uint64_t max_wait = 0;
  uint64_t done = 0;
  struct Open {
    uint64_t addr;
    int beats;
    int beat;
  };
  std::map<int, Open> open;

  ReadClient(int i, int r, std::vector<int> l, int t, uint32_t pct, uint64_t seed)
      : index(i), region(r), lens(std::move(l)), tags(t), rate(pct), rng(seed) {}

  void reset() {
    presenting = false;
    open.clear();
  }

  void drive(Vids_axi_tb* top, bool generate, bool force) {
    if (!presenting && (generate || force) && (force || rng.chance(rate))) {
      std::vector<int> free_tags;
      for (int t = 0; t < tags; t++)
        if (!open.count(t)) free_tags.push_back(t);
      if (!free_tags.empty()) {
        req_tag = free_tags[rng.below(free_tags.size())];
        req_beats = lens[rng.below(lens.size())];
        uint64_t bytes = 16ULL * req_beats;
        req_addr = region_base(region) + (rng.below(1 << 20) / bytes) * bytes;
        if (region == R_BSR_RD && req_tag == BSR_TABLE_TAG) req_addr |= TABLE_BIT;
        presenting = true;
        since = now;
      }
    }
    top->rd_req_valid = (top->rd_req_valid & ~(1u << index)) | (presenting << index);
    top->rd_req_addr[index] = req_addr;
    // Verilator leaves bits above a port's width unmasked, and a client
    // that has not presented yet holds req_beats 0.
    top->rd_req_len[index] = (req_beats - 1) & 0xf;
    top->rd_req_tag[index] = req_tag;
  }

  void sample(Vids_axi_tb* top) {
    if (presenting && ((top->rd_req_ready >> index) & 1)) {
      open[req_tag] = {req_addr, req_beats, 0};
      presenting = false;
      if (now - since > max_wait) max_wait = now - since;
    }
    if ((top->rd_rsp_valid >> index) & 1) {
      int tag = top->rd_rsp_tag[index];
      auto it = open.find(tag);
      CHECK(it != open.end(), "client %d: response for tag %d not open", index, tag);
      if (it == open.end()) return;
      Open& o = it->second;
      uint8_t data[16];
      get_wide(top->rd_rsp_data[index], data);
      uint64_t beat_addr = o.addr + 16 * o.beat;
      bool same = true;
      for (int i = 0; i < 16; i++) same &= data[i] == pattern_byte(beat_addr + i);
      CHECK(same, "client %d: data mismatch at 0x%llx", index, (unsigned long long)beat_addr);
      bool last = (o.beat == o.beats - 1);
      CHECK(((top->rd_rsp_last >> index) & 1) == last, "client %d: rsp_last wrong", index);
      CHECK(((top->rd_rsp_err >> index) & 1) == error_burst(o.addr), "client %d: rsp_err wrong",
            index);
      o.beat++;
      if (last) {
        open.erase(it);
        done++;
      }
    }
  }

  bool idle() const { return !presenting && open.empty(); }
};

// ============================================================================
// Write clients
// ============================================================================
struct WriteClient {
  int index;
  int region;
  int tags;
  uint32_t rate;
  Rng rng;
  Memory* mem;
  bool presenting = false;
  uint64_t req_addr = 0;
  int req_beats = 0;
  int req_tag = 0;
  uint64_t next_addr;
  uint64_t done = 0;
  int stall = 0;
  struct Beat {
    uint8_t data[16];
    uint16_t strb;
    bool last;
  };
  std::deque<Beat> beats;
  struct Open {
    uint64_t addr;
    std::vector<Beat> data;
  };
  std::map<int, Open> open;

  WriteClient(int i, int r, int t, uint32_t pct, uint64_t seed, Memory* m)
      : index(i), region(r), tags(t), rate(pct), rng(seed), mem(m), next_addr(region_base(r)) {}

  void reset() {
    presenting = false;
    stall = 0;
    beats.clear();
    open.clear();
  }

  void drive(Vids_axi_tb* top, bool generate) {
    if (!presenting && generate && rng.chance(rate)) {
      std::vector<int> free_tags;
      for (int t = 0; t < tags; t++)
        if (!open.count(t)) free_tags.push_back(t);
      if (!free_tags.empty()) {
        static const int choices[] = {1, 2, 4, 8, 16};
        req_tag = free_tags[rng.below(free_tags.size())];
        req_beats = choices[rng.below(5)];
        uint64_t bytes = 16ULL * req_beats;
        next_addr = (next_addr + bytes - 1) / bytes * bytes;
        req_addr = next_addr;
        next_addr += bytes;
        presenting = true;
      }
    }
    top->wr_req_valid = (top->wr_req_valid & ~(1u << index)) | (presenting << index);
    top->wr_req_addr[index] = req_addr;
    top->wr_req_len[index] = (req_beats - 1) & 0xf;
    top->wr_req_tag[index] = req_tag;

    // The final beat of a burst is sometimes held back for a while, so an AW
    // issued before its data is complete would leave a gap in W.
    bool held = (top->wr_dat_valid >> index) & 1;
    if (!held && !beats.empty() && beats.front().last && stall == 0 && rng.chance(10)) stall = 40;
    if (stall > 0) stall--;
    bool show = !beats.empty() && stall == 0 && (rng.chance(70) || held);
    top->wr_dat_valid = (top->wr_dat_valid & ~(1u << index)) | (show << index);
    if (!beats.empty()) {
      set_wide(top->wr_dat_data[index], beats.front().data);
      top->wr_dat_strb[index] = beats.front().strb;
      top->wr_dat_last = (top->wr_dat_last & ~(1u << index)) | (beats.front().last << index);
    }
  }

  void sample(Vids_axi_tb* top) {
    if (presenting && ((top->wr_req_ready >> index) & 1)) {
      Open o{req_addr, {}};
      for (int b = 0; b < req_beats; b++) {
        Beat beat;
        for (int i = 0; i < 16; i++) beat.data[i] = static_cast<uint8_t>(rng.next());
        beat.strb = rng.chance(80) ? 0xffff : static_cast<uint16_t>(rng.next());
        beat.last = (b == req_beats - 1);
        beats.push_back(beat);
        o.data.push_back(beat);
      }
      open[req_tag] = o;
      presenting = false;
    }
    if (((top->wr_dat_valid >> index) & 1) && ((top->wr_dat_ready >> index) & 1)) {
      beats.pop_front();
    }
    if ((top->wr_rsp_valid >> index) & 1) {
      int tag = top->wr_rsp_tag[index];
      auto it = open.find(tag);
      CHECK(it != open.end(), "writer %d: response for tag %d not open", index, tag);
      if (it == open.end()) return;
      const Open& o = it->second;
      CHECK(((top->wr_rsp_err >> index) & 1) == error_burst(o.addr), "writer %d: rsp_err wrong",
            index);
      // The data must be in memory by the time of the response
      for (size_t b = 0; b < o.data.size(); b++) {
        for (int i = 0; i < 16; i++) {
          if (!((o.data[b].strb >> i) & 1)) continue;
          uint64_t a = o.addr + 16 * b + i;
          auto m = mem->bytes.find(a);
          CHECK(m != mem->bytes.end() && m->second == o.data[b].data[i],
                "writer %d: byte 0x%llx wrong", index, (unsigned long long)a);
        }
      }
      open.erase(it);
      done++;
    }
  }

  bool idle() const { return !presenting && open.empty() && beats.empty(); }
};

// ============================================================================
// Pixel segment source
// ============================================================================
struct Segment {
  bool chroma;
  int mb_x;
  int y;
  uint8_t data[16];
};

struct Picture {
  int width = 0;
  int height = 0;
  int pitch = 0;
  uint64_t luma = 0;
  uint64_t chroma = 0;
  std::vector<Segment> segs;
  size_t next = 0;
  bool started = false;
  bool active = false;
};

struct PixelSource {
  Rng rng{0x77};
  Memory* mem;
  Picture pic;
  int count = 0;
  int done = 0;
  uint64_t next_base;
  bool start_pulse = false;
  int start_gap = 0;

  explicit PixelSource(Memory* m) : mem(m), next_base(region_base(R_WB)) {}

  // Segments in the order a deblocking filter releases them: the bottom rows
  // of an MB row wait until the MB below has been filtered. In MBAFF a pair
  // column leaves as 32 luma and 16 chroma rows, the last six and two of
  // them once the pair below has been filtered. Beside a frame pair the
  // upper half of the left pair leaves before the lower half, and beside a
  // field pair its even rows leave before its odd rows. A pair that starts a
  // row, and the last pair of the picture, send the left pair in picture
  // order.
  void make(int width, int height, bool mbaff) {
    pic = Picture();
    pic.width = width;
    pic.height = height;
    pic.pitch = (width * 16 + 63) / 64 * 64 + 64 * static_cast<int>(rng.below(3));
    pic.luma = next_base;
    pic.chroma = pic.luma + static_cast<uint64_t>(pic.pitch) * height * 16;
    next_base += static_cast<uint64_t>(pic.pitch) * height * 24 + 4096;
    auto add = [&](bool chroma, int x, int y) {
      Segment s{chroma, x, y, {}};
      for (int i = 0; i < 16; i++) s.data[i] = static_cast<uint8_t>(rng.next());
      pic.segs.push_back(s);
    };
    if (mbaff) {
      int rows = height / 2;
      // kind 0: picture order, 1: beside a frame pair, 2: beside a field pair
      auto left = [&](int x, int r, int kind) {
        bool last = r == rows - 1;
        int luma_end = 32 * r + (last ? 32 : 26);
        int chroma_end = 16 * r + (last ? 16 : 14);
        auto part = [&](int luma_lo, int luma_hi, int chroma_lo, int chroma_hi, int step) {
          for (int y = luma_lo; y < std::min(luma_hi, luma_end); y += step) add(false, x, y);
          for (int y = chroma_lo; y < std::min(chroma_hi, chroma_end); y += step) add(true, x, y);
        };
        if (kind == 1) {
          part(32 * r, 32 * r + 16, 16 * r, 16 * r + 8, 1);
          part(32 * r + 16, luma_end, 16 * r + 8, chroma_end, 1);
        } else if (kind == 2) {
          part(32 * r, luma_end, 16 * r, chroma_end, 2);
          part(32 * r + 1, luma_end, 16 * r + 1, chroma_end, 2);
        } else {
          part(32 * r, luma_end, 16 * r, chroma_end, 1);
        }
      };
      for (int r = 0; r < rows; r++) {
        for (int x = 0; x < width; x++) {
          if (x > 0) left(x - 1, r, 1 + static_cast<int>(rng.below(2)));
          else if (r > 0) left(width - 1, r - 1, 0);
          if (r > 0) {
            for (int y = 32 * r - 6; y < 32 * r; y++) add(false, x, y);
            for (int y = 16 * r - 2; y < 16 * r; y++) add(true, x, y);
          }
        }
      }
      left(width - 1, rows - 1, 0);
    } else {
      auto deferred = [&](int x, int r) {
        for (int y = 16 * r + 13; y < 16 * r + 16; y++) add(false, x, y);
        for (int y = 8 * r + 6; y < 8 * r + 8; y++) add(true, x, y);
      };
      for (int r = 0; r < height; r++) {
        for (int x = 0; x < width; x++) {
          if (r > 0) deferred(x, r - 1);
          for (int y = 16 * r; y < 16 * r + 13; y++) add(false, x, y);
          for (int y = 8 * r; y < 8 * r + 6; y++) add(true, x, y);
        }
      }
      for (int x = 0; x < width; x++) deferred(x, height - 1);
    }
    pic.active = true;
    start_pulse = true;
    start_gap = 4;
    count++;
  }

  void drive(Vids_axi_tb* top) {
    top->width_mbs = pic.width;
    top->pitch = pic.pitch;
    top->luma_base = pic.luma;
    top->chroma_base = pic.chroma;
    top->cur_slot = 5;
    top->pic_start = start_pulse;
    bool show = pic.active && start_gap == 0 && pic.next < pic.segs.size() &&
                (rng.chance(75) || top->pix_valid);
    top->pix_valid = show;
    if (pic.next < pic.segs.size()) {
      const Segment& s = pic.segs[pic.next];
      top->pix_plane = s.chroma;
      top->pix_mb_x = s.mb_x;
      top->pix_y = s.y;
      top->pix_last = (pic.next == pic.segs.size() - 1);
      set_wide(top->pix_data, s.data);
    }
  }

  void check_picture() {
    int bad_value = 0, bad_count = 0, outside = 0;
    for (const Segment& s : pic.segs) {
      uint64_t base = (s.chroma ? pic.chroma : pic.luma) + static_cast<uint64_t>(s.y) * pic.pitch;
      for (int i = 0; i < 16; i++) {
        uint64_t a = base + 16 * s.mb_x + i;
        auto m = mem->bytes.find(a);
        if (m == mem->bytes.end() || m->second != s.data[i]) bad_value++;
        auto c = mem->wb_writes.find(a);
        if (c == mem->wb_writes.end() || c->second != 1) bad_count++;
        if (getenv("TB_DEBUG") && (c == mem->wb_writes.end() || c->second != 1) && i == 0)
          std::printf("  seg chroma %d mb_x %d y %d writes %d (w %d h %d)\n", s.chroma, s.mb_x, s.y,
                      c == mem->wb_writes.end() ? 0 : c->second, pic.width, pic.height);
      }
    }
    for (int plane = 0; plane < 2; plane++) {
      int rows = plane ? pic.height * 8 : pic.height * 16;
      uint64_t base = plane ? pic.chroma : pic.luma;
      for (int y = 0; y < rows; y++) {
        for (int x = pic.width * 16; x < pic.pitch; x++) {
          if (mem->wb_writes.count(base + static_cast<uint64_t>(y) * pic.pitch + x)) outside++;
        }
      }
    }
    CHECK(bad_value == 0, "picture %d: %d bytes wrong", count, bad_value);
    CHECK(bad_count == 0, "picture %d: %d bytes not written exactly once", count, bad_count);
    CHECK(outside == 0, "picture %d: %d bytes written beyond the width", count, outside);
  }

  void sample(Vids_axi_tb* top) {
    start_pulse = false;
    if (start_gap > 0) start_gap--;
    if (top->pix_valid && top->pix_ready) pic.next++;
    if (top->wb_done) {
      CHECK(pic.active && pic.next == pic.segs.size(), "wb_done before the last segment");
      CHECK(mem->wb_open == 0, "wb_done with %d write-back bursts unanswered", mem->wb_open);
      if (pic.active) check_picture();
      pic.active = false;
      done++;
    }
  }
};

}  // namespace

// ============================================================================
// Test sequence
// ============================================================================
int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto top = std::make_unique<Vids_axi_tb>();
  const bool small = (argc > 1 && std::atoi(argv[1]) == 1);
  const int read_limit = small ? 8 : 32;

  Memory mem;
  mem.read_limit = read_limit;
  std::vector<ReadClient> readers;
  readers.emplace_back(0, R_CMD_RD, std::vector<int>{1, 2, 4, 8, 16}, 4, 8, 11);
  readers.emplace_back(1, R_BSR_RD, std::vector<int>{1, 2, 4, 8, 16}, 8, 20, 12);
  readers.emplace_back(2, R_COL_RD, std::vector<int>{1, 2, 4, 8, 16}, 16, 20, 13);
  readers.emplace_back(3, R_REF_RD, std::vector<int>{4, 8}, small ? 8 : 32, 60, 14);
  std::vector<WriteClient> writers;
  writers.emplace_back(0, R_CMD_WR, 4, 10, 21, &mem);
  writers.emplace_back(1, R_COL_WR, 16, 20, 22, &mem);
  PixelSource pixels(&mem);
  Rng rng(0xabc);

  bool rst_n = false, core_rst_n = false, quiesce = false;
  bool generate = true;
  bool force_first = false;
  uint64_t err_pulses = 0;
  bool saw_quiet_reset = true;
  int reset_cycles = 0;
  bool saw_ready = true;

  auto reset_clients = [&]() {
    for (auto& r : readers) r.reset();
    for (auto& w : writers) w.reset();
    pixels.pic.active = false;
    pixels.pic.segs.clear();
    pixels.pic.next = 0;
  };

  auto cycle = [&]() {
    top->rst_n = rst_n;
    top->core_rst_n = core_rst_n;
    top->quiesce = quiesce;
    bool in_reset = !rst_n;
    if (!in_reset) reset_cycles = 0;
    if (!in_reset && core_rst_n) {
      for (auto& r : readers) r.drive(top.get(), generate, force_first && r.index == 0);
      for (auto& w : writers) w.drive(top.get(), generate);
      pixels.drive(top.get());
    } else {
      top->rd_req_valid = 0;
      top->wr_req_valid = 0;
      top->wr_dat_valid = 0;
      top->pix_valid = 0;
      top->pic_start = 0;
    }
    mem.drive(top.get());
    if (in_reset) {
      top->m_axi_rvalid = 0;
      top->m_axi_bvalid = 0;
    }
    top->clk = 0;
    top->eval();

    // Sample this cycle's handshakes
    // Synchronous reset: outputs are quiet from the first edge in reset on
    if (in_reset && reset_cycles++ > 0) {
      bool quiet = !top->m_axi_arvalid && !top->m_axi_awvalid && !top->m_axi_wvalid;
      saw_quiet_reset &= quiet;
    }
    if (in_reset) saw_quiet_reset &= !top->m_axi_rready && !top->m_axi_bready;
    if (!in_reset) saw_ready &= top->m_axi_rready && top->m_axi_bready;
    mem.sample(top.get(), quiesce, in_reset);
    if (!in_reset && core_rst_n) {
      for (auto& r : readers) r.sample(top.get());
      for (auto& w : writers) w.sample(top.get());
      pixels.sample(top.get());
      if (top->axi_err) err_pulses++;
    }
    force_first = false;

    top->clk = 1;
    top->eval();
    now++;
  };

  // Every third picture is an MBAFF frame of one or two pair rows
  auto new_picture = [&]() {
    bool mbaff = pixels.count % 3 == 2;
    pixels.make(1 + rng.below(21), mbaff ? 2 + 2 * rng.below(2) : 1 + rng.below(4), mbaff);
  };

  auto run = [&](uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) {
      if (!pixels.pic.active && generate && rst_n && core_rst_n && !quiesce) new_picture();
      cycle();
    }
  };

  // Hardware reset
  for (int i = 0; i < 5; i++) cycle();
  rst_n = true;
  core_rst_n = true;
  force_first = true;
  run(40000);

  // Soft reset under traffic: quiesce, wait for idle, pulse the core reset
  quiesce = true;
  uint64_t wait = 0;
  int idle_seen = 0;
  while (idle_seen < 2 && wait < 50000) {
    cycle();
    wait++;
    idle_seen = (wait > 2 && top->idle) ? idle_seen + 1 : 0;
  }
  CHECK(idle_seen == 2, "no idle within 50000 cycles of quiesce");
  CHECK(mem.empty(), "idle with transactions outstanding at the memory");
  core_rst_n = false;
  for (int i = 0; i < 4; i++) cycle();
  reset_clients();
  core_rst_n = true;
  quiesce = false;
  force_first = true;
  uint64_t err_expected = mem.err_events;
  uint64_t err_seen = err_pulses;
  CHECK(err_seen == err_expected, "axi_err pulses %llu, expected %llu",
        (unsigned long long)err_seen, (unsigned long long)err_expected);
  run(30000);

  // Hardware reset in mid-traffic, memory model reset with it
  rst_n = false;
  core_rst_n = false;
  for (int i = 0; i < 5; i++) cycle();
  mem.reset();
  reset_clients();
  rst_n = true;
  core_rst_n = true;
  force_first = true;
  uint64_t err_base_expected = mem.err_events;
  uint64_t err_base_seen = err_pulses;
  run(30000);

  // Drain
  generate = false;
  uint64_t drain = 0;
  auto busy = [&]() {
    bool any = pixels.pic.active || !mem.empty();
    for (auto& r : readers) any |= !r.idle();
    for (auto& w : writers) any |= !w.idle();
    return any;
  };
  while (busy() && drain < 100000) {
    cycle();
    drain++;
  }
  for (int i = 0; i < 10; i++) cycle();
  CHECK(!busy(), "traffic did not drain");
  CHECK(top->idle, "ids_axi not idle after drain");
  CHECK(err_pulses - err_base_seen == mem.err_events - err_base_expected,
        "axi_err pulses after reset %llu, expected %llu",
        (unsigned long long)(err_pulses - err_base_seen),
        (unsigned long long)(mem.err_events - err_base_expected));
  CHECK(saw_quiet_reset, "a VALID or a ready was driven during reset");
  CHECK(saw_ready, "RREADY or BREADY low out of reset");

  // Coverage of the run itself
  for (auto& r : readers) {
    CHECK(r.done >= 100, "reader %d completed only %llu bursts", r.index,
          (unsigned long long)r.done);
    CHECK(r.max_wait < 5000, "reader %d waited %llu cycles for a grant", r.index,
          (unsigned long long)r.max_wait);
  }
  for (auto& w : writers) {
    CHECK(w.done >= 100, "writer %d completed only %llu bursts", w.index,
          (unsigned long long)w.done);
  }
  CHECK(pixels.done >= 10, "only %d pictures written back", pixels.done);
  CHECK(mem.max_reads == read_limit, "peak outstanding reads %d, limit %d", mem.max_reads,
        read_limit);
  CHECK(err_pulses > 0, "no AXI error response exercised");

  std::printf("%s build: %llu cycles, reads", small ? "small" : "large",
              (unsigned long long)now);
  for (auto& r : readers) std::printf(" %llu", (unsigned long long)r.done);
  std::printf(", writes");
  for (auto& w : writers) std::printf(" %llu", (unsigned long long)w.done);
  std::printf(", pictures %d, peak reads %d, error events %llu\n", pixels.done, mem.max_reads,
              (unsigned long long)err_pulses);
  for (auto& r : readers) std::printf("  reader %d max grant wait %llu\n", r.index,
                                      (unsigned long long)r.max_wait);

  top->final();
  if (failures) {
    std::printf("tb_axi: FAILED (%d checks)\n", failures);
    return 1;
  }
  std::printf("tb_axi: PASSED\n");
  return 0;
}
