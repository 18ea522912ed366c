// ============================================================================
// tb_h264.h : independent slice header, POC and list model for the testbench
// ============================================================================
#pragma once
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

namespace tb {

// Error classes, as in the unit's error vector
enum {
    E_TRUNC       = 0,
    E_SYNTAX      = 1,
    E_AXI         = 5,
    E_REF_MISSING = 7,
    E_SLICE_DROP  = 8,
    E_UNSUPPORTED = 9
};

// ============================================================================
// Bit writer and reader
// ============================================================================
struct BitWriter {
    std::vector<uint8_t> data;
    size_t               bits = 0;

    void bit(int b) {
        if ((bits & 7) == 0) data.push_back(0);
        if (b) data.back() |= uint8_t(0x80 >> (bits & 7));
        ++bits;
    }
    void u(int n, uint64_t v) {
        for (int i = n - 1; i >= 0; --i) bit(int((v >> i) & 1));
    }
    void ue(uint32_t v) {
        uint64_t x   = uint64_t(v) + 1;
        int      len = 0;
        while ((x >> len) > 1) ++len;
        u(len, 0);
        u(len + 1, x);
    }
    void se(int32_t v) { ue(v > 0 ? uint32_t(2 * int64_t(v) - 1) : uint32_t(-2 * int64_t(v))); }
    void trailing() {
        bit(1);
        while (bits & 7) bit(0);
    }
};

// Reads of bits at or past the stop bit count as truncation, as in the unit.
struct BitReader {
    const std::vector<uint8_t> *d = nullptr;
    size_t pos   = 0;
    size_t stop  = 0;
    bool   trunc = false;
    bool   code  = false;

