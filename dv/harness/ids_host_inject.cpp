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

// Classes a picture may report after decoding from corrupt neighbour data
constexpr uint32_t kStreamClasses = 1u << IDS_ERR_TRUNC | 1u << IDS_ERR_SYNTAX |
                                    1u << IDS_ERR_MB_COUNT | 1u << IDS_ERR_CABAC_TERM |
                                    1u << IDS_ERR_RANGE;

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

// ----------------------------------------------------------------------------
// Plan: the picture and the bursts that get an error, drawn from the seed
// ----------------------------------------------------------------------------
bool Host::takes_injection(int index) const {
  if (options_.inject_traffic.empty() || inject_target_ >= 0 || index < options_.inject_picture)
    return false;
  return options_.inject_traffic != "colocated-read" || pictures_[index].type == 'B';
}

void Host::plan_injection(Job &job, int job_index) {
  const std::string &traffic = options_.inject_traffic;
  uint32_t           width   = job.width_mbs;
  uint32_t           height  = job.height_mbs;
  inject_target_             = job_index;
  job.expect_axi_err         = true;
  run_expects_errors_        = true;

  if (injects_spill()) {
    if (!bench_.small || width <= 16 || height < 2) {
      report_.fail(format("picture %d makes no spill traffic, so no spill error can be injected",
                          job.picture));
      return;
    }
    job.stream_errors_allowed = true;
  }
  if (traffic == "colocated-read") job.tainted = true;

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
      uint64_t range = traffic == "writeback" ? writeback_bursts : kColocatedFirstBursts;
      do point.burst = inject_random_() % range;
      while (std::find(drawn.begin(), drawn.end(), point.burst) != drawn.end() &&
             drawn.size() < range);
      drawn.push_back(point.burst);
      point.write = traffic == "writeback";
      report_.info(format("injection: %s on %s burst %llu of picture %d",
                          options_.inject_resp == 3 ? "DECERR" : "SLVERR", traffic.c_str(),
                          (unsigned long long)point.burst, job.picture));
    }
    inject_points_.push_back(point);
  }
}

// ----------------------------------------------------------------------------
// Response of one accepted AR or AW
// ----------------------------------------------------------------------------
uint32_t Host::inject_response(bool write, uint32_t id, uint64_t addr, uint32_t beats) {
  Job *job = active_job();
  if (inject_target_ < 0 || !job) return 0;
  if (first_open_ != inject_job_) {
    inject_job_ = first_open_;
    for (int direction = 0; direction < 2; ++direction)
      for (int store = 0; store < kSpillStores; ++store) {
        spill_key_[direction][store]  = -1;
        spill_pass_[direction][store] = -1;
      }
    writeback_bursts_ = 0;
    colocated_reads_  = 0;
  }
  if (first_open_ != inject_target_) return 0;

  bool spill     = id >= kSpillIdFirst && id <= kSpillIdLast;
  bool writeback = write && id >= 0x08 && id < 0x10;
  bool colocated = !write && id >= 0x10 && id < 0x18;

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

  uint64_t number = 0;
  if (writeback && options_.inject_traffic == "writeback") number = writeback_bursts_++;
  else if (colocated && options_.inject_traffic == "colocated-read") number = colocated_reads_++;
  else return 0;
  for (InjectPoint &point : inject_points_) {
    if (point.hit || point.burst != number) continue;
    point.hit = true;
    if (writeback) job->lost_writes.push_back(addr);
    job->error_covers.push_back(writeback ? "writeback_error_flagged" : "colocated_read_error_flagged");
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
  uint32_t allowed = kStreamClasses | (job.expect_axi_err ? 1u << IDS_ERR_AXI : 0);
  if (job.expect_axi_err && !(flags & (1u << IDS_ERR_AXI)))
    report_.fail(format("picture %d status record ERR_FLAGS 0x%08x lacks AXI", job.picture, flags));
  if (job.expect_stream_error && (!(flags & kStreamClasses) || concealed == 0))
    report_.fail(format("picture %d, its last slice cut short: ERR_FLAGS 0x%08x and CONCEALED %u, "
                        "expected a stream class and concealed macroblocks",
                        job.picture, flags, concealed));
  if (flags & ~allowed)
    report_.fail(format("picture %d status record ERR_FLAGS 0x%08x holds a class outside 0x%03x",
                        job.picture, flags, allowed));
  if (!(flags & kStreamClasses) && concealed)
    report_.fail(format("picture %d status record CONCEALED %u with no stream error flagged",
                        job.picture, concealed));
  if (concealed > mbs)
    report_.fail(format("picture %d status record CONCEALED %u, above its %u macroblocks", job.picture,
                        concealed, mbs));
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c)
    if (flags & (1u << c)) ++injected_class_pictures_[c];
  if (flags & kStreamClasses)
    report_.info(format("picture %d reports ERR_FLAGS 0x%03x and %u concealed macroblocks", job.picture,
                        flags, concealed));
}

// A stream class that no picture reported counts zero, one that pictures
// reported counts at least once per picture
void Host::check_injected_counters() {
  if (!injects_errors()) return;
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) {
    if (!(kStreamClasses & (1u << c))) continue;
    uint32_t value    = bench_.apb_read(IDS_ERR_COUNT(c));
    uint64_t pictures = injected_class_pictures_[c];
    if ((pictures == 0 && value != 0) || value < pictures)
      report_.fail(format("ERR_COUNT%u reads %u, %llu pictures reported class %u", c, value,
                          (unsigned long long)pictures, c));
  }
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
