// ============================================================================
// ids_bench.h : clocking, APB driver and port checks around ids_top
// ============================================================================
#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "ids_memory.h"

class Vids_top;
class VerilatedContext;

namespace harness {

class Report {
 public:
  void fail(const std::string &text);
  void info(const std::string &text);
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string> &failures() const { return failures_; }

 private:
  std::vector<std::string> failures_;
  size_t                   printed_ = 0;
};

// Thrown when an RTL assertion or $stop ends the simulation
struct SimulationStopped {
  uint64_t cycle;
};

class Bench {
 public:
  Bench(bool small, const MemoryConfig &config, uint64_t seed, Report &report);
  ~Bench();

  void tick();

  // APB transfers take two cycles: setup and access
  uint32_t apb_read(uint32_t addr, bool *slverr = nullptr);
  void     apb_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool *slverr = nullptr);

  // Holds rst_n low and resets the memory model with it; returns with the
  // next tick being the first cycle after reset
  void hardware_reset(int cycles);

  bool irq() const;
  bool in_reset() const { return in_reset_; }

  // Asked in every cycle out of reset and between APB transfers, once the
  // memory model has driven its outputs. True holds rst_n low at the edge
  // that ends this cycle, the first edge of a hardware reset that
  // hardware_reset() then completes.
  std::function<bool(const AxiPorts &)> reset_request;

  uint64_t  cycle        = 0;
  uint64_t  last_transfer = 0;  // last cycle with an AXI handshake
  uint32_t  pprot        = 0;
  // PRDATA and PSLVERR zero in reset, PSLVERR low outside access phases and
  // PRDATA zero in the access phase of a write
  bool      apb_checks   = false;
  AxiMemory memory;
  Report   &report;
  bool      small;

 private:
  void check_reset_outputs();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vids_top>         top_;
  bool                              in_reset_ = false;
  int                               reset_age_ = 0;
  uint64_t                          run_age_   = 0;

  // APB inputs
  bool     psel_    = false;
  bool     penable_ = false;
  bool     pwrite_  = false;
  uint32_t paddr_   = 0;
  uint32_t pwdata_  = 0;
  uint32_t pstrb_   = 0;

  // APB outputs sampled before the edge
  bool     pready_  = false;
  bool     pslverr_ = false;
  uint32_t prdata_  = 0;
};

}  // namespace harness