    explicit BitReader(const std::vector<uint8_t> &v, size_t start = 0) : d(&v), pos(start) {
        stop = stop_bit(v);
    }
    static size_t stop_bit(const std::vector<uint8_t> &v) {
        size_t n = v.size();
        while (n > 0 && v[n - 1] == 0) --n;
        if (n == 0) return 0;
        int tz = 0;
        while (!((v[n - 1] >> tz) & 1)) ++tz;
        return (n - 1) * 8 + size_t(7 - tz);
    }
    int peek_bit(size_t p) const {
        if (p >= d->size() * 8) return 0;
        return ((*d)[p >> 3] >> (7 - (p & 7))) & 1;
    }
    bool failed() const { return trunc || code; }
    uint32_t u(int n) {
        if (failed()) return 0;
        if (pos + size_t(n) > stop) trunc = true;
        uint32_t v = 0;
        for (int i = 0; i < n; ++i) v = (v << 1) | uint32_t(peek_bit(pos + size_t(i)));
        pos += size_t(n);
        return v;
    }
    uint32_t ue() {
        if (failed()) return 0;
        int z = 0;
        while (z < 32 && !peek_bit(pos + size_t(z))) ++z;
        if (z == 32) {
            size_t left = stop > pos ? stop - pos : 0;
            if (left < 33) trunc = true;
            else code = true;
            return 0;
        }
        if (pos + size_t(2 * z + 1) > stop) trunc = true;
        pos += size_t(z + 1);
        uint32_t v = 0;
        for (int i = 0; i < z; ++i) v = (v << 1) | uint32_t(peek_bit(pos + size_t(i)));
        pos += size_t(z);
        return uint32_t((uint64_t(1) << z) - 1 + v);
    }
    int32_t se() {
        uint32_t k = ue();
        return (k & 1) ? int32_t((uint64_t(k) + 1) >> 1) : int32_t(-int64_t(k >> 1));
    }
};

// ============================================================================
// NAL units
// ============================================================================
struct Nal {
    int                  forbidden = 0;
    int                  ref_idc   = 0;
    int                  type      = 0;
    std::vector<uint8_t> rbsp;     // payload after emulation prevention removal
    std::vector<uint8_t> raw;      // header byte and escaped payload
};

inline std::vector<uint8_t> escape(const std::vector<uint8_t> &rbsp) {
    std::vector<uint8_t> out;
    int zeros = 0;
    for (uint8_t b : rbsp) {
        if (zeros >= 2 && b <= 3) {
            out.push_back(3);
            zeros = 0;
        }
        out.push_back(b);
        zeros = (b == 0) ? zeros + 1 : 0;
    }
    if (!out.empty() && out.back() == 0) out.push_back(3);
    return out;
}

// A NAL unit runs from its start code prefix to the next 0x000000 or
// 0x000001, or to the end of the stream (ITU-T H.264, Annex B.2). The bytes
// from there to the next prefix belong to no NAL unit.
inline size_t find_zeros(const std::vector<uint8_t> &s, size_t from, bool unit_end) {
    for (size_t i = from; i + 2 < s.size(); ++i)
        if (s[i] == 0 && s[i + 1] == 0 && (s[i + 2] == 1 || (unit_end && s[i + 2] == 0))) return i;
    return s.size();
}

inline std::vector<Nal> split(const std::vector<uint8_t> &s) {
    std::vector<Nal> out;
    size_t           code = find_zeros(s, 0, false);
    while (code < s.size()) {
        size_t b = code + 3;
        size_t e = find_zeros(s, b, true);
        code     = find_zeros(s, e, false);
        if (e <= b) continue;
        Nal n;
        n.forbidden = s[b] >> 7;
        n.ref_idc   = (s[b] >> 5) & 3;
        n.type      = s[b] & 31;
        n.raw.assign(s.begin() + long(b), s.begin() + long(e));
        int zeros = 0;
        for (size_t i = b + 1; i < e; ++i) {
            if (zeros >= 2 && s[i] == 3) {
                zeros = 0;
                continue;
            }
            n.rbsp.push_back(s[i]);
            zeros = (s[i] == 0) ? zeros + 1 : 0;
        }
        out.push_back(n);
    }
    return out;
}

// ============================================================================
// Picture parameters as the host hands them over
// ============================================================================
struct Params {
    int      width_mbs = 4, height_mbs = 4;
    int      frame_mbs_only = 1, mbaff = 0, direct_8x8 = 1;
    int      log2_max_frame_num = 4, poc_type = 0, log2_max_poc_lsb = 4;
    int      delta_poc_always_zero = 0;
    int32_t  offset_for_non_ref_pic = 0, offset_for_top_to_bottom_field = 0;
    int      num_ref_frames_in_poc_cycle = 0;
    std::vector<int32_t> offset_for_ref_frame;
    int      max_num_ref_frames = 1;
    int      entropy_coding_mode = 0, bottom_field_pic_order_present = 0;
    int      num_ref_idx_l0_default_minus1 = 0, num_ref_idx_l1_default_minus1 = 0;
    int      weighted_pred = 0, weighted_bipred_idc = 0;
    int      pic_init_qp_minus26 = 0, chroma_qp_index_offset = 0;
    int      deblocking_filter_control_present = 0, constrained_intra_pred = 0;
    int      redundant_pic_cnt_present = 0, transform_8x8_mode = 0;
    uint64_t poc_cycle_table = 0;

