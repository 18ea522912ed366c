// ============================================================================
// ids_sg_damage.cpp : seeded damage of slice NAL units
// ============================================================================
#include "ids_sg_damage.h"

#include <algorithm>
#include <sstream>

#include "ids_sg_bits.h"
#include "ids_sg_syntax.h"

namespace ids_sg {

namespace {

enum Kind { kFlip, kTrunc, kDrop, kRepeat, kFirstMb, kOverrun, kOutside, kWrap, kRetry, kLeap, kKinds };

// "all" stops before outside, wrap, retry and leap, so that older seeds keep
// their streams
constexpr int kAllKinds = kOutside;

const char *const kKindNames[kKinds] = {"flip",    "trunc",   "drop", "repeat", "firstmb",
                                        "overrun", "outside", "wrap", "retry",  "leap"};

struct SliceNal {
    Nal         nal;
    bool        slice      = false;
    int         picture    = -1;
    int         index      = 0;
    SliceHeader header;
    Sps         sps;
    Pps         pps;
    size_t      data_start = 0;
    size_t      stop_bit   = 0;
    int         units      = 0;  // first_mb_in_slice range of the picture
    bool        mbaff      = false;
};

struct Plan {
    Kind kind  = kFlip;
    int  slice = 0;
};

bool parse_kinds(const std::string &text, std::vector<Kind> &kinds) {
    if (text == "all") {
        for (int k = 0; k < kAllKinds; ++k) kinds.push_back(Kind(k));
        return true;
    }
    std::istringstream in(text);
    std::string        item;
    while (std::getline(in, item, ',')) {
        auto at = std::find(kKindNames, kKindNames + kKinds, item);
        if (at == kKindNames + kKinds) return false;
        kinds.push_back(Kind(at - kKindNames));
    }
    return !kinds.empty();
}

// Header as edited, then the original slice data
std::vector<uint8_t> rebuild_slice(const SliceNal &s, const SliceHeader &sh) {
    BitWriter w;
    write_slice_header(w, s.sps, s.pps, sh);
    if (s.pps.cabac) {
        size_t aligned = (s.data_start + 7) & ~size_t(7);
        w.align_one();
        for (size_t i = aligned / 8; i < s.nal.rbsp.size(); ++i) w.put(s.nal.rbsp[i], 8);
    } else {
        copy_bits(w, s.nal.rbsp, s.data_start, s.stop_bit);
        w.trailing();
    }
    return w.data();
}

// First bit of slice_data(); CABAC data starts at a byte boundary
size_t data_bit(const SliceNal &s) { return s.pps.cabac ? (s.data_start + 7) & ~size_t(7) : s.data_start; }

}  // namespace

// ============================================================================
// Damage
// ============================================================================
bool damage_stream(uint64_t seed, const std::string &kind_text, const std::vector<uint8_t> &in,
                   std::vector<uint8_t> &out, std::string &log, std::string &error) {
    std::vector<Kind> kinds;
    if (!parse_kinds(kind_text, kinds)) {
        error = "unknown damage kind in " + kind_text;
        return false;
    }

    // NAL units with their parsed slice headers
    Sps                   sps_table[32];
    Pps                   pps_table[256];
    std::vector<SliceNal>         units;
    std::vector<int>              slice_count;
    std::vector<std::vector<int>> slice_starts;
    for (const Nal &nal : split_annexb(in)) {
        SliceNal s;
        s.nal = nal;
        if (nal.type == 7) {
            Sps sps;
            if (!parse_sps(nal.rbsp, sps)) {
                error = "bad SPS";
                return false;
            }
            sps_table[sps.id] = sps;
        } else if (nal.type == 8) {
            Pps pps;
            if (!parse_pps(nal.rbsp, sps_table, pps)) {
                error = "bad PPS";
                return false;
            }
            pps_table[pps.id] = pps;
        } else if (nal.type == 1 || nal.type == 5) {
            BitReader peek(nal.rbsp.data(), nal.rbsp.size());
            peek.ue();
            peek.ue();
            int pps_id = int(peek.ue());
            if (pps_id > 255 || !pps_table[pps_id].valid) {
                error = "slice refers to a missing PPS";
                return false;
            }
            s.slice = true;
            s.pps   = pps_table[pps_id];
            s.sps   = sps_table[s.pps.sps_id];
            BitReader r(nal.rbsp.data(), nal.rbsp.size());
            if (!parse_slice_header(r, nal.type, nal.ref_idc, s.sps, s.pps, s.header)) {
                error = "bad slice header";
                return false;
            }
            s.data_start = r.pos();
            s.stop_bit   = r.stop_bit();
            s.units      = s.sps.width_mbs * s.sps.height_mbs / (s.sps.mbaff ? 2 : 1);
            s.mbaff      = s.sps.mbaff;
            if (s.header.first_mb == 0) {
                slice_count.push_back(0);
                slice_starts.emplace_back();
            }
            if (slice_count.empty()) {
                error = "stream starts inside a picture";
                return false;
            }
            s.picture = int(slice_count.size()) - 1;
            s.index   = slice_count.back()++;
            slice_starts.back().push_back(s.header.first_mb);
        }
        units.push_back(s);
    }
    int pictures = int(slice_count.size());
    if (pictures < 2) {
        error = "damage needs at least two pictures";
        return false;
    }

    // One damage in about half of the pictures after the first, at least one
    Random            rng(Random(seed).next());
    std::vector<Plan> plan(size_t(pictures), Plan{kKinds, -1});
    int               damaged = 0;
    while (!damaged) {
        for (int p = 1; p < pictures; ++p) {
            if (plan[size_t(p)].slice >= 0 || !rng.chance(50)) continue;
            int               count = slice_count[size_t(p)];
            std::vector<Kind> usable;
            for (Kind k : kinds)
                if (k == kFlip || k == kTrunc || count > 1) usable.push_back(k);
            if (usable.empty()) continue;
            Plan &entry = plan[size_t(p)];
            entry.kind  = usable[size_t(rng.range(0, int(usable.size()) - 1))];
            if (entry.kind == kOverrun)
                entry.slice = count - 1;
            else if (entry.kind == kFlip || entry.kind == kTrunc)
                entry.slice = rng.range(0, count - 1);
            else
                entry.slice = rng.range(1, count - 1);
            ++damaged;
        }
    }

    // Emission
    std::ostringstream lines;
    for (const SliceNal &s : units) {
        if (!s.slice || plan[size_t(s.picture)].slice != s.index) {
            append_nal(out, s.nal.ref_idc, s.nal.type, s.nal.rbsp);
            continue;
        }
        Kind                 kind = plan[size_t(s.picture)].kind;
        std::vector<uint8_t> rbsp = s.nal.rbsp;
        size_t               from = data_bit(s);
        lines << "damage pic=" << s.picture << " slice=" << s.index << " kind=" << kKindNames[kind];

        // Small slices fall back to one flip
        size_t first_byte = from / 8 + 1, last_byte = s.stop_bit / 8;
        if (kind == kTrunc && first_byte > last_byte) kind = kFlip;
        SliceHeader sh = s.header;
        if (kind == kOverrun && s.units - sh.first_mb < 2) kind = kFirstMb;
        if (kind == kLeap && s.units - sh.first_mb < 2) kind = kRetry;

        switch (kind) {
            case kFlip: {
                int flips = rng.range(1, 3);
                for (int i = 0; i < flips && from < s.stop_bit; ++i) {
                    size_t bit = from + size_t(rng.next() % (s.stop_bit - from));
                    rbsp[bit / 8] ^= uint8_t(0x80 >> (bit & 7));
                    lines << " bit=" << bit;
                }
                append_nal(out, s.nal.ref_idc, s.nal.type, rbsp);
                break;
            }
            case kTrunc: {
                size_t cut = size_t(rng.range(int(first_byte), int(last_byte)));
                rbsp.resize(cut);
                while (!rbsp.empty() && rbsp.back() == 0) rbsp.pop_back();
                lines << " bytes=" << rbsp.size() << "/" << s.nal.rbsp.size();
                append_nal(out, s.nal.ref_idc, s.nal.type, rbsp);
                break;
            }
            case kDrop:
                break;
            case kRepeat:
                append_nal(out, s.nal.ref_idc, s.nal.type, rbsp);
                append_nal(out, s.nal.ref_idc, s.nal.type, rbsp);
                break;
            case kFirstMb: {
                int value = sh.first_mb;
                while (value == sh.first_mb) value = rng.range(1, s.units - 1);
                lines << " first_mb=" << sh.first_mb << "->" << value;
                sh.first_mb = value;
                append_nal(out, s.nal.ref_idc, s.nal.type, rebuild_slice(s, sh));
                break;
            }
            case kOverrun: {
                int shift = rng.range(1, std::min(8, s.units - sh.first_mb - 1));
                lines << " first_mb=" << sh.first_mb << "->" << sh.first_mb + shift;
                sh.first_mb += shift;
                append_nal(out, s.nal.ref_idc, s.nal.type, rebuild_slice(s, sh));
                break;
            }
            case kOutside: {
                // Past the pairs of an MBAFF picture but below its macroblock count
                int value = rng.range(s.units, 2 * s.units - 1);
                lines << " first_mb=" << sh.first_mb << "->" << value;
                sh.first_mb = value;
                append_nal(out, s.nal.ref_idc, s.nal.type, rebuild_slice(s, sh));
                break;
            }
            case kWrap: {
                // The slice's own address plus 2^16 macroblocks
                int value = sh.first_mb + (s.mbaff ? 1 << 15 : 1 << 16);
                lines << " first_mb=" << sh.first_mb << "->" << value;
                sh.first_mb = value;
                append_nal(out, s.nal.ref_idc, s.nal.type, rebuild_slice(s, sh));
                break;
            }
            case kRetry: {
                // A copy cut after its header fails in its first macroblock,
                // so the intact slice that follows starts past the last
                // decoded macroblock and must be decoded
                BitWriter w;
                write_slice_header(w, s.sps, s.pps, sh);
                if (s.pps.cabac) w.align_one();
                w.trailing();
                append_nal(out, s.nal.ref_idc, s.nal.type, w.data());
                append_nal(out, s.nal.ref_idc, s.nal.type, rbsp);
                break;
            }
            case kLeap: {
                // A copy moved forward and cut after its header fails in its
                // first macroblock. Every later slice that starts below the
                // copy's address, the intact slice included, must be dropped.
                const std::vector<int> &starts = slice_starts[size_t(s.picture)];
                int next = s.index + 1 < int(starts.size()) ? starts[size_t(s.index) + 1] : s.units;
                if (next <= sh.first_mb || next > s.units) next = s.units;
                int value = 0;
                if (next < s.units && (next - sh.first_mb < 2 || rng.chance(60)))
                    value = rng.range(next, s.units - 1);
                else
                    value = rng.range(sh.first_mb + 1, next - 1);
                lines << " first_mb=" << sh.first_mb << "->" << value << " next=" << next;
                SliceHeader moved = sh;
                moved.first_mb    = value;
                BitWriter w;
                write_slice_header(w, s.sps, s.pps, moved);
                if (s.pps.cabac) w.align_one();
                w.trailing();
                append_nal(out, s.nal.ref_idc, s.nal.type, w.data());
                append_nal(out, s.nal.ref_idc, s.nal.type, rbsp);
                break;
            }
            case kKinds:
                break;
        }
        if (kind != plan[size_t(s.picture)].kind) lines << " as=" << kKindNames[kind];
        lines << "\n";
    }
    log = lines.str();
    return true;
}

}  // namespace ids_sg
