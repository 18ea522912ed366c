// ============================================================================
// ids_host_registers.cpp : APB register rules and queue refusals
// ============================================================================
#include <cstdarg>

#include "ids_host.h"
#include "ids_regs.h"

namespace harness {

constexpr uint32_t kAllIrq       = 0xF;
constexpr int      kQuietCycles  = 3000;

static std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
static std::string format(const char *pattern, ...) {
  char    text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

// Reads a register and fails when the value or PSLVERR differs
void Host::expect_register(const char *what, uint32_t addr, uint32_t expected, bool error) {
  bool     slverr = false;
  uint32_t value  = bench_.apb_read(addr, &slverr);
  if (value != expected || slverr != error)
    report_.fail(format("%s: read of 0x%03x returned 0x%08x with PSLVERR %d, expected 0x%08x with "
                        "PSLVERR %d",
                        what, addr, value, slverr, expected, error));
}

void Host::expect_write(const char *what, uint32_t addr, uint32_t data, uint32_t strb, bool error) {
  bool slverr = false;
  bench_.apb_write(addr, data, strb, &slverr);
  if (slverr != error)
    report_.fail(format("%s: write of 0x%08x to 0x%03x with PSTRB 0x%x gave PSLVERR %d, expected %d",
                        what, data, addr, strb, slverr, error));
}

// Queues one descriptor that is rejected for a zero width
void Host::queue_rejected(uint32_t tag) {
  Job job;
  job.picture       = 0;
  job.ring_entry    = (queue_base_ + int(jobs_.size())) % 4;
  job.tag           = tag;
  job.width_mbs     = 0;
  job.height_mbs    = uint32_t(height_mbs_);
  job.pitch         = pitch_;
  job.expect_reject = true;
  job.expect_reason = IDS_REJECT_WIDTH;
  job.table[0].flags       = IDS_SLOT_VALID;
  job.table[0].luma_base   = buffers_[0].luma;
  job.table[0].chroma_base = buffers_[0].chroma;
  job.table[0].motion_base = buffers_[0].motion;
  jobs_.push_back(job);
  write_job(jobs_.back());
}

int Host::run_registers() {
  run_expects_errors_ = true;
  uint32_t base_lo    = uint32_t(ring_base_) & IDS_QUEUE_BASE_LO_MASK;

  // Map edges and reserved offsets
  uint32_t unmapped[] = {0x02C, 0x03C, 0x068, 0x100, 0x800, 0xFFC};
  for (uint32_t addr : unmapped) {
    expect_register("unmapped offset", addr, 0, true);
    expect_write("unmapped offset", addr, 0xFFFFFFFF, 0xF, true);
  }
  expect_register("PADDR[1:0] ignored", IDS_ID | 3, IDS_ID_VALUE, false);

  // Read-only registers ignore writes without error
  expect_write("ID write", IDS_ID, 0, 0xF, false);
  expect_register("ID after a write", IDS_ID, IDS_ID_VALUE, false);
  expect_write("QUEUE_HEAD write", IDS_QUEUE_HEAD, 5, 0xF, false);
  expect_register("QUEUE_HEAD after a write", IDS_QUEUE_HEAD, 0, false);
  expect_write("STATUS write", IDS_STATUS, 0xFFFFFFFF, 0xF, false);
  expect_register("STATUS after a write", IDS_STATUS, IDS_STATUS_QUEUE_EMPTY, false);

  // Byte strobes and reserved bits
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, 0x5, 0x1, false);
  expect_register("IRQ_ENABLE after a byte write", IDS_IRQ_ENABLE, 0x5, false);
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, 0xA, 0x0, false);
  expect_register("IRQ_ENABLE after a write with PSTRB zero", IDS_IRQ_ENABLE, 0x5, false);
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, 0xFFFFFF00, 0xE, false);
  expect_register("IRQ_ENABLE after a write of upper bytes", IDS_IRQ_ENABLE, 0x5, false);
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, 0xFFFFFFFF, 0xF, false);
  expect_register("IRQ_ENABLE reserved bits", IDS_IRQ_ENABLE, kAllIrq, false);
  expect_write("QUEUE_BASE_LO", IDS_QUEUE_BASE_LO, base_lo | 0x3F, 0xF, false);
  expect_register("QUEUE_BASE_LO bits 5 to 0", IDS_QUEUE_BASE_LO, base_lo, false);

  // A disabled block fetches nothing
  expect_write("CTRL", IDS_CTRL, 0, 0xF, false);
  uint64_t reads_before = bench_.memory.read_beats[0];
  for (int i = 0; i < 4; ++i) queue_rejected(0x4000u + uint32_t(i));
  ring_doorbell(4);
  for (int i = 0; i < kQuietCycles; ++i) bench_.tick();
  if (bench_.memory.read_beats[0] != reads_before)
    report_.fail("descriptors fetched while CTRL.ENABLE is clear");
  expect_register("STATUS with four queued and disabled", IDS_STATUS,
                  IDS_STATUS_QUEUE_FULL | (4u << 8), false);

  // Refused tail writes and base writes
  expect_write("QUEUE_TAIL past a full queue", IDS_QUEUE_TAIL, uint32_t(tail_ + 1) & 7, 0xF, true);
  expect_write("QUEUE_TAIL below the occupancy", IDS_QUEUE_TAIL, uint32_t(tail_ - 1) & 7, 0xF, true);
  expect_register("QUEUE_TAIL after refused writes", IDS_QUEUE_TAIL, uint32_t(tail_) & 7, false);
  expect_write("QUEUE_BASE_LO with entries queued", IDS_QUEUE_BASE_LO, base_lo + 0x1000, 0xF, true);
  expect_register("QUEUE_BASE_LO after a refused write", IDS_QUEUE_BASE_LO, base_lo, false);
  if (bench_.irq()) report_.fail("irq raised by refused writes");

  // Enable and drain
  expect_write("CTRL", IDS_CTRL, IDS_CTRL_ENABLE, 0xF, false);
  while (head_ != tail_) {
    if (!wait_irq(false)) return 1;
    service_irq();
  }

  // Interrupt masking, W1C and the registered irq output
  queue_rejected(0x4010);
  ring_doorbell(1);
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, 0, 0xF, false);
  for (int i = 0; i < kQuietCycles; ++i) bench_.tick();
  if (bench_.irq()) report_.fail("irq high with IRQ_ENABLE zero");
  expect_register("IRQ_STATUS with the cause masked", IDS_IRQ_STATUS,
                  IDS_IRQ_PIC_DONE | IDS_IRQ_PIC_ERROR, false);
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, IDS_IRQ_PIC_DONE, 0xF, false);
  bench_.tick();
  if (!bench_.irq()) report_.fail("irq low one cycle after the cause was enabled");
  expect_write("IRQ_STATUS", IDS_IRQ_STATUS, IDS_IRQ_PIC_ERROR, 0xF, false);
  expect_register("IRQ_STATUS after clearing PIC_ERROR", IDS_IRQ_STATUS, IDS_IRQ_PIC_DONE, false);
  expect_write("IRQ_ENABLE", IDS_IRQ_ENABLE, kAllIrq, 0xF, false);
  service_irq();

  // Counters clear on a write with any strobe, not with none
  uint32_t pictures = uint32_t(records_);
  expect_register("PIC_COUNT", IDS_PIC_COUNT, pictures, false);
  expect_write("PIC_COUNT", IDS_PIC_COUNT, 0xFFFFFFFF, 0x0, false);
  expect_register("PIC_COUNT after a write with PSTRB zero", IDS_PIC_COUNT, pictures, false);
  expect_register("ERR_COUNT6", IDS_ERR_COUNT(IDS_ERR_REJECT), pictures, false);
  expect_write("ERR_COUNT6", IDS_ERR_COUNT(IDS_ERR_REJECT), 0, 0x8, false);
  expect_register("ERR_COUNT6 after a clearing write", IDS_ERR_COUNT(IDS_ERR_REJECT), 0, false);
  expect_write("PIC_COUNT", IDS_PIC_COUNT, 0, 0x1, false);
  expect_register("PIC_COUNT after a clearing write", IDS_PIC_COUNT, 0, false);
  expect_register("STATUS at the end", IDS_STATUS, IDS_STATUS_QUEUE_EMPTY, false);
  if (!report_.failed()) cover("register_rules");
  return report_.failed() ? 1 : 0;
}

}  // namespace harness
