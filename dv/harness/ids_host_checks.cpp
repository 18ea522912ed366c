// ============================================================================
// ids_host_checks.cpp : address, status record and frame checks
// ============================================================================
#include <algorithm>
#include <cstdarg>
#include <cstring>
#include <fstream>
#include <sstream>

#include "ids_host.h"
#include "ids_regs.h"

namespace harness {

constexpr uint64_t kParamSetUpBytes = 0x120;
constexpr uint64_t kPocTableOffset  = IDS_PARAM_POC_TABLE;
constexpr uint64_t kPocTableBytes   = 0x400;
constexpr uint64_t kDpbTableBytes   = IDS_NUM_SLOTS * IDS_DPB_SLOT_BYTES;
constexpr uint64_t kSpillPerMbCol   = 2048;
constexpr uint32_t kLineStoreMbs    = 16;  // small build window, wider pictures spill
constexpr int      kSpillStores     = 4;
constexpr uint64_t kLongSecondBurst = 256;      // second burst of a deblocking record
constexpr uint64_t kLongRecordBytes = 17 * 16;  // deblocking record, 17 beats
constexpr uint32_t kFullStrobe      = 0xFFFF;
constexpr int      kShownMismatches = 4;

static std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
static std::string format(const char *pattern, ...) {
  char    text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

static uint32_t get32(const uint8_t *data, size_t offset) {
  uint32_t value = 0;
  for (int i = 0; i < 4; ++i) value |= uint32_t(data[offset + i]) << (8 * i);
  return value;
}

static bool is_reference(const SlotEntry &entry) {
  return (entry.flags & IDS_SLOT_VALID) && (entry.flags & (IDS_SLOT_REF_TOP | IDS_SLOT_REF_BOTTOM));
}

// ----------------------------------------------------------------------------
// Address checks
// ----------------------------------------------------------------------------
// Spill region layout of the Interface Specification, section 6.7: four
// stores of 512 bytes per column, records at STRIDE x c, the deblocking
// record (17 beats) as two bursts at its slot and slot + 256
std::string Host::spill_layout(const Access &access, const Job &job) const {
  static const uint64_t kStride[kSpillStores] = {128, 64, 64, 512};
  uint64_t store_bytes = kSpillPerMbCol / kSpillStores * job.width_mbs;
  uint64_t begin       = access.addr;
  uint64_t end         = access.addr + uint64_t(kBeatBytes) * access.beats;
  if (begin < spill_base_ || end > spill_base_ + kSpillStores * store_bytes)
    return "spill access outside the spill region";
  uint64_t store  = (begin - spill_base_) / store_bytes;
  uint64_t offset = begin - spill_base_ - store * store_bytes;
  if (offset + (end - begin) > store_bytes)
    return format("spill burst crosses the end of store %d", int(store));
  uint64_t slot = offset % kStride[store];
  if (store == kSpillStores - 1 && slot + (end - begin) > kLongRecordBytes)
    return "spill access past the 17 beats of a deblocking record";
  if (!access.write && slot != 0 && !(store == kSpillStores - 1 && slot == kLongSecondBurst))
    return format("spill read of store %d not at the start of a record", int(store));
  return "";
}

std::string Host::check_access(const Access &access) {
  Job     *job   = active_job();
  uint64_t begin = access.addr;
  uint64_t end   = access.addr + uint64_t(kBeatBytes) * access.beats;
  uint32_t id    = access.id;
  auto inside = [&](uint64_t base, uint64_t size) { return begin >= base && end <= base + size; };
  std::string picture = job ? format("picture %d", job->picture) : std::string("no open picture");
  uint64_t luma_size  = job ? uint64_t(job->pitch) * job->height_mbs * 16 : 0;
  uint64_t motion_size = job ? uint64_t(IDS_COL_RECORD_BYTES) * job->width_mbs * job->height_mbs : 0;

  if (!access.write) {
    if (id < 0x04) {
      for (size_t k = first_open_; k < jobs_.size(); ++k) {
        const Job &open = jobs_[k];
        if (begin == ring_base_ + uint64_t(open.ring_entry) * IDS_DESC_BYTES && access.beats == 4)
          return "";
        if (open.no_set_up_read) continue;
        if (inside(open.param_addr, kParamSetUpBytes) ||
            inside(open.param_addr + kPocTableOffset, kPocTableBytes) ||
            inside(open.dpb_addr, kDpbTableBytes))
          return "";
      }
      return "set-up read outside every queued descriptor, parameter block and DPB table";
    }
    if (id < 0x08) {
      if (!job) return "byte stream read with no open picture";
      if (job->expect_reject) return "byte stream read for a rejected " + picture;
      if (begin < job->stream_addr + job->stream_len && end > job->stream_addr) return "";
      return "byte stream read outside the stream of " + picture;
    }
    if (id < 0x10) return "read on a write-back ID";
    if (!job) return "read with no open picture";
    if (id < 0x18) {
      for (uint32_t slot = 0; slot < kSlotCount; ++slot) {
        const SlotEntry &entry = job->table[slot];
        if (!is_reference(entry) || !inside(entry.motion_base, motion_size)) continue;
        job->colocated_bytes[slot] += end - begin;
        return "";
      }
      return "co-located read outside the motion buffers of the references of " + picture;
    }
    if (id < 0x20) {
      if (!bench_.small) return "spill read in the large build";
      if (job->width_mbs <= kLineStoreMbs) return "spill read in a picture of at most 16 columns";
      return spill_layout(access, *job);
    }
    if (access.beats != 4 && access.beats != 8) return "reference fill of neither 4 nor 8 beats";
    if (access.beats == 8) cover("reference_fill_8_beats");
    for (const SlotEntry &entry : job->table) {
      if (!is_reference(entry)) continue;
      if (inside(entry.luma_base, luma_size) || inside(entry.chroma_base, luma_size / 2)) return "";
    }
    return "reference fill outside the frame buffers of the references of " + picture;
  }

  // Write beats
  if (!job) return "write with no open picture";
  if (id < 0x04) {
    if (access.strb != kFullStrobe) return "status write beat without every strobe";
    if (inside(job->status_addr, IDS_STATUS_RECORD_BYTES)) return "";
    return "status write outside the status record of " + picture;
  }
  if (id < 0x08) return "write on a byte stream ID";
  const SlotEntry &own = job->table[job->cur_slot < kSlotCount ? job->cur_slot : 0];
  if (id < 0x10) {
    if (job->expect_reject) return "frame write for a rejected " + picture;
    bool     luma  = inside(own.luma_base, luma_size);
    bool     chroma = inside(own.chroma_base, luma_size / 2);
    if (!luma && !chroma) return "frame write outside the current buffers of " + picture;
    uint64_t offset = begin - (luma ? own.luma_base : own.chroma_base);
    uint64_t column = offset % job->pitch;
    uint64_t beat   = offset / kBeatBytes;
    if (column >= uint64_t(job->width_mbs) * 16) {
      if (access.strb != 0) return "frame write beyond the picture width with WSTRB set";
      cover("writeback_strobe_zero");
      return "";
    }
    if (access.strb != kFullStrobe) return "frame write inside the width without every strobe";
    std::vector<uint8_t> &writes = luma ? job->luma_writes : job->chroma_writes;
    if (beat < writes.size() && writes[beat] < 255) writes[beat]++;
    writeback_beats_++;
    return "";
  }
  if (access.strb != kFullStrobe) return "write beat without every strobe";
  if (id < 0x18) {
    if (job->expect_reject) return "co-located write for a rejected " + picture;
    if (!inside(own.motion_base, motion_size))
      return "co-located write outside the current motion buffer of " + picture;
    uint64_t beat = (begin - own.motion_base) / kBeatBytes;
    if (job->motion_writes[beat] < 255) job->motion_writes[beat]++;
    return "";
  }
  if (id < 0x20) {
    if (!bench_.small) return "spill write in the large build";
    if (job->width_mbs <= kLineStoreMbs) return "spill write in a picture of at most 16 columns";
    return spill_layout(access, *job);
  }
  return "write on a reference fill ID";
}

// ----------------------------------------------------------------------------
// Ownership of the regions of queued pictures
// ----------------------------------------------------------------------------
// Interface Specification, section 6.8: the regions of a picture belong to
// the block from the QUEUE_TAIL write that queues it until QUEUE_HEAD passes
// it. Each ID class reaches its own kind of region (section 8.1), and reads
// of reference and co-located data stay inside the buffers of a reference
// slot in that picture's DPB table.
bool Host::owns(const Job &job, const Access &access) const {
  uint64_t begin  = access.addr;
  uint64_t end    = access.addr + uint64_t(kBeatBytes) * access.beats;
  uint32_t id     = access.id;
  auto     inside = [&](uint64_t base, uint64_t size) { return begin >= base && end <= base + size; };
  uint64_t luma_size   = uint64_t(job.pitch) * job.height_mbs * 16;
  uint64_t motion_size = uint64_t(IDS_COL_RECORD_BYTES) * job.width_mbs * job.height_mbs;
  uint64_t spill_size  = kSpillPerMbCol * job.width_mbs;
  bool     spill       = bench_.small && id >= kSpillIdFirst && id <= kSpillIdLast;

  if (!access.write) {
    if (id < 0x04) {
      uint64_t poc_bytes = (uint64_t(job.poc_cycle_len) * 4 + kBeatBytes - 1) / kBeatBytes *
                           kBeatBytes;
      return inside(job.ring_addr, IDS_DESC_BYTES) || inside(job.param_addr, kParamSetUpBytes) ||
             inside(job.param_addr + kPocTableOffset, poc_bytes) ||
             inside(job.dpb_addr, kDpbTableBytes);
    }
    if (id < 0x08) {
      uint64_t first = job.stream_addr / kBeatBytes * kBeatBytes;
      uint64_t last  = (job.stream_addr + job.stream_len + kBeatBytes - 1) / kBeatBytes *
                       kBeatBytes;
      return job.stream_len && inside(first, last - first);
    }
    if (spill) return inside(job.spill_base, spill_size);
    if (id < 0x10) return false;
    for (const SlotEntry &entry : job.table) {
      if (!is_reference(entry)) continue;
      if (id < 0x18 && inside(entry.motion_base, motion_size)) return true;
      if (id >= kRefIdFirst &&
          (inside(entry.luma_base, luma_size) || inside(entry.chroma_base, luma_size / 2)))
        return true;
    }
    return false;
  }

  if (id < 0x04) return inside(job.status_addr, IDS_STATUS_RECORD_BYTES);
  if (spill) return inside(job.spill_base, spill_size);
  if (job.cur_slot >= kSlotCount) return false;
  const SlotEntry &own = job.table[job.cur_slot];
  if (id >= 0x08 && id < 0x10)
    return inside(own.luma_base, luma_size) || inside(own.chroma_base, luma_size / 2);
  if (id >= 0x10 && id < 0x18) return inside(own.motion_base, motion_size);
  return false;
}

// The picture whose regions hold a burst that no queued picture owns
std::string Host::region_owner(const Access &access) const {
  for (size_t k = jobs_.size(); k-- > 0;) {
    const Job &job = jobs_[k];
    if (!owns(job, access)) continue;
    if (job.passed_cycle != UINT64_MAX)
      return format(", a region of picture %d (tag 0x%x), which QUEUE_HEAD passed in cycle %llu",
                    job.picture, job.tag, (unsigned long long)job.passed_cycle);
    return format(", a region of picture %d (tag 0x%x), queued from cycle %llu", job.picture,
                  job.tag, (unsigned long long)job.queued_cycle);
  }
  return ", in no region of any picture of the run";
}

std::string Host::check_ownership(const Access &access) {
  uint64_t    now = bench_.cycle;
  std::string queued;
  for (size_t k = first_open_ >= 2 ? first_open_ - 2 : 0; k < jobs_.size(); ++k) {
    const Job &job = jobs_[k];
    if (now < job.queued_cycle || now >= job.passed_cycle) continue;
    if (owns(job, access)) return "";
    queued += format("%s%d", queued.empty() ? "" : ", ", job.picture);
  }
  uint32_t    id   = access.id;
  const char *kind = access.write ? (id < 0x04   ? "status write"
                                     : id < 0x08 ? "write on a byte stream ID"
                                     : id < 0x10 ? "frame write"
                                     : id < 0x18 ? "co-located write"
                                     : id < 0x20 ? "spill write"
                                                 : "write on a reference fill ID")
                                  : (id < 0x04   ? "set-up read"
                                     : id < 0x08 ? "byte stream read"
                                     : id < 0x10 ? "read on a write-back ID"
                                     : id < 0x18 ? "co-located read"
                                     : id < 0x20 ? "spill read"
                                                 : "reference fill");
  if (queued.empty())
    return format("%s with no picture queued%s", kind, region_owner(access).c_str());
  return format("%s outside the regions of the queued pictures (%s)%s", kind, queued.c_str(),
                region_owner(access).c_str());
}

// The oldest picture QUEUE_HEAD has not passed, which the decode reads belong
// to: a picture starts after the previous one's PIC_DONE (section 6.4)
int Host::head_job() const {
  for (size_t k = first_open_ >= 2 ? first_open_ - 2 : 0; k < jobs_.size(); ++k) {
    const Job &job = jobs_[k];
    if (bench_.cycle >= job.queued_cycle && bench_.cycle < job.passed_cycle) return int(k);
  }
  return -1;
}

// The picture whose status record reports an error response to a burst, -1
// for none. Writes belong to the oldest picture without its status record's
// B response, whose writes alone are allowed (section 6.8). The set-up reads
// and the status write are reported by no record (section 4.9).
int Host::attributed_job(bool write, uint32_t id, uint64_t addr, uint32_t beats) const {
  if (write) return id < 0x04 || first_open_ >= int(jobs_.size()) ? -1 : first_open_;
  if (id >= 0x04) return head_job();
  Access access;
  access.id    = id;
  access.addr  = addr;
  access.beats = beats;
  for (size_t k = first_open_ >= 2 ? first_open_ - 2 : 0; k < jobs_.size(); ++k) {
    const Job &job   = jobs_[k];
    uint64_t   table = job.param_addr + kPocTableOffset;
    if (bench_.cycle >= job.queued_cycle && bench_.cycle < job.passed_cycle && owns(job, access) &&
        addr >= table && addr < table + kPocTableBytes)
      return int(k);
  }
  return -1;
}

void Host::on_write_address(uint32_t id, uint64_t addr) {
  if (id >= 0x04) return;
  int pending = bench_.memory.outstanding_writes_in(0x08, 0x17);
  if (pending)
    bench_.memory.violation(format("status AW to 0x%llx issued with %d frame or co-located writes "
                                   "without their B response",
                                   (unsigned long long)addr, pending));
}

void Host::on_write_response(uint32_t id, uint64_t addr) {
  Job *job = active_job();
  if (id >= 0x04 || !job || addr != job->status_addr) return;
  if (first_open_ == inject_target_) check_injection_reached(*job);
  if (job->status_error_hit) job->status_error_events = ++status_error_events_;
  job->status_written = true;
  job->end_cycle      = bench_.cycle;
  job->passed_cycle   = bench_.cycle + 2;
  job->ref_beats      = bench_.memory.read_beats[3] - ref_mark_;
  ref_mark_           = bench_.memory.read_beats[3];
  if (job->picture >= 0 && pictures_[job->picture].type != 'I') ref_beats_pb_ += job->ref_beats;
  check_write_coverage(*job);
  check_colocated_reads(*job);
  writeback_beats_ = 0;
  first_open_++;
  if (first_open_ < int(jobs_.size())) {
    Job &next       = jobs_[first_open_];
    next.start_cycle = std::max(next.submit_cycle, bench_.cycle);
  }
}

// ERR_COUNT5 counts one event per burst answered with an error, except that
// the parameter block read and the DPB table read of a picture count one
// event each however many of their bursts failed (Interface Specification,
// sections 4.9 and 10.1). The descriptor read is a single burst.
void Host::on_error_response(bool write, uint32_t id, uint64_t addr, uint32_t beats) {
  int owner = attributed_job(write, id, addr, beats);
  if (owner >= 0) jobs_[size_t(owner)].axi_errors++;
  uint64_t begin = addr;
  uint64_t end   = addr + uint64_t(kBeatBytes) * beats;
  if (!write && id < 0x04) {
    for (size_t k = first_open_; k < jobs_.size(); ++k) {
      const Job &open = jobs_[k];
      if (open.no_set_up_read) continue;
      uint32_t region = 0;
      if (begin >= open.param_addr && end <= open.param_addr + kParamSetUpBytes)
        region = IDS_REJECT_PARAM_READ;
      else if (begin >= open.dpb_addr && end <= open.dpb_addr + kDpbTableBytes)
        region = IDS_REJECT_DPB_READ;
      if (!region) continue;
      if (set_up_error_bursts_[{int(k), region}]++ == 0) axi_events_++;
      return;
    }
  }
  axi_events_++;
}

// Status record beats that the memory dropped with an error response are kept
// aside, so the record the block wrote can still be checked
void Host::on_dropped_beat(uint32_t id, uint64_t addr, const uint8_t *data, uint32_t strb) {
  Job *job = active_job();
  if (id >= 0x04 || !job || addr < job->status_addr ||
      addr >= job->status_addr + IDS_STATUS_RECORD_BYTES)
    return;
  if (job->status_shadow.empty()) job->status_shadow.assign(IDS_STATUS_RECORD_BYTES, 0xEE);
  for (int i = 0; i < kBeatBytes; ++i)
    if ((strb >> i) & 1) job->status_shadow[addr - job->status_addr + i] = data[i];
}

// A case that fails a whole parameter block or DPB table read must have
// failed more than one burst of it, or the counting rule was not exercised
void Host::check_whole_read_errors(const Job &job) {
  int index = int(&job - jobs_.data());
  for (uint32_t region : {IDS_REJECT_PARAM_READ, IDS_REJECT_DPB_READ}) {
    if (!(job.whole_read_errors & region)) continue;
    auto     it     = set_up_error_bursts_.find({index, region});
    uint32_t bursts = it == set_up_error_bursts_.end() ? 0 : it->second;
    if (bursts < 2)
      report_.fail(format("tag 0x%x: %u bursts of the %s read answered with an error, expected "
                          "more than one",
                          job.tag, bursts,
                          region == IDS_REJECT_PARAM_READ ? "parameter block" : "DPB table"));
    else
      report_.info(format("tag 0x%x: %u bursts of the %s read answered with an error, one event",
                          job.tag, bursts,
                          region == IDS_REJECT_PARAM_READ ? "parameter block" : "DPB table"));
  }
}

// Every byte of the width is written exactly once, every motion record too
void Host::check_write_coverage(Job &job) {
  if (job.expect_reject) return;
  struct Plane {
    const char                 *name;
    const std::vector<uint8_t> &writes;
    uint32_t                    rows;
    uint32_t                    rows_per_mb;
  };
  uint32_t beats_per_row = job.pitch / 16;
  Plane    planes[] = {{"luma", job.luma_writes, job.height_mbs * 16, 16},
                       {"chroma", job.chroma_writes, job.height_mbs * 8, 8}};
  for (const Plane &plane : planes) {
    uint64_t missing = 0, repeated = 0;
    std::string first;
    for (uint32_t row = 0; row < plane.rows; ++row) {
      for (uint32_t mb_x = 0; mb_x < job.width_mbs; ++mb_x) {
        uint8_t count = plane.writes[size_t(row) * beats_per_row + mb_x];
        if (count == 1) continue;
        (count == 0 ? missing : repeated)++;
        if (first.empty())
          first = format("first at MB (%u, %u) row %u, written %u times", mb_x,
                         row / plane.rows_per_mb, row, count);
      }
    }
    if (missing || repeated)
      report_.fail(format("picture %d %s: %llu 16-byte row segments never written, %llu written "
                          "more than once, %s",
                          job.picture, plane.name, (unsigned long long)missing,
                          (unsigned long long)repeated, first.c_str()));
  }
  uint64_t missing = 0, repeated = 0;
  size_t   first   = SIZE_MAX;
  for (size_t beat = 0; beat < job.motion_writes.size(); ++beat) {
    if (job.motion_writes[beat] == 1) continue;
    (job.motion_writes[beat] == 0 ? missing : repeated)++;
    if (first == SIZE_MAX) first = beat;
  }
  if (missing || repeated)
    report_.fail(format("picture %d co-located records: %llu beats never written, %llu written more "
                        "than once, first in MB %zu",
                        job.picture, (unsigned long long)missing, (unsigned long long)repeated,
                        first / (IDS_COL_RECORD_BYTES / 16)));
}

// A macroblock of a B slice reads at most its own record of the slice's
// RefPicList1[0], or both records of its co-located pair in an MBAFF frame
// (Interface Specification, section 6.5), and P and I slices read none. The
// picture's co-located reads therefore stay within one buffer per B slice,
// two in an MBAFF frame, which allows for records fetched ahead across a
// slice boundary and for slices that the block drops.
void Host::check_colocated_reads(const Job &job) {
  if (job.picture < 0) return;
  const CodedPicture &coded = pictures_[job.picture];
  uint64_t            b_slices = 0;
  for (const SliceHeader &slice : coded.slices) b_slices += slice.slice_type == 1 ? 1 : 0;
  uint64_t buffer_bytes = uint64_t(IDS_COL_RECORD_BYTES) * job.width_mbs * job.height_mbs;
  uint64_t reads_per_record = coded.sps.mb_adaptive_frame_field ? 2 : 1;
  uint64_t bound = b_slices * reads_per_record * buffer_bytes;
  uint64_t total = 0;
  std::string buffers;
  for (const auto &entry : job.colocated_bytes) {
    total += entry.second;
    int owner = -1;
    for (size_t k = 0; k < jobs_.size() && &jobs_[k] != &job; ++k)
      if (jobs_[k].table[jobs_[k].cur_slot].motion_base == job.table[entry.first].motion_base)
        owner = jobs_[k].picture;
    buffers += format(", slot %u (picture %d) %llu", entry.first, owner,
                      (unsigned long long)entry.second);
  }
  if (total > bound)
    report_.fail(format("picture %d (type %c): %llu bytes of co-located records read, bound %llu "
                        "(%llu B slices x %llu-byte buffer%s)%s",
                        job.picture, coded.type, (unsigned long long)total,
                        (unsigned long long)bound, (unsigned long long)b_slices,
                        (unsigned long long)buffer_bytes, reads_per_record > 1 ? " x 2, MBAFF" : "",
                        buffers.c_str()));
  else if (total)
    report_.info(format("picture %d (type %c): %llu bytes of co-located records read, bound %llu%s",
                        job.picture, coded.type, (unsigned long long)total,
                        (unsigned long long)bound, buffers.c_str()));
}

// ----------------------------------------------------------------------------
// Status record
// ----------------------------------------------------------------------------
void Host::check_status_record(const Job &job) {
  uint8_t record[IDS_STATUS_RECORD_BYTES];
  bench_.memory.read_bytes(job.status_addr, record, sizeof record);
  if (!job.status_shadow.empty()) std::memcpy(record, job.status_shadow.data(), sizeof record);
  std::vector<uint32_t> expected(IDS_STATUS_RECORD_BYTES / 4, 0);
  std::vector<bool>     ignore(IDS_STATUS_RECORD_BYTES / 4, false);

  expected[0x0C / 4] = job.tag;
  ignore[0x28 / 4]   = true;
  if (job.expect_reject) {
    expected[0x00 / 4] = IDS_RESULT_DONE | IDS_RESULT_REJECTED | IDS_RESULT_ERROR;
    expected[0x04 / 4] = (1u << IDS_ERR_REJECT) | (expects_axi(job) ? 1u << IDS_ERR_AXI : 0);
    expected[0x08 / 4] = job.expect_reason;
  } else {
    const CodedPicture &coded  = pictures_[job.picture];
    const SliceHeader  &header = coded.slices[0];
    expected[0x04 / 4]         = expects_axi(job) ? 1u << IDS_ERR_AXI : 0;
    expected[0x10 / 4]         = uint32_t(job.dpb_entry.top_poc);
    expected[0x14 / 4]         = uint32_t(job.dpb_entry.bottom_poc);
    expected[0x18 / 4] = uint32_t(header.frame_num) | uint32_t(header.nal_ref_idc) << 16 |
                         (header.idr ? IDS_PIC_INFO_IDR : 0);
    uint32_t stored  = uint32_t(std::min<size_t>(header.mmco.size(), IDS_MAX_MMCO));
    uint32_t marking = (header.no_output_of_prior_pics ? IDS_MARKING_NO_OUTPUT : 0) |
                       (header.long_term_reference ? IDS_MARKING_LONG_TERM_REF : 0) |
                       (header.adaptive_marking ? IDS_MARKING_ADAPTIVE : 0) |
                       (header.mmco.size() > IDS_MAX_MMCO ? IDS_MARKING_OVERFLOW : 0) | stored << 8;
    expected[0x1C / 4] = marking;
    expected[0x20 / 4] = uint32_t(coded.slices.size());

    // Without slice data every slice is closed in its first macroblock
    // (Interface Specification, section 10.2), so the picture is concealed
    if (job.empty_data) {
      expected[0x04 / 4] |= 1u << IDS_ERR_TRUNC;
      expected[0x24 / 4] = job.width_mbs * job.height_mbs;
      uint32_t flags     = get32(record, 0x04);
      for (uint32_t c = 0; c < IDS_NUM_ERR; ++c)
        if (c != IDS_ERR_AXI && (flags >> c & 1)) ++injected_class_pictures_[c];
    }
    expected[0x00 / 4] = IDS_RESULT_DONE | (expected[0x04 / 4] ? IDS_RESULT_ERROR : 0);

    // A damaged stream may flag errors, conceal and drop slices; the frame
    // comparison against the model decides
    if (options_.allow_errors) {
      uint32_t result = get32(record, 0x00);
      if ((result & ~IDS_RESULT_ERROR) != IDS_RESULT_DONE ||
          bool(result & IDS_RESULT_ERROR) != (get32(record, 0x04) != 0))
        report_.fail(format("picture %d status record RESULT 0x%08x with ERR_FLAGS 0x%08x",
                            job.picture, result, get32(record, 0x04)));
      if (get32(record, 0x04) & (1u << IDS_ERR_REJECT))
        report_.fail(format("picture %d status record flags a rejection", job.picture));
      if (get32(record, 0x04)) cover("damaged_picture_flagged");
      check_model_status(job, record);
      ignore[0x00 / 4] = ignore[0x04 / 4] = ignore[0x20 / 4] = ignore[0x24 / 4] = true;
    } else if (job.stream_errors_allowed) {
      check_injected_status(job, record);
      ignore[0x00 / 4] = ignore[0x04 / 4] = ignore[0x24 / 4] = true;
      if (job.stream_damaged) ignore[0x20 / 4] = true;
    }
    for (uint32_t k = 0; k < stored; ++k) {
      const Mmco &mmco = header.mmco[k];
      uint32_t    arg1 = 0, arg0 = 0;
      if (mmco.op == 1 || mmco.op == 3) arg0 = uint32_t(mmco.difference_of_pic_nums_minus1);
      if (mmco.op == 2) arg0 = uint32_t(mmco.long_term_pic_num);
      if (mmco.op == 3 || mmco.op == 6) arg1 = uint32_t(mmco.long_term_frame_idx);
      if (mmco.op == 4) arg1 = uint32_t(mmco.max_long_term_frame_idx_plus1);
      expected[(0x40 + 8 * k) / 4]     = uint32_t(mmco.op) | arg1 << 8;
      expected[(0x40 + 8 * k + 4) / 4] = arg0;
    }
  }

  static const char *kNames[] = {"RESULT",     "ERR_FLAGS", "REJECT_REASON", "TAG",
                                 "POC_TOP",    "POC_BOTTOM", "PIC_INFO",     "MARKING",
                                 "SLICE_COUNT", "CONCEALED", "CYCLES"};
  for (size_t word = 0; word < expected.size(); ++word) {
    uint32_t value = get32(record, word * 4);
    if (ignore[word] && word != 0x28 / 4) {
      if (value == 0xEEEEEEEE)
        report_.fail(format("picture %d status record word 0x%02zx not written", job.picture, word * 4));
      continue;
    }
    if (ignore[word]) {
      if (value == 0 || value == 0xEEEEEEEE)
        report_.fail(format("picture %d status record CYCLES reads 0x%08x", job.picture, value));
      continue;
    }
    if (value == expected[word]) continue;
    std::string name = word < 11 ? kNames[word]
                       : (word >= 0x40 / 4 && word < 0xA0 / 4)
                           ? format("MMCO entry %zu", (word * 4 - 0x40) / 8)
                           : format("reserved word at 0x%02zx", word * 4);
    report_.fail(format("picture %d (tag 0x%x) status record %s: expected 0x%08x, read 0x%08x",
                        job.picture, job.tag, name.c_str(), expected[word], value));
  }
}

// ----------------------------------------------------------------------------
// Frame comparison against the golden decode
// ----------------------------------------------------------------------------
void Host::compare_frame(const DpbPicture &picture, const Job &job) {
  const Sps &sps       = pictures_[job.picture].sps;
  int        width     = sps.crop_width();
  int        height    = sps.crop_height();
  int        unit_y    = 2 * (sps.frame_mbs_only ? 1 : 2);
  int        left      = 2 * sps.crop_left;
  int        top       = unit_y * sps.crop_top;
  size_t     luma_size = size_t(width) * height;
  size_t     frame     = luma_size * 3 / 2;
  int        output    = outputs_done_++;
  char       type      = pictures_[job.picture].type;

  // Display order: POC rises from one output to the next inside an IDR period
  const SliceHeader &first_slice = pictures_[job.picture].slices[0];
  if (first_slice.idr || picture.mmco5) have_output_poc_ = false;
  if (have_output_poc_ && picture.poc() <= last_output_poc_)
    report_.fail(format("host output order: POC %d output after POC %d", picture.poc(),
                        last_output_poc_));
  have_output_poc_ = true;
  last_output_poc_ = picture.poc();
  if (host_only_) {
    return;
  }

  const SlotEntry     &own = job.table[job.cur_slot];
  std::vector<uint8_t> actual(frame);
  for (int y = 0; y < height; ++y)
    bench_.memory.read_bytes(own.luma_base + uint64_t(y + top) * job.pitch + left,
                             &actual[size_t(y) * width], width);
  std::vector<uint8_t> row(static_cast<size_t>(width));
  for (int y = 0; y < height / 2; ++y) {
    bench_.memory.read_bytes(own.chroma_base + uint64_t(y + top / 2) * job.pitch + left, row.data(),
                             width);
    for (int x = 0; x < width / 2; ++x) {
      actual[luma_size + size_t(y) * (width / 2) + x]                 = row[2 * x];
      actual[luma_size + luma_size / 4 + size_t(y) * (width / 2) + x] = row[2 * x + 1];
    }
  }
  if (dump_) std::fwrite(actual.data(), 1, frame, dump_);
  if (!golden_) return;

  std::vector<uint8_t> golden(frame);
  if (std::fread(golden.data(), 1, frame, golden_) != frame) {
    report_.fail(format("output %d (picture %d): the golden decode has no such frame", output,
                        job.picture));
    return;
  }
  if (job.frame_unchecked) {
    report_.info(format("output %d (picture %d): not compared, its spill writes had SLVERR", output,
                        job.picture));
    return;
  }

  // Mismatches by macroblock, outside the samples that injected errors left open
  std::vector<int> bad_mbs;
  std::string      detail;
  int              shown     = 0;
  uint64_t         unchecked = 0, unchecked_differ = 0;
  bool             injected  = job.tainted || job.damaged_row >= 0 || !job.lost_writes.empty();
  auto             check = [&](size_t index, int x, int y, const char *plane, int mb_size) {
    if (injected) {
      bool     chroma = mb_size == 8;
      uint64_t column = chroma ? uint64_t(2 * (x + left / 2) + (plane[1] == 'r')) : uint64_t(x + left);
      uint64_t line   = uint64_t(y + (chroma ? top / 2 : top));
      if (sample_unchecked(job, chroma, column, line)) {
        unchecked++;
        if (actual[index] != golden[index]) unchecked_differ++;
        return;
      }
    }
    if (actual[index] == golden[index]) return;
    int mb_x = (x + (mb_size == 16 ? left : left / 2)) / mb_size;
    int mb_y = (y + (mb_size == 16 ? top : top / 2)) / mb_size;
    int mb   = mb_y * int(job.width_mbs) + mb_x;
    if (std::find(bad_mbs.begin(), bad_mbs.end(), mb) == bad_mbs.end()) {
      bad_mbs.push_back(mb);
      if (shown++ < kShownMismatches)
        detail += format(" [MB %d (%d, %d) %s (%d, %d): expected %u, actual %u]", mb, mb_x, mb_y,
                         plane, x, y, golden[index], actual[index]);
    }
  };
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) check(size_t(y) * width + x, x, y, "Y", 16);
  for (int y = 0; y < height / 2; ++y)
    for (int x = 0; x < width / 2; ++x) {
      check(luma_size + size_t(y) * (width / 2) + x, x, y, "Cb", 8);
      check(luma_size + luma_size / 4 + size_t(y) * (width / 2) + x, x, y, "Cr", 8);
    }
  if (injected)
    report_.info(format("output frame %d (picture %d): %llu of %zu samples not compared, left open "
                        "by the injected errors, %llu of them differ from the golden decode",
                        output, job.picture, (unsigned long long)unchecked, frame,
                        (unsigned long long)unchecked_differ));
  if (!bad_mbs.empty())
    report_.fail(format("output frame %d (picture %d, type %c, POC %d): %zu of %u MBs differ from "
                        "the golden decode%s",
                        output, job.picture, type, picture.poc(), bad_mbs.size(),
                        job.width_mbs * job.height_mbs, detail.c_str()));
}

// ----------------------------------------------------------------------------
// End of run
// ----------------------------------------------------------------------------
void Host::clear_counters() {
  uint32_t counters[] = {IDS_BUSY_CYCLES, IDS_MB_COUNT, IDS_PIC_COUNT};
  for (uint32_t addr : counters) bench_.apb_write(addr, 0);
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) bench_.apb_write(IDS_ERR_COUNT(c), 0);
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) {
    uint32_t value = bench_.apb_read(IDS_ERR_COUNT(c));
    if (value) report_.fail(format("ERR_COUNT%u reads %u after a clearing write", c, value));
  }
  if (bench_.apb_read(IDS_PIC_COUNT)) report_.fail("PIC_COUNT not cleared by a write");
}

