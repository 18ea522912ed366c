// ============================================================================
// ids_harness.cpp : top-level test entry, options and verdict
// ============================================================================
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "ids_bench.h"
#include "ids_host.h"
#include "verilated.h"

#ifndef IDS_SMALL
#define IDS_SMALL 0
#endif

using namespace harness;

static void usage() {
  std::printf(
      "options:\n"
      "  --name NAME            test name for the verdict line\n"
      "  --stream FILE          Annex B stream\n"
      "  --golden FILE          golden decode, yuv420p\n"
      "  --mb-types FILE        ffmpeg -debug mb_type log, for reference bytes per inter MB\n"
      "  --dump FILE            write the decoded frames, yuv420p\n"
      "  --scenario S           decode, reject, reject-decode, reset-hard, reset-soft,\n"
      "                         registers, host-only\n"
      "  --pitch fit|pow2|N     line pitch: width rounded up to 64 bytes, the next power\n"
      "                         of two, or N bytes (a multiple of 64, at most 65472)\n"
      "  --queue N              descriptors queued, 1 to 4\n"
      "  --fifo-buffers         reuse the longest-free frame buffer first\n"
      "  --pictures N           decode only the first N pictures\n"
      "  --access-units         a picture's byte stream holds its whole access unit\n"
      "                         (parameter sets, SEI, filler, zero bytes), not its\n"
      "                         slice NAL units alone\n"
      "  --picture-by-header    a picture starts at a slice whose header differs from the\n"
      "                         slice before it (clause 7.4.1.2.4), so its slices may come\n"
      "                         in any order; else at first_mb_in_slice 0\n"
      "  --reset-picture N      picture in which a reset scenario fires\n"
      "  --reset-cycles N       cycles into that picture\n"
      "  --reset-beats N        or after N frame write beats of it\n"
      "  --reset-hold N         cycles with rst_n low in the mid-run hardware reset\n"
      "  --reset-split write|read  instead, after --reset-cycles, between the two bursts\n"
      "                         of a deblocking spill record\n"
      "  --reset-after-status-b K  reset-hard: instead, rst_n low at the edge that ends\n"
      "                         cycle P+K, P the B handshake of the status record of\n"
      "                         --reset-picture; K 0 puts it in the first cycle that offers\n"
      "                         that B response, which is then not taken\n"
      "  --latency random|fixed|MIN-MAX  random 20..300, fixed 200 with no backpressure,\n"
      "                         or random MIN..MAX\n"
      "  --colocated-latency N  co-located reads answered N cycles after their AR\n"
      "  --ready P              ready and valid percentage for random latency\n"
      "  --in-order             no reordering across IDs\n"
      "  --stall MODE           w-spill, b, r or ref-slots: windows of stalls on one channel\n"
      "  --stall-period N       cycles from one stall window to the next\n"
      "  --stall-length N       cycles of each stall window\n"
      "  --hang N               cycles without AXI transfer that count as a hang\n"
      "  --mb-limit N           watchdog cycles per macroblock\n"
      "  --allow-errors         damaged stream: error flags and concealment allowed\n"
      "  --model-status FILE    damaged stream: per-picture status expected from the model\n"
      "  --motion-write-error N SLVERR on the first co-located write of picture N\n"
      "  --inject-error T       error responses on one picture's traffic T: spill-write,\n"
      "                         spill-read, spill (both), writeback, colocated-read,\n"
      "                         stream-read, status-write\n"
      "  --inject-picture N     first picture that may take them (colocated-read: first B)\n"
      "  --inject-count N|all   bursts answered with an error, at points drawn from the seed\n"
      "                         (status-write: the status writes of N pictures in a row;\n"
      "                         all, colocated-read only: every burst of the picture)\n"
      "  --inject-beats B       first (the error on a read burst's first beat, the others\n"
      "                         OKAY) or every\n"
      "  --inject-resp R        slverr or decerr\n"
      "  --inject-data D        stream-read and status-write: zero (read data zero, write\n"
      "                         data dropped) or keep (the burst carries its data)\n"
      "  --truncate-picture N   cut the last slice of picture N short, frame not compared\n"
      "  --truncate-percent P   share of that slice's bytes kept\n"
      "  --empty-slice-data N   the slices of picture N end with the rbsp_stop_one_bit right\n"
      "                         after their headers, frame not compared\n"
      "  --spill-write-error N  SLVERR on the deblocking spill writes of column 1 in\n"
      "                         picture N, which must be the last, small build\n"
      "  --spill-error-burst B  1 or 2: the record's first or second burst\n"
      "  --target-cycles N      fail above N cycles per macroblock\n"
      "  --target-ref-bytes N   fail above N reference bytes per inter macroblock\n"
      "  --seed N\n");
}

