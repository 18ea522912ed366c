// ============================================================================
// ids_host.cpp : host driver, stream set-up and decode flow
// ============================================================================
#include "ids_host.h"

#include <algorithm>
#include <cstdarg>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

#include "ids_regs.h"

namespace harness {

constexpr uint64_t kMemoryBase    = 0x1234000000ull;  // above 4 GB, inside 40 bits
constexpr uint32_t kDpbTableBytes = IDS_NUM_SLOTS * IDS_DPB_SLOT_BYTES;
constexpr uint32_t kSpillPerMbCol = 2048;
constexpr int      kResetCycles   = 10;

static std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
static std::string format(const char *pattern, ...) {
  char    text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

static void put32(std::vector<uint8_t> &block, size_t offset, uint32_t value) {
  for (int i = 0; i < 4; ++i) block[offset + i] = uint8_t(value >> (8 * i));
}

static void put64(std::vector<uint8_t> &block, size_t offset, uint64_t value) {
  for (int i = 0; i < 8; ++i) block[offset + i] = uint8_t(value >> (8 * i));
}

// Bytes of a slice NAL unit, from its start code, up to the end of
// dec_ref_pic_marking, emulation prevention bytes included
static size_t slice_header_bytes(const std::vector<uint8_t> &stream, const NalUnit &nal,
                                 size_t bits) {
  size_t at = nal.start;
  while (at < nal.end && stream[at] == 0) ++at;
  at += 2;
  size_t wanted = (bits + 7) / 8, kept = 0;
  int    zeros  = 0;
  while (at < nal.end && kept < wanted) {
    uint8_t byte = stream[at++];
    if (zeros >= 2 && byte == 3) {
      zeros = 0;
      continue;
    }
    kept++;
    zeros = byte == 0 ? zeros + 1 : 0;
  }
  return at - nal.start;
}

Host::Host(Bench &bench, const HostOptions &options)
    : bench_(bench),
      report_(bench.report),
      options_(options),
      random_(options.seed * 7919 + 17),
      inject_random_(options.seed * 104729 + 3) {
  slot_owner_.fill(-1);
}

// ----------------------------------------------------------------------------
// Stream
// ----------------------------------------------------------------------------
bool Host::load_stream() {
  std::ifstream file(options_.stream_path, std::ios::binary);
  if (!file) {
    report_.fail("cannot open stream " + options_.stream_path);
    return false;
  }
  stream_.assign(std::istreambuf_iterator<char>(file), std::istreambuf_iterator<char>());

  // Access unit bounds (clause 7.4.1.2.3): an SEI, SPS, PPS, access unit
  // delimiter or type 14 to 18 after the last slice opens the next unit
  ParameterSets       sets;
  std::vector<size_t> unit_start, first_slice, last_slice;
  size_t              opener = SIZE_MAX;
  for (const NalUnit &nal : split_nal_units(stream_)) {
    std::string error;
    bool        opens = nal.type == NAL_SEI || nal.type == NAL_SPS || nal.type == NAL_PPS ||
                 nal.type == NAL_AUD || (nal.type >= 14 && nal.type <= 18);
    if (opens && opener == SIZE_MAX) opener = nal.start;
    if (nal.type == NAL_SPS) {
      error = parse_sps(nal, sets);
    } else if (nal.type == NAL_PPS) {
      error = parse_pps(nal, sets);
    } else if (nal.type == NAL_SLICE || nal.type == NAL_IDR) {
      SliceHeader header;
      error = parse_slice_header(nal, sets, header);
      if (error.empty()) {
        bool starts = options_.picture_by_header && !pictures_.empty()
                          ? starts_new_picture(header, pictures_.back().slices.back())
                          : header.first_mb == 0;
        if (starts || pictures_.empty()) {
          CodedPicture picture;
          picture.pps        = sets.pps[header.pps_id];
          picture.sps        = sets.sps[picture.pps.sps_id];
          picture.header_end = slice_header_bytes(stream_, nal, header.header_bits);
          pictures_.push_back(picture);
          unit_start.push_back(pictures_.size() == 1 ? 0 : std::min(opener, nal.start));
          first_slice.push_back(nal.start);
          last_slice.push_back(nal.start);
        }
        CodedPicture &picture = pictures_.back();
        last_slice.back()     = nal.start;
        opener                = SIZE_MAX;
        picture.last_slice    = picture.bytes.size();
        picture.bytes.insert(picture.bytes.end(), stream_.begin() + nal.start,
                             stream_.begin() + nal.end);
        picture.slices.push_back(header);
        if (header.slice_type == 1) picture.type = 'B';
        if (header.slice_type == 0 && picture.type == 'I') picture.type = 'P';
      }
    }
    if (!error.empty()) {
      report_.fail("host parse of " + options_.stream_path + ": " + error);
      return false;
    }
  }
  if (pictures_.empty()) {
    report_.fail("stream holds no picture");
    return false;
  }

  // Each picture takes its access unit's bytes unchanged, the last one up to
  // the end of the file
  if (options_.access_units) {
    size_t slice_bytes = 0;
    for (size_t p = 0; p < pictures_.size(); ++p) {
      size_t        end     = p + 1 < pictures_.size() ? unit_start[p + 1] : stream_.size();
      CodedPicture &picture = pictures_[p];
      slice_bytes += picture.bytes.size();
      picture.bytes.assign(stream_.begin() + unit_start[p], stream_.begin() + end);
      picture.header_end += first_slice[p] - unit_start[p];
      picture.last_slice = last_slice[p] - unit_start[p];
    }
    report_.info(format("access units: %zu stream bytes, %zu of them outside slice NAL units",
                        stream_.size(), stream_.size() - slice_bytes));
  }
  if (options_.max_pictures > 0 && int(pictures_.size()) > options_.max_pictures)
    pictures_.resize(options_.max_pictures);
  if (options_.empty_picture >= 0) {
    if (options_.empty_picture >= int(pictures_.size())) {
      report_.fail(format("--empty-slice-data %d: the stream has %zu pictures",
                          options_.empty_picture, pictures_.size()));
      return false;
    }
    if (!empty_slice_data(pictures_[size_t(options_.empty_picture)])) return false;
  }
  if (options_.truncate_picture >= 0 && options_.truncate_picture < int(pictures_.size())) {
    CodedPicture &picture = pictures_[size_t(options_.truncate_picture)];
    size_t        length  = picture.bytes.size() - picture.last_slice;
    picture.bytes.resize(picture.last_slice + length * size_t(options_.truncate_percent) / 100);
    report_.info(format("picture %d: last slice cut from %zu to %zu bytes", options_.truncate_picture,
                        length, picture.bytes.size() - picture.last_slice));
  }

  const Sps &sps = pictures_[0].sps;
  if (sps.chroma_format_idc != 1 || sps.bit_depth_luma != 8 || sps.bit_depth_chroma != 8) {
    report_.fail(format("stream is not 8-bit 4:2:0 (chroma_format_idc %d, bit depths %d and %d)",
                        sps.chroma_format_idc, sps.bit_depth_luma, sps.bit_depth_chroma));
    return false;
  }
  width_mbs_     = sps.width_mbs;
  height_mbs_    = sps.height_mbs();
  for (const CodedPicture &picture : pictures_) {
    if (picture.sps.width_mbs != width_mbs_ || picture.sps.height_mbs() != height_mbs_) {
      report_.fail("picture size changes inside the stream, which the harness does not handle");
      return false;
    }
    for (const SliceHeader &slice : picture.slices) {
      if (slice.field_pic) {
        report_.fail("field pictures are outside the block's scope");
        return false;
      }
    }
  }
  if (!pictures_[0].slices[0].idr && !options_.allow_errors) {
    report_.fail("stream does not start with an IDR picture");
    return false;
  }

  // PITCH is a 16-bit field, a multiple of 64 and at least 16 x WIDTH_MBS
  pitch_ = uint32_t((width_mbs_ * 16 + 63) / 64 * 64);
  if (options_.pitch == "pow2") {
    pitch_ = 64;
    while (pitch_ < uint32_t(width_mbs_ * 16)) pitch_ *= 2;
  } else if (options_.pitch != "fit") {
    char         *end   = nullptr;
    unsigned long value = std::strtoul(options_.pitch.c_str(), &end, 0);
    if (options_.pitch.empty() || *end != '\0' || value > 0xFFFF || value % 64 ||
        value < uint64_t(width_mbs_) * 16) {
      report_.fail(format("pitch %s is not a multiple of 64 from 16 x WIDTH_MBS (%d) to 65472",
                          options_.pitch.c_str(), width_mbs_ * 16));
      return false;
    }
    pitch_ = uint32_t(value);
  }

  if (!options_.golden_path.empty()) {
    golden_ = std::fopen(options_.golden_path.c_str(), "rb");
    if (!golden_) {
      report_.fail("cannot open golden output " + options_.golden_path);
      return false;
    }
  }
  if (!options_.dump_path.empty()) dump_ = std::fopen(options_.dump_path.c_str(), "wb");
  load_mb_types();
  if (!load_model_status()) return false;

  size_t largest = 0;
  for (const CodedPicture &picture : pictures_) largest = std::max(largest, picture.bytes.size());
  stream_area_size_ = (largest + 64 + 255) / 256 * 256;

  report_.info(format("stream: %zu pictures, %dx%d MBs, pitch %u, %s, POC type %d, %d ref frames",
                      pictures_.size(), width_mbs_, height_mbs_, pitch_,
                      sps.frame_mbs_only ? "frames" : "MBAFF", sps.poc_type,
                      sps.max_num_ref_frames));
  return true;
}

// Each slice NAL unit keeps its header and ends there: CAVLC puts the
// rbsp_stop_one_bit right after the header, CABAC after the alignment ones
bool Host::empty_slice_data(CodedPicture &picture) {
  std::vector<NalUnit> units = split_nal_units(picture.bytes);
  if (units.size() != picture.slices.size()) {
    report_.fail(format("empty slice data: %zu NAL units for %zu slices", units.size(),
                        picture.slices.size()));
    return false;
  }
  bool                 cabac = picture.pps.entropy_coding_mode;
  std::vector<uint8_t> bytes;
  for (size_t n = 0; n < units.size(); ++n) {
    const NalUnit     &nal    = units[n];
    const SliceHeader &header = picture.slices[n];
    if (header.data_bits == 0) {
      report_.fail(format("empty slice data: slice %zu has a truncated header", n));
      return false;
    }

    // RBSP: header bits, alignment ones (CABAC), stop bit, zero bits
    std::vector<bool> bits;
    for (size_t k = 0; k < header.data_bits; ++k)
      bits.push_back(nal.rbsp[k / 8] >> (7 - k % 8) & 1);
    while (cabac && bits.size() % 8) bits.push_back(true);
    bits.push_back(true);
    while (bits.size() % 8) bits.push_back(false);
    std::vector<uint8_t> rbsp(bits.size() / 8, 0);
    for (size_t k = 0; k < bits.size(); ++k)
      if (bits[k]) rbsp[k / 8] |= uint8_t(0x80 >> (k % 8));

    // Start code, NAL header byte, emulation prevention
    if (n + 1 == units.size()) picture.last_slice = bytes.size();
    bytes.insert(bytes.end(), {0, 0, 0, 1});
    bytes.push_back(uint8_t(nal.ref_idc << 5 | nal.type));
    int zeros = 0;
    for (uint8_t byte : rbsp) {
      if (zeros >= 2 && byte <= 3) {
        bytes.push_back(3);
        zeros = 0;
      }
      bytes.push_back(byte);
      zeros = byte == 0 ? zeros + 1 : 0;
    }
  }
  size_t old_size    = picture.bytes.size();
  picture.bytes      = bytes;
  picture.header_end = slice_header_bytes(bytes, split_nal_units(bytes)[0],
                                          picture.slices[0].header_bits);
  report_.info(format("empty slice data: %zu slices, %zu stream bytes cut to %zu", units.size(),
                      old_size, bytes.size()));
  return true;
}

// ----------------------------------------------------------------------------
// Memory layout
// ----------------------------------------------------------------------------
uint64_t Host::allocate(uint64_t size, uint64_t align) {
  uint64_t gap = (random_() % 16) * 64;
  uint64_t addr = (next_addr_ + gap + align - 1) / align * align;
  next_addr_    = addr + size;
  return addr;
}

void Host::reset_host_state(bool queue_cleared) {
  if (next_addr_ == 0) {
    next_addr_ = kMemoryBase;
    ring_base_ = allocate(4 * IDS_DESC_BYTES, 256);
  }
  for (int entry = 0; entry < 4; ++entry) {
    param_addr_[entry]  = allocate(IDS_PARAM_BYTES, 64);
    dpb_addr_[entry]    = allocate(kDpbTableBytes, 64);
    status_addr_[entry] = allocate(IDS_STATUS_RECORD_BYTES, 256);
    stream_area_[entry] = allocate(stream_area_size_, 64);
  }
  spill_base_ = allocate(uint64_t(kSpillPerMbCol) * width_mbs_, 4096);

  dpb_.clear();
  dpb_.configure(pictures_[0].sps);
  buffers_.clear();
  free_order_.clear();
  int      count       = dpb_.size + 1 + options_.queue_depth;
  uint64_t luma_size   = uint64_t(pitch_) * height_mbs_ * 16;
  uint64_t motion_size = uint64_t(IDS_COL_RECORD_BYTES) * width_mbs_ * height_mbs_;
  for (int i = 0; i < count; ++i) {
    FrameBuffer buffer;
    buffer.luma   = allocate(luma_size, 64);
    buffer.chroma = allocate(luma_size / 2, 64);
    buffer.motion = allocate(motion_size, 256);
    for (uint64_t offset = 0; offset < luma_size; offset += 4096) {
      uint8_t poison[4096];
      for (uint8_t &byte : poison) byte = uint8_t(random_());
      uint64_t size = std::min<uint64_t>(4096, luma_size - offset);
      bench_.memory.write_bytes(buffer.luma + offset, poison, size);
      if (offset < luma_size / 2)
        bench_.memory.write_bytes(buffer.chroma + offset, poison, std::min<uint64_t>(size, luma_size / 2 - offset));
    }
    bench_.memory.fill(buffer.motion, motion_size, 0xA5);
    buffers_.push_back(buffer);
    free_order_.push_back(i);
  }

  slot_owner_.fill(-1);
  jobs_.clear();
  pending_outputs_.clear();
  if (queue_cleared) {
    tail_ = 0;
    head_ = 0;
  }
  queue_base_    = tail_;
  first_open_    = 0;
  outputs_done_  = 0;
  records_       = 0;
  decoded_mbs_   = 0;
  ref_beats_pb_  = 0;
  axi_events_    = 0;
  status_error_events_ = 0;
  set_up_error_bursts_.clear();
  bench_.memory.error_ranges.clear();
  if (golden_) std::fseek(golden_, 0, SEEK_SET);
}

// ----------------------------------------------------------------------------
// Block set-up
// ----------------------------------------------------------------------------
void Host::configure_block() {
  bool error = false;
  bench_.apb_write(IDS_QUEUE_BASE_LO, uint32_t(ring_base_) & IDS_QUEUE_BASE_LO_MASK, 0xF, &error);
  if (error) report_.fail("QUEUE_BASE_LO write refused with an empty, idle queue");
  bench_.apb_write(IDS_QUEUE_BASE_HI, uint32_t(ring_base_ >> 32) & IDS_QUEUE_BASE_HI_MASK, 0xF, &error);
  if (error) report_.fail("QUEUE_BASE_HI write refused with an empty, idle queue");
  bench_.apb_write(IDS_IRQ_ENABLE, IDS_IRQ_PIC_DONE | IDS_IRQ_PIC_ERROR | IDS_IRQ_DESC_ERROR |
                                       IDS_IRQ_SOFT_RESET_DONE);
  bench_.apb_write(IDS_CTRL, IDS_CTRL_ENABLE);

  uint32_t base_lo = bench_.apb_read(IDS_QUEUE_BASE_LO);
  uint32_t base_hi = bench_.apb_read(IDS_QUEUE_BASE_HI);
  if (base_lo != (uint32_t(ring_base_) & IDS_QUEUE_BASE_LO_MASK) ||
      base_hi != (uint32_t(ring_base_ >> 32) & IDS_QUEUE_BASE_HI_MASK))
    report_.fail(format("QUEUE_BASE reads 0x%02x_%08x, written 0x%010llx", base_hi, base_lo,
                        (unsigned long long)ring_base_));
}

// Called right after the hardware reset: the first access falls in the
// first cycle out of reset
void Host::check_after_hardware_reset() {
  Bench  &bench  = bench_;
  Report &report = report_;
  uint32_t id = bench.apb_read(IDS_ID);
  if (id != IDS_ID_VALUE)
    report.fail(format("ID read in the first cycle after reset returned 0x%08x, expected 0x%08x", id,
                       IDS_ID_VALUE));

  uint32_t build      = bench.apb_read(IDS_BUILD);
  uint32_t small      = bench.small ? 1 : 0;
  uint32_t max_width  = bench.small ? 128 : 256;
  uint32_t cache_kb   = bench.small ? 8 : 32;
  uint32_t bins       = bench.small ? 1 : 2;
  uint32_t max_reads  = bench.small ? 8 : 32;
  if ((build & IDS_BUILD_SMALL) != small || IDS_BUILD_MAX_WIDTH_MBS(build) != max_width ||
      IDS_BUILD_CACHE_KB(build) != cache_kb || IDS_BUILD_BINS(build) != bins ||
      IDS_BUILD_MAX_READS(build) != max_reads)
    report.fail(format("BUILD reads 0x%08x, expected SMALL %u, MAX_WIDTH_MBS %u, CACHE_KB %u, "
                       "BINS %u, MAX_READS %u",
                       build, small, max_width, cache_kb, bins, max_reads));

  uint32_t status = bench.apb_read(IDS_STATUS);
  uint32_t head   = bench.apb_read(IDS_QUEUE_HEAD);
  uint32_t tail   = bench.apb_read(IDS_QUEUE_TAIL);
  uint32_t ctrl   = bench.apb_read(IDS_CTRL);
  uint32_t irq    = bench.apb_read(IDS_IRQ_STATUS);
  if (status != IDS_STATUS_QUEUE_EMPTY || head || tail || ctrl || irq)
    report.fail(format("after reset STATUS 0x%08x, QUEUE_HEAD %u, QUEUE_TAIL %u, CTRL 0x%x, "
                       "IRQ_STATUS 0x%x, expected 0x8, 0, 0, 0, 0",
                       status, head, tail, ctrl, irq));
}

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
int Host::run() {
  bench_.memory.check = [this](const Access &access) { return check_access(access); };
  bench_.memory.check_handshake = [this](const Access &access) { return check_ownership(access); };
  bench_.memory.on_write_address = [this](uint32_t id, uint64_t addr) { on_write_address(id, addr); };
  bench_.memory.on_write_response = [this](uint32_t id, uint64_t addr) { on_write_response(id, addr); };
  bench_.memory.on_error_response = [this](bool write, uint32_t id, uint64_t addr, uint32_t beats) {
    on_error_response(write, id, addr, beats);
  };
  bench_.memory.on_dropped_beat = [this](uint32_t id, uint64_t addr, const uint8_t *data,
                                         uint32_t strb) { on_dropped_beat(id, addr, data, strb); };
  if (!options_.inject_traffic.empty())
    bench_.memory.respond = [this](bool write, uint32_t id, uint64_t addr, uint32_t beats) {
      return inject_response(write, id, addr, beats);
    };
  bench_.memory.keep_error_data = options_.inject_data_kept;

  bool ok = true;
  run_expects_errors_ = options_.allow_errors;
  if (options_.scenario == "host-only") {
    host_only_ = true;
    reset_host_state(true);
    ok = run_decode(false) && final_checks();
    return ok && !report_.failed() ? 0 : 1;
  }

  bench_.apb_checks = options_.scenario == "registers";
  bench_.hardware_reset(kResetCycles);
  check_after_hardware_reset();
  if (options_.scenario == "registers") check_reset_values("after the first hardware reset");
  reset_host_state(true);
  configure_block();

  if (options_.scenario == "registers") {
    ok = run_registers() == 0;
  } else if (options_.scenario == "reject") {
    ok = run_reject() == 0;
  } else if (options_.scenario == "reset-hard" || options_.scenario == "reset-soft") {
    ok = reset_in_picture(options_.scenario == "reset-hard");
  } else if (options_.scenario == "decode") {
    bool decoded = run_decode(false);
    ok           = decoded && final_checks();
  } else {
    report_.fail("unknown scenario " + options_.scenario);
    ok = false;
  }
  print_metrics();
  return ok && !report_.failed() ? 0 : 1;
}

// ----------------------------------------------------------------------------
// Decode a whole stream
// ----------------------------------------------------------------------------
bool Host::run_decode(bool allow_reset) {
  int next = 0;
  while (true) {
    drain_outputs();
    while (next < int(pictures_.size()) && (tail_ - head_) < options_.queue_depth &&
           try_submit(next)) {
      ++next;
      drain_outputs();
    }

    bool all_done = next == int(pictures_.size()) && head_ == tail_;
    if (all_done) break;
    if (head_ == tail_) {
      report_.fail(format("no buffer free to submit picture %d with the queue empty", next));
      return false;
    }
    if (!wait_irq(allow_reset)) return false;
    if (allow_reset && reset_fired_) return true;
    service_irq();
    drain_outputs();
    if (report_.failures().size() > 200) return false;
  }

  dpb_.flush();
  for (const DpbPicture &picture : dpb_.outputs) {
    pending_outputs_.push_back(picture);
    buffers_[jobs_[picture.index].buffer].output_wait = true;
  }
  dpb_.outputs.clear();
  drain_outputs();
  if (allow_reset && !reset_fired_) report_.fail("the stream ended before the reset point");
  return true;
}

bool Host::try_submit(int index) {
  const CodedPicture &coded  = pictures_[index];
  const SliceHeader  &header = coded.slices[0];
  int                 job_index = int(jobs_.size());

  // A buffer that no DPB entry, pending output or unfinished job holds
  int buffer = -1;
  for (size_t n = 0; n < free_order_.size(); ++n) {
    const FrameBuffer &candidate = buffers_[free_order_[n]];
    bool busy = candidate.busy_until >= 0 && !jobs_[candidate.busy_until].done;
    if (!candidate.in_dpb && !candidate.output_wait && !busy) {
      buffer = free_order_[n];
      free_order_.erase(free_order_.begin() + n);
      break;
    }
  }
  if (buffer < 0) return false;

  // IDR flush, then the removals it caused
  dpb_.begin_picture(header);
  auto release = [this]() {
    for (const DpbPicture &gone : dpb_.removed) {
      slot_owner_[gone.slot] = -1;
      int owner              = jobs_[gone.index].buffer;
      buffers_[owner].in_dpb = false;
      free_order_.insert(options_.lifo_buffers ? free_order_.begin() : free_order_.end(), owner);
    }
    dpb_.removed.clear();
    for (const DpbPicture &picture : dpb_.outputs) {
      pending_outputs_.push_back(picture);
      buffers_[jobs_[picture.index].buffer].output_wait = true;
    }
    dpb_.outputs.clear();
  };
  release();

  Job job;
  job.picture    = index;
  job.ring_entry = (queue_base_ + int(jobs_.size())) % 4;
  job.tag        = 0x1000u + uint32_t(job_index);
  job.buffer     = buffer;
  job.width_mbs  = uint32_t(width_mbs_);
  job.height_mbs = uint32_t(height_mbs_);
  job.pitch      = pitch_;

  DpbPicture current;
  current.index = job_index;
  dpb_.compute_poc(coded.sps, header, current, job.poc_state);
  int slot = 0;
  while (slot < kSlotCount && slot_owner_[slot] >= 0) ++slot;
  if (slot == kSlotCount) {
    report_.fail("no DPB slot free, host bookkeeping error");
    return false;
  }
  current.slot = slot;
  job.cur_slot = uint32_t(slot);

  // DPB table as the current picture sees it
  for (const DpbPicture &picture : dpb_.pictures()) {
    SlotEntry        &entry  = job.table[picture.slot];
    const FrameBuffer &owner = buffers_[jobs_[picture.index].buffer];
    entry.flags = IDS_SLOT_VALID;
    if (picture.long_term) entry.flags |= IDS_SLOT_LONG_TERM;
    if (picture.reference()) entry.flags |= IDS_SLOT_REF_TOP | IDS_SLOT_REF_BOTTOM;
    entry.frame_num   = uint32_t(picture.long_term ? picture.long_term_frame_idx : picture.frame_num);
    entry.poc_top     = picture.top_poc;
    entry.poc_bottom  = picture.bottom_poc;
    entry.luma_base   = owner.luma;
    entry.chroma_base = owner.chroma;
    entry.motion_base = owner.motion;
    job.listed_buffers.push_back(jobs_[picture.index].buffer);
  }
  for (const DpbPicture &picture : dpb_.pictures())
    if (picture.reference() && buffers_[jobs_[picture.index].buffer].tainted) job.tainted = true;
  SlotEntry &own  = job.table[slot];
  own.flags       = (random_() & 1) ? IDS_SLOT_VALID : 0;
  own.luma_base   = buffers_[buffer].luma;
  own.chroma_base = buffers_[buffer].chroma;
  own.motion_base = buffers_[buffer].motion;
  job.listed_buffers.push_back(buffer);
  for (int listed : job.listed_buffers) buffers_[listed].busy_until = job_index;

  // Marking and output, as if the picture were decoded now
  std::string error = dpb_.finish_picture(header, current);
  if (!error.empty()) report_.fail(format("host DPB, picture %d: %s", index, error.c_str()));
  slot_owner_[slot]        = job_index;
  buffers_[buffer].in_dpb  = true;
  buffers_[buffer].tainted = job.tainted;
  if (takes_injection(index) && plan_injection(job, job_index)) buffers_[buffer].tainted = true;
  if (index == options_.empty_picture) {
    job.tainted              = true;
    job.empty_data           = true;
    job.expect_stream_error  = true;
    run_expects_errors_      = true;
    buffers_[buffer].tainted = true;
  }
  if (index == options_.truncate_picture) {
    job.tainted               = true;
    job.stream_errors_allowed = true;
    job.expect_stream_error   = true;
    run_expects_errors_       = true;
    buffers_[buffer].tainted  = true;
  }
  job.dpb_entry           = current;
  jobs_.push_back(job);
  release();

  // SLVERR on the deblocking spill record of column 1 in every row, so the
  // picture's own pixels are lost and the run must end with it
  if (index == options_.spill_write_error) {
    uint64_t stride = kSpillPerMbCol / 4;
    uint64_t half   = stride / 2;
    uint64_t slot   = spill_base_ + 3 * stride * uint64_t(width_mbs_) + stride;  // store 3, column 1
    uint64_t burst  = slot + (options_.spill_error_burst == 2 ? half : 0);
    jobs_.back().frame_unchecked = true;
    run_expects_errors_          = true;
    bench_.memory.error_ranges.push_back({burst, half, false, true, 2});
  }

  // SLVERR on one co-located write, which no later P picture reads
  if (index == options_.motion_write_error) {
    jobs_.back().cover_name     = "axi_write_error_flagged";
    run_expects_errors_         = true;
    bench_.memory.error_ranges.push_back({buffers_[buffer].motion, 16, false, true, 2});
  }

  if (host_only_) {
    jobs_.back().status_written = true;
    jobs_.back().done           = true;
    tail_++;
    head_++;
    first_open_++;
    return true;
  }
  write_job(jobs_.back());
  ring_doorbell(1);
  return true;
}

// ----------------------------------------------------------------------------
// Memory images of one job
// ----------------------------------------------------------------------------
void Host::write_job(Job &job) {
  AxiMemory &memory = bench_.memory;
  int        entry  = job.ring_entry;
  if (job.param_addr == 0) job.param_addr = param_addr_[entry];
  if (job.dpb_addr == 0) job.dpb_addr = dpb_addr_[entry];
  if (job.status_addr == 0) job.status_addr = status_addr_[entry];
  job.ring_addr  = ring_base_ + uint64_t(entry) * IDS_DESC_BYTES;
  job.spill_base = spill_base_ + job.spill_offset;

  // Byte stream at a random byte offset
  if (job.picture >= 0) {
    const CodedPicture &coded = pictures_[job.picture];
    job.stream_addr           = stream_area_[entry] + (random_() % 48);
    job.stream_len            = uint32_t(coded.bytes.size());
    memory.write_bytes(job.stream_addr, coded.bytes.data(), coded.bytes.size());
  }

  // Parameter block
  const CodedPicture &coded = pictures_[job.picture >= 0 ? job.picture : 0];
  const Sps          &sps   = coded.sps;
  const Pps          &pps   = coded.pps;
  job.poc_cycle_len         = sps.poc_type == 1 ? uint32_t(sps.num_ref_frames_in_poc_cycle) : 0;
  std::vector<uint8_t> param(IDS_PARAM_BYTES, 0);
  put32(param, IDS_PARAM_SIZE, job.width_mbs | (job.height_mbs << IDS_SIZE_HEIGHT_MBS_SHIFT));
  put32(param, IDS_PARAM_PITCH, job.pitch);
  uint32_t seq = (sps.frame_mbs_only && !job.clear_frame_mbs_only ? IDS_SEQ_FRAME_MBS_ONLY : 0) |
                 (sps.mb_adaptive_frame_field ? IDS_SEQ_MBAFF : 0) |
                 (sps.direct_8x8_inference ? IDS_SEQ_DIRECT_8X8_INFERENCE : 0) |
                 uint32_t(sps.log2_max_frame_num - 4) << IDS_SEQ_LOG2_MAX_FRAME_NUM_MINUS4_SHIFT |
                 uint32_t(sps.poc_type) << IDS_SEQ_POC_TYPE_SHIFT |
                 uint32_t(sps.log2_max_poc_lsb - 4) << IDS_SEQ_LOG2_MAX_POC_LSB_MINUS4_SHIFT |
                 (sps.delta_pic_order_always_zero ? IDS_SEQ_DELTA_POC_ALWAYS_ZERO : 0) |
                 uint32_t(sps.max_num_ref_frames) << IDS_SEQ_MAX_NUM_REF_FRAMES_SHIFT;
  put32(param, IDS_PARAM_SEQ, seq);
  put32(param, IDS_PARAM_POC_CYCLE_LEN, uint32_t(sps.num_ref_frames_in_poc_cycle));
  put32(param, IDS_PARAM_OFFSET_NON_REF, uint32_t(sps.offset_for_non_ref_pic));
  put32(param, IDS_PARAM_OFFSET_T2B, uint32_t(sps.offset_for_top_to_bottom_field));
  uint32_t sum = 0;
  for (int i = 0; i < sps.num_ref_frames_in_poc_cycle; ++i) {
    sum += uint32_t(sps.offset_for_ref_frame[i]);
    put32(param, IDS_PARAM_POC_TABLE + 4 * i, sum);
  }
  put32(param, IDS_PARAM_EXPECTED_DELTA, sum);
  uint32_t pic = (pps.entropy_coding_mode ? IDS_PIC_ENTROPY_CODING_MODE : 0) |
                 (pps.bottom_field_pic_order_present ? IDS_PIC_BOTTOM_FIELD_POC_PRESENT : 0) |
                 (pps.weighted_pred ? IDS_PIC_WEIGHTED_PRED : 0) |
                 uint32_t(pps.weighted_bipred_idc) << IDS_PIC_WEIGHTED_BIPRED_SHIFT |
                 (pps.deblocking_filter_control ? IDS_PIC_DEBLOCKING_CONTROL_PRESENT : 0) |
                 (pps.constrained_intra_pred ? IDS_PIC_CONSTRAINED_INTRA_PRED : 0) |
                 (pps.redundant_pic_cnt_present ? IDS_PIC_REDUNDANT_PIC_CNT_PRESENT : 0) |
                 (pps.transform_8x8_mode ? IDS_PIC_TRANSFORM_8X8_MODE : 0) |
                 uint32_t(pps.num_ref_idx_l0_default - 1) << IDS_PIC_NUM_REF_IDX_L0_SHIFT |
                 uint32_t(pps.num_ref_idx_l1_default - 1) << IDS_PIC_NUM_REF_IDX_L1_SHIFT;
  put32(param, IDS_PARAM_PIC, pic);
  uint32_t qp = (uint32_t(pps.pic_init_qp - 26) & 0x7F) << IDS_QP_PIC_INIT_QP_MINUS26_SHIFT |
                (uint32_t(pps.chroma_qp_index_offset) & 0x1F) << IDS_QP_CHROMA_OFFSET_SHIFT |
                (uint32_t(pps.second_chroma_qp_index_offset) & 0x1F)
                    << IDS_QP_SECOND_CHROMA_OFFSET_SHIFT;
  put32(param, IDS_PARAM_QP, qp);
  put64(param, IDS_PARAM_SPILL_BASE, spill_base_ + job.spill_offset);
  ScalingMatrix scaling = effective_scaling(sps, pps);
  for (int i = 0; i < 6; ++i)
    std::memcpy(&param[IDS_PARAM_SCALING4X4(i)], scaling.list4x4[i].data(), 16);
  for (int i = 0; i < 2; ++i)
    std::memcpy(&param[IDS_PARAM_SCALING8X8(i)], scaling.list8x8[i].data(), 64);
  memory.write_bytes(param_addr_[entry], param.data(), param.size());

  // DPB table
  std::vector<uint8_t> table(kDpbTableBytes, 0);
  for (int slot = 0; slot < kSlotCount; ++slot) {
    const SlotEntry &source = job.table[slot];
    size_t           base   = size_t(slot) * IDS_DPB_SLOT_BYTES;
    put32(table, base + 0x00, source.flags);
    put32(table, base + 0x04, source.frame_num);
    put32(table, base + 0x08, uint32_t(source.poc_top));
    put32(table, base + 0x0C, uint32_t(source.poc_bottom));
    put64(table, base + 0x10, source.luma_base);
    put64(table, base + 0x18, source.chroma_base);
    put64(table, base + 0x20, source.motion_base);
  }
  memory.write_bytes(dpb_addr_[entry], table.data(), table.size());

  // Status record poisoned, so a field the block leaves out shows up
  memory.fill(status_addr_[entry], IDS_STATUS_RECORD_BYTES, 0xEE);

  // Descriptor
  std::vector<uint8_t> descriptor(IDS_DESC_BYTES, 0);
  put64(descriptor, 0x00, job.stream_addr);
  put32(descriptor, 0x08, job.stream_len);
  put32(descriptor, 0x0C, job.cur_slot);
  put64(descriptor, 0x10, job.param_addr);
  put64(descriptor, 0x18, job.dpb_addr);
  put64(descriptor, 0x20, job.status_addr);
  put32(descriptor, 0x28, uint32_t(job.poc_state.prev_poc_msb));
  put32(descriptor, 0x2C, uint32_t(job.poc_state.prev_poc_lsb));
  put32(descriptor, 0x30, uint32_t(job.poc_state.prev_frame_num_offset));
  put32(descriptor, 0x34, uint32_t(job.poc_state.prev_frame_num));
  put32(descriptor, 0x38, job.tag);
  memory.write_bytes(ring_base_ + uint64_t(entry) * IDS_DESC_BYTES, descriptor.data(),
                     descriptor.size());

  // Write coverage maps
  size_t luma_beats = size_t(job.pitch / 16) * job.height_mbs * 16;
  job.luma_writes.assign(luma_beats, 0);
  job.chroma_writes.assign(luma_beats / 2, 0);
  job.motion_writes.assign(size_t(IDS_COL_RECORD_BYTES / 16) * job.width_mbs * job.height_mbs, 0);
}

void Host::ring_doorbell(int count, uint32_t reserved_bits) {
  for (int i = 0; i < count; ++i) {
    Job &job         = jobs_[jobs_.size() - count + i];
    job.submit_cycle = bench_.cycle;
    job.queued_cycle = bench_.cycle + 2;
    if (int(jobs_.size()) - count + i == first_open_) job.start_cycle = bench_.cycle;
  }
  tail_ += count;
  if (tail_ - head_ == 4) cover("queue_full");
  if (tail_ > 4) cover("ring_wrap");
  bool error = false;
  bench_.apb_write(IDS_QUEUE_TAIL, (uint32_t(tail_) & IDS_QUEUE_COUNT_MASK) | reserved_bits, 0xF,
                   &error);
  if (error) report_.fail(format("QUEUE_TAIL write of %d refused with %d entries queued", tail_ & 7,
                                 tail_ - head_ - count));
}

// ----------------------------------------------------------------------------
// Interrupt wait and service
// ----------------------------------------------------------------------------
std::string Host::position() {
  Job *job = active_job();
  if (!job) return "with no picture open";
  return format("in picture %d (type %c, decode order), %llu write-back beats into it", job->picture,
                job->picture >= 0 ? pictures_[job->picture].type : '-',
                (unsigned long long)writeback_beats_);
}

Job *Host::active_job() {
  if (first_open_ < int(jobs_.size())) return &jobs_[first_open_];
  return nullptr;
}

bool Host::wait_irq(bool allow_reset) {
  uint64_t wait_start = bench_.cycle;
  while (!bench_.irq() || (allow_reset && status_reset_waits())) {
    bench_.tick();
    if (allow_reset && status_reset_fired_) {
      reset_fired_ = true;
      return true;
    }
    Job     *job  = active_job();
    uint64_t idle = bench_.cycle - std::max(bench_.last_transfer, wait_start);
    if (idle > options_.hang_cycles) {
      std::string where = job ? format("picture %d (decode order, type %c)", job->picture,
                                       job->picture >= 0 ? pictures_[job->picture].type : '-')
                              : std::string("no picture");
      uint32_t status        = bench_.apb_read(IDS_STATUS);
      size_t   motion_beats  = 0;
      size_t   motion_total  = job ? job->motion_writes.size() : 0;
      if (job)
        for (uint8_t count : job->motion_writes) motion_beats += count ? 1 : 0;
      report_.fail(format("hang: no AXI transfer and no interrupt for %llu cycles, waiting for %s, "
                          "%llu write-back beats and %zu of %zu co-located beats landed in it, "
                          "STATUS 0x%x, %d reads and %d writes outstanding",
                          (unsigned long long)options_.hang_cycles, where.c_str(),
                          (unsigned long long)writeback_beats_, motion_beats, motion_total, status,
                          bench_.memory.outstanding_reads(), bench_.memory.outstanding_writes()));
      return false;
    }
    if (job) {
      uint64_t budget = 20000 + options_.mb_cycle_limit * job->width_mbs * job->height_mbs;
      if (bench_.cycle - job->start_cycle > budget) {
        report_.fail(format("picture %d (type %c) not complete after %llu cycles, the watchdog limit",
                            job->picture, job->picture >= 0 ? pictures_[job->picture].type : '-',
                            (unsigned long long)budget));
        return false;
      }
      if (allow_reset && !reset_fired_ && options_.reset_after_status_b < 0 &&
          job->picture == options_.reset_picture) {
        bool     late  = bench_.cycle - job->start_cycle >= options_.reset_cycles;
        uint64_t split =
            options_.reset_split == "read" ? bench_.memory.split_reads : bench_.memory.split_writes;
        bool     fire  = late || writeback_beats_ >= options_.reset_beats;
        // A split reset waits for the first burst of a long record to finish
        if (!options_.reset_split.empty()) fire = late && split != split_seen_;
        split_seen_ = split;
        if (fire) {
          reset_fired_ = true;
          return true;
        }
      }
    }
  }
  return true;
}

void Host::service_irq() {
  uint32_t status = bench_.apb_read(IDS_IRQ_STATUS);
  bench_.apb_write(IDS_IRQ_STATUS, status);
  irq_seen_ |= status;

  if (status & IDS_IRQ_DESC_ERROR) {
    uint32_t desc_error = bench_.apb_read(IDS_DESC_ERROR);
    report_.fail(format("descriptor fetch failed, DESC_ERROR 0x%08x", desc_error));
  }
  if (status & IDS_IRQ_SOFT_RESET_DONE) report_.fail("SOFT_RESET_DONE without a soft reset");
  if (!(status & (IDS_IRQ_PIC_DONE | IDS_IRQ_PIC_ERROR | IDS_IRQ_DESC_ERROR)))
    report_.fail(format("irq high with IRQ_STATUS 0x%x", status));

  uint32_t head     = bench_.apb_read(IDS_QUEUE_HEAD);
  int      advanced = int((head - uint32_t(head_)) & IDS_QUEUE_COUNT_MASK);
  if (advanced > tail_ - head_) {
    report_.fail(format("QUEUE_HEAD %u passed QUEUE_TAIL %d", head, tail_ & 7));
    advanced = tail_ - head_;
  }
  bool error_expected = false;
  for (int i = 0; i < advanced; ++i) {
    const Job &job = jobs_[head_ - queue_base_ + i];
    error_expected |= expects_axi(job) || job.expect_reject || job.expect_stream_error;
  }
  if (injects_errors() && advanced && error_expected != bool(status & IDS_IRQ_PIC_ERROR))
    report_.fail(format("IRQ_STATUS 0x%x as QUEUE_HEAD passed %d pictures, PIC_ERROR expected %s",
                        status, advanced, error_expected ? "set" : "clear"));
  for (int i = 0; i < advanced; ++i) complete_job(jobs_[head_ - queue_base_]);
  if ((status & IDS_IRQ_PIC_ERROR) && !run_expects_errors_)
    report_.fail("PIC_ERROR raised for pictures whose records should be clean");
}

void Host::complete_job(Job &job) {
  size_t failures = report_.failures().size();
  if (!job.status_written)
    report_.fail(format("QUEUE_HEAD passed picture %d before its status record had a B response",
                        job.picture));
  check_status_record(job);
  check_whole_read_errors(job);
  if (job.status_write_error) check_status_error(job);
  if (job.frame_unchecked && bench_.memory.error_responses == 0)
    report_.fail(format("picture %d: no spill write met the error range", job.picture));
  bool clean = report_.failures().size() == failures;
  if (clean && !job.cover_name.empty()) cover(job.cover_name);
  if (clean)
    for (const std::string &point : job.error_covers) cover(point);
  if (clean && job.picture >= 0 && !job.expect_reject) {
    const CodedPicture &coded = pictures_[job.picture];
    cover(std::string("picture_") + coded.type);
    if (coded.slices.size() > 1) cover("several_slices");
    if (!coded.slices[0].mmco.empty()) cover("mmco");
    if (coded.slices[0].idr && job.picture > 0) cover("idr_after_first");
    int references = 0;
    for (const SlotEntry &entry : job.table) {
      if (!(entry.flags & (IDS_SLOT_REF_TOP | IDS_SLOT_REF_BOTTOM))) continue;
      references++;
      if (entry.flags & IDS_SLOT_LONG_TERM) cover("long_term_reference");
    }
    if (references >= 3) cover("three_or_more_references");
    if (job.stream_addr % 16) cover("stream_unaligned");
    if ((job.pitch & (job.pitch - 1)) == 0 && job.pitch > job.width_mbs * 16)
      cover("pitch_pow2_above_width");
    if (job.pitch >= 8192) cover("pitch_8192_or_more");
    if (job.cur_slot >= 8) cover("slot_above_7");
  }
  job.done = true;
  head_++;
  records_++;
  if (!job.expect_reject) decoded_mbs_ += uint64_t(job.width_mbs) * job.height_mbs;
}

// ----------------------------------------------------------------------------
// Output order and buffers
// ----------------------------------------------------------------------------
void Host::drain_outputs() {
  while (!pending_outputs_.empty()) {
    const DpbPicture &picture = pending_outputs_.front();
    const Job        &job     = jobs_[picture.index];
    if (!job.done) break;
    compare_frame(picture, job);
    buffers_[job.buffer].output_wait = false;
    pending_outputs_.pop_front();
  }
}

}  // namespace harness