bool Host::final_checks() {
  if (golden_) {
    const Sps &sps   = pictures_[0].sps;
    long       frame = long(sps.crop_width()) * sps.crop_height() * 3 / 2;
    std::fseek(golden_, 0, SEEK_END);
    long frames = std::ftell(golden_) / frame;
    bool all    = options_.max_pictures <= 0 || options_.max_pictures >= int(pictures_.size());
    if (all && frames != outputs_done_)
      report_.fail(format("%d frames output, the golden decode has %ld", outputs_done_, frames));
  }

  if (host_only_) return !report_.failed();

  uint32_t pic_count = bench_.apb_read(IDS_PIC_COUNT);
  uint32_t mb_count  = bench_.apb_read(IDS_MB_COUNT);
  uint32_t busy      = bench_.apb_read(IDS_BUSY_CYCLES);
  uint32_t status    = bench_.apb_read(IDS_STATUS);
  uint32_t head      = bench_.apb_read(IDS_QUEUE_HEAD);
  if (pic_count != records_)
    report_.fail(format("PIC_COUNT %u, %llu status records written", pic_count,
                        (unsigned long long)records_));
  if (mb_count != decoded_mbs_)
    report_.fail(format("MB_COUNT %u, %llu macroblocks decoded", mb_count,
                        (unsigned long long)decoded_mbs_));
  if (records_ && busy == 0) report_.fail("BUSY_CYCLES is zero after decoding");
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) {
    uint32_t value    = bench_.apb_read(IDS_ERR_COUNT(c));
    uint64_t expected = c == IDS_ERR_AXI ? axi_events_ : 0;
    bool     stream_error = c != IDS_ERR_AXI && c != IDS_ERR_REJECT;
    if (options_.allow_errors && stream_error) continue;
    if (injects_errors() && (injected_classes() >> c & 1)) continue;
    if (value != expected)
      report_.fail(format("ERR_COUNT%u reads %u, expected %llu", c, value,
                          (unsigned long long)expected));
  }
  check_model_counters();
  check_injected_counters();
  if (status != IDS_STATUS_QUEUE_EMPTY)
    report_.fail(format("STATUS 0x%08x at the end, expected idle and empty (0x8)", status));
  if (head != (uint32_t(tail_) & IDS_QUEUE_COUNT_MASK))
    report_.fail(format("QUEUE_HEAD %u at the end, QUEUE_TAIL %d", head, tail_ & 7));
  for (int i = 0; i < 4; ++i) bench_.tick();
  if (!bench_.memory.idle()) {
    report_.fail(format("AXI transactions outstanding at the end, %d reads and %d writes",
                        bench_.memory.outstanding_reads(), bench_.memory.outstanding_writes()));

    // Run on until the port is idle, so that whatever the block issues after
    // the late responses still meets the address checks
    uint64_t start = bench_.cycle;
    while (!bench_.memory.idle() && bench_.cycle - start < options_.hang_cycles) bench_.tick();
    report_.info(format("port %s %llu cycles after the end",
                        bench_.memory.idle() ? "idle" : "still busy",
                        (unsigned long long)(bench_.cycle - start)));
  }
  if (bench_.irq()) report_.fail("irq high at the end with every cause cleared");
  return !report_.failed();
}

