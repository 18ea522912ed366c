// ============================================================================
// ids_host_inject.cpp : AXI error responses aimed at decode traffic
// ============================================================================
#include <algorithm>
#include <cstdarg>

#include "ids_host.h"
#include "ids_regs.h"

namespace harness {

namespace {

constexpr uint64_t kSpillStoreBytesPerCol = 512;
constexpr int      kSpillStores           = 4;
constexpr uint64_t kSpillStride[kSpillStores] = {128, 64, 64, 512};
constexpr uint64_t kSpillSecondBurst      = 256;
constexpr int      kDeblockStore          = 3;
constexpr uint64_t kWritebackBytes        = 64;
constexpr uint64_t kColocatedFirstBursts  = 8;
constexpr uint64_t kLongestBurstBytes     = 256;

// Classes a picture may report after decoding from corrupt neighbour data
constexpr uint32_t kStreamClasses = 1u << IDS_ERR_TRUNC | 1u << IDS_ERR_SYNTAX |
                                    1u << IDS_ERR_MB_COUNT | 1u << IDS_ERR_CABAC_TERM |
                                    1u << IDS_ERR_RANGE;

// A stream read answered with zero data can damage any slice header after the
// first, so every class that the slice layer reports may follow
constexpr uint32_t kSliceClasses = 1u << IDS_ERR_REF_MISSING | 1u << IDS_ERR_SLICE_DROP |
                                   1u << IDS_ERR_UNSUPPORTED;

std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char *pattern, ...) {
  char    text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

uint32_t get32(const uint8_t *data, size_t offset) {
  return uint32_t(data[offset]) | uint32_t(data[offset + 1]) << 8 | uint32_t(data[offset + 2]) << 16 |
         uint32_t(data[offset + 3]) << 24;
}

}  // namespace

bool Host::injects_spill() const {
  return options_.inject_traffic == "spill-write" || options_.inject_traffic == "spill-read" ||
         options_.inject_traffic == "spill";
}

uint32_t Host::injected_classes() const {
  bool damaged = options_.inject_traffic == "stream-read" && !options_.inject_data_kept;
  return kStreamClasses | (damaged ? kSliceClasses : 0);
}

// ----------------------------------------------------------------------------
// Plan: the picture and the bursts that get an error, drawn from the seed
// ----------------------------------------------------------------------------
bool Host::takes_injection(int index) const {
  if (options_.inject_traffic == "status-write")
    return index >= options_.inject_picture &&
           index < options_.inject_picture + options_.inject_count;
  if (options_.inject_traffic.empty() || inject_target_ >= 0 || index < options_.inject_picture)
    return false;
  return options_.inject_traffic != "colocated-read" || pictures_[index].type == 'B';
}

// Returns whether the errors leave samples of the picture open
bool Host::plan_injection(Job &job, int job_index) {
  const std::string &traffic = options_.inject_traffic;
  const char        *resp    = options_.inject_resp == 3 ? "DECERR" : "SLVERR";
  uint32_t           width   = job.width_mbs;
  uint32_t           height  = job.height_mbs;

  // The record does not report its own write error, so the picture is clean
  if (traffic == "status-write") {
    job.status_write_error = true;
    report_.info(format("injection: %s on the status record write of picture %d, data %s", resp,
                        job.picture, options_.inject_data_kept ? "written" : "dropped"));
    return false;
  }

  inject_target_      = job_index;
  run_expects_errors_ = true;

  if (injects_spill()) {
    if (!bench_.small || width <= 16 || height < 2) {
      report_.fail(format("picture %d makes no spill traffic, so no spill error can be injected",
                          job.picture));
      return true;
    }
    job.stream_errors_allowed = true;
  }
  if (traffic == "colocated-read") job.tainted = true;

  // Stream bursts in the order of their AR, counted from the first that starts
  // past the protected head. With zero data the head is the first slice header,
  // whose fields the status record reports. A burst lies inside one aligned
  // 256-byte block, so every byte past the first block boundary after the head
  // is read by a counted burst, and that many bursts are certain to come.
  uint64_t stream_bursts = 0;
  if (traffic == "stream-read") {
    const CodedPicture &coded  = pictures_[job.picture];
    uint64_t            length = coded.bytes.size();
    job.stream_protect = options_.inject_data_kept ? 0 : coded.header_end;
    if (options_.inject_data_kept)
      stream_bursts = (length + kLongestBurstBytes - 1) / kLongestBurstBytes;
    else if (length > job.stream_protect)
      stream_bursts = (length - job.stream_protect) / kLongestBurstBytes;
    if (stream_bursts < uint64_t(options_.inject_count)) {
      report_.fail(format("picture %d holds %llu stream bytes, %llu of them before the first burst "
                          "that may fail, too few for %d failed bursts",
                          job.picture, (unsigned long long)length,
                          (unsigned long long)job.stream_protect, options_.inject_count));
      return false;
    }
    if (!options_.inject_data_kept) {
      job.tainted               = true;
      job.stream_errors_allowed = true;
      job.stream_damaged        = true;
    }
  }

  if (options_.inject_count == 0) {
    report_.info(format("injection: %s on every %s burst of picture %d%s", resp, traffic.c_str(),
                        job.picture,
                        bench_.memory.error_first_beat ? ", on the first beat" : ""));
    return true;
  }

  uint64_t writeback_bursts = uint64_t(height) * 24 * ((width + 3) / 4);
  std::vector<uint64_t> drawn;
  for (int k = 0; k < options_.inject_count; ++k) {
    InjectPoint point;
    if (injects_spill()) {
      point.write  = traffic == "spill-write" || (traffic == "spill" && k % 2 == 0);
      point.store  = int(inject_random_() % kSpillStores);
      point.row    = int(inject_random_() % (height - 1));
      point.column = int(inject_random_() % width);
      point.half   = point.store == kDeblockStore ? int(inject_random_() % 2) : 0;
      report_.info(format("injection: %s on the spill %s of store %d, record row %d, column %d%s",
                          options_.inject_resp == 3 ? "DECERR" : "SLVERR",
                          point.write ? "write" : "read", point.store, point.row, point.column,
                          point.half ? ", second burst" : ""));
    } else {
      uint64_t range = traffic == "writeback"     ? writeback_bursts
                       : traffic == "stream-read" ? stream_bursts
                                                  : kColocatedFirstBursts;
      do point.burst = inject_random_() % range;
      while (std::find(drawn.begin(), drawn.end(), point.burst) != drawn.end() &&
             drawn.size() < range);
      drawn.push_back(point.burst);
      point.write = traffic == "writeback";
      report_.info(format("injection: %s on %s burst %llu of picture %d%s", resp, traffic.c_str(),
                          (unsigned long long)point.burst, job.picture,
                          traffic != "stream-read"      ? ""
                          : options_.inject_data_kept ? ", data kept"
                                                        : ", zero data"));
    }
    inject_points_.push_back(point);
  }
  return traffic != "stream-read" || !options_.inject_data_kept;
}

// ----------------------------------------------------------------------------
// Response of one accepted AR or AW
// ----------------------------------------------------------------------------
uint32_t Host::inject_response(bool write, uint32_t id, uint64_t addr, uint32_t beats) {
  Job *job = active_job();
  if (write && id < 0x04 && options_.inject_traffic == "status-write") {
    if (!job || !job->status_write_error || job->status_error_hit || addr != job->status_addr)
      return 0;
    job->status_error_hit = true;
    job->error_covers.push_back("status_write_error_completed");
    return options_.inject_resp;
  }
  if (inject_target_ < 0) return 0;

  // Every co-located read of the picture, by the picture its status record
  // must report it in
  if (options_.inject_count == 0) {
    if (write || id < 0x10 || id >= kSpillIdFirst ||
        attributed_job(write, id, addr, beats) != inject_target_)
      return 0;
    if (every_burst_hits_++ == 0)
      jobs_[size_t(inject_target_)].error_covers.push_back("colocated_read_error_flagged");
    return options_.inject_resp;
  }
  if (!job) return 0;
  if (first_open_ != inject_job_) {
    inject_job_ = first_open_;
    for (int direction = 0; direction < 2; ++direction)
      for (int store = 0; store < kSpillStores; ++store) {
        spill_key_[direction][store]  = -1;
        spill_pass_[direction][store] = -1;
      }
    writeback_bursts_ = 0;
    colocated_reads_  = 0;
    stream_reads_     = 0;
  }
  if (first_open_ != inject_target_) return 0;

  bool spill     = id >= kSpillIdFirst && id <= kSpillIdLast;
  bool writeback = write && id >= 0x08 && id < 0x10;
  bool colocated = !write && id >= 0x10 && id < 0x18;
  bool stream    = !write && id >= 0x04 && id < 0x08;

  if (spill && injects_spill()) {
    uint64_t store_bytes = kSpillStoreBytesPerCol * job->width_mbs;
    uint64_t offset      = addr - spill_base_ - job->spill_offset;
    if (addr < spill_base_ + job->spill_offset || offset >= kSpillStores * store_bytes) return 0;
    int      store   = int(offset / store_bytes);
    uint64_t inside  = offset % store_bytes;
    int      first   = int(inside / kSpillStride[store]);
    int      half    = (inside % kSpillStride[store]) >= kSpillSecondBurst ? 1 : 0;
    int      columns = int((uint64_t(beats) * kBeatBytes + kSpillStride[store] - 1) / kSpillStride[store]);
    int      key     = store == kDeblockStore ? 2 * first + half : first;
    int      way     = write ? 1 : 0;
    if (key <= spill_key_[way][store]) spill_pass_[way][store]++;
    if (spill_pass_[way][store] < 0) spill_pass_[way][store] = 0;
    spill_key_[way][store] = key;

    for (InjectPoint &point : inject_points_) {
      if (point.hit || point.write != write || point.store != store ||
          point.row != spill_pass_[way][store] || point.column < first ||
          point.column >= first + columns || (store == kDeblockStore && point.half != half))
        continue;
      point.hit = true;
      job->damaged_row = job->damaged_row < 0 ? point.row : std::min(job->damaged_row, point.row);
      job->error_covers.push_back(write ? "spill_write_error_flagged" : "spill_read_error_flagged");
      return options_.inject_resp;
    }
    return 0;
  }

  uint64_t    number = 0;
  const char *cover  = nullptr;
  if (writeback && options_.inject_traffic == "writeback") {
    number = writeback_bursts_++;
    cover  = "writeback_error_flagged";
  } else if (colocated && options_.inject_traffic == "colocated-read") {
    number = colocated_reads_++;
    cover  = "colocated_read_error_flagged";
  } else if (stream && options_.inject_traffic == "stream-read" &&
             addr >= job->stream_addr + job->stream_protect) {
    number = stream_reads_++;
    cover  = options_.inject_data_kept ? "stream_read_error_data_used" : "stream_read_error_flagged";
  } else {
    return 0;
  }
  for (InjectPoint &point : inject_points_) {
    if (point.hit || point.burst != number) continue;
    point.hit = true;
    if (writeback) job->lost_writes.push_back(addr);
    if (stream)
      report_.info(format("picture %d: stream burst %llu at 0x%llx, %u beats, byte %lld of the "
                          "stream, answered with an error",
                          job->picture, (unsigned long long)number, (unsigned long long)addr, beats,
                          (long long)(addr - job->stream_addr)));
    job->error_covers.push_back(cover);
    return options_.inject_resp;
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// Called at the status write's B response of the picture that took the errors
void Host::check_injection_reached(const Job &job) {
  // The row of each injected record is taken from the pass count, so every
  // store must have passed over the row once per row but the last
  if (injects_spill() && inject_job_ == inject_target_) {
    for (int way = 0; way < 2; ++way)
      for (int store = 0; store < kSpillStores; ++store)
        if (spill_pass_[way][store] != int(job.height_mbs) - 2)
          report_.fail(format("picture %d: spill %s of store %d made %d passes over the row, expected "
                              "%u",
                              job.picture, way ? "writes" : "reads", store, spill_pass_[way][store] + 1,
                              job.height_mbs - 1));
  }
  if (options_.inject_count == 0 && every_burst_hits_ == 0)
    report_.fail(format("picture %d ended with no %s burst, so no error was injected", job.picture,
                        options_.inject_traffic.c_str()));
  if (options_.inject_count == 0 && every_burst_hits_)
    report_.info(format("picture %d: %llu %s bursts answered with an error", job.picture,
                        (unsigned long long)every_burst_hits_, options_.inject_traffic.c_str()));
  for (const InjectPoint &point : inject_points_) {
    if (point.hit) continue;
    if (injects_spill())
      report_.fail(format("picture %d ended before the spill %s of store %d, record row %d, column "
                          "%d, so its error was not injected",
                          job.picture, point.write ? "write" : "read", point.store, point.row,
                          point.column));
    else
      report_.fail(format("picture %d ended before %s burst %llu, so its error was not injected",
                          job.picture, options_.inject_traffic.c_str(),
                          (unsigned long long)point.burst));
  }
}

// RESULT, ERR_FLAGS and CONCEALED of a picture that decoded from spilled data
// answered with an error: AXI is reported, and the stream classes may follow
// from the corrupt neighbour data
void Host::check_injected_status(const Job &job, const uint8_t *record) {
  uint32_t result    = get32(record, 0x00);
  uint32_t flags     = get32(record, 0x04);
  uint32_t concealed = get32(record, 0x24);
  uint32_t mbs       = job.width_mbs * job.height_mbs;
  if (result != (IDS_RESULT_DONE | IDS_RESULT_ERROR))
    report_.fail(format("picture %d status record RESULT 0x%08x, expected DONE and ERROR", job.picture,
                        result));
  uint32_t classes = injected_classes();
  uint32_t allowed = classes | (expects_axi(job) ? 1u << IDS_ERR_AXI : 0);
  if (expects_axi(job) && !(flags & (1u << IDS_ERR_AXI)))
    report_.fail(format("picture %d status record ERR_FLAGS 0x%08x lacks AXI", job.picture, flags));
  if (job.expect_stream_error && (!(flags & kStreamClasses) || concealed == 0))
    report_.fail(format("picture %d, its last slice cut short: ERR_FLAGS 0x%08x and CONCEALED %u, "
                        "expected a stream class and concealed macroblocks",
                        job.picture, flags, concealed));
  if (flags & ~allowed)
    report_.fail(format("picture %d status record ERR_FLAGS 0x%08x holds a class outside 0x%03x",
                        job.picture, flags, allowed));
  if (!(flags & classes) && concealed)
    report_.fail(format("picture %d status record CONCEALED %u with no stream error flagged",
                        job.picture, concealed));

  // Zero data can hide a slice's start code or form one, at most once per burst
  uint32_t slices = get32(record, 0x20);
  size_t   coded  = pictures_[job.picture].slices.size();
  if (job.stream_damaged && (slices == 0 || slices > coded + size_t(options_.inject_count)))
    report_.fail(format("picture %d status record SLICE_COUNT %u, expected 1 to %zu", job.picture,
                        slices, coded + size_t(options_.inject_count)));
  if (concealed > mbs)
    report_.fail(format("picture %d status record CONCEALED %u, above its %u macroblocks", job.picture,
                        concealed, mbs));
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c)
    if (flags & (1u << c)) ++injected_class_pictures_[c];
  if (flags & classes)
    report_.info(format("picture %d reports ERR_FLAGS 0x%03x, %u slices and %u concealed "
                        "macroblocks",
                        job.picture, flags, slices, concealed));
}

// A stream class that no picture reported counts zero, one that pictures
// reported counts at least once per picture
void Host::check_injected_counters() {
  if (!injects_errors()) return;

  // An injection that met no picture tested nothing
  if (!options_.inject_traffic.empty()) {
    int planned = 0;
    for (size_t k = 0; k < jobs_.size(); ++k)
      planned += jobs_[k].status_write_error || int(k) == inject_target_;
    int wanted = options_.inject_traffic == "status-write" ? options_.inject_count : 1;
    if (planned != wanted)
      report_.fail(format("%d pictures were planned to take %s errors, expected %d", planned,
                          options_.inject_traffic.c_str(), wanted));
  }
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) {
    if (!(injected_classes() & (1u << c))) continue;
    uint32_t value    = bench_.apb_read(IDS_ERR_COUNT(c));
    uint64_t pictures = injected_class_pictures_[c];
    if ((pictures == 0 && value != 0) || value < pictures)
      report_.fail(format("ERR_COUNT%u reads %u, %llu pictures reported class %u", c, value,
                          (unsigned long long)pictures, c));
  }
}

// A status write answered with an error still completes its picture. Its
// event is counted by the time the interrupt is seen, and no record reports it
void Host::check_status_error(const Job &job) {
  if (!job.status_error_hit) {
    report_.fail(format("picture %d: its status record write took no error response", job.picture));
    return;
  }
  uint32_t errors   = bench_.apb_read(IDS_ERR_COUNT(IDS_ERR_AXI));
  uint32_t pictures = bench_.apb_read(IDS_PIC_COUNT);
  if (errors < job.status_error_events || errors > axi_events_)
    report_.fail(format("picture %d completed after a status write error: ERR_COUNT5 reads %u, "
                        "expected %llu to %llu",
                        job.picture, errors, (unsigned long long)job.status_error_events,
                        (unsigned long long)axi_events_));
  if (pictures <= records_)
    report_.fail(format("picture %d completed after a status write error: PIC_COUNT reads %u, "
                        "%llu records before it",
                        job.picture, pictures, (unsigned long long)records_));
  report_.info(format("picture %d: status write answered with an error, record %s, ERR_COUNT5 %u",
                      job.picture, job.status_shadow.empty() ? "in memory" : "taken from the W beats",
                      errors));
}

// Frame samples whose value the errors leave open: rows from the first row
// that lost spilled data, and bytes of write-back bursts answered with an error
bool Host::sample_unchecked(const Job &job, bool chroma, uint64_t column, uint64_t line) const {
  if (job.tainted) return true;
  if (job.damaged_row >= 0 && line >= uint64_t(job.damaged_row) * (chroma ? 8 : 16)) return true;
  const SlotEntry &own  = job.table[job.cur_slot];
  uint64_t         addr = (chroma ? own.chroma_base : own.luma_base) + line * job.pitch + column;
  for (uint64_t lost : job.lost_writes)
    if (addr >= lost && addr < lost + kWritebackBytes) return true;
  return false;
}

}  // namespace harness
