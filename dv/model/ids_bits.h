// ============================================================================
// ids_bits.h : NAL unit split and RBSP bit reader
// ============================================================================
#pragma once
#include <cstdint>
#include <cstddef>
#include <vector>

namespace ids {

struct NalUnit {
    int                  type      = 0;
    int                  ref_idc   = 0;
    bool                 forbidden = false;
    std::vector<uint8_t> rbsp;
};

// Split an Annex B byte stream and remove emulation prevention bytes
std::vector<NalUnit> split_annexb(const uint8_t *data, size_t size);

// Reads past the end return zero and set the overrun flag.
class BitReader {
public:
    BitReader() = default;
    BitReader(const uint8_t *data, size_t size) : data_(data), size_(size) {}

    uint32_t u(int n) {
        uint32_t value = 0;
        for (int i = 0; i < n; ++i) value = (value << 1) | bit();
        return value;
    }
    uint32_t bit() {
        if (pos_ >= size_ * 8) {
            overrun_ = true;
            ++pos_;
            return 0;
        }
        uint32_t b = (data_[pos_ >> 3] >> (7 - (pos_ & 7))) & 1;
        ++pos_;
        return b;
    }
    uint32_t peek(int n) const {
        BitReader copy = *this;
        return copy.u(n);
    }
    uint32_t ue() {
        int zeros = 0;
        while (bit() == 0) {
            if (++zeros > 31) {
                overrun_ = true;
                return 0;
            }
        }
        if (zeros == 0) return 0;
        return ((1u << zeros) - 1) + u(zeros);
    }
    int32_t se() {
        uint32_t k = ue();
        return (k & 1) ? int32_t((k + 1) >> 1) : -int32_t(k >> 1);
    }
    void   skip(int n) { pos_ += n; }
    bool   byte_aligned() const { return (pos_ & 7) == 0; }
    void   align() { pos_ = (pos_ + 7) & ~size_t(7); }
    size_t pos() const { return pos_; }
    void   set_pos(size_t p) { pos_ = p; }
    size_t size_bits() const { return size_ * 8; }
    bool   overrun() const { return overrun_ || pos_ > size_ * 8; }
    const uint8_t *data() const { return data_; }
    size_t size() const { return size_; }

    // Position of the rbsp_stop_one_bit; trailing zero bytes are skipped
    size_t stop_bit_pos() const {
        size_t n = size_;
        while (n > 0 && data_[n - 1] == 0) --n;
        if (n == 0) return 0;
        uint8_t last = data_[n - 1];
        int tz = 0;
        while (!((last >> tz) & 1)) ++tz;
        return (n - 1) * 8 + (7 - tz);
    }
    bool more_rbsp_data() const { return pos_ < stop_bit_pos(); }

private:
    const uint8_t *data_    = nullptr;
    size_t         size_    = 0;
    size_t         pos_     = 0;
    bool           overrun_ = false;
};

}  // namespace ids