// ----------------------------------------------------------------------------
// Metrics
// ----------------------------------------------------------------------------
// Reads ffmpeg's "-debug mb_type" log: one character per macroblock, where
// P, A, i and I mark intra macroblocks.
void Host::load_mb_types() {
  if (options_.mb_types_path.empty()) return;
  std::ifstream file(options_.mb_types_path);
  if (!file) {
    report_.fail("cannot open macroblock type log " + options_.mb_types_path);
    return;
  }
  std::string line;
  char        type   = 'I';
  bool        header = false;
  while (std::getline(file, line)) {
    size_t at = line.find("New frame, type: ");
    if (at != std::string::npos) {
      type   = line[at + 17];
      header = true;
      continue;
    }
    size_t close = line.find("] ");
    if (close == std::string::npos || type == 'I') continue;
    std::string rest = line.substr(close + 2);
    size_t      pos  = rest.find_first_not_of(' ');
    if (pos == std::string::npos || !std::isdigit(static_cast<unsigned char>(rest[pos]))) continue;
    if (header) {
      header = false;
      continue;
    }
    pos = rest.find(' ', pos);
    if (pos == std::string::npos) continue;
    for (size_t cell = pos + 1; cell < rest.size(); cell += 3) {
      char mark = rest[cell];
      if (mark == ' ') continue;
      if (mark != 'P' && mark != 'A' && mark != 'i' && mark != 'I') inter_mbs_++;
    }
  }
  have_mb_types_ = true;
}

