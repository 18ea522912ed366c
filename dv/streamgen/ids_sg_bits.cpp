// ============================================================================
// ids_sg_bits.cpp : Annex B framing and emulation prevention
// ============================================================================
#include "ids_sg_bits.h"

#include <cstdio>

namespace ids_sg {

size_t BitReader::stop_bit() const {
    size_t n = size_;
    while (n > 0 && data_[n - 1] == 0) --n;
    if (n == 0) return 0;
    int tz = 0;
    while (!((data_[n - 1] >> tz) & 1)) ++tz;
    return (n - 1) * 8 + size_t(7 - tz);
}

void copy_bits(BitWriter &out, const std::vector<uint8_t> &data, size_t from, size_t to) {
    for (size_t p = from; p < to; ++p) out.bit((data[p >> 3] >> (7 - (p & 7))) & 1);
}

// ============================================================================
// Annex B
// ============================================================================
std::vector<Nal> split_annexb(const std::vector<uint8_t> &stream) {
    std::vector<Nal>    units;
    std::vector<size_t> starts;
    size_t              size = stream.size();

    // start codes
    for (size_t i = 0; i + 2 < size; ++i) {
        if (stream[i] == 0 && stream[i + 1] == 0 && stream[i + 2] == 1) {
            starts.push_back(i + 3);
            i += 2;
        }
    }

    for (size_t k = 0; k < starts.size(); ++k) {
        size_t begin = starts[k];
        size_t end   = (k + 1 < starts.size()) ? starts[k + 1] - 3 : size;
        size_t last  = end;
        while (last > begin && stream[last - 1] == 0) --last;
        if (last <= begin) continue;

        Nal nal;
        nal.ref_idc        = (stream[begin] >> 5) & 3;
        nal.type           = stream[begin] & 31;
        nal.trailing_zeros = end - last;

        // emulation prevention
        int zeros = 0;
        for (size_t i = begin + 1; i < last; ++i) {
            uint8_t b = stream[i];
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

std::vector<uint8_t> add_emulation_prevention(const std::vector<uint8_t> &rbsp) {
    std::vector<uint8_t> out;
    out.reserve(rbsp.size() + rbsp.size() / 64 + 4);
    int zeros = 0;
    for (uint8_t b : rbsp) {
        if (zeros >= 2 && b <= 3) {
            out.push_back(3);
            zeros = 0;
        }
        out.push_back(b);
        zeros = (b == 0) ? zeros + 1 : 0;
    }

    // An RBSP that ends in zero bytes (cabac_zero_words) gets a final 0x03.
    if (zeros >= 2) out.push_back(3);
    return out;
}

void append_payload(std::vector<uint8_t> &stream, const std::vector<uint8_t> &payload) {
    static const uint8_t kStart[4] = {0, 0, 0, 1};
    stream.insert(stream.end(), kStart, kStart + 4);
    stream.insert(stream.end(), payload.begin(), payload.end());
}

void append_nal(std::vector<uint8_t> &stream, int ref_idc, int type, const std::vector<uint8_t> &rbsp) {
    std::vector<uint8_t> payload;
    payload.push_back(uint8_t((ref_idc << 5) | type));
    std::vector<uint8_t> body = add_emulation_prevention(rbsp);
    payload.insert(payload.end(), body.begin(), body.end());
    append_payload(stream, payload);
}

// ============================================================================
// Files
// ============================================================================
bool read_file(const std::string &path, std::vector<uint8_t> &data) {
    FILE *f = fopen(path.c_str(), "rb");
    if (!f) return false;
    uint8_t buf[65536];
    size_t  n;
    while ((n = fread(buf, 1, sizeof(buf), f)) > 0) data.insert(data.end(), buf, buf + n);
    fclose(f);
    return true;
}

bool write_file(const std::string &path, const std::vector<uint8_t> &data) {
    FILE *f = fopen(path.c_str(), "wb");
    if (!f) return false;
    bool ok = fwrite(data.data(), 1, data.size(), f) == data.size();
    return fclose(f) == 0 && ok;
}

}  // namespace ids_sg