int main(int argc, char **argv) {
  HostOptions  options;
  MemoryConfig memory;
  std::string  name       = "top";
  bool         first_beat = false;

  for (int i = 1; i < argc; ++i) {
    std::string arg  = argv[i];
    auto        next = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::printf("FAIL %s: option %s needs a value\n", name.c_str(), arg.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (arg == "--name") name = next();
    else if (arg == "--stream") options.stream_path = next();
    else if (arg == "--golden") options.golden_path = next();
    else if (arg == "--mb-types") options.mb_types_path = next();
    else if (arg == "--dump") options.dump_path = next();
    else if (arg == "--scenario") options.scenario = next();
    else if (arg == "--pitch") options.pitch = next();
    else if (arg == "--queue") options.queue_depth = std::atoi(next().c_str());
    else if (arg == "--fifo-buffers") options.lifo_buffers = false;
    else if (arg == "--pictures") options.max_pictures = std::atoi(next().c_str());
    else if (arg == "--access-units") options.access_units = true;
    else if (arg == "--picture-by-header") options.picture_by_header = true;
    else if (arg == "--reset-picture") options.reset_picture = std::atoi(next().c_str());
    else if (arg == "--reset-cycles") options.reset_cycles = std::strtoull(next().c_str(), nullptr, 0);
    else if (arg == "--reset-beats") options.reset_beats = std::strtoull(next().c_str(), nullptr, 0);
    else if (arg == "--reset-split") options.reset_split = next();
    else if (arg == "--reset-hold") options.reset_hold = std::atoi(next().c_str());
    else if (arg == "--reset-after-status-b")
      options.reset_after_status_b = std::atoi(next().c_str());
    else if (arg == "--hang") options.hang_cycles = std::strtoull(next().c_str(), nullptr, 0);
    else if (arg == "--mb-limit") options.mb_cycle_limit = std::strtoull(next().c_str(), nullptr, 0);
    else if (arg == "--seed") options.seed = std::strtoull(next().c_str(), nullptr, 0);
    else if (arg == "--in-order") memory.reorder = false;
    else if (arg == "--stall") memory.stall = next();
    else if (arg == "--stall-period") memory.stall_period = std::atoi(next().c_str());
    else if (arg == "--stall-length") memory.stall_length = std::atoi(next().c_str());
    else if (arg == "--allow-errors") options.allow_errors = true;
    else if (arg == "--model-status") options.model_status_path = next();
    else if (arg == "--motion-write-error") options.motion_write_error = std::atoi(next().c_str());
    else if (arg == "--inject-error") options.inject_traffic = next();
    else if (arg == "--inject-picture") options.inject_picture = std::atoi(next().c_str());
    else if (arg == "--truncate-picture") options.truncate_picture = std::atoi(next().c_str());
    else if (arg == "--truncate-percent") options.truncate_percent = std::atoi(next().c_str());
    else if (arg == "--inject-count") {
      std::string count    = next();
      options.inject_count = count == "all" ? 0 : std::atoi(count.c_str());
      if (count != "all" && options.inject_count == 0) options.inject_count = -1;
    }
    else if (arg == "--inject-beats") {
      std::string beats = next();
      if (beats != "first" && beats != "every") {
        std::printf("FAIL %s: injection beats must be first or every\n", name.c_str());
        return 2;
      }
      first_beat = beats == "first";
    }
    else if (arg == "--empty-slice-data") options.empty_picture = std::atoi(next().c_str());
    else if (arg == "--colocated-latency") memory.colocated_latency = std::atoi(next().c_str());
    else if (arg == "--inject-data") {
      std::string data = next();
      if (data != "zero" && data != "keep") {
        std::printf("FAIL %s: injection data must be zero or keep\n", name.c_str());
        return 2;
      }
      options.inject_data_kept = data == "keep";
    }
    else if (arg == "--inject-resp") {
      std::string resp    = next();
      options.inject_resp = resp == "decerr" ? 3 : resp == "slverr" ? 2 : 0;
    }
    else if (arg == "--spill-write-error") options.spill_write_error = std::atoi(next().c_str());
    else if (arg == "--spill-error-burst") options.spill_error_burst = std::atoi(next().c_str());
    else if (arg == "--target-cycles") options.target_cycles = std::atof(next().c_str());
    else if (arg == "--target-ref-bytes") options.target_ref_bytes = std::atof(next().c_str());
    else if (arg == "--ready") {
      memory.ready_percent = std::atoi(next().c_str());
      memory.valid_percent = memory.ready_percent;
    } else if (arg == "--latency") {
      std::string mode = next();
      int         low = 0, high = 0;
      char        tail = 0;
      if (mode == "fixed") {
        memory.latency_min   = 200;
        memory.latency_max   = 200;
        memory.ready_percent = 100;
        memory.valid_percent = 100;
      } else if (std::sscanf(mode.c_str(), "%d-%d%c", &low, &high, &tail) == 2 && low >= 1 &&
                 high >= low) {
        memory.latency_min = low;
        memory.latency_max = high;
      } else if (mode != "random") {
        std::printf("FAIL %s: latency must be random, fixed or MIN-MAX\n", name.c_str());
        return 2;
      }
    } else if (arg == "--help") {
      usage();
      return 0;
    } else {
      std::printf("FAIL %s: unknown option %s\n", name.c_str(), arg.c_str());
      usage();
      return 2;
    }
  }
  if (options.scenario == "reject-decode") {
    options.scenario           = "reject";
    options.reject_then_decode = true;
  }
  if (!memory.stall.empty() && memory.stall != "w-spill" && memory.stall != "b" &&
      memory.stall != "r" && memory.stall != "ref-slots") {
    std::printf("FAIL %s: unknown stall mode %s\n", name.c_str(), memory.stall.c_str());
    return 2;
  }
  const std::string &traffic = options.inject_traffic;
  if (!traffic.empty() && traffic != "spill-write" && traffic != "spill-read" && traffic != "spill" &&
      traffic != "writeback" && traffic != "colocated-read" && traffic != "stream-read" &&
      traffic != "status-write") {
    std::printf("FAIL %s: unknown injection traffic %s\n", name.c_str(), traffic.c_str());
    return 2;
  }
  if (options.inject_data_kept && traffic != "stream-read" && traffic != "status-write") {
    std::printf("FAIL %s: --inject-data keep applies to stream-read and status-write only\n",
                name.c_str());
    return 2;
  }
  if (!traffic.empty() && options.inject_resp == 0) {
    std::printf("FAIL %s: injection response must be slverr or decerr\n", name.c_str());
    return 2;
  }
  if (!traffic.empty() && (options.inject_count < 0 || options.inject_count > 8 ||
                           (options.inject_count == 0 && traffic != "colocated-read"))) {
    std::printf("FAIL %s: injection count must be 1 to 8, or all for colocated-read\n",
                name.c_str());
    return 2;
  }
  if (first_beat && traffic.empty()) {
    std::printf("FAIL %s: --inject-beats needs --inject-error\n", name.c_str());
    return 2;
  }
  if (options.empty_picture >= 0 &&
      (options.access_units || options.empty_picture == options.truncate_picture)) {
    std::printf("FAIL %s: --empty-slice-data takes neither --access-units nor the picture of "
                "--truncate-picture\n",
                name.c_str());
    return 2;
  }
  if (memory.colocated_latency < 0) {
    std::printf("FAIL %s: the co-located latency must not be negative\n", name.c_str());
    return 2;
  }
  if (options.truncate_percent < 0 || options.truncate_percent > 99) {
    std::printf("FAIL %s: the share of a cut slice must be 0 to 99 percent\n", name.c_str());
    return 2;
  }
  if (!options.reset_split.empty() && options.reset_split != "write" &&
      options.reset_split != "read") {
    std::printf("FAIL %s: unknown reset split %s\n", name.c_str(), options.reset_split.c_str());
    return 2;
  }
  if (options.reset_after_status_b >= 0 &&
      (options.scenario != "reset-hard" || !options.reset_split.empty() ||
       options.reset_after_status_b > 64)) {
    std::printf("FAIL %s: --reset-after-status-b takes 0 to 64 and the reset-hard scenario "
                "without --reset-split\n",
                name.c_str());
    return 2;
  }
  if (options.reset_hold < 1) {
    std::printf("FAIL %s: a hardware reset holds rst_n low for at least one cycle\n", name.c_str());
    return 2;
  }
  if (options.queue_depth < 1 || options.queue_depth > 4) {
    std::printf("FAIL %s: queue depth must be 1 to 4\n", name.c_str());
    return 2;
  }

  memory.seed      = options.seed;
  memory.max_reads = IDS_SMALL ? 8 : 32;
  Report report;
  int    result = 1;
  {
    Bench bench(IDS_SMALL != 0, memory, options.seed, report);
    bench.memory.error_first_beat = first_beat;
    Host  host(bench, options);
    try {
      if (host.load_stream()) result = host.run();
    } catch (const SimulationStopped &stop) {
      std::fflush(stderr);
      report.fail("simulation stopped by an RTL assertion at cycle " + std::to_string(stop.cycle) +
                  " " + host.position());
      result = 1;
    }
    for (const std::string &text : bench.memory.violations) report.fail("AXI: " + text);
    std::printf("cycles: %llu\n", (unsigned long long)bench.cycle);
  }

  if (result == 0 && !report.failed()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::string reason = report.failures().empty() ? "no verdict" : report.failures().front();
  std::printf("FAIL %s: %s (%zu errors)\n", name.c_str(), reason.c_str(), report.failures().size());
  return 1;
}
