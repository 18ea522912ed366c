// ============================================================================
// ids_bits.cpp : Annex B start code scan and RBSP extraction
// ============================================================================
#include "ids_bits.h"

namespace ids {

namespace {

// 0x000001 from pos on, or size
size_t next_start_code(const uint8_t *data, size_t size, size_t pos) {
    for (size_t i = pos; i + 2 < size; ++i)
        if (data[i] == 0 && data[i + 1] == 0 && data[i + 2] == 1) return i;
    return size;
}

// 0x000000 or 0x000001 from pos on, or size
size_t next_unit_end(const uint8_t *data, size_t size, size_t pos) {
    for (size_t i = pos; i + 2 < size; ++i)
        if (data[i] == 0 && data[i + 1] == 0 && data[i + 2] <= 1) return i;
    return size;
}

}  // namespace

std::vector<NalUnit> split_annexb(const uint8_t *data, size_t size) {
    std::vector<NalUnit> units;

    // A NAL unit ends at the next 0x000000 or 0x000001 (ITU-T H.264, clause
    // B.2). Bytes from there up to the next start code belong to no NAL unit,
    // which covers trailing zero bytes and whatever a damaged stream holds.
    size_t code = next_start_code(data, size, 0);
    while (code < size) {
        size_t begin = code + 3;
        size_t end   = next_unit_end(data, size, begin);
        code         = next_start_code(data, size, end);
        if (end <= begin) continue;

        NalUnit nal;
        nal.forbidden = (data[begin] >> 7) != 0;
        nal.ref_idc   = (data[begin] >> 5) & 3;
        nal.type      = data[begin] & 31;
        nal.rbsp.reserve(end - begin);

        // emulation prevention
        int zeros = 0;
        for (size_t i = begin + 1; i < end; ++i) {
            uint8_t b = data[i];
            if (zeros >= 2 && b == 3) {
                zeros = 0;
                continue;
            }
            nal.rbsp.push_back(b);
            zeros = (b == 0) ? zeros + 1 : 0;
        }
        units.push_back(std::move(nal));
    }
    return units;
}

}  // namespace ids