void Host::print_metrics() {
  uint64_t cycles[3] = {0, 0, 0}, mbs[3] = {0, 0, 0};
  uint64_t first = UINT64_MAX, last = 0, total_mbs = 0;
  int      done  = 0;
  for (const Job &job : jobs_) {
    if (!job.status_written || job.picture < 0 || job.expect_reject) continue;
    int kind = pictures_[job.picture].type == 'I' ? 0 : pictures_[job.picture].type == 'P' ? 1 : 2;
    uint64_t picture_mbs = uint64_t(job.width_mbs) * job.height_mbs;
    cycles[kind] += job.end_cycle - job.start_cycle;
    mbs[kind] += picture_mbs;
    first = std::min(first, job.submit_cycle);
    last  = std::max(last, job.end_cycle);
    total_mbs += picture_mbs;
    done++;
  }
  auto ratio = [](uint64_t a, uint64_t b) { return b ? double(a) / double(b) : 0.0; };
  std::string text = format("metrics: %d pictures, %llu MBs", done, (unsigned long long)total_mbs);
  if (done) {
    text += format(", cycles/MB %.1f (I %.1f, P %.1f, B %.1f)", ratio(last - first, total_mbs),
                   ratio(cycles[0], mbs[0]), ratio(cycles[1], mbs[1]), ratio(cycles[2], mbs[2]));
  }
  bool   complete   = done == int(pictures_.size());
  double per_mb     = ratio(last - first, total_mbs);
  double ref_per_mb = ratio(ref_beats_pb_ * 16, inter_mbs_);
  if (have_mb_types_ && inter_mbs_ && complete)
    text += format(", reference bytes/inter MB %.1f", ref_per_mb);
  text += format(", read occupancy mean %.2f peak %d",
                 ratio(bench_.memory.reads_busy_sum, bench_.memory.cycle), bench_.memory.reads_peak);
  text += format(", spill bytes/MB %.1f, co-located bytes/MB %.1f",
                 ratio((bench_.memory.spill_read_beats + bench_.memory.spill_write_beats) * 16, total_mbs),
                 ratio((bench_.memory.col_read_beats + bench_.memory.col_write_beats) * 16, total_mbs));
  if (!bench_.memory.config().stall.empty())
    text += format(", stall %s hit %llu cycles", bench_.memory.config().stall.c_str(),
                   (unsigned long long)bench_.memory.stall_hits);
  report_.info(text);

  // A stall that never met spill traffic tested nothing
  if (!bench_.memory.config().stall.empty() && bench_.memory.stall_hits == 0)
    report_.fail("stall " + bench_.memory.config().stall + " never held spill traffic back");

  // Targets, measured only on a complete run
  if (options_.target_cycles > 0 || options_.target_ref_bytes > 0) {
    if (!complete) {
      report_.fail("targets not measured, the run did not complete");
    } else {
      if (options_.target_cycles > 0 && per_mb > options_.target_cycles)
        report_.fail(format("target missed: %.1f cycles per macroblock, target %.0f", per_mb,
                            options_.target_cycles));
      if (options_.target_ref_bytes > 0 && (!have_mb_types_ || !inter_mbs_))
        report_.fail("reference bytes per inter macroblock not measured, no inter macroblock");
      else if (options_.target_ref_bytes > 0 && ref_per_mb > options_.target_ref_bytes)
        report_.fail(format("target missed: %.1f reference bytes per inter macroblock, target %.0f",
                            ref_per_mb, options_.target_ref_bytes));
    }
  }

  if (bench_.memory.reordered_reads) cover("reads_reordered", bench_.memory.reordered_reads);
  std::string points = "cover:";
  for (const auto &entry : covers_) points += format(" %s=%llu", entry.first.c_str(), (unsigned long long)entry.second);
  report_.info(points);
}

}  // namespace harness
