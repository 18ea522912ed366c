// ============================================================================
// ids_memory.h : AXI4 memory model with protocol and address checks
// ============================================================================
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

namespace harness {

constexpr int kBeatBytes = 16;

// Port values of one cycle, seen from the memory side
struct AxiPorts {
  // Manager outputs
  bool     awvalid = false;
  uint32_t awid    = 0;
  uint64_t awaddr  = 0;
  uint32_t awlen   = 0;
  uint32_t awsize  = 0;
  uint32_t awburst = 0;
  bool     wvalid  = false;
  uint8_t  wdata[kBeatBytes]{};
  uint32_t wstrb   = 0;
  bool     wlast   = false;
  bool     bready  = false;
  bool     arvalid = false;
  uint32_t arid    = 0;
  uint64_t araddr  = 0;
  uint32_t arlen   = 0;
  uint32_t arsize  = 0;
  uint32_t arburst = 0;
  bool     rready  = false;

  // Memory outputs
  bool     awready = false;
  bool     wready  = false;
  bool     bvalid  = false;
  uint32_t bid     = 0;
  uint32_t bresp   = 0;
  bool     arready = false;
  bool     rvalid  = false;
  uint32_t rid     = 0;
  uint8_t  rdata[kBeatBytes]{};
  uint32_t rresp   = 0;
  bool     rlast   = false;
};

struct MemoryConfig {
  uint64_t seed            = 1;
  int      latency_min     = 20;
  int      latency_max     = 300;
  int      colocated_latency = 0;  // co-located reads, cycles from AR; 0 for the above
  int      ready_percent   = 70;   // chance of each ready per cycle
  int      valid_percent   = 85;   // chance of R and B valid per cycle
  bool     reorder         = true; // out of order across IDs
  int      max_reads       = 32;   // outstanding read bursts
  int      max_writes      = 64;   // sanity bound, above the 36 the ID rules allow
  // Stall aimed at one channel, in windows of stall_length cycles every
  // stall_period cycles: w-spill (W ready low under spill write data), b (no
  // B response), r (no R burst starts), ref-slots (reference fills held, so
  // they take every read slot)
  std::string stall;
  int         stall_period = 6000;
  int         stall_length = 2500;
};

constexpr uint32_t kSpillIdFirst = 0x18;
constexpr uint32_t kSpillIdLast  = 0x1F;
constexpr uint32_t kRefIdFirst   = 0x20;

// Deblocking store: its 17-beat records take a 512-byte slot as two bursts
constexpr uint32_t kSpillLongId   = kSpillIdFirst + 3;
constexpr uint64_t kSpillLongSlot = 512;

// One access as the address checker sees it: a whole read burst, or one
// write beat with its strobes
struct Access {
  bool     write = false;
  uint32_t id    = 0;
  uint64_t addr  = 0;
  uint32_t beats = 1;
  uint32_t strb  = 0;
};

using AccessCheck = std::function<std::string(const Access &)>;

struct ErrorRange {
  uint64_t base  = 0;
  uint64_t size  = 0;
  bool     read  = true;
  bool     write = true;
  uint32_t resp  = 2;  // SLVERR
};

class AxiMemory {
 public:
  explicit AxiMemory(const MemoryConfig &config);

  // Contents, 4 KB pages allocated on first touch
  void    write_bytes(uint64_t addr, const uint8_t *data, size_t size);
  void    read_bytes(uint64_t addr, uint8_t *data, size_t size) const;
  void    fill(uint64_t addr, size_t size, uint8_t value);
  uint8_t byte(uint64_t addr) const;

  // Abandons every transaction (interface reset)
  void reset();

  // The write-back ID rotation starts again after a soft reset
  void restart_writeback_ids() { last_writeback_id_ = -1; }

  // Cycle: drive() before the edge, sample() with the manager outputs,
  // clock() after the edge
  void drive(AxiPorts &ports);
  void sample(const AxiPorts &ports, bool in_reset, bool check_reset);
  void clock();

  void set_config(const MemoryConfig &config) { config_ = config; }
  const MemoryConfig &config() const { return config_; }

  AccessCheck             check;
  // Every AR and AW handshake, with the whole burst
  AccessCheck             check_handshake;
  std::vector<ErrorRange> error_ranges;
  // Response of a burst outside every error range, asked when AR or AW is
  // accepted: 0 for OKAY, 2 for SLVERR, 3 for DECERR
  std::function<uint32_t(bool write, uint32_t id, uint64_t addr, uint32_t beats)> respond;
  std::function<void(uint32_t id, uint64_t addr)> on_write_address;
  std::function<void(uint32_t id, uint64_t addr)> on_write_response;
  // Called for every burst answered with SLVERR or DECERR, when it is accepted
  std::function<void(bool write, uint32_t id, uint64_t addr, uint32_t beats)> on_error_response;
  // Write beats of a burst answered with an error, whose data is dropped
  std::function<void(uint32_t id, uint64_t addr, const uint8_t *data, uint32_t strb)> on_dropped_beat;
  // A burst that respond answers with an error still carries the memory's
  // bytes (read) or lands its data (write), instead of zero data and a
  // dropped write
  bool keep_error_data = false;
  // A read burst answered with an error carries it on its first beat only,
  // and its other beats are OKAY with the memory's bytes
  bool error_first_beat = false;

