// ============================================================================
// ids_cov_dump.cpp : coverage file per simulation process
// ============================================================================

#include <chrono>
#include <cstdlib>
#include <string>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// Many runs share IDS_COV_DIR and a process can finish several models, so
// the name holds the clock, the process id and a sequence number.
extern "C" void ids_cov_write() {
  static int sequence = 0;
  const char* dir = std::getenv("IDS_COV_DIR");
  if (dir == nullptr) return;
  const auto stamp = std::chrono::steady_clock::now().time_since_epoch().count();
  const std::string path = std::string(dir) + "/run_" + std::to_string(stamp) + "_" +
                           std::to_string(getpid()) + "_" + std::to_string(sequence++) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path.c_str());
}
