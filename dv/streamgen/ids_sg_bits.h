// ============================================================================
// ids_sg_bits.h : bit writer, bit reader and NAL unit framing
// ============================================================================
#pragma once
#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace ids_sg {

// ----------------------------------------------------------------------------
// Bit writer
// ----------------------------------------------------------------------------
class BitWriter {
public:
    void put(uint32_t value, int bits) {
        for (int i = bits - 1; i >= 0; --i) bit((value >> i) & 1);
    }
    void bit(int value) {
        if ((count_ & 7) == 0) data_.push_back(0);
        if (value) data_.back() |= uint8_t(0x80 >> (count_ & 7));
        ++count_;
    }
    void ue(uint32_t value) {
        uint64_t code = uint64_t(value) + 1;
        int      len  = 0;
        while ((code >> len) > 1) ++len;
        put(0, len);
        put(uint32_t(code), len + 1);
    }
    void se(int32_t value) { ue(value > 0 ? uint32_t(2 * value - 1) : uint32_t(-2 * int64_t(value))); }
    void te(uint32_t value, uint32_t range) {
        if (range > 1)
            ue(value);
        else
            bit(!value);
    }
    void align_zero() {
        while (count_ & 7) bit(0);
    }
    void align_one() {
        while (count_ & 7) bit(1);
    }
    void trailing() {
        bit(1);
        align_zero();
    }
    void bytes(const uint8_t *data, size_t size) {
        for (size_t i = 0; i < size; ++i) put(data[i], 8);
    }

    size_t                      bits() const { return count_; }
    const std::vector<uint8_t> &data() const { return data_; }

private:
    std::vector<uint8_t> data_;
    size_t               count_ = 0;
};

// ----------------------------------------------------------------------------
// Bit reader over an RBSP
// ----------------------------------------------------------------------------
class BitReader {
public:
    BitReader(const uint8_t *data, size_t size) : data_(data), size_(size) {}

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
    uint32_t u(int bits) {
        uint32_t value = 0;
        for (int i = 0; i < bits; ++i) value = (value << 1) | bit();
        return value;
    }
    uint32_t ue() {
        int zeros = 0;
        while (!bit()) {
            if (++zeros > 31) {
                overrun_ = true;
                return 0;
            }
        }
        return zeros ? ((1u << zeros) - 1) + u(zeros) : 0;
    }
    int32_t se() {
        uint32_t k = ue();
        return (k & 1) ? int32_t((k + 1) >> 1) : -int32_t(k >> 1);
    }

    size_t pos() const { return pos_; }
    bool   overrun() const { return overrun_; }
    size_t stop_bit() const;
    bool   more_rbsp_data() const { return pos_ < stop_bit(); }

private:
    const uint8_t *data_;
    size_t         size_;
    size_t         pos_     = 0;
    bool           overrun_ = false;
};

// Copies bits [from, to) of a byte array to the writer
void copy_bits(BitWriter &out, const std::vector<uint8_t> &data, size_t from, size_t to);

// ----------------------------------------------------------------------------
// Seeded generator (splitmix64)
// ----------------------------------------------------------------------------
class Random {
public:
    explicit Random(uint64_t seed) : state_(seed) {}
    uint64_t next() {
        uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
        z          = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
        z          = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
        return z ^ (z >> 31);
    }
    int range(int lo, int hi) { return lo + int(next() % uint64_t(hi - lo + 1)); }
    bool chance(int percent) { return range(0, 99) < percent; }

private:
    uint64_t state_;
};

// ----------------------------------------------------------------------------
// NAL units
// ----------------------------------------------------------------------------
struct Nal {
    int                  ref_idc        = 0;
    int                  type           = 0;
    std::vector<uint8_t> rbsp;
    size_t               trailing_zeros = 0;
};

std::vector<Nal>     split_annexb(const std::vector<uint8_t> &stream);
std::vector<uint8_t> add_emulation_prevention(const std::vector<uint8_t> &rbsp);
void                 append_nal(std::vector<uint8_t> &stream, int ref_idc, int type, const std::vector<uint8_t> &rbsp);
void                 append_payload(std::vector<uint8_t> &stream, const std::vector<uint8_t> &payload);

bool read_file(const std::string &path, std::vector<uint8_t> &data);
bool write_file(const std::string &path, const std::vector<uint8_t> &data);

}  // namespace ids_sg
