// ============================================================================
// tb_ref.cpp : reference cache windows against frames in a memory model
// ============================================================================
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vids_ref_tb.h"
#include "ref_windows.h"
#include "verilated.h"

namespace {

constexpr int kSlots      = 17;
constexpr int kRowBytes   = 21;
constexpr int kStallLimit = 200000;


// ============================================================================
// Pictures in memory
// ============================================================================
struct Region {
  uint64_t             base = 0;
  std::vector<uint8_t> data;
};

struct Picture {
  int      width_mbs  = 1;
  int      height_mbs = 1;
  uint32_t pitch      = 64;
  Region   luma[kSlots];
  Region   chroma[kSlots];

  int width() const { return width_mbs * 16; }
  int height() const { return height_mbs * 16; }
};

using unit::Beat;
using unit::Part;

void expect_windows(const Part &p, const Picture &pic, std::deque<Beat> &out) {
  unit::window_beats(p, pic.width(), pic.height(),
                     [&](int slot, bool chroma, int row, int byte) {
                       const Region &reg = chroma ? pic.chroma[slot] : pic.luma[slot];
                       return reg.data[size_t(row) * pic.pitch + byte];
                     },
                     out);
}

// ============================================================================
// Memory model: random latency, responses out of order, optional interleave
// ============================================================================
struct Burst {
  uint64_t addr;
  int      beats;
  int      tag;
  uint64_t due;
  int      sent = 0;
  int      err_beat = -1;
};

struct Memory {
  std::mt19937        rng;
  const Picture      *pic = nullptr;
  std::vector<Burst>  pending;
  int                 current = -1;
  int                 lat_min = 1, lat_max = 40;
  int                 err_percent = 0;
  int                 valid_percent = 80;
  int                 ready_percent = 75;
  bool                interleave = false;
  uint64_t            bytes = 0;
  uint64_t            errors_sent = 0;
  std::string         fault;

  explicit Memory(uint32_t seed) : rng(seed) {}

  const uint8_t *locate(uint64_t addr, int len) {
    for (int s = 0; s < kSlots; ++s) {
      for (const Region *reg : {&pic->luma[s], &pic->chroma[s]}) {
        if (addr >= reg->base && addr + len <= reg->base + reg->data.size()) {
          return reg->data.data() + (addr - reg->base);
        }
      }
    }
    return nullptr;
  }

  void request(uint64_t now, uint64_t addr, int len, int tag) {
    int beats = len + 1;
    if (!locate(addr, beats * 16)) fault = "fill outside every plane";
    if (addr % (beats * 16) != 0) fault = "fill not aligned to its size";
    if ((addr >> 12) != ((addr + beats * 16 - 1) >> 12)) fault = "fill crosses 4 KB";
    for (auto &b : pending) if (b.tag == tag) fault = "tag reused while outstanding";
    Burst b{addr, beats, tag, now + lat_min + rng() % (lat_max - lat_min + 1)};
    if (err_percent && int(rng() % 100) < err_percent) b.err_beat = int(rng() % beats);
    pending.push_back(b);
    bytes += uint64_t(beats) * 16;
  }

