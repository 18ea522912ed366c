// ============================================================================
// ids_bits.cpp : Annex B start code scan and RBSP extraction
// ============================================================================
#include "ids_bits.h"

namespace ids {

std::vector<NalUnit> split_annexb(const uint8_t *data, size_t size) {
    std::vector<NalUnit> units;
    std::vector<size_t>  starts;

    // start codes
    for (size_t i = 0; i + 2 < size; ++i) {
        if (data[i] == 0 && data[i + 1] == 0 && data[i + 2] == 1) {
            starts.push_back(i + 3);
            i += 2;
        }
    }

    for (size_t k = 0; k < starts.size(); ++k) {
        size_t begin = starts[k];
        size_t end   = (k + 1 < starts.size()) ? starts[k + 1] - 3 : size;
        // trailing_zero_8bits and the leading zero of a four-byte start code
        while (end > begin && data[end - 1] == 0 && k + 1 < starts.size()) --end;
        if (end <= begin) continue;

        NalUnit nal;
        nal.ref_idc = (data[begin] >> 5) & 3;
        nal.type    = data[begin] & 31;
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
