// ============================================================================
// ids_host_scenarios.cpp : rejection, descriptor error and reset runs
// ============================================================================
#include <cstdarg>

#include "ids_host.h"
#include "ids_regs.h"

namespace harness {

constexpr uint64_t kParamSetUpBytes = 0x120;
constexpr uint64_t kDpbTableBytes   = IDS_NUM_SLOTS * IDS_DPB_SLOT_BYTES;
constexpr uint64_t kSoftResetLimit  = 200000;

static std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
static std::string format(const char *pattern, ...) {
  char    text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

// ----------------------------------------------------------------------------
// Rejection cases
// ----------------------------------------------------------------------------
enum RejectVariant {
  WIDTH_ZERO,
  WIDTH_ABOVE,
  HEIGHT_ZERO,
  HEIGHT_ABOVE,
  HEIGHT_ODD_MBAFF,
  PITCH_BELOW,
  PITCH_UNALIGNED,
  PARAM_ALIGN,
  DPB_ALIGN,
  LUMA_ALIGN,
  CHROMA_ALIGN_OTHER_SLOT,
  MOTION_ALIGN,
  SPILL_ALIGN,
  SLOT_17,
  SLOT_31,
  CURRENT_IS_REFERENCE,
  PARAM_READ_ERROR,
  DPB_READ_ERROR,
  WIDTH_AND_PITCH,
  PITCH_UNALIGNED_WIDE,
  PARAM_READ_ERROR_WHOLE,
  DPB_READ_ERROR_WHOLE,
  BOTH_READ_ERRORS_WHOLE,
  VARIANT_COUNT
};

static const char *kVariantNames[] = {
    "width zero",          "width above the build",  "height zero",
    "height above 256",    "odd height with MBAFF",  "pitch below the width",
    "pitch not 64-aligned", "parameter address",     "DPB table address",
    "luma base",           "chroma base of a valid slot", "motion base",
    "spill base",          "slot 17",                "slot 31",
    "current slot is a reference", "parameter read error", "DPB read error",
    "width zero and pitch not 64-aligned", "pitch 0xFFE0",
    "parameter read error on every burst", "DPB read error on every burst",
    "parameter and DPB read errors on every burst"};
static_assert(sizeof kVariantNames / sizeof kVariantNames[0] == VARIANT_COUNT, "variant names");

// Fills a job that would decode the stream's first picture, then breaks it
static Job make_rejected_job(int variant, bool small, int ring_entry, uint32_t tag,
                             const FrameBuffer &buffer, const FrameBuffer &other, int width_mbs,
                             int height_mbs, uint32_t pitch) {
  Job job;
  job.picture       = 0;
  job.ring_entry    = ring_entry;
  job.tag           = tag;
  job.cur_slot      = 0;
  job.buffer        = 0;
  job.width_mbs     = uint32_t(width_mbs);
  job.height_mbs    = uint32_t(height_mbs);
  job.pitch         = pitch;
  job.expect_reject = true;

  SlotEntry &own  = job.table[0];
  own.flags       = IDS_SLOT_VALID;
  own.luma_base   = buffer.luma;
  own.chroma_base = buffer.chroma;
  own.motion_base = buffer.motion;

  uint32_t max_width = small ? 128 : 256;
  switch (variant) {
    case WIDTH_ZERO:
      job.width_mbs     = 0;
      job.expect_reason = IDS_REJECT_WIDTH;
      break;
    case WIDTH_ABOVE:
      job.width_mbs     = max_width + 1;
      job.pitch         = (16 * job.width_mbs + 63) / 64 * 64;
      job.expect_reason = IDS_REJECT_WIDTH;
      break;
    case HEIGHT_ZERO:
      job.height_mbs    = 0;
      job.expect_reason = IDS_REJECT_HEIGHT;
      break;
    case HEIGHT_ABOVE:
      job.height_mbs    = 257;
      job.expect_reason = IDS_REJECT_HEIGHT;
      break;
    case HEIGHT_ODD_MBAFF:
      job.height_mbs           = 5;
      job.clear_frame_mbs_only = true;
      job.expect_reason        = IDS_REJECT_HEIGHT;
      break;
    case PITCH_BELOW:
      job.pitch         = (16 * job.width_mbs - 1) / 64 * 64;
      job.expect_reason = IDS_REJECT_PITCH;
      break;
    case PITCH_UNALIGNED:
      job.pitch += 32;
      job.expect_reason = IDS_REJECT_PITCH;
      break;
    case PARAM_ALIGN:
      job.expect_reason  = IDS_REJECT_ALIGN;
      job.no_set_up_read = true;
      break;
    case DPB_ALIGN:
      job.expect_reason  = IDS_REJECT_ALIGN;
      job.no_set_up_read = true;
      break;
    case LUMA_ALIGN:
      own.luma_base += 16;
      job.expect_reason = IDS_REJECT_ALIGN;
      break;
    case CHROMA_ALIGN_OTHER_SLOT:
      job.table[1].flags       = IDS_SLOT_VALID;
      job.table[1].luma_base   = other.luma;
      job.table[1].chroma_base = other.chroma + 16;
      job.table[1].motion_base = other.motion;
      job.expect_reason        = IDS_REJECT_ALIGN;
      break;
    case MOTION_ALIGN:
      own.motion_base += 64;
      job.expect_reason = IDS_REJECT_ALIGN;
      break;
    case SPILL_ALIGN:
      job.spill_offset  = 64;
      job.expect_reason = IDS_REJECT_ALIGN;
      break;
    case SLOT_17:
    case SLOT_31:
      job.cur_slot       = variant == SLOT_17 ? 17 : 31;
      job.expect_reason  = IDS_REJECT_SLOT;
      job.no_set_up_read = true;
      break;
    case CURRENT_IS_REFERENCE:
      own.flags         = IDS_SLOT_VALID | IDS_SLOT_REF_BOTTOM;
      job.expect_reason = IDS_REJECT_CUR_REF;
      break;
    case PARAM_READ_ERROR:
      job.expect_reason  = IDS_REJECT_PARAM_READ;
      job.expect_axi_err = true;
      break;
    case DPB_READ_ERROR:
      job.expect_reason  = IDS_REJECT_DPB_READ;
      job.expect_axi_err = true;
      break;
    case WIDTH_AND_PITCH:
      job.width_mbs     = 0;
      job.pitch += 32;
      job.expect_reason = IDS_REJECT_WIDTH | IDS_REJECT_PITCH;
      break;
    case PITCH_UNALIGNED_WIDE:
      job.pitch         = 0xFFE0;
      job.expect_reason = IDS_REJECT_PITCH;
      break;
    case PARAM_READ_ERROR_WHOLE:
      job.expect_reason     = IDS_REJECT_PARAM_READ;
      job.expect_axi_err    = true;
      job.whole_read_errors = IDS_REJECT_PARAM_READ;
      break;
    case DPB_READ_ERROR_WHOLE:
      job.expect_reason     = IDS_REJECT_DPB_READ;
      job.expect_axi_err    = true;
      job.whole_read_errors = IDS_REJECT_DPB_READ;
      break;
    case BOTH_READ_ERRORS_WHOLE:
      job.expect_reason     = IDS_REJECT_PARAM_READ | IDS_REJECT_DPB_READ;
      job.expect_axi_err    = true;
      job.whole_read_errors = IDS_REJECT_PARAM_READ | IDS_REJECT_DPB_READ;
      break;
  }
  return job;
}

bool Host::reject_case(int variant) {
  Job job = make_rejected_job(variant, bench_.small, (queue_base_ + int(jobs_.size())) % 4, 0x2000u + uint32_t(variant),
                              buffers_[0], buffers_[1], width_mbs_, height_mbs_, pitch_);
  int entry = job.ring_entry;
  job.cover_name = std::string("reject_") + kVariantNames[variant];
  if (variant == PARAM_ALIGN) job.param_addr = param_addr_[entry] + 32;
  if (variant == DPB_ALIGN) job.dpb_addr = dpb_addr_[entry] + 32;
  jobs_.push_back(job);
  write_job(jobs_.back());

  // One error beat at the start of the block that the case breaks, or
  // every beat of the set-up read, which takes at least two bursts for the
  // parameter block and five for the DPB table
  if (variant == PARAM_READ_ERROR)
    bench_.memory.error_ranges.push_back({param_addr_[entry], 16, true, false, 2});
  if (variant == DPB_READ_ERROR)
    bench_.memory.error_ranges.push_back({dpb_addr_[entry], 16, true, false, 3});
  if (job.whole_read_errors & IDS_REJECT_PARAM_READ)
    bench_.memory.error_ranges.push_back({param_addr_[entry], kParamSetUpBytes, true, false, 2});
  if (job.whole_read_errors & IDS_REJECT_DPB_READ)
    bench_.memory.error_ranges.push_back({dpb_addr_[entry], kDpbTableBytes, true, false, 3});
  return true;
}

// A descriptor read error or a misaligned status address halts the queue
// until DESC_ERROR is written
bool Host::descriptor_error_case(bool status_align) {
  size_t failures = report_.failures().size();
  Job job   = make_rejected_job(WIDTH_ZERO, bench_.small, (queue_base_ + int(jobs_.size())) % 4, status_align ? 0x3001 : 0x3000,
                                buffers_[0], buffers_[1], width_mbs_, height_mbs_, pitch_);
  int entry = job.ring_entry;
  uint64_t descriptor = ring_base_ + uint64_t(entry) * IDS_DESC_BYTES;
  if (status_align) job.status_addr = status_addr_[entry] + 16;
  jobs_.push_back(job);
  write_job(jobs_.back());
  if (!status_align) bench_.memory.error_ranges.push_back({descriptor, 16, true, false, 2});
  uint64_t writes_before = 0;
  for (uint64_t beats : bench_.memory.write_beats) writes_before += beats;

  int failed_count = head_ & 7;
  ring_doorbell(1);
  if (!wait_irq(false)) return false;

  const char *what   = status_align ? "misaligned status address" : "descriptor read error";
  uint32_t    irq    = bench_.apb_read(IDS_IRQ_STATUS);
  uint32_t    record = bench_.apb_read(IDS_DESC_ERROR);
  uint32_t    status = bench_.apb_read(IDS_STATUS);
  uint32_t    head   = bench_.apb_read(IDS_QUEUE_HEAD);
  uint32_t    expect = IDS_DESC_ERROR_VALID | uint32_t(failed_count) |
                    (status_align ? IDS_DESC_ERROR_STATUS_ALIGN : IDS_DESC_ERROR_READ);
  if (irq != IDS_IRQ_DESC_ERROR)
    report_.fail(format("%s: IRQ_STATUS 0x%x, expected DESC_ERROR alone", what, irq));
  if (record != expect)
    report_.fail(format("%s: DESC_ERROR 0x%08x, expected 0x%08x", what, record, expect));
  if (!(status & IDS_STATUS_DESC_ERROR) || (status & IDS_STATUS_QUEUE_EMPTY))
    report_.fail(format("%s: STATUS 0x%08x, expected DESC_ERROR set and the entry still queued",
                        what, status));
  if (head != uint32_t(head_ & 7))
    report_.fail(format("%s: QUEUE_HEAD moved to %u", what, head));
  bench_.apb_write(IDS_IRQ_STATUS, irq);

  // Nothing written and the queue halted
  for (int i = 0; i < 2000; ++i) bench_.tick();
  uint64_t writes_after = 0;
  for (uint64_t beats : bench_.memory.write_beats) writes_after += beats;
  if (writes_after != writes_before)
    report_.fail(format("%s: %llu write beats landed after the failed fetch", what,
                        (unsigned long long)(writes_after - writes_before)));
  if (bench_.irq()) report_.fail(format("%s: irq raised again while the queue is halted", what));

  // Repair, clear, and the entry is fetched again
  bench_.memory.error_ranges.clear();
  if (status_align) {
    jobs_.back().status_addr = status_addr_[entry];
    write_job(jobs_.back());
  }
  bool error = false;
  bench_.apb_write(IDS_DESC_ERROR, 0, 0xF, &error);
  status = bench_.apb_read(IDS_STATUS);
  if (bench_.apb_read(IDS_DESC_ERROR) != 0)
    report_.fail(format("%s: DESC_ERROR not cleared by a write", what));
  if (error) report_.fail(format("%s: the DESC_ERROR write set PSLVERR", what));
  if (!wait_irq(false)) return false;
  service_irq();
  if (head_ != tail_) report_.fail(format("%s: the entry was not fetched again after the clear", what));
  if (report_.failures().size() == failures)
    cover(status_align ? "descriptor_status_align" : "descriptor_read_error");
  return true;
}

int Host::run_reject() {
  run_expects_errors_ = true;
  std::vector<int> variants;
  for (int variant = 0; variant < VARIANT_COUNT; ++variant)
    if (variant != SPILL_ALIGN || bench_.small) variants.push_back(variant);

  // Four rejected descriptors queued at a time
  for (size_t first = 0; first < variants.size(); first += 4) {
    size_t count = std::min<size_t>(4, variants.size() - first);
    for (size_t i = 0; i < count; ++i) reject_case(variants[first + i]);
    ring_doorbell(int(count));
    while (head_ != tail_) {
      if (!wait_irq(false)) return 1;
      service_irq();
    }
    bench_.memory.error_ranges.clear();
  }
  if (!(irq_seen_ & IDS_IRQ_PIC_ERROR)) report_.fail("no PIC_ERROR interrupt for rejected pictures");

  descriptor_error_case(false);
  descriptor_error_case(true);

  // Counters
  uint32_t pic_count = bench_.apb_read(IDS_PIC_COUNT);
  uint32_t mb_count  = bench_.apb_read(IDS_MB_COUNT);
  uint32_t rejects   = bench_.apb_read(IDS_ERR_COUNT(IDS_ERR_REJECT));
  uint32_t axi       = bench_.apb_read(IDS_ERR_COUNT(IDS_ERR_AXI));
  if (pic_count != records_)
    report_.fail(format("PIC_COUNT %u, %llu records written", pic_count, (unsigned long long)records_));
  if (mb_count) report_.fail(format("MB_COUNT %u after rejected pictures only", mb_count));
  if (rejects != records_)
    report_.fail(format("ERR_COUNT6 (REJECT) %u, %llu pictures rejected", rejects,
                        (unsigned long long)records_));
  if (axi != axi_events_)
    report_.fail(format("ERR_COUNT5 (AXI) %u, expected %llu events for the %llu error responses "
                        "given",
                        axi, (unsigned long long)axi_events_,
                        (unsigned long long)bench_.memory.error_responses));
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) {
    if (c == IDS_ERR_REJECT || c == IDS_ERR_AXI) continue;
    uint32_t value = bench_.apb_read(IDS_ERR_COUNT(c));
    if (value) report_.fail(format("ERR_COUNT%u reads %u after rejections only", c, value));
  }
  report_.info(format("reject: %llu pictures rejected, %llu AXI error responses given, %llu "
                      "ERR_COUNT5 events",
                      (unsigned long long)records_, (unsigned long long)bench_.memory.error_responses,
                      (unsigned long long)axi_events_));
  // Then a clean decode of the stream
  if (options_.reject_then_decode) {
    run_expects_errors_ = false;
    irq_seen_           = 0;
    reset_host_state(false);
    clear_counters();
    bool decoded = run_decode(false);
    return decoded && final_checks() ? 0 : 1;
  }
  return report_.failed() ? 1 : 0;
}

// ----------------------------------------------------------------------------
// Hardware reset placed by a status record's B handshake
// ----------------------------------------------------------------------------
// With the B handshake in cycle P, QUEUE_HEAD and PIC_DONE move in P+2 and
// PIC_COUNT, MB_COUNT and irq in P+3. The bench asks in every cycle, so the
// edge that ends P+K is the reset's first.
void Host::arm_status_reset() {
  status_reset_job_   = -1;
  status_reset_fired_ = false;
  bench_.reset_request = [this](const AxiPorts &ports) { return status_reset_due(ports); };
}

bool Host::status_reset_due(const AxiPorts &ports) {
  if (status_reset_fired_) return false;
  if (status_reset_job_ < 0) {
    for (size_t k = 0; k < jobs_.size(); ++k)
      if (jobs_[k].picture == options_.reset_picture) status_reset_job_ = int(k);
    if (status_reset_job_ < 0) return false;
  }
  const Job &job   = jobs_[size_t(status_reset_job_)];
  int        delay = options_.reset_after_status_b;
  // Status records are the only writes on IDs 0x00 to 0x03, and the open
  // picture's is the only one outstanding
  bool due = delay == 0 ? !job.status_written && first_open_ == status_reset_job_ &&
                              ports.bvalid && ports.bid < 0x04
                        : job.status_written && bench_.cycle == job.end_cycle + uint64_t(delay);
  if (due) {
    status_reset_fired_ = true;
    status_reset_cycle_ = bench_.cycle;
  }
  return due;
}

// True from the B handshake until the reset cycle, so that the interrupt of
// P+3 is not serviced ahead of a later reset
bool Host::status_reset_waits() {
  if (options_.reset_after_status_b < 0 || status_reset_fired_ || status_reset_job_ < 0)
    return false;
  const Job &job   = jobs_[size_t(status_reset_job_)];
  int        delay = options_.reset_after_status_b;
  if (!job.status_written) return false;
  if (delay == 0 || bench_.cycle > job.end_cycle + uint64_t(delay)) {
    report_.fail(format("the reset at P+%d of picture %d's status record was not placed, the B "
                        "handshake fell in cycle %llu",
                        delay, options_.reset_picture, (unsigned long long)job.end_cycle));
    status_reset_job_ = -1;
    return false;
  }
  return true;
}

// The record written before the reset is whole. Every register was compared
// with its reset value from the first cycle after the reset.
void Host::check_status_reset() {
  const Job &job   = jobs_[size_t(status_reset_job_)];
  int        delay = options_.reset_after_status_b;
  if (delay > 0 && status_reset_cycle_ != job.end_cycle + uint64_t(delay))
    report_.fail(format("reset in cycle %llu, expected P+%d with P %llu",
                        (unsigned long long)status_reset_cycle_, delay,
                        (unsigned long long)job.end_cycle));
  if (delay == 0 && job.status_written)
    report_.fail("the status record's B response was taken in the reset cycle");
  std::string where = delay ? format("P+%d, P the B handshake of", delay)
                            : std::string("with the B response offered and not taken, of");
  report_.info(format("hardware reset at the edge that ends cycle %llu, %s picture %d's status "
                      "record",
                      (unsigned long long)status_reset_cycle_, where.c_str(), job.picture));
  check_status_record(job);
  cover(format("hard_reset_status_b_plus_%d", delay));
}

// ----------------------------------------------------------------------------
// Resets in the middle of a picture
// ----------------------------------------------------------------------------
bool Host::reset_in_picture(bool hard) {
  bool status_placed = hard && options_.reset_after_status_b >= 0;
  if (status_placed) arm_status_reset();
  if (!run_decode(true)) return false;
  if (!reset_fired_) {
    report_.fail(format("the reset condition never held in picture %d", options_.reset_picture));
    return false;
  }
  Job *job = active_job();
  report_.info(format("%s reset at cycle %llu in picture %d, %llu write-back beats into it, "
                      "%d reads and %d writes outstanding",
                      hard ? "hardware" : "soft", (unsigned long long)bench_.cycle,
                      job ? job->picture : -1, (unsigned long long)writeback_beats_,
                      bench_.memory.outstanding_reads(), bench_.memory.outstanding_writes()));
  if (!options_.reset_split.empty()) {
    uint64_t split =
        options_.reset_split == "read" ? bench_.memory.split_reads : bench_.memory.split_writes;
    report_.info(format("reset after the first %s burst of a deblocking spill record, %llu such bursts "
                        "so far",
                        options_.reset_split.c_str(), (unsigned long long)split));
  }

  std::string kind = hard ? "hard" : "soft";
  if (bench_.memory.outstanding_reads()) cover(kind + "_reset_reads_outstanding");
  if (bench_.memory.write_burst_open()) cover(kind + "_reset_write_burst_open");
  if (bench_.memory.outstanding_writes()) cover(kind + "_reset_writes_outstanding");
  if (writeback_beats_) cover(kind + "_reset_after_pixels");
  if (hard) {
    // A reset placed by the bench has had its first cycle
    bench_.hardware_reset(options_.reset_hold - (status_placed ? 1 : 0));
    bench_.reset_request = nullptr;
    check_after_hardware_reset();
    check_reset_values("after a hardware reset in a picture");
    if (status_placed) check_status_reset();
    reset_host_state(true);
    configure_block();
  } else {
    bench_.apb_write(IDS_CTRL, IDS_CTRL_SOFT_RESET | IDS_CTRL_ENABLE);
    bench_.memory.forbid_new_requests = true;
    uint32_t status = bench_.apb_read(IDS_STATUS);
    if (!(status & IDS_STATUS_SOFT_RESET))
      report_.fail(format("STATUS 0x%08x in the cycle after the soft reset request, SOFT_RESET clear",
                          status));
    uint64_t start = bench_.cycle;
    while (status & IDS_STATUS_SOFT_RESET) {
      if (bench_.cycle - start > kSoftResetLimit) {
        report_.fail(format("soft reset not finished after %llu cycles with %d reads and %d writes "
                            "outstanding",
                            (unsigned long long)kSoftResetLimit, bench_.memory.outstanding_reads(),
                            bench_.memory.outstanding_writes()));
        return false;
      }
      status = bench_.apb_read(IDS_STATUS);
    }
    report_.info(format("soft reset finished after %llu cycles", (unsigned long long)(bench_.cycle - start)));
    if (!bench_.memory.idle())
      report_.fail(format("soft reset finished with %d reads and %d writes outstanding",
                          bench_.memory.outstanding_reads(), bench_.memory.outstanding_writes()));
    uint32_t irq        = bench_.apb_read(IDS_IRQ_STATUS);
    uint32_t head       = bench_.apb_read(IDS_QUEUE_HEAD);
    uint32_t tail       = bench_.apb_read(IDS_QUEUE_TAIL);
    uint32_t ctrl       = bench_.apb_read(IDS_CTRL);
    uint32_t enable     = bench_.apb_read(IDS_IRQ_ENABLE);
    uint32_t base_lo    = bench_.apb_read(IDS_QUEUE_BASE_LO);
    uint32_t desc_error = bench_.apb_read(IDS_DESC_ERROR);
    if (!(irq & IDS_IRQ_SOFT_RESET_DONE)) report_.fail("SOFT_RESET_DONE not set after the soft reset");
    if (head || tail) report_.fail(format("QUEUE_HEAD %u, QUEUE_TAIL %u after the soft reset", head, tail));
    if (ctrl != IDS_CTRL_ENABLE) report_.fail(format("CTRL reads 0x%x after the soft reset", ctrl));
    if (enable != 0xF) report_.fail(format("IRQ_ENABLE reads 0x%x after the soft reset", enable));
    if (base_lo != (uint32_t(ring_base_) & IDS_QUEUE_BASE_LO_MASK))
      report_.fail("QUEUE_BASE_LO lost its value in the soft reset");
    if (desc_error) report_.fail("DESC_ERROR not cleared by the soft reset");
    bench_.apb_write(IDS_IRQ_STATUS, irq);
    bench_.memory.forbid_new_requests = false;
    bench_.memory.restart_writeback_ids();
    reset_host_state(true);
    clear_counters();
  }
  bool decoded = run_decode(false);
  return decoded && final_checks();
}

}  // namespace harness