  // Returns true with a beat in the outputs
  bool respond(uint64_t now, uint8_t *data, bool &last, bool &err, int &tag) {
    if (current < 0 || interleave) {
      std::vector<int> due;
      for (size_t i = 0; i < pending.size(); ++i) if (pending[i].due <= now) due.push_back(int(i));
      if (due.empty()) return false;
      if (current < 0 || rng() % 2) current = due[rng() % due.size()];
    }
    if (int(rng() % 100) >= valid_percent) return false;
    Burst &b = pending[current];
    const uint8_t *src = locate(b.addr + b.sent * 16, 16);
    for (int i = 0; i < 16; ++i) data[i] = src ? src[i] : 0;
    err = b.sent == b.err_beat;
    if (err) ++errors_sent;
    tag = b.tag;
    last = ++b.sent == b.beats;
    if (last) {
      pending.erase(pending.begin() + current);
      current = -1;
    } else if (interleave) {
      current = -1;
    }
    return true;
  }
};

// ============================================================================
// Test bench
// ============================================================================
struct Bench {
  std::unique_ptr<Vids_ref_tb> dut;
  std::mt19937                 rng;
  Memory                       mem;
  Picture                      pic;
  std::deque<Part>             parts;
  std::deque<Beat>             expect;
  uint64_t                     cycle = 0;
  uint64_t                     rows_checked = 0;
  uint64_t                     beats_checked = 0;
  uint64_t                     err_pulses = 0;
  int                          failures = 0;
  int                          pix_ready_percent = 80;
  uint64_t                     occupancy_sum = 0;   // outstanding fills, summed over cycles
  bool                         part_holding = false;

  Bench(uint32_t seed) : dut(new Vids_ref_tb), rng(seed), mem(seed ^ 0x5a5a) {}
  ~Bench() { dut->final(); }

  void fail(const std::string &what) {
    if (failures++ < 10) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  }

  void drive_part() {
    if (part_holding) return;
    dut->part_valid = 0;
    if (parts.empty() || rng() % 100 >= 85) return;
    const Part &p = parts.front();
    dut->part_valid   = 1;
    dut->part_mb_x    = p.mb_x;
    dut->part_mb_y    = p.mb_y;
    dut->part_field   = p.field;
    dut->part_bottom  = p.bottom;
    dut->part_x4      = p.x4;
    dut->part_y4      = p.y4;
    dut->part_w4      = p.w4;
    dut->part_h4      = p.h4;
    dut->part_pred    = p.pred;
    dut->part_slot0   = p.slot[0];
    dut->part_slot1   = p.slot[1];
    dut->part_parity  = p.parity[0] | (p.parity[1] << 1);
    dut->part_mv0x    = uint16_t(p.mv[0][0]);
    dut->part_mv0y    = uint16_t(p.mv[0][1]);
    dut->part_mv1x    = uint16_t(p.mv[1][0]);
    dut->part_mv1y    = uint16_t(p.mv[1][1]);
    dut->part_conceal = p.conceal;
    part_holding      = true;
  }

  void check_beat() {
    if (expect.empty()) {
      fail("window row beat with nothing expected");
      return;
    }
    Beat e = std::move(expect.front());
    expect.pop_front();
    ++beats_checked;
    if (bool(dut->pix_two) != e.two) fail("two flag mismatch");
    if (bool(dut->pix_last) != e.last) fail("last flag mismatch");
    for (int r = 0; r < (e.two ? 2 : 1); ++r) {
      for (int j = 0; j < e.bytes; ++j) {
        int bit = (r * kRowBytes + j) * 8;
        uint8_t got = uint8_t(dut->pix_rows[bit / 32] >> (bit % 32));
        if (got != e.row[r][j]) {
          char msg[128];
          std::snprintf(msg, sizeof msg, "row %d byte %d: got %02x expected %02x (width %d)", r, j,
                        got, e.row[r][j], e.bytes);
          fail(msg);
          break;
        }
      }
      ++rows_checked;
    }
  }