    int32_t expected_delta() const {
        uint32_t sum = 0;
        for (int32_t o : offset_for_ref_frame) sum += uint32_t(o);
        return int32_t(sum);
    }
    int32_t cycle_entry(int i) const {
        uint32_t sum = 0;
        for (int k = 0; k <= i; ++k) sum += uint32_t(offset_for_ref_frame[size_t(k)]);
        return int32_t(sum);
    }
};

inline void skip_scaling_list(BitReader &r, int size) {
    int last = 8, next = 8;
    for (int j = 0; j < size; ++j) {
        if (next != 0) next = (last + r.se() + 256) % 256;
        last = (next == 0) ? last : next;
    }
}

inline void parse_sps(const Nal &n, Params &p) {
    BitReader r(n.rbsp);
    int profile = int(r.u(8));
    r.u(16);
    r.ue();
    if (profile == 100 || profile == 110 || profile == 122 || profile == 244 || profile == 44 ||
        profile == 83 || profile == 86 || profile == 118 || profile == 128) {
        int chroma = int(r.ue());
        if (chroma == 3) r.u(1);
        r.ue();
        r.ue();
        r.u(1);
        if (r.u(1)) {
            for (int i = 0; i < (chroma != 3 ? 8 : 12); ++i)
                if (r.u(1)) skip_scaling_list(r, i < 6 ? 16 : 64);
        }
    }
    p.log2_max_frame_num = int(r.ue()) + 4;
    p.poc_type           = int(r.ue());
    if (p.poc_type == 0) {
        p.log2_max_poc_lsb = int(r.ue()) + 4;
    } else if (p.poc_type == 1) {
        p.delta_poc_always_zero          = int(r.u(1));
        p.offset_for_non_ref_pic         = r.se();
        p.offset_for_top_to_bottom_field = r.se();
        p.num_ref_frames_in_poc_cycle    = int(r.ue());
        p.offset_for_ref_frame.clear();
        for (int i = 0; i < p.num_ref_frames_in_poc_cycle; ++i) p.offset_for_ref_frame.push_back(r.se());
    }
    p.max_num_ref_frames = int(r.ue());
    r.u(1);
    p.width_mbs      = int(r.ue()) + 1;
    int map_units    = int(r.ue()) + 1;
    p.frame_mbs_only = int(r.u(1));
    p.mbaff          = p.frame_mbs_only ? 0 : int(r.u(1));
    p.direct_8x8     = int(r.u(1));
    p.height_mbs     = map_units * (2 - p.frame_mbs_only);
}

inline void parse_pps(const Nal &n, Params &p) {
    BitReader r(n.rbsp);
    r.ue();
    r.ue();
    p.entropy_coding_mode            = int(r.u(1));
    p.bottom_field_pic_order_present = int(r.u(1));
    if (r.ue() != 0) {
        std::fprintf(stderr, "slice groups are not used by the test streams\n");
        std::exit(2);
    }
    p.num_ref_idx_l0_default_minus1     = int(r.ue());
    p.num_ref_idx_l1_default_minus1     = int(r.ue());
    p.weighted_pred                     = int(r.u(1));
    p.weighted_bipred_idc               = int(r.u(2));
    p.pic_init_qp_minus26               = r.se();
    r.se();
    p.chroma_qp_index_offset            = r.se();
    p.deblocking_filter_control_present = int(r.u(1));
    p.constrained_intra_pred            = int(r.u(1));
    p.redundant_pic_cnt_present         = int(r.u(1));
}

// ============================================================================
// DPB and descriptor state
// ============================================================================
struct Slot {
    int     valid = 0, long_term = 0, ref_top = 0, ref_bottom = 0;
    int     frame_num = 0;
    int32_t poc_top = 0, poc_bottom = 0;
    bool is_ref() const { return valid && (ref_top || ref_bottom); }
};

struct Desc {
    int      cur_slot = 0;
    int32_t  prev_poc_msb = 0;
    uint32_t prev_poc_lsb = 0, prev_frame_num_offset = 0;
    int      prev_frame_num = 0;
};

struct Entry {
    int valid = 0, slot = 0, long_term = 0;
    bool operator==(const Entry &o) const {
        return valid == o.valid && slot == o.slot && long_term == o.long_term;
    }
};

struct Weight {
    int lw = 1, lo = 0, cbw = 1, cbo = 0, crw = 1, cro = 0;
};

struct Mmco {
    int      op = 0;
    uint32_t arg0 = 0, arg1 = 0;
};

// ============================================================================
// Slice header, parsed from the standard's syntax
// ============================================================================
struct Slice {
    int      ref_idc = 0, idr = 0;
    uint32_t first_mb = 0;
    int      type = 2;   // 0 P, 1 B, 2 I, 3 SP, 4 SI
    int      type_raw = 2;
    uint32_t frame_num = 0, idr_pic_id = 0, poc_lsb = 0, redundant = 0;
    int      field_pic = 0;
    int32_t  delta_bottom = 0, delta0 = 0, delta1 = 0;
    int      direct_spatial = 0, override = 0;
    uint32_t num_l0 = 0, num_l1 = 0;
    int      mod_flag[2] = {0, 0};
    std::vector<std::pair<int, uint32_t>> mods[2];
    uint32_t luma_log2 = 0, chroma_log2 = 0;
    std::vector<Weight> weights[2];
    std::vector<int>    weight_flags[2];   // bit 0 luma, bit 1 chroma
    int      no_output = 0, long_term_ref = 0, adaptive = 0;
    std::vector<Mmco> mmco;
    uint32_t cabac_init_idc = 0, dbf_idc = 0;
    int32_t  qp_delta = 0, alpha = 0, beta = 0;
    int      slice_qp = 26;

