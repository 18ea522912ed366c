// ============================================================================
// ids_cov_dump.cpp : coverage file per simulation process
// ============================================================================

#include <chrono>
#include <cstdint>
#include <cstdlib>
#include <set>
#include <string>
#include <unistd.h>
#include <utility>

#include "verilated.h"
#include "verilated_cov.h"

// Many runs share IDS_COV_DIR and a process can finish several models, so
// the name holds the clock, the process id and a sequence number. A writer
// bound into a module that is instantiated more than once runs once per
// instance, so a context is written once per final call.
extern "C" void ids_cov_write() {
  static int sequence = 0;
  static std::set<std::pair<const VerilatedContext*, uint64_t>> written;
  const char* dir = std::getenv("IDS_COV_DIR");
  if (dir == nullptr) return;
  VerilatedContext* context = Verilated::threadContextp();
  if (!written.emplace(context, context->time()).second) return;
  const auto stamp = std::chrono::steady_clock::now().time_since_epoch().count();
  const std::string path = std::string(dir) + "/run_" + std::to_string(stamp) + "_" +
                           std::to_string(getpid()) + "_" + std::to_string(sequence++) + ".dat";
  context->coveragep()->write(path.c_str());
}