  // One clock: sample handshakes, rising edge, then drive the next inputs
  void step() {
    dut->clk = 0;
    dut->eval();
    // Nothing is transferred while the unit is in reset
    const bool run       = dut->rst_n;
    const bool part_fire = run && dut->part_valid && dut->part_ready;
    const bool req_fire  = run && dut->req_valid && dut->req_ready;
    const bool pix_fire  = run && dut->pix_valid && dut->pix_ready;
    const uint64_t req_addr = dut->req_addr;
    const int req_len = dut->req_len, req_tag = dut->req_tag;
    if (pix_fire) check_beat();
    // AXI error responses are counted by ids_axi. Every slot the test
    // names is valid, so ids_ref has nothing to flag.
    if (run && dut->ref_err) {
      fail("ref_err raised although every referenced slot is valid");
      ++err_pulses;
    }

    dut->clk = 1;
    dut->eval();
    ++cycle;

    if (part_fire) {
      parts.pop_front();
      part_holding = false;
    }
    if (req_fire) mem.request(cycle, req_addr, req_len, req_tag);
    occupancy_sum += mem.pending.size();
    if (!mem.fault.empty()) {
      fail(mem.fault);
      mem.fault.clear();
    }

    dut->pic_start = 0;
    drive_part();
    dut->req_ready = int(rng() % 100) < mem.ready_percent;
    uint8_t data[16];
    bool last = false, err = false;
    int tag = 0;
    dut->rsp_valid = mem.respond(cycle, data, last, err, tag);
    for (int w = 0; w < 4; ++w) {
      dut->rsp_data[w] = uint32_t(data[4 * w]) | uint32_t(data[4 * w + 1]) << 8 |
                         uint32_t(data[4 * w + 2]) << 16 | uint32_t(data[4 * w + 3]) << 24;
    }
    dut->rsp_last  = last;
    dut->rsp_err   = err;
    dut->rsp_tag   = tag;
    dut->pix_ready = int(rng() % 100) < pix_ready_percent;
  }

  void reset() {
    dut->rst_n = 0;
    for (int i = 0; i < 5; ++i) step();
    dut->rst_n = 1;
    step();
  }

  // ==========================================================================
  // Picture set-up
  // ==========================================================================
  void new_picture(int width_mbs, int height_mbs, uint32_t pitch, bool keep_bases) {
    pic.width_mbs  = width_mbs;
    pic.height_mbs = height_mbs;
    pic.pitch      = pitch;
    uint64_t next = 0x3c00000000ull + (rng() % 64) * 64;
    for (int s = 0; s < kSlots; ++s) {
      for (int c = 0; c < 2; ++c) {
        Region &reg = c ? pic.chroma[s] : pic.luma[s];
        size_t size = size_t(pitch) * (c ? pic.height() / 2 : pic.height());
        if (!keep_bases) {
          reg.base = next;
          next += (size + 64 * (rng() % 80) + 63) & ~uint64_t(63);
          if (rng() % 3 == 0) next = (next + 4095) & ~uint64_t(4095);
        }
        reg.data.resize(size);
        for (auto &b : reg.data) b = uint8_t(rng());
      }
      dut->luma_base[s]   = pic.luma[s].base;
      dut->chroma_base[s] = pic.chroma[s].base;
    }
    dut->width_mbs  = width_mbs;
    dut->height_mbs = height_mbs;
    dut->pitch      = pitch;
    mem.pic         = &pic;
    dut->pic_start  = 1;
    step();
  }

  int random_mv(int range_small, int range_large) {
    int kind = rng() % 100;
    if (kind < 55) return int(rng() % (2 * range_small + 1)) - range_small;
    if (kind < 85) return int(rng() % (2 * range_large + 1)) - range_large;
    return int(rng() % 65536) - 32768;
  }

  Part random_part(bool mbaff) {
    static const int shapes[7][2] = {{4, 4}, {4, 2}, {2, 4}, {2, 2}, {2, 1}, {1, 2}, {1, 1}};
    Part p;
    const int *s = shapes[rng() % 7];
    p.w4 = s[0];
    p.h4 = s[1];
    p.x4 = (rng() % (5 - p.w4)) & ~(p.w4 - 1);
    p.y4 = (rng() % (5 - p.h4)) & ~(p.h4 - 1);
    p.mb_x = rng() % pic.width_mbs;
    p.mb_y = rng() % pic.height_mbs;
    if (mbaff && rng() % 2) {
      p.field  = 1;
      p.bottom = p.mb_y & 1;
    }
    p.pred = 1 + rng() % 3;
    for (int l = 0; l < 2; ++l) {
      p.slot[l]   = rng() % kSlots;
      p.parity[l] = rng() % 2;
      p.mv[l][0]  = random_mv(40, 900);
      p.mv[l][1]  = random_mv(40, 900);
    }
    if (rng() % 40 == 0) {
      p.conceal = true;
      p.pred = rng() % 2 ? 0 : 1;
    }
    return p;
  }

