// ============================================================================
// ids_bench.cpp : clocking, APB driver and port checks around ids_top
// ============================================================================
#include "ids_bench.h"

#include <cstdio>

#include "Vids_top.h"
#include "verilated.h"

namespace harness {

constexpr size_t kPrintedFailures = 40;
constexpr int    kApbWaitLimit    = 64;

// ----------------------------------------------------------------------------
// Report
// ----------------------------------------------------------------------------
void Report::fail(const std::string &text) {
  failures_.push_back(text);
  if (printed_ < kPrintedFailures) {
    std::printf("ERROR: %s\n", text.c_str());
    std::fflush(stdout);
    ++printed_;
  }
}

void Report::info(const std::string &text) {
  std::printf("%s\n", text.c_str());
  std::fflush(stdout);
}

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
Bench::Bench(bool small_build, const MemoryConfig &config, uint64_t seed, Report &out)
    : memory(config), report(out), small(small_build) {
  context_.reset(new VerilatedContext);
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  // Assertions start after the first reset. Verilator seeds the sampled copy
  // of rst_n from the random initial state, so a disable iff on rst_n cannot
  // be relied on at the very first edge.
  context_->assertOn(false);
  context_->fatalOnError(false);
  top_.reset(new Vids_top(context_.get(), "ids_top"));
  top_->clk   = 0;
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() {
  top_->final();
}

bool Bench::irq() const { return top_->irq; }

// ----------------------------------------------------------------------------
// One clock cycle
// ----------------------------------------------------------------------------
void Bench::tick() {
  AxiPorts ports;
  memory.drive(ports);
  if (!in_reset_ && !psel_ && reset_request && reset_request(ports)) in_reset_ = true;

  // Inputs
  top_->m_axi_awready = ports.awready;
  top_->m_axi_wready  = ports.wready;
  top_->m_axi_arready = ports.arready;
  top_->m_axi_bvalid  = ports.bvalid;
  top_->m_axi_bid     = ports.bid;
  top_->m_axi_bresp   = ports.bresp;
  top_->m_axi_rvalid  = ports.rvalid;
  top_->m_axi_rid     = ports.rid;
  top_->m_axi_rresp   = ports.rresp;
  top_->m_axi_rlast   = ports.rlast;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = 0;
    for (int i = 0; i < 4; ++i) value |= uint32_t(ports.rdata[word * 4 + i]) << (8 * i);
    top_->m_axi_rdata[word] = value;
  }
  top_->psel    = psel_;
  top_->penable = penable_;
  top_->pwrite  = pwrite_;
  top_->paddr   = paddr_;
  top_->pwdata  = pwdata_;
  top_->pstrb   = pstrb_;
  top_->pprot   = pprot;
  top_->rst_n   = in_reset_ ? 0 : 1;

  top_->clk = 0;
  context_->timeInc(1);
  top_->eval();
  if (context_->gotError() || context_->gotFinish()) throw SimulationStopped{cycle};

  // Outputs before the edge
  ports.awvalid = top_->m_axi_awvalid;
  ports.awid    = top_->m_axi_awid;
  ports.awaddr  = top_->m_axi_awaddr;
  ports.awlen   = top_->m_axi_awlen;
  ports.awsize  = top_->m_axi_awsize;
  ports.awburst = top_->m_axi_awburst;
  ports.wvalid  = top_->m_axi_wvalid;
  ports.wstrb   = top_->m_axi_wstrb;
  ports.wlast   = top_->m_axi_wlast;
  for (int word = 0; word < 4; ++word) {
    uint32_t value = top_->m_axi_wdata[word];
    for (int i = 0; i < 4; ++i) ports.wdata[word * 4 + i] = uint8_t(value >> (8 * i));
  }
  ports.bready  = top_->m_axi_bready;
  ports.arvalid = top_->m_axi_arvalid;
  ports.arid    = top_->m_axi_arid;
  ports.araddr  = top_->m_axi_araddr;
  ports.arlen   = top_->m_axi_arlen;
  ports.arsize  = top_->m_axi_arsize;
  ports.arburst = top_->m_axi_arburst;
  ports.rready  = top_->m_axi_rready;
  // A synchronous reset takes effect at the first edge, so the outputs are
  // checked from the second cycle of reset on. Reset ends at the first edge
  // that samples rst_n high, and the ready rules apply from the cycle after.
  bool settled = in_reset_ && reset_age_ > 0;
  memory.require_ready = !in_reset_ && run_age_ > 0;
  memory.sample(ports, in_reset_, settled);

  if ((ports.arvalid && ports.arready) || (ports.awvalid && ports.awready) ||
      (ports.wvalid && ports.wready) || (ports.rvalid && ports.rready) ||
      (ports.bvalid && ports.bready))
    last_transfer = cycle;

  // Constant AXI attributes
  if (!in_reset_) {
    if (ports.arvalid && (top_->m_axi_arlock || top_->m_axi_arcache != 3 ||
                          top_->m_axi_arprot || top_->m_axi_arqos))
      memory.violation("AR lock, cache, prot or qos differs from 0, 0011, 000, 0");
    if (ports.awvalid && (top_->m_axi_awlock || top_->m_axi_awcache != 3 ||
                          top_->m_axi_awprot || top_->m_axi_awqos))
      memory.violation("AW lock, cache, prot or qos differs from 0, 0011, 000, 0");
  }

  pready_  = top_->pready;
  pslverr_ = top_->pslverr;
  prdata_  = top_->prdata;
  if (apb_checks && !in_reset_ && pslverr_ && !(psel_ && penable_))
    report.fail("PSLVERR high outside an access phase");
  if (settled) check_reset_outputs();
  reset_age_ = in_reset_ ? reset_age_ + 1 : 0;
  run_age_   = in_reset_ ? 0 : run_age_ + 1;

  top_->clk = 1;
  context_->timeInc(1);
  top_->eval();
  memory.clock();
  cycle++;
  if (context_->gotError() || context_->gotFinish()) throw SimulationStopped{cycle};
}

void Bench::check_reset_outputs() {
  if (top_->pready) report.fail("PREADY high during the hardware reset");
  if (top_->irq) report.fail("irq high during the hardware reset");
  if (apb_checks && (top_->prdata || top_->pslverr))
    report.fail("PRDATA or PSLVERR not zero during the hardware reset");
}

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
uint32_t Bench::apb_read(uint32_t addr, bool *slverr) {
  psel_    = true;
  penable_ = false;
  pwrite_  = false;
  paddr_   = addr;
  pstrb_   = 0;
  tick();

  penable_ = true;
  int waits = 0;
  tick();
  while (!pready_ && waits < kApbWaitLimit) {
    ++waits;
    tick();
  }
  if (waits) {
    char text[96];
    std::snprintf(text, sizeof text, "APB read of 0x%03x took %d wait states, the spec allows none",
                  addr, waits);
    report.fail(text);
  }
  uint32_t data = prdata_;
  if (slverr) *slverr = pslverr_;
  psel_    = false;
  penable_ = false;
  return data;
}

void Bench::apb_write(uint32_t addr, uint32_t data, uint32_t strb, bool *slverr) {
  psel_    = true;
  penable_ = false;
  pwrite_  = true;
  paddr_   = addr;
  pwdata_  = data;
  pstrb_   = strb;
  tick();

  penable_ = true;
  int waits = 0;
  tick();
  while (!pready_ && waits < kApbWaitLimit) {
    ++waits;
    tick();
  }
  if (waits) {
    char text[96];
    std::snprintf(text, sizeof text, "APB write of 0x%03x took %d wait states, the spec allows none",
                  addr, waits);
    report.fail(text);
  }
  if (apb_checks && prdata_) {
    char text[96];
    std::snprintf(text, sizeof text, "PRDATA 0x%08x in the access phase of a write to 0x%03x",
                  prdata_, addr);
    report.fail(text);
  }
  if (slverr) *slverr = pslverr_;
  psel_    = false;
  penable_ = false;
  pwrite_  = false;
}

// ----------------------------------------------------------------------------
// Hardware reset
// ----------------------------------------------------------------------------
void Bench::hardware_reset(int cycles) {
  in_reset_ = true;
  psel_     = false;
  penable_  = false;
  memory.reset();
  for (int i = 0; i < cycles; ++i) tick();
  in_reset_ = false;
  context_->assertOn(true);
}

}  // namespace harness
