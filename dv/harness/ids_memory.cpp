// ============================================================================
// ids_memory.cpp : AXI4 memory model with protocol and address checks
// ============================================================================
#include "ids_memory.h"

#include <algorithm>
#include <cstring>
#include <sstream>

namespace harness {

constexpr uint64_t kPageBytes    = 4096;
constexpr uint32_t kBurstIncr    = 1;
constexpr uint32_t kSizeBeat     = 4;
constexpr uint32_t kMaxBurstLen  = 15;
constexpr size_t   kViolationCap = 50;

AxiMemory::AxiMemory(const MemoryConfig &config) : config_(config), random_(config.seed) {}

int AxiMemory::id_class(uint32_t id) {
  if (id < 0x08) return 0;
  if (id < 0x10) return 1;
  if (id < 0x20) return 2;
  return 3;
}

// ----------------------------------------------------------------------------
// Contents
// ----------------------------------------------------------------------------
uint8_t *AxiMemory::page(uint64_t addr) {
  uint64_t key = addr / kPageBytes;
  auto     it  = pages_.find(key);
  if (it == pages_.end()) {
    std::unique_ptr<uint8_t[]> data(new uint8_t[kPageBytes]);
    std::memset(data.get(), 0, kPageBytes);
    it = pages_.emplace(key, std::move(data)).first;
  }
  return it->second.get();
}

uint8_t AxiMemory::byte(uint64_t addr) const {
  auto it = pages_.find(addr / kPageBytes);
  return it == pages_.end() ? 0 : it->second[addr % kPageBytes];
}

// Page by page, because frame buffers of a wide pitch run to megabytes
void AxiMemory::write_bytes(uint64_t addr, const uint8_t *data, size_t size) {
  while (size) {
    size_t part = std::min<size_t>(size, kPageBytes - addr % kPageBytes);
    std::memcpy(page(addr) + addr % kPageBytes, data, part);
    addr += part;
    data += part;
    size -= part;
  }
}

void AxiMemory::read_bytes(uint64_t addr, uint8_t *data, size_t size) const {
  while (size) {
    size_t part = std::min<size_t>(size, kPageBytes - addr % kPageBytes);
    auto   it   = pages_.find(addr / kPageBytes);
    if (it == pages_.end()) std::memset(data, 0, part);
    else std::memcpy(data, it->second.get() + addr % kPageBytes, part);
    addr += part;
    data += part;
    size -= part;
  }
}

void AxiMemory::fill(uint64_t addr, size_t size, uint8_t value) {
  while (size) {
    size_t part = std::min<size_t>(size, kPageBytes - addr % kPageBytes);
    std::memset(page(addr) + addr % kPageBytes, value, part);
    addr += part;
    size -= part;
  }
}

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
void AxiMemory::violation(const std::string &text) {
  if (violations.size() < kViolationCap) {
    std::ostringstream line;
    line << "cycle " << cycle << ": " << text;
    violations.push_back(line.str());
  }
}

bool AxiMemory::chance(int percent) {
  if (percent >= 100) return true;
  return int(random_() % 100) < percent;
}

bool AxiMemory::stall_window() const {
  if (config_.stall.empty() || config_.stall_period <= 0) return false;
  return int(cycle % uint64_t(config_.stall_period)) < config_.stall_length;
}

int AxiMemory::latency() {
  if (config_.latency_max <= config_.latency_min) return config_.latency_min;
  return config_.latency_min + int(random_() % uint64_t(config_.latency_max - config_.latency_min + 1));
}

uint32_t AxiMemory::error_resp(uint64_t addr, uint32_t beats, bool write) const {
  uint64_t end = addr + uint64_t(beats) * kBeatBytes;
  for (const ErrorRange &range : error_ranges) {
    if ((write ? range.write : range.read) && addr < range.base + range.size && end > range.base)
      return range.resp;
  }
  return 0;
}

void AxiMemory::check_burst(bool write, uint32_t id, uint64_t addr, uint32_t len, uint32_t size,
                            uint32_t burst) {
  std::ostringstream text;
  const char        *name = write ? "AW" : "AR";
  text << std::hex << name << " id 0x" << id << " addr 0x" << addr << std::dec << " len " << len;
  if (burst != kBurstIncr) violation(text.str() + ": burst type is not INCR");
  if (size != kSizeBeat) violation(text.str() + ": size is not 16 bytes");
  if (len > kMaxBurstLen) violation(text.str() + ": longer than 16 beats");
  if (addr % kBeatBytes) violation(text.str() + ": address not aligned to the beat");
  uint64_t bytes = uint64_t(len + 1) * kBeatBytes;
  if ((addr % kPageBytes) + bytes > kPageBytes) violation(text.str() + ": crosses a 4 KB boundary");
  if (bytes & (bytes - 1)) violation(text.str() + ": length is not 1, 2, 4, 8 or 16 beats");
  else if (addr % bytes) violation(text.str() + ": not aligned to its own size");
  if (id > 0x3F) violation(text.str() + ": ID above 0x3F");

  // Outstanding transactions per ID
  if (write) {
    bool writeback = (id >= 0x08 && id < 0x10);
    if (writeback) {
      if (class_writes_[1] >= 16) violation(text.str() + ": more than 16 write-back bursts outstanding");
      if (last_writeback_id_ >= 0 && int(id) != 0x08 + ((last_writeback_id_ - 0x08 + 1) % 8))
        violation(text.str() + ": write-back IDs not used in turn");
      last_writeback_id_ = int(id);
    } else if (id_writes_[id] > 0) {
      violation(text.str() + ": second write outstanding on one ID");
    }
  } else if (id_reads_[id] > 0) {
    violation(text.str() + ": second read outstanding on one ID");
  }

  Access access;
  access.write = write;
  access.id    = id;
  access.addr  = addr;
  access.beats = len + 1;
  access.strb  = 0xFFFF;
  if (check_handshake) {
    std::string result = check_handshake(access);
    if (!result.empty()) violation(text.str() + ": " + result);
  }

  // Reads are checked per burst, write beats with their strobes
  if (!check || write) return;
  std::string result = check(access);
  if (!result.empty()) violation(text.str() + ": " + result);
}

// ----------------------------------------------------------------------------
// Reset
// ----------------------------------------------------------------------------
void AxiMemory::reset() {
  reads_.clear();
  writes_.clear();
  w_early_.clear();
  responses_.clear();
  reads_outstanding_  = 0;
  ref_reads_          = 0;
  writes_outstanding_ = 0;
  r_active_           = false;
  b_active_           = false;
  have_last_          = false;
  w_in_burst_         = false;
  last_writeback_id_  = -1;
  id_reads_.clear();
  id_writes_.clear();
  for (int &count : class_writes_) count = 0;
  driven_             = AxiPorts();
}

// ----------------------------------------------------------------------------
// Drive
// ----------------------------------------------------------------------------
void AxiMemory::drive(AxiPorts &ports) {
  AxiPorts next = AxiPorts();

  next.awready = chance(config_.ready_percent);
  next.wready  = chance(config_.ready_percent);
  next.arready = chance(config_.ready_percent);

  bool window = stall_window();
  if (window && config_.stall == "w-spill" && !writes_.empty() && spill_id(writes_.front().id)) {
    next.wready = false;
    stall_hits++;
  }
  if (window && config_.stall == "ref-slots" && ref_reads_ >= config_.max_reads) stall_hits++;

  // Read data: hold an unaccepted beat, else pick a burst and a beat
  if (driven_.rvalid && !r_fire_) {
    std::memcpy(next.rdata, driven_.rdata, kBeatBytes);
    next.rvalid = true;
    next.rid    = driven_.rid;
    next.rresp  = driven_.rresp;
    next.rlast  = driven_.rlast;
  } else {
    if (!r_active_) {
      std::vector<uint32_t> ready_ids;
      uint32_t              oldest_id    = 0;
      uint64_t              oldest_ready = UINT64_MAX;
      for (auto &entry : reads_) {
        if (entry.second.empty() || entry.second.front().ready > cycle) continue;
        if (window && config_.stall == "r") {
          if (spill_id(entry.first)) stall_hits++;
          continue;
        }
        if (window && config_.stall == "ref-slots" && entry.first >= kRefIdFirst) continue;
        ready_ids.push_back(entry.first);
        if (entry.second.front().ready < oldest_ready) {
          oldest_ready = entry.second.front().ready;
          oldest_id    = entry.first;
        }
      }
      if (!ready_ids.empty()) {
        r_active_ = true;
        r_id_     = config_.reorder ? ready_ids[random_() % ready_ids.size()] : oldest_id;
        if (r_id_ != oldest_id) reordered_reads++;
      }
    }
    if (r_active_ && chance(config_.valid_percent)) {
      const ReadBurst &burst = reads_[r_id_].front();
      bool             clean = error_first_beat && burst.sent > 0;
      next.rvalid            = true;
      next.rid               = burst.id;
      next.rresp             = clean ? 0 : burst.resp;
      next.rlast             = (burst.sent + 1 == burst.beats);
      if (burst.resp == 0 || burst.keep || clean)
        read_bytes(burst.addr + uint64_t(burst.sent) * kBeatBytes, next.rdata, kBeatBytes);
    }
  }

  // Write responses
  if (driven_.bvalid && !b_fire_) {
    next.bvalid = true;
    next.bid    = driven_.bid;
    next.bresp  = driven_.bresp;
  } else {
    if (!b_active_) {
      std::vector<uint32_t> ready_ids;
      for (auto &entry : responses_) {
        if (entry.second.empty() || entry.second.front().ready > cycle) continue;
        if (window && config_.stall == "b") {
          if (spill_id(entry.first)) stall_hits++;
          continue;
        }
        ready_ids.push_back(entry.first);
      }
      if (!ready_ids.empty()) {
        b_active_ = true;
        b_id_     = config_.reorder ? ready_ids[random_() % ready_ids.size()] : ready_ids.front();
      }
    }
    if (b_active_ && chance(config_.valid_percent)) {
      next.bvalid = true;
      next.bid    = b_id_;
      next.bresp  = responses_[b_id_].front().resp;
    }
  }

  driven_         = next;
  ports.awready   = next.awready;
  ports.wready    = next.wready;
  ports.arready   = next.arready;
  ports.rvalid    = next.rvalid;
  ports.rid       = next.rid;
  ports.rresp     = next.rresp;
  ports.rlast     = next.rlast;
  std::memcpy(ports.rdata, next.rdata, kBeatBytes);
  ports.bvalid    = next.bvalid;
  ports.bid       = next.bid;
  ports.bresp     = next.bresp;
}

// ----------------------------------------------------------------------------
// Sample manager outputs
// ----------------------------------------------------------------------------
void AxiMemory::sample(const AxiPorts &ports, bool in_reset, bool check_reset) {
  sampled_ = ports;
  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;

  if (in_reset) {
    if (check_reset && (ports.awvalid || ports.wvalid || ports.arvalid || ports.rready || ports.bready))
      violation("a valid or ready is driven during reset");
    have_last_ = false;
    return;
  }

  if (require_ready && (!ports.rready || !ports.bready))
    violation("RREADY or BREADY low out of reset");

  // No new request after a soft reset request
  if (forbid_new_requests) {
    bool ar_pending = have_last_ && last_.arvalid && !last_.arready;
    bool aw_pending = have_last_ && last_.awvalid && !last_.awready;
    std::ostringstream text;
    if (ports.arvalid && !ar_pending) {
      text << std::hex << "new AR after the soft reset request, id 0x" << ports.arid;
      violation(text.str());
    }
    if (ports.awvalid && !aw_pending) {
      text << std::hex << "new AW after the soft reset request, id 0x" << ports.awid;
      violation(text.str());
    }
  }

  // W beats of a burst come without gaps
  if (w_in_burst_ && !ports.wvalid) violation("gap in WVALID inside a write burst");

  // Valid stays asserted with a stable payload until accepted
  if (have_last_) {
    if (last_.arvalid && !last_.arready) {
      if (!ports.arvalid || ports.arid != last_.arid || ports.araddr != last_.araddr ||
          ports.arlen != last_.arlen)
        violation("AR changed or dropped before it was accepted");
    }
    if (last_.awvalid && !last_.awready) {
      if (!ports.awvalid || ports.awid != last_.awid || ports.awaddr != last_.awaddr ||
          ports.awlen != last_.awlen)
        violation("AW changed or dropped before it was accepted");
    }
    if (last_.wvalid && !last_.wready) {
      if (!ports.wvalid || ports.wstrb != last_.wstrb || ports.wlast != last_.wlast ||
          std::memcmp(ports.wdata, last_.wdata, kBeatBytes) != 0)
        violation("W changed or dropped before it was accepted");
    }
  }

  ar_fire_ = ports.arvalid && driven_.arready;
  aw_fire_ = ports.awvalid && driven_.awready;
  w_fire_  = ports.wvalid && driven_.wready;
  r_fire_  = driven_.rvalid && ports.rready;
  b_fire_  = driven_.bvalid && ports.bready;

  if (w_fire_) w_in_burst_ = !ports.wlast;

  last_         = ports;
  last_.arready = driven_.arready;
  last_.awready = driven_.awready;
  last_.wready  = driven_.wready;
  have_last_    = true;
}

// ----------------------------------------------------------------------------
// Clock
// ----------------------------------------------------------------------------
void AxiMemory::accept_beat(const Beat &beat) {
  WriteBurst &burst = writes_.front();
  uint64_t    addr  = burst.addr + uint64_t(burst.received) * kBeatBytes;
  bool        last  = (burst.received + 1 == burst.beats);

  if (beat.last != last) {
    std::ostringstream text;
    text << std::hex << "W to 0x" << addr << std::dec << ": WLAST " << beat.last << " on beat "
         << burst.received << " of " << burst.beats;
    violation(text.str());
  }

  bool allowed = true;
  if (check) {
    Access access;
    access.write       = true;
    access.id          = burst.id;
    access.addr        = addr;
    access.beats       = 1;
    access.strb        = beat.strb;
    std::string result = check(access);
    if (!result.empty()) {
      std::ostringstream text;
      text << std::hex << "W id 0x" << burst.id << " addr 0x" << addr << " strb 0x" << beat.strb
           << std::dec << ": " << result;
      violation(text.str());
      allowed = false;
    }
  }
  if (allowed && (burst.resp == 0 || burst.keep)) {
    for (int i = 0; i < kBeatBytes; ++i)
      if ((beat.strb >> i) & 1) page(addr + i)[(addr + i) % kPageBytes] = beat.data[i];
  } else if (allowed && on_dropped_beat) {
    on_dropped_beat(burst.id, addr, beat.data, beat.strb);
  }
  write_beats[id_class(burst.id)]++;
  if (spill_id(burst.id)) spill_write_beats++;
  else if (id_class(burst.id) == 2) col_write_beats++;

  burst.received++;
  if (burst.received == burst.beats) {
    WriteResponse response;
    response.id    = burst.id;
    response.addr  = burst.addr;
    response.beats = burst.beats;
    response.ready = cycle + latency();
    response.resp  = burst.resp;
    responses_[burst.id].push_back(response);
    writes_.pop_front();
  }
}

// No spill read may meet a spill write of its bytes in flight: the read
// waits for the B response of the write it reads (Interface Specification,
// section 8.4, rule 3), and a row's record is written only after the record
// of the row above has been read
void AxiMemory::check_spill_read(uint32_t id, uint64_t addr, uint32_t beats) {
  uint64_t end     = addr + uint64_t(beats) * kBeatBytes;
  auto     overlap = [&](uint32_t write_id, uint64_t base, uint32_t count) {
    return spill_id(write_id) && base < end && base + uint64_t(count) * kBeatBytes > addr;
  };
  bool open = false;
  for (const WriteBurst &burst : writes_) open |= overlap(burst.id, burst.addr, burst.beats);
  for (const auto &entry : responses_)
    for (const WriteResponse &response : entry.second)
      open |= overlap(response.id, response.addr, response.beats);
  if (!open) return;
  std::ostringstream text;
  text << std::hex << "spill AR id 0x" << id << " addr 0x" << addr
       << " while a spill write to its bytes is in flight";
  violation(text.str());
}

void AxiMemory::clock() {
  if (ar_fire_) {
    check_burst(false, sampled_.arid, sampled_.araddr, sampled_.arlen, sampled_.arsize,
                sampled_.arburst);
    ReadBurst burst;
    burst.id    = sampled_.arid;
    burst.addr  = sampled_.araddr;
    burst.beats = sampled_.arlen + 1;
    bool colocated = burst.id >= 0x10 && burst.id < kSpillIdFirst;
    burst.ready = cycle + (colocated && config_.colocated_latency > 0 ? config_.colocated_latency
                                                                      : latency());
    burst.resp  = error_resp(burst.addr, burst.beats, false);
    if (!burst.resp && respond) {
      burst.resp = respond(false, burst.id, burst.addr, burst.beats);
      burst.keep = keep_error_data;
    }
    if (burst.resp) {
      error_responses++;
      if (on_error_response) on_error_response(false, burst.id, burst.addr, burst.beats);
    }
    reads_[burst.id].push_back(burst);
    reads_outstanding_++;
    if (burst.id >= kRefIdFirst) ref_reads_++;
    id_reads_[burst.id]++;
    if (reads_outstanding_ > config_.max_reads) {
      std::ostringstream text;
      text << reads_outstanding_ << " reads outstanding, above the limit of " << config_.max_reads;
      violation(text.str());
    }
  }

  if (r_fire_) {
    ReadBurst &burst = reads_[r_id_].front();
    read_beats[id_class(burst.id)]++;
    if (spill_id(burst.id)) spill_read_beats++;
    else if (id_class(burst.id) == 2) col_read_beats++;
    burst.sent++;
    if (burst.sent == burst.beats) {
      if (burst.id == kSpillLongId && burst.addr % kSpillLongSlot == 0) split_reads++;
      if (burst.id >= kRefIdFirst) ref_reads_--;
      reads_[r_id_].pop_front();
      reads_outstanding_--;
      id_reads_[r_id_]--;
      r_active_ = false;
    }
  }

  if (aw_fire_) {
    check_burst(true, sampled_.awid, sampled_.awaddr, sampled_.awlen, sampled_.awsize,
                sampled_.awburst);
    WriteBurst burst;
    burst.id    = sampled_.awid;
    burst.addr  = sampled_.awaddr;
    burst.beats = sampled_.awlen + 1;
    burst.resp  = error_resp(burst.addr, burst.beats, true);
    if (!burst.resp && respond) {
      burst.resp = respond(true, burst.id, burst.addr, burst.beats);
      burst.keep = keep_error_data;
    }
    if (burst.resp) {
      error_responses++;
      if (on_error_response) on_error_response(true, burst.id, burst.addr, burst.beats);
    }
    writes_.push_back(burst);
    writes_outstanding_++;
    id_writes_[burst.id]++;
    class_writes_[id_class(burst.id)]++;
    if (on_write_address) on_write_address(burst.id, burst.addr);
    if (writes_outstanding_ > config_.max_writes) violation("too many writes outstanding");
  }

  if (w_fire_) {
    Beat beat;
    std::memcpy(beat.data, sampled_.wdata, kBeatBytes);
    beat.strb = sampled_.wstrb;
    beat.last = sampled_.wlast;
    w_early_.push_back(beat);
  }
  while (!w_early_.empty() && !writes_.empty()) {
    accept_beat(w_early_.front());
    w_early_.pop_front();
  }

  if (b_fire_) {
    WriteResponse response = responses_[b_id_].front();
    responses_[b_id_].pop_front();
    writes_outstanding_--;
    id_writes_[response.id]--;
    class_writes_[id_class(response.id)]--;
    b_active_ = false;
    if (response.id == kSpillLongId && response.addr % kSpillLongSlot == 0) split_writes++;
    if (on_write_response) on_write_response(response.id, response.addr);
  }

  // After this cycle's B response, which may meet the read
  if (ar_fire_ && spill_id(sampled_.arid))
    check_spill_read(sampled_.arid, sampled_.araddr, sampled_.arlen + 1);

  reads_busy_sum += uint64_t(reads_outstanding_);
  if (reads_outstanding_ > reads_peak) reads_peak = reads_outstanding_;
  cycle++;
}

}  // namespace harness