    // outcome
    bool     parsed = false;
    unsigned err = 0;
    size_t   data_bit = 0;

    bool inter() const { return type == 0 || type == 1; }
    bool is_b() const { return type == 1; }
    bool explicit_wp(const Params &p) const {
        return (type == 0 && p.weighted_pred) || (type == 1 && p.weighted_bipred_idc == 1);
    }
    int weight_mode(const Params &p) const {
        if (explicit_wp(p)) return 1;
        if (type == 1 && p.weighted_bipred_idc == 2) return 2;
        return 0;
    }
};

// Current POC and the values the next descriptor needs
struct Poc {
    int32_t  top = 0, bottom = 0;
    int32_t  msb = 0;
    uint32_t frame_num_offset = 0;
};

inline Poc compute_poc(const Slice &s, const Params &p, const Desc &d) {
    Poc out;
    uint32_t max_fn = 1u << p.log2_max_frame_num;
    if (p.poc_type == 0) {
        uint32_t max_lsb  = 1u << p.log2_max_poc_lsb;
        int32_t  prev_msb = s.idr ? 0 : d.prev_poc_msb;
        uint32_t prev_lsb = s.idr ? 0 : d.prev_poc_lsb;
        uint32_t lsb      = s.poc_lsb;
        int32_t  msb;
        if (lsb < prev_lsb && (prev_lsb - lsb) >= max_lsb / 2) msb = int32_t(uint32_t(prev_msb) + max_lsb);
        else if (lsb > prev_lsb && (lsb - prev_lsb) > max_lsb / 2) msb = int32_t(uint32_t(prev_msb) - max_lsb);
        else msb = prev_msb;
        out.msb    = msb;
        out.top    = int32_t(uint32_t(msb) + lsb);
        out.bottom = int32_t(uint32_t(out.top) + uint32_t(s.delta_bottom));
        return out;
    }
    uint32_t fno;
    if (s.idr) fno = 0;
    else if (uint32_t(d.prev_frame_num) > s.frame_num) fno = d.prev_frame_num_offset + max_fn;
    else fno = d.prev_frame_num_offset;
    out.frame_num_offset = fno;
    if (p.poc_type == 2) {
        uint32_t t = s.idr ? 0 : 2 * (fno + s.frame_num) - (s.ref_idc == 0 ? 1 : 0);
        out.top = out.bottom = int32_t(t);
        return out;
    }
    uint32_t abs_fn = p.num_ref_frames_in_poc_cycle ? fno + s.frame_num : 0;
    if (s.ref_idc == 0 && abs_fn > 0) abs_fn -= 1;
    uint32_t expected = 0;
    if (abs_fn > 0) {
        uint32_t n      = uint32_t(p.num_ref_frames_in_poc_cycle);
        uint32_t cycles = (abs_fn - 1) / n;
        uint32_t in_cyc = (abs_fn - 1) % n;
        expected = cycles * uint32_t(p.expected_delta()) + uint32_t(p.cycle_entry(int(in_cyc)));
    }
    if (s.ref_idc == 0) expected += uint32_t(p.offset_for_non_ref_pic);
    out.top    = int32_t(expected + uint32_t(s.delta0));
    out.bottom = int32_t(uint32_t(out.top) + uint32_t(p.offset_for_top_to_bottom_field) + uint32_t(s.delta1));
    return out;
}

// ============================================================================
// Reference lists
// ============================================================================
struct Lists {
    std::vector<Entry> list[2];
    int  conceal_slot  = 0;
    bool any_ref       = false;
    bool missing       = false;
    bool mod_error     = false;
};

inline int64_t frame_poc(const Slot &s) { return std::min<int64_t>(s.poc_top, s.poc_bottom); }

inline int pic_num(const Slot &s, uint32_t frame_num, uint32_t max_fn) {
    return (uint32_t(s.frame_num) > frame_num) ? s.frame_num - int(max_fn) : s.frame_num;
}

inline Lists init_lists(const Slice &sl, const Params &p, const std::vector<Slot> &dpb, int cur,
                        int64_t cur_poc) {
    Lists    out;
    uint32_t max_fn = 1u << p.log2_max_frame_num;
    int64_t  best   = -1;
    for (int s = 0; s < int(dpb.size()); ++s) {
        if (s == cur || !dpb[size_t(s)].is_ref()) continue;
        int64_t dist = frame_poc(dpb[size_t(s)]) - cur_poc;
        if (dist < 0) dist = -dist;
        if (best < 0 || dist < best) {
            best             = dist;
            out.conceal_slot = s;
        }
        out.any_ref = true;
    }

    struct Key {
        int     cls;
        int64_t key;
        int     slot;
        int     lt;
    };
    for (int l = 0; l < (sl.is_b() ? 2 : 1); ++l) {
        std::vector<Key> keys;
        for (int s = 0; s < int(dpb.size()); ++s) {
            const Slot &d = dpb[size_t(s)];
            if (s == cur || !d.is_ref()) continue;
            Key k{0, 0, s, d.long_term};
            if (d.long_term) {
                k.cls = sl.is_b() ? 2 : 1;
                k.key = d.frame_num;
            } else if (!sl.is_b()) {
                k.cls = 0;
                k.key = -pic_num(d, sl.frame_num, max_fn);
            } else {
                bool below = frame_poc(d) < cur_poc;
                k.cls      = (below ^ (l == 1)) ? 0 : 1;
                k.key      = below ? -frame_poc(d) : frame_poc(d);
            }
            keys.push_back(k);
        }
        std::sort(keys.begin(), keys.end(), [](const Key &a, const Key &b) {
            if (a.cls != b.cls) return a.cls < b.cls;
            if (a.key != b.key) return a.key < b.key;
            return a.slot < b.slot;
        });
        for (const Key &k : keys) out.list[l].push_back(Entry{1, k.slot, k.lt});
    }
    if (sl.is_b() && out.list[1].size() > 1 && out.list[0] == out.list[1])
        std::swap(out.list[1][0], out.list[1][1]);

    uint32_t num[2] = {sl.num_l0, sl.num_l1};
    for (int l = 0; l < 2; ++l) out.list[l].resize(num[l] + 2);   // one spare entry
    for (int l = 0; l < 2; ++l)
        for (size_t k = num[l] + 1; k < out.list[l].size(); ++k) out.list[l][k] = Entry{};
    return out;
}

// Applies the list modification of clause 8.2.4.3; false on an illegal operation
inline bool modify_lists(const Slice &sl, const Params &p, const std::vector<Slot> &dpb, int cur,
                         Lists &ls) {
    uint32_t max_fn = 1u << p.log2_max_frame_num;
    for (int l = 0; l < (sl.is_b() ? 2 : 1); ++l) {
        int64_t  pred    = sl.frame_num;
        uint32_t num     = l ? sl.num_l1 : sl.num_l0;
        uint32_t ref_idx = 0;
        std::vector<Entry> &L = ls.list[l];
        for (auto &m : sl.mods[l]) {
            if ((m.first != 2 && m.second >= max_fn) || ref_idx > num) return false;
            Entry pic{};
            if (m.first != 2) {
                int64_t nowrap;
                if (m.first == 0) {
                    nowrap = pred - int64_t(m.second + 1);
                    if (nowrap < 0) nowrap += max_fn;
                } else {
                    nowrap = pred + int64_t(m.second + 1);
                    if (nowrap >= int64_t(max_fn)) nowrap -= max_fn;
                }
                pred = nowrap;
                int64_t target = nowrap > int64_t(sl.frame_num) ? nowrap - max_fn : nowrap;
                for (int s = 0; s < int(dpb.size()); ++s) {
                    const Slot &d = dpb[size_t(s)];
                    if (s != cur && d.is_ref() && !d.long_term &&
                        pic_num(d, sl.frame_num, max_fn) == target) {
                        pic = Entry{1, s, 0};
                        break;
                    }
                }
            } else {
                for (int s = 0; s < int(dpb.size()); ++s) {
                    const Slot &d = dpb[size_t(s)];
                    if (s != cur && d.is_ref() && d.long_term && uint32_t(d.frame_num) == m.second) {
                        pic = Entry{1, s, 1};
                        break;
                    }
                }
                pic.long_term = 1;
            }
            for (uint32_t c = num + 1; c > ref_idx; --c) L[c] = L[c - 1];
            L[ref_idx++] = pic;
            uint32_t n = ref_idx;
            for (uint32_t c = ref_idx; c <= num + 1; ++c) {
                bool same = pic.valid && L[c].valid && L[c].slot == pic.slot;
                if (!same) L[n++] = L[c];
            }
        }
    }
    return true;
}

inline void finish_lists(const Slice &sl, Lists &ls) {
    uint32_t num[2] = {sl.num_l0, sl.num_l1};
    for (int l = 0; l < (sl.is_b() ? 2 : 1); ++l) {
        ls.list[l].resize(num[l] + 1);
        for (auto &e : ls.list[l]) {
            if (!e.valid) {
                e.slot      = ls.conceal_slot;
                e.long_term = 0;
                ls.missing  = true;
            }
        }
    }
    if (!sl.is_b()) ls.list[1].clear();
    if (!sl.inter()) ls.list[0].clear();
}

// ============================================================================
// Slice header parse with the unit's checks and abort points
// ============================================================================
inline void parse_slice(const Nal &n, const Params &p, Slice &s) {
    BitReader r(n.rbsp);
    s.ref_idc   = n.ref_idc;
    s.idr       = (n.type == 5);
    auto fail   = [&](unsigned e) { s.err |= 1u << e; };
    auto rd_bad = [&]() {
        if (r.trunc) fail(E_TRUNC);
        else if (r.code) fail(E_SYNTAX);
        return r.failed();
    };
    int pic_size = p.width_mbs * p.height_mbs;

    s.first_mb = r.ue();
    if (rd_bad()) return;
    if ((uint64_t(s.first_mb) << p.mbaff) >= uint64_t(pic_size)) return fail(E_SLICE_DROP);
    s.type_raw = int(r.ue());
    if (rd_bad()) return;
    if (s.type_raw > 9) return fail(E_SYNTAX);
    s.type = s.type_raw % 5;
    if (s.type >= 3) return fail(E_UNSUPPORTED);
    uint32_t pps = r.ue();
    if (rd_bad()) return;
    if (pps > 255) return fail(E_SYNTAX);
    s.frame_num = r.u(p.log2_max_frame_num);
    if (rd_bad()) return;
    if (!p.frame_mbs_only) {
        s.field_pic = int(r.u(1));
        if (rd_bad()) return;
        if (s.field_pic) return fail(E_UNSUPPORTED);
    }
    if (s.idr) {
        s.idr_pic_id = r.ue();
        if (rd_bad()) return;
        if (s.idr_pic_id > 65535) return fail(E_SYNTAX);
    }
    if (p.poc_type == 0) {
        s.poc_lsb = r.u(p.log2_max_poc_lsb);
        if (p.bottom_field_pic_order_present) s.delta_bottom = r.se();
        if (rd_bad()) return;
    }
    if (p.poc_type == 1 && !p.delta_poc_always_zero) {
        s.delta0 = r.se();
        if (p.bottom_field_pic_order_present) s.delta1 = r.se();
        if (rd_bad()) return;
    }
    if (p.redundant_pic_cnt_present) {
        s.redundant = r.ue();
        if (rd_bad()) return;
        if (s.redundant > 127) return fail(E_SYNTAX);
        if (s.redundant) return;
    }
    s.num_l0 = s.inter() ? uint32_t(p.num_ref_idx_l0_default_minus1) : 0;
    s.num_l1 = s.is_b() ? uint32_t(p.num_ref_idx_l1_default_minus1) : 0;
    if (s.is_b()) {
        s.direct_spatial = int(r.u(1));
        if (rd_bad()) return;
    }
    if (s.inter()) {
        s.override = int(r.u(1));
        if (rd_bad()) return;
        if (s.override) {
            s.num_l0 = r.ue();
            if (rd_bad()) return;
            if (s.is_b()) {
                s.num_l1 = r.ue();
                if (rd_bad()) return;
            }
        }
        if (s.num_l0 > 15 || s.num_l1 > 15) return fail(E_SYNTAX);
        for (int l = 0; l < (s.is_b() ? 2 : 1); ++l) {
            s.mod_flag[l] = int(r.u(1));
            if (rd_bad()) return;
            if (!s.mod_flag[l]) continue;
            uint32_t num   = l ? s.num_l1 : s.num_l0;
            uint32_t count = 0;
            for (;;) {
                uint32_t idc = r.ue();
                if (rd_bad()) return;
                if (idc > 3) return fail(E_SYNTAX);
                if (idc == 3) break;
                uint32_t v = r.ue();
                if (rd_bad()) return;
                if ((idc != 2 && v >= (1u << p.log2_max_frame_num)) || count > num)
                    return fail(E_SYNTAX);
                s.mods[l].push_back({int(idc), v});
                ++count;
            }
        }
    }
    if (s.explicit_wp(p)) {
        s.luma_log2 = r.ue();
        if (rd_bad()) return;
        if (s.luma_log2 > 7) return fail(E_SYNTAX);
        s.chroma_log2 = r.ue();
        if (rd_bad()) return;
        if (s.chroma_log2 > 7) return fail(E_SYNTAX);
        for (int l = 0; l < (s.is_b() ? 2 : 1); ++l) {
            uint32_t num = l ? s.num_l1 : s.num_l0;
            for (uint32_t i = 0; i <= num; ++i) {
                Weight w;
                w.lw = 1 << s.luma_log2;
                w.cbw = w.crw = 1 << s.chroma_log2;
                int flags = 0;
                int32_t v[6];
                if (r.u(1)) {
                    flags |= 1;
                    for (int k = 0; k < 2; ++k) {
                        v[k] = r.se();
                        if (rd_bad()) return;
                        if (v[k] < -128 || v[k] > 127) return fail(E_SYNTAX);
                    }
                    w.lw = v[0];
                    w.lo = v[1];
                }
                if (rd_bad()) return;
                if (r.u(1)) {
                    flags |= 2;
                    for (int k = 2; k < 6; ++k) {
                        v[k] = r.se();
                        if (rd_bad()) return;
                        if (v[k] < -128 || v[k] > 127) return fail(E_SYNTAX);
                    }
                    w.cbw = v[2];
                    w.cbo = v[3];
                    w.crw = v[4];
                    w.cro = v[5];
                }
                if (rd_bad()) return;
                s.weights[l].push_back(w);
                s.weight_flags[l].push_back(flags);
            }
        }
    }
    if (s.ref_idc) {
        if (s.idr) {
            s.no_output     = int(r.u(1));
            s.long_term_ref = int(r.u(1));
            if (rd_bad()) return;
        } else {
            s.adaptive = int(r.u(1));
            if (rd_bad()) return;
            while (s.adaptive) {
                Mmco m;
                m.op = int(r.ue());
                if (rd_bad()) return;
                if (m.op > 6) return fail(E_SYNTAX);
                if (m.op == 0) break;
                if (m.op == 1 || m.op == 2 || m.op == 3) {
                    m.arg0 = r.ue();
                    if (rd_bad()) return;
                }
                if (m.op == 3 || m.op == 4 || m.op == 6) {
                    m.arg1 = r.ue();
                    if (rd_bad()) return;
                    if (m.arg1 > 255) return fail(E_SYNTAX);
                }
                s.mmco.push_back(m);
            }
        }
    }
    if (p.entropy_coding_mode && s.type != 2) {
        s.cabac_init_idc = r.ue();
        if (rd_bad()) return;
        if (s.cabac_init_idc > 2) return fail(E_SYNTAX);
    }
    s.qp_delta = r.se();
    if (rd_bad()) return;
    s.slice_qp = 26 + p.pic_init_qp_minus26 + s.qp_delta;
    if (s.slice_qp < 0 || s.slice_qp > 51) return fail(E_SYNTAX);
    if (p.deblocking_filter_control_present) {
        s.dbf_idc = r.ue();
        if (rd_bad()) return;
        if (s.dbf_idc > 2) return fail(E_SYNTAX);
        if (s.dbf_idc != 1) {
            s.alpha = r.se();
            if (rd_bad()) return;
            if (s.alpha < -6 || s.alpha > 6) return fail(E_SYNTAX);
            s.beta = r.se();
            if (rd_bad()) return;
            if (s.beta < -6 || s.beta > 6) return fail(E_SYNTAX);
        }
    }
    s.parsed   = true;
    s.data_bit = r.pos;
}

// ============================================================================
// Slice writer for the project's own streams
// ============================================================================
inline std::vector<uint8_t> write_slice(const Slice &s, const Params &p,
                                        const std::vector<uint8_t> &payload, int tail_bits,
                                        uint32_t tail_value) {
    BitWriter w;
    w.ue(s.first_mb);
    w.ue(uint32_t(s.type_raw));
    w.ue(0);
    w.u(p.log2_max_frame_num, s.frame_num);
    if (!p.frame_mbs_only) w.u(1, uint32_t(s.field_pic));
    if (s.idr) w.ue(s.idr_pic_id);
    if (p.poc_type == 0) {
        w.u(p.log2_max_poc_lsb, s.poc_lsb);
        if (p.bottom_field_pic_order_present) w.se(s.delta_bottom);
    }
    if (p.poc_type == 1 && !p.delta_poc_always_zero) {
        w.se(s.delta0);
        if (p.bottom_field_pic_order_present) w.se(s.delta1);
    }
    if (p.redundant_pic_cnt_present) w.ue(s.redundant);
    if (s.is_b()) w.u(1, uint32_t(s.direct_spatial));
    if (s.inter()) {
        w.u(1, uint32_t(s.override));
        if (s.override) {
            w.ue(s.num_l0);
            if (s.is_b()) w.ue(s.num_l1);
        }
        for (int l = 0; l < (s.is_b() ? 2 : 1); ++l) {
            w.u(1, uint32_t(s.mod_flag[l]));
            if (!s.mod_flag[l]) continue;
            for (auto &m : s.mods[l]) {
                w.ue(uint32_t(m.first));
                w.ue(m.second);
            }
            w.ue(3);
        }
    }
    if (s.explicit_wp(p)) {
        w.ue(s.luma_log2);
        w.ue(s.chroma_log2);
        for (int l = 0; l < (s.is_b() ? 2 : 1); ++l) {
            for (size_t i = 0; i < s.weights[l].size(); ++i) {
                const Weight &x = s.weights[l][i];
                int f = s.weight_flags[l][i];
                w.u(1, uint32_t(f & 1));
                if (f & 1) {
                    w.se(x.lw);
                    w.se(x.lo);
                }
                w.u(1, uint32_t((f >> 1) & 1));
                if (f & 2) {
                    w.se(x.cbw);
                    w.se(x.cbo);
                    w.se(x.crw);
                    w.se(x.cro);
                }
            }
        }
    }
    if (s.ref_idc) {
        if (s.idr) {
            w.u(1, uint32_t(s.no_output));
            w.u(1, uint32_t(s.long_term_ref));
        } else {
            w.u(1, uint32_t(s.adaptive));
            if (s.adaptive) {
                for (auto &m : s.mmco) {
                    w.ue(uint32_t(m.op));
                    if (m.op == 1 || m.op == 2 || m.op == 3) w.ue(m.arg0);
                    if (m.op == 3 || m.op == 4 || m.op == 6) w.ue(m.arg1);
                }
                w.ue(0);
            }
        }
    }
    if (p.entropy_coding_mode && s.type != 2) w.ue(s.cabac_init_idc);
    w.se(s.qp_delta);
    if (p.deblocking_filter_control_present) {
        w.ue(s.dbf_idc);
        if (s.dbf_idc != 1) {
            w.se(s.alpha);
            w.se(s.beta);
        }
    }
    for (uint8_t b : payload) w.u(8, b);
    w.u(tail_bits, tail_value);
    w.trailing();
    return w.data;
}

}  // namespace tb