  // Set from the cycle after a soft reset request: no new AR or AW
  bool forbid_new_requests = false;
  // RREADY and BREADY must be high in every cycle out of reset
  bool require_ready       = true;

  // Results
  std::vector<std::string> violations;
  uint64_t                 cycle            = 0;
  uint64_t                 read_beats[4]    = {0, 0, 0, 0};  // by ID class
  uint64_t                 write_beats[4]   = {0, 0, 0, 0};
  uint64_t                 error_responses  = 0;
  uint64_t                 reordered_reads  = 0;  // bursts returned ahead of an older one
  uint64_t                 reads_busy_sum   = 0;  // outstanding reads summed over cycles
  int                      reads_peak       = 0;
  uint64_t                 spill_read_beats  = 0;
  uint64_t                 spill_write_beats = 0;
  uint64_t                 col_read_beats    = 0;
  uint64_t                 col_write_beats   = 0;
  uint64_t                 stall_hits        = 0;  // cycles a stall held spill traffic back
  // First bursts of two-burst spill records: B response taken, last R beat taken
  uint64_t                 split_writes      = 0;
  uint64_t                 split_reads       = 0;

  void violation(const std::string &text);

  int  outstanding_reads() const { return reads_outstanding_; }
  int  outstanding_writes_in(uint32_t first_id, uint32_t last_id) const {
    int count = 0;
    for (const auto &entry : id_writes_)
      if (entry.first >= first_id && entry.first <= last_id) count += entry.second;
    return count;
  }
  int  outstanding_writes() const { return writes_outstanding_; }
  bool write_burst_open() const { return !writes_.empty() || w_in_burst_; }
  bool idle() const { return reads_outstanding_ == 0 && writes_outstanding_ == 0 && w_early_.empty(); }
  static int id_class(uint32_t id);

 private:
  struct ReadBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t sent  = 0;
    uint64_t ready = 0;
    uint32_t resp  = 0;
    bool     keep  = false;
  };
  struct WriteBurst {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint32_t received = 0;
    uint32_t resp     = 0;
    bool     keep     = false;
  };
  struct WriteResponse {
    uint32_t id;
    uint64_t addr;
    uint32_t beats;
    uint64_t ready;
    uint32_t resp;
  };
  struct Beat {
    uint8_t  data[kBeatBytes];
    uint32_t strb;
    bool     last;
  };

  uint32_t    error_resp(uint64_t addr, uint32_t beats, bool write) const;
  void        check_spill_read(uint32_t id, uint64_t addr, uint32_t beats);
  void        check_burst(bool write, uint32_t id, uint64_t addr, uint32_t len, uint32_t size,
                          uint32_t burst);
  int         latency();
  bool        chance(int percent);
  void        accept_beat(const Beat &beat);
  uint8_t    *page(uint64_t addr);

  MemoryConfig                                       config_;
  std::mt19937_64                                    random_;
  std::map<uint64_t, std::unique_ptr<uint8_t[]>>     pages_;

  std::map<uint32_t, std::deque<ReadBurst>>          reads_;
  std::deque<WriteBurst>                             writes_;  // AW order, awaiting data
  std::deque<Beat>                                   w_early_;
  std::map<uint32_t, std::deque<WriteResponse>>      responses_;
  bool        stall_window() const;
  bool        spill_id(uint32_t id) const { return id >= kSpillIdFirst && id <= kSpillIdLast; }
  int                                                reads_outstanding_  = 0;
  int                                                ref_reads_          = 0;
  int                                                writes_outstanding_ = 0;
  int                                                class_writes_[4]    = {0, 0, 0, 0};
  std::map<uint32_t, int>                            id_reads_;
  std::map<uint32_t, int>                            id_writes_;
  int                                                last_writeback_id_  = -1;
  bool                                               w_in_burst_         = false;

  // Channel state
  bool     r_active_ = false;
  uint32_t r_id_     = 0;
  bool     b_active_ = false;
  uint32_t b_id_     = 0;
  AxiPorts driven_;
  AxiPorts last_;
  bool     have_last_ = false;

  // Handshakes seen this cycle
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  AxiPorts sampled_;
};

}  // namespace harness