  void queue_part(const Part &p) {
    parts.push_back(p);
    expect_windows(p, pic, expect);
  }

  // Runs the queued partitions to completion; returns false on a hang
  bool drain() {
    uint64_t last_progress = cycle;
    size_t left = expect.size() + parts.size();
    while (!parts.empty() || !expect.empty() || !mem.pending.empty()) {
      step();
      size_t now_left = expect.size() + parts.size();
      if (now_left != left) {
        left = now_left;
        last_progress = cycle;
      }
      if (cycle - last_progress > kStallLimit) {
        fail("no progress, unit hung");
        return false;
      }
      if (failures > 10) return false;
    }
    for (int i = 0; i < 8; ++i) step();
    return true;
  }

  // Runs one picture to completion and checks the byte count
  void run_picture(int nparts, bool mbaff) {
    const uint64_t mem_bytes_before = mem.bytes;
    for (int i = 0; i < nparts; ++i) queue_part(random_part(mbaff));
    if (!drain()) return;
    if (dut->bytes_picture != mem.bytes - mem_bytes_before) {
      fail("checker byte count disagrees with the memory model");
    }
  }

  // Resets the unit and the memory in the middle of a picture
  void reset_midway(int nparts, int cycles) {
    for (int i = 0; i < nparts; ++i) queue_part(random_part(false));
    for (int i = 0; i < cycles; ++i) step();
    dut->rst_n = 0;
    parts.clear();
    expect.clear();
    mem.pending.clear();
    mem.current = -1;
    part_holding = false;
    dut->part_valid = 0;
    for (int i = 0; i < 3; ++i) {
      step();
      dut->part_valid = 0;
      dut->rsp_valid = 0;
      if (dut->pix_valid || dut->req_valid || dut->part_ready) fail("port active in reset");
    }
    dut->rst_n = 1;
  }

  // Macroblocks in raster order, 16x16 bi-predicted with a smooth vector
  // field, to measure cycles and bytes per macroblock
  void queue_raster(int rows, int cols) {
    for (int y = 0; y < rows; ++y) {
      for (int x = 0; x < cols; ++x) {
        Part p;
        p.mb_x = x;
        p.mb_y = y;
        p.pred = 3;
        for (int l = 0; l < 2; ++l) {
          p.slot[l] = l;
          p.mv[l][0] = (l ? -37 : 22) + int(rng() % 9) - 4;
          p.mv[l][1] = (l ? 13 : -9) + int(rng() % 9) - 4;
        }
        queue_part(p);
      }
    }
  }
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  const uint32_t seed = 20261221;
  Bench tb(seed);
  tb.reset();

  struct Phase {
    const char *name;
    int  width_mbs, height_mbs;
    int  pitch_extra;   // -1 for a power-of-two pitch
    bool mbaff;
    int  pictures, parts;
    int  lat_min, lat_max, err_percent;
    bool interleave;
    int  pix_ready;
  };
  const Phase phases[] = {
      {"tiny pictures, far vectors", 1, 1, 0, false, 3, 150, 1, 30, 0, false, 80},
      {"small frames", 5, 4, 64, false, 4, 400, 1, 60, 0, true, 70},
      {"MBAFF field windows", 4, 6, 128, true, 4, 400, 5, 80, 0, true, 80},
      {"power-of-two pitch", 40, 3, -1, false, 3, 400, 20, 120, 0, false, 90},
      {"long latency", 12, 8, 0, true, 2, 400, 180, 220, 0, true, 95},
      {"AXI errors", 6, 4, 64, false, 2, 200, 1, 50, 10, false, 60},
      {"wide picture", 120, 2, 192, false, 2, 300, 1, 60, 0, true, 85},
  };

