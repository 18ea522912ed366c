// ============================================================================
// ids_host_damage.cpp : damaged streams against the model's picture status
// ============================================================================
#include <cstdarg>
#include <fstream>
#include <sstream>

#include "ids_host.h"
#include "ids_regs.h"

namespace harness {

namespace {

std::string format(const char *pattern, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char *pattern, ...) {
  char    text[256];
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

// Model error flags and the error class each one reports
struct FlagClass {
  uint32_t model_flag;
  uint32_t error_class;
};

// Uncovered macroblocks report MB_COUNT, as the Interface Specification,
// section 10.1 defines
constexpr FlagClass kFlagClasses[] = {
    {0x001, IDS_ERR_SYNTAX},      {0x002, IDS_ERR_TRUNC},     {0x004, IDS_ERR_MB_COUNT},
    {0x008, IDS_ERR_CABAC_TERM},  {0x010, IDS_ERR_SLICE_DROP}, {0x020, IDS_ERR_RANGE},
    {0x040, IDS_ERR_REF_MISSING}, {0x080, IDS_ERR_MB_COUNT},  {0x100, IDS_ERR_UNSUPPORTED},
};

}  // namespace

// ----------------------------------------------------------------------------
// Model status: "picture FLAGS CONCEALED SLICES" per picture in decode order
// ----------------------------------------------------------------------------
bool Host::load_model_status() {
  if (options_.model_status_path.empty()) return true;
  std::ifstream file(options_.model_status_path);
  if (!file) {
    report_.fail("cannot open model status " + options_.model_status_path);
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream words(line);
    std::string        tag, flags;
    ModelStatus        status;
    if (!(words >> tag >> flags >> status.concealed >> status.slices) || tag != "picture") {
      report_.fail("model status line not understood: " + line);
      return false;
    }
    uint32_t model_flags = uint32_t(std::stoul(flags, nullptr, 0));
    for (const FlagClass &entry : kFlagClasses) {
      if (model_flags & entry.model_flag) {
        status.err_flags |= 1u << entry.error_class;
        model_flags &= ~entry.model_flag;
      }
    }
    if (model_flags) {
      report_.fail("model status flag not mapped to an error class: " + line);
      return false;
    }
    model_status_.push_back(status);
  }
  if (model_status_.size() != pictures_.size()) {
    report_.fail(format("model status lists %zu pictures, the stream has %zu", model_status_.size(),
                        pictures_.size()));
    return false;
  }
  return true;
}

// RESULT, ERR_FLAGS, SLICE_COUNT and CONCEALED of a damaged picture
void Host::check_model_status(const Job &job, const uint8_t *record) {
  if (model_status_.empty() || job.picture < 0) return;
  const ModelStatus &status   = model_status_[size_t(job.picture)];
  uint32_t           expected = status.err_flags | (expects_axi(job) ? 1u << IDS_ERR_AXI : 0);
  struct Word {
    const char *name;
    uint32_t    offset;
    uint32_t    value;
  } words[] = {
      {"RESULT", 0x00, IDS_RESULT_DONE | (expected ? IDS_RESULT_ERROR : 0)},
      {"ERR_FLAGS", 0x04, expected},
      {"SLICE_COUNT", 0x20, status.slices},
      {"CONCEALED", 0x24, status.concealed},
  };
  for (const Word &word : words) {
    uint32_t value = get32(record, word.offset);
    if (value != word.value)
      report_.fail(format("picture %d status record %s: model 0x%08x, read 0x%08x", job.picture, word.name,
                          word.value, value));
  }
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c)
    if (status.err_flags & (1u << c)) ++model_class_pictures_[c];
  if (status.concealed) cover("damaged_picture_concealed");
}

// A class no picture reported must count zero, and one that a picture reported
// counts at least once per such picture
void Host::check_model_counters() {
  if (model_status_.empty()) return;
  for (uint32_t c = 0; c < IDS_NUM_ERR; ++c) {
    if (c == IDS_ERR_AXI || c == IDS_ERR_REJECT) continue;
    uint32_t value    = bench_.apb_read(IDS_ERR_COUNT(c));
    uint64_t pictures = model_class_pictures_[c];
    if ((pictures == 0 && value != 0) || value < pictures)
      report_.fail(format("ERR_COUNT%u reads %u, the model reports class %u in %llu pictures", c, value, c,
                          (unsigned long long)pictures));
  }
}

}  // namespace harness
