// ============================================================================
// ids_sg_cases.h : synthesized stream cases
// ============================================================================
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace ids_sg {

struct CaseResult {
    std::vector<uint8_t> stream;
    std::vector<uint8_t> known_frame;  // I420 samples of picture 0 when they are known exactly
    std::string          info;         // NAME=VALUE lines for the check script
};

struct CaseEntry {
    const char *name;
    const char *summary;
    bool (*build)(CaseResult &result);
};

const std::vector<CaseEntry> &synth_cases();
const std::vector<CaseEntry> &corner_cases();

// Varies the content of every case; 0 gives the checked-in streams
void set_seed_offset(uint64_t offset);

}  // namespace ids_sg