  uint64_t total_parts = 0;
  for (const Phase &ph : phases) {
    uint32_t width = ph.width_mbs * 16;
    uint32_t pitch = (width + 63) & ~63u;
    if (ph.pitch_extra < 0) {
      pitch = 64;
      while (pitch < width) pitch <<= 1;
    } else {
      pitch += ph.pitch_extra;
    }
    tb.mem.lat_min     = ph.lat_min;
    tb.mem.lat_max     = ph.lat_max;
    tb.mem.err_percent = ph.err_percent;
    tb.mem.interleave  = ph.interleave;
    tb.pix_ready_percent = ph.pix_ready;
    uint64_t bytes0 = tb.mem.bytes, errors0 = tb.mem.errors_sent, pulses0 = tb.err_pulses;
    uint64_t cycle0 = tb.cycle;
    for (int p = 0; p < ph.pictures; ++p) {
      // Buffers are reused with new contents to catch lines kept across pictures
      tb.new_picture(ph.width_mbs, ph.height_mbs, pitch, p > 0);
      tb.run_picture(ph.parts, ph.mbaff);
      total_parts += ph.parts;
      if (tb.failures) break;
    }
    (void)errors0;
    (void)pulses0;
    std::printf("  %-28s %5d parts  %8llu bytes read  %7llu cycles\n", ph.name,
                ph.pictures * ph.parts, (unsigned long long)(tb.mem.bytes - bytes0),
                (unsigned long long)(tb.cycle - cycle0));
    if (tb.failures) break;
  }

  // Reset in mid-traffic, then a clean picture from the first cycle after it
  if (!tb.failures) {
    tb.mem.lat_min = 1;
    tb.mem.lat_max = 60;
    tb.mem.err_percent = 0;
    tb.pix_ready_percent = 80;
    for (int k = 0; k < 4 && !tb.failures; ++k) {
      tb.new_picture(6, 4, 128, false);
      tb.reset_midway(200, 200 + 300 * k);
      tb.new_picture(6, 4, 128, true);
      tb.run_picture(200, false);
      total_parts += 200;
    }
    std::printf("  %-28s %5d parts\n", "reset in mid-traffic", 800);
  }

  // Throughput with 200-cycle memory latency
  if (!tb.failures) {
    tb.mem.lat_min = 200;
    tb.mem.lat_max = 200;
    tb.mem.interleave = false;
    tb.mem.valid_percent = 100;
    tb.mem.ready_percent = 100;
    tb.pix_ready_percent = 100;
    const int rows = 8, cols = 40;
    tb.new_picture(cols, rows, 64 * 10, false);
    const uint64_t bytes0 = tb.mem.bytes, cycle0 = tb.cycle, occupancy0 = tb.occupancy_sum;
    tb.queue_raster(rows, cols);
    tb.drain();
    total_parts += rows * cols;
    const double cycles = double(tb.cycle - cycle0);
    std::printf("  %-28s %5d macroblocks  %.1f cycles and %.0f bytes a macroblock, %.1f fills "
                "outstanding on average\n",
                "throughput, 16x16 bi", rows * cols, cycles / (rows * cols),
                double(tb.mem.bytes - bytes0) / (rows * cols), double(tb.occupancy_sum - occupancy0) / cycles);
  }

  std::printf("ids_ref: %llu partitions, %llu beats, %llu rows checked, %llu bytes read\n",
              (unsigned long long)total_parts, (unsigned long long)tb.beats_checked,
              (unsigned long long)tb.rows_checked, (unsigned long long)tb.dut->bytes_total);
  if (tb.failures || tb.beats_checked == 0) {
    std::printf("ids_ref: FAILED (%d failures)\n", tb.failures);
    return 1;
  }
  std::printf("ids_ref: PASSED\n");
  return 0;
}
