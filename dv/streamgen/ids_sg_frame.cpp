// ============================================================================
// ids_sg_frame.cpp : byte stream framing edits of Annex B streams
// ============================================================================
#include "ids_sg_frame.h"

#include <algorithm>
#include <cstdlib>
#include <fstream>
#include <map>
#include <set>
#include <sstream>

#include "ids_sg_bits.h"
#include "ids_sg_syntax.h"

namespace ids_sg {

namespace {

// ============================================================================
// Framing file
// ============================================================================
// Lines are "slice [pic=LIST] [slice=LIST] EDIT...", "nal type=LIST
// [pic=LIST] EDIT...", "unit [pic=LIST] EDIT..." and "stream require=LIST",
// where LIST is "*" or comma-separated numbers. Pictures count in decode
// order, and a NAL unit that is not a slice belongs to the access unit that
// holds it (clause 7.4.1.2.3). Later lines win, and a rule that matches
// nothing is an error. NAL unit payloads are copied byte for byte.
//
//   slice, nal  start=3|4        start code length (4 where the standard
//                                requires a zero_byte)
//               trailing_zeros=N trailing_zero_8bits after the NAL unit
//               after=TYPE:LEN,...  NAL units inserted after this one, of LEN
//                                RBSP bytes (type 12 filler, others zero
//                                runs that take emulation prevention bytes)
//               grid=N           N filler NAL units after this one, whose
//                                zero runs start 17 bytes apart, so that one
//                                starts at every offset modulo 256 for N 256
//   slice       cabac_zero_words=N  0x0000 words after the slice's RBSP
//   unit        aud=1            access unit delimiter first
//               sets=1           copies of the last SPS and PPS ahead of
//                                the first slice
//               sets_zeros=N     trailing zeros after each of those copies
//               sei=LEN,...      user data SEI messages of LEN payload bytes
//                                (16 or more) ahead of the first slice, with
//                                zero runs in their payload
//               pad=R:M          a user data SEI ahead of the first slice,
//                                sized so that the byte after that slice
//                                lies at R modulo M (M at most 128) from the
//                                access unit's first byte
//   stream      require=NAME,... counts of the info line that must not be
//                                zero
struct Selector {
    bool          all = true;
    std::set<int> values;
    bool match(int v) const { return all || values.count(v); }
};

struct Rule {
    std::string                                      scope;
    Selector                                         pics, slices, types;
    std::vector<std::pair<std::string, std::string>> edits;
    int                                              line = 0;
    int                                              hits = 0;
};

struct Inserted {
    int type   = 12;
    int length = 1;
};

// Edits of one NAL unit after all rules are applied
struct NalEdits {
    int                   start_code     = 0;  // 0 keeps the source's
    int                   trailing_zeros = 0;
    int                   zero_words     = 0;
    int                   grid           = 0;
    std::vector<Inserted> after;
};

struct UnitEdits {
    bool             aud  = false;
    bool             sets = false;
    int              sets_zeros = 0;
    std::vector<int> sei;
    int              pad_residue = -1;
    int              pad_modulus = 0;
};

// One NAL unit of the source, payload with its emulation prevention bytes
struct SourceNal {
    int                  type       = 0;
    int                  start_code = 4;
    std::vector<uint8_t> payload;
    std::vector<uint8_t> rbsp;  // without the header byte
    int                  picture = 0;
    int                  slice   = -1;
    bool                 cabac   = false;
    NalEdits             edits;
};

std::vector<std::string> split(const std::string &text, char sep) {
    std::vector<std::string> parts;
    std::string              item;
    std::istringstream       in(text);
    while (std::getline(in, item, sep)) parts.push_back(item);
    return parts;
}

bool to_int(const std::string &text, int &value) {
    if (text.empty()) return false;
    char *end = nullptr;
    long  v   = strtol(text.c_str(), &end, 0);
    if (*end) return false;
    value = int(v);
    return true;
}

bool parse_selector(const std::string &text, Selector &sel) {
    if (text == "*") return true;
    sel.all = false;
    for (const std::string &item : split(text, ',')) {
        int v;
        if (!to_int(item, v)) return false;
        sel.values.insert(v);
    }
    return true;
}

bool load_rules(const std::string &path, std::vector<Rule> &rules, std::string &error) {
    std::ifstream in(path);
    if (!in) {
        error = "cannot open " + path;
        return false;
    }
    std::string text;
    int         line = 0;
    while (std::getline(in, text)) {
        ++line;
        size_t hash = text.find('#');
        if (hash != std::string::npos) text.resize(hash);
        std::istringstream words(text);
        Rule               rule;
        if (!(words >> rule.scope)) continue;
        rule.line = line;
        if (rule.scope != "slice" && rule.scope != "nal" && rule.scope != "unit" && rule.scope != "stream") {
            error = path + ":" + std::to_string(line) + ": unknown scope " + rule.scope;
            return false;
        }
        std::string word;
        while (words >> word) {
            size_t eq = word.find('=');
            if (eq == std::string::npos) {
                error = path + ":" + std::to_string(line) + ": expected NAME=VALUE";
                return false;
            }
            std::string name = word.substr(0, eq), value = word.substr(eq + 1);
            bool        ok   = true;
            if (name == "pic")
                ok = parse_selector(value, rule.pics);
            else if (name == "slice")
                ok = parse_selector(value, rule.slices);
            else if (name == "type")
                ok = parse_selector(value, rule.types);
            else
                rule.edits.push_back({name, value});
            if (!ok) {
                error = path + ":" + std::to_string(line) + ": bad selector " + word;
                return false;
            }
        }
        rules.push_back(rule);
    }
    return true;
}

// ============================================================================
// Source
// ============================================================================
std::vector<uint8_t> strip_emulation(const std::vector<uint8_t> &payload) {
    std::vector<uint8_t> rbsp;
    int                  zeros = 0;
    for (size_t i = 1; i < payload.size(); ++i) {
        if (zeros >= 2 && payload[i] == 3) {
            zeros = 0;
            continue;
        }
        rbsp.push_back(payload[i]);
        zeros = payload[i] == 0 ? zeros + 1 : 0;
    }
    return rbsp;
}

// NAL units with their start code length, trailing zeros dropped
std::vector<SourceNal> split_source(const std::vector<uint8_t> &in) {
    std::vector<SourceNal> units;
    std::vector<size_t>    starts;
    for (size_t i = 0; i + 2 < in.size(); ++i) {
        if (in[i] == 0 && in[i + 1] == 0 && in[i + 2] == 1) {
            starts.push_back(i + 3);
            i += 2;
        }
    }
    for (size_t k = 0; k < starts.size(); ++k) {
        size_t begin = starts[k];
        size_t end   = k + 1 < starts.size() ? starts[k + 1] - 3 : in.size();
        while (end > begin && in[end - 1] == 0) --end;
        if (end <= begin) continue;
        SourceNal nal;
        nal.type       = in[begin] & 31;
        nal.start_code = begin >= 4 && in[begin - 4] == 0 ? 4 : 3;
        nal.payload.assign(in.begin() + long(begin), in.begin() + long(end));
        nal.rbsp = strip_emulation(nal.payload);
        units.push_back(nal);
    }
    return units;
}

bool opens_unit(int type) { return type == 6 || type == 7 || type == 8 || type == 9 || (type >= 14 && type <= 18); }

// ============================================================================
// Inserted NAL units
// ============================================================================
std::vector<uint8_t> make_payload(int type, const std::vector<uint8_t> &rbsp) {
    std::vector<uint8_t> payload(1, uint8_t(type));
    std::vector<uint8_t> body = add_emulation_prevention(rbsp);
    payload.insert(payload.end(), body.begin(), body.end());
    return payload;
}

// Zero runs ending in 0x00 to 0x03, each of which takes an emulation
// prevention byte
std::vector<uint8_t> zero_runs(int length) {
    static const uint8_t kPattern[] = {0x00, 0x00, 0x00, 0x00, 0x00, 0x01, 0x00, 0x00, 0x02,
                                       0x00, 0x00, 0x03, 0x5A, 0x00, 0x00, 0x00};
    std::vector<uint8_t> data;
    for (int i = 0; i < length; ++i) data.push_back(kPattern[size_t(i) % sizeof kPattern]);
    return data;
}

std::vector<uint8_t> ignored_nal(const Inserted &unit) {
    std::vector<uint8_t> rbsp;
    if (unit.type == 12) {
        rbsp.assign(size_t(unit.length - 1), 0xFF);
    } else {
        rbsp = zero_runs(unit.length - 1);
    }
    rbsp.push_back(0x80);
    return make_payload(unit.type, rbsp);
}

// user_data_unregistered (payload type 5) of size bytes, the first 16 the
// UUID
std::vector<uint8_t> user_data_sei(int size, bool zeros) {
    std::vector<uint8_t> rbsp{5};
    int                  rest = size;
    while (rest >= 255) {
        rbsp.push_back(0xFF);
        rest -= 255;
    }
    rbsp.push_back(uint8_t(rest));
    for (int i = 0; i < 16; ++i) rbsp.push_back(uint8_t(0xA0 + i));
    std::vector<uint8_t> data = zeros ? zero_runs(size - 16) : std::vector<uint8_t>(size_t(size - 16), 0x55);
    rbsp.insert(rbsp.end(), data.begin(), data.end());
    rbsp.push_back(0x80);
    return make_payload(6, rbsp);
}

// ============================================================================
// Output
// ============================================================================
struct Piece {
    int                  start_code = 4;
    std::vector<uint8_t> payload;
    int                  trailing_zeros = 0;
    size_t               size() const { return size_t(start_code) + payload.size() + size_t(trailing_zeros); }
};

// Filler NAL units whose zero runs, trailing zeros and the next start code,
// begin 17 bytes apart
void add_grid(std::vector<Piece> &pieces, int count) {
    int zeros = 0;
    for (int i = 0; i < count; ++i) {
        Piece piece;
        piece.start_code = 3;
        piece.payload    = ignored_nal({12, 13 - zeros});
        zeros            = i % 4;
        piece.trailing_zeros = zeros;
        pieces.push_back(piece);
    }
}

// cabac_zero_words follow CABAC slice data only (clause 7.3.2.10)
bool apply_nal_edit(NalEdits &e, bool cabac, const std::string &name, const std::string &value) {
    if (name == "after") {
        e.after.clear();
        for (const std::string &item : split(value, ',')) {
            std::vector<std::string> f = split(item, ':');
            Inserted                 unit;
            if (f.size() != 2 || !to_int(f[0], unit.type) || !to_int(f[1], unit.length)) return false;
            // Only the types that may follow a slice of the same picture
            bool allowed = unit.type == 0 || unit.type == 12 || (unit.type >= 20 && unit.type <= 31);
            if (!allowed || unit.length < 1) return false;
            e.after.push_back(unit);
        }
        return true;
    }
    int v;
    if (!to_int(value, v) || v < 0) return false;
    if (name == "start" && (v == 3 || v == 4))
        e.start_code = v;
    else if (name == "trailing_zeros")
        e.trailing_zeros = v;
    else if (name == "grid")
        e.grid = v;
    else if (name == "cabac_zero_words" && cabac)
        e.zero_words = v;
    else
        return false;
    return true;
}

bool apply_unit_edit(UnitEdits &e, const std::string &name, const std::string &value) {
    if (name == "sei") {
        e.sei.clear();
        for (const std::string &item : split(value, ',')) {
            int v;
            if (!to_int(item, v) || v < 16) return false;
            e.sei.push_back(v);
        }
        return true;
    }
    if (name == "pad") {
        std::vector<std::string> f = split(value, ':');
        return f.size() == 2 && to_int(f[0], e.pad_residue) && to_int(f[1], e.pad_modulus) && e.pad_modulus >= 1 &&
               e.pad_modulus <= 128 && e.pad_residue >= 0 && e.pad_residue < e.pad_modulus;
    }
    int v;
    if (!to_int(value, v)) return false;
    if (name == "aud")
        e.aud = v != 0;
    else if (name == "sets")
        e.sets = v != 0;
    else if (name == "sets_zeros" && v >= 0)
        e.sets_zeros = v;
    else
        return false;
    return true;
}

// Pictures, slices and access units of the NAL units, and the emulation
// prevention bytes by place and following byte
bool scan_units(std::vector<SourceNal> &units, int &picture, size_t &last_sps, size_t &last_pps,
                std::map<std::string, int> &counts, std::string &error) {
    Sps  sps_table[32];
    Pps  pps_table[256];
    int  slice  = 0;
    bool opened = false;
    for (const char *name : {"header_ep", "data_ep_00", "data_ep_01", "data_ep_02", "data_ep_03", "end_ep", "sps_ep",
                             "pps_ep", "words_ep", "other_ep"})
        counts[name] = 0;
    for (size_t k = 0; k < units.size(); ++k) {
        SourceNal &nal = units[k];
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
        }
        size_t data_start = SIZE_MAX;
        if (nal.type == 1 || nal.type == 5) {
            BitReader peek(nal.rbsp.data(), nal.rbsp.size());
            int       first_mb = int(peek.ue());
            peek.ue();
            int pps_id = int(peek.ue());
            if (pps_id > 255 || !pps_table[pps_id].valid) {
                error = "slice refers to a missing PPS";
                return false;
            }
            const Pps  &pps = pps_table[pps_id];
            BitReader   r(nal.rbsp.data(), nal.rbsp.size());
            SliceHeader sh;
            if (!parse_slice_header(r, nal.type, (nal.payload[0] >> 5) & 3, sps_table[pps.sps_id], pps, sh)) {
                error = "bad slice header";
                return false;
            }
            data_start = r.pos();
            nal.cabac  = pps.cabac;
            if (first_mb == 0 || picture < 0) {
                if (!opened) ++picture;
                slice = 0;
            } else {
                ++slice;
            }
            opened    = false;
            nal.slice = slice;
        } else if (opens_unit(nal.type) && !opened && picture >= 0) {
            ++picture;
            opened = true;
        }
        nal.picture = std::max(picture, 0);
        if (nal.type == 7) last_sps = k;
        if (nal.type == 8) last_pps = k;

        // emulation prevention bytes by place and following byte
        size_t rbsp_bytes = 0;
        int    zeros      = 0;
        size_t stop       = BitReader(nal.rbsp.data(), nal.rbsp.size()).stop_bit();
        for (size_t i = 1; i < nal.payload.size(); ++i) {
            uint8_t byte = nal.payload[i];
            if (zeros >= 2 && byte == 3) {
                zeros = 0;
                std::string name;
                if (i + 1 == nal.payload.size())
                    name = nal.slice >= 0 ? "end_ep" : "other_ep";
                else if (nal.type == 7 || nal.type == 8)
                    name = nal.type == 7 ? "sps_ep" : "pps_ep";
                else if (nal.slice < 0)
                    name = "other_ep";
                else if (rbsp_bytes * 8 < data_start)
                    name = "header_ep";
                else if ((rbsp_bytes - 2) * 8 > stop)
                    name = "words_ep";
                else if (nal.payload[i + 1] <= 3)
                    name = "data_ep_0" + std::to_string(nal.payload[i + 1]);
                else
                    name = "other_ep";
                counts[name]++;
                continue;
            }
            ++rbsp_bytes;
            zeros = byte == 0 ? zeros + 1 : 0;
        }
    }
    return true;
}

}  // namespace

// ============================================================================
// Framing
// ============================================================================
bool frame_stream(const std::string &rules_path, const std::vector<uint8_t> &in, std::vector<uint8_t> &out,
                  std::string &info, std::string &error) {
    std::vector<Rule> rules;
    if (!load_rules(rules_path, rules, error)) return false;
    std::vector<SourceNal> units = split_source(in);

    int    picture  = -1;
    size_t last_sps = SIZE_MAX, last_pps = SIZE_MAX;
    std::map<std::string, int> counts;
    if (!scan_units(units, picture, last_sps, last_pps, counts, error)) return false;

    // Rules
    std::map<int, UnitEdits> unit_edits;
    std::vector<std::string> required;
    for (Rule &rule : rules) {
        auto bad = [&](const std::string &what) {
            error = rules_path + ":" + std::to_string(rule.line) + ": " + what;
            return false;
        };
        if (rule.scope == "stream") {
            for (auto &e : rule.edits) {
                if (e.first != "require") return bad("unknown stream edit " + e.first);
                for (const std::string &name : split(e.second, ',')) {
                    if (!counts.count(name)) return bad("unknown count " + name);
                    required.push_back(name);
                }
            }
            continue;
        }
        if (rule.scope == "unit") {
            for (int p = 0; p <= picture; ++p) {
                if (!rule.pics.match(p)) continue;
                ++rule.hits;
                for (auto &e : rule.edits)
                    if (!apply_unit_edit(unit_edits[p], e.first, e.second))
                        return bad("bad unit edit " + e.first + "=" + e.second);
            }
        } else {
            for (SourceNal &nal : units) {
                bool slice_nal = nal.slice >= 0;
                if ((rule.scope == "slice") != slice_nal) continue;
                if (!rule.pics.match(nal.picture) || !rule.types.match(nal.type)) continue;
                if (slice_nal && !rule.slices.match(nal.slice)) continue;
                ++rule.hits;
                for (auto &e : rule.edits)
                    if (!apply_nal_edit(nal.edits, nal.cabac, e.first, e.second))
                        return bad("bad edit " + e.first + "=" + e.second);
            }
        }
        if (!rule.hits) return bad("rule matched nothing");
    }

    // Pieces of each access unit
    std::vector<Piece> pieces;
    int                current = -1;
    size_t             unit_begin = 0;
    size_t             pad_at     = SIZE_MAX;
    UnitEdits          edits;
    auto               finish_pad = [&](size_t end_piece) {
        if (pad_at == SIZE_MAX) return true;
        size_t after = 0;
        for (size_t i = unit_begin; i <= end_piece; ++i) {
            if (i == pad_at) continue;
            after += pieces[i].size() - size_t(pieces[i].trailing_zeros);
            if (i < end_piece) after += size_t(pieces[i].trailing_zeros);
        }
        // A start code, header, payload type, one size byte and the stop
        // byte take 8 bytes, and the UUID 16
        int m     = edits.pad_modulus;
        int total = 24 + ((edits.pad_residue - int((after + 24) % size_t(m))) % m + m) % m;
        pieces[pad_at].payload = user_data_sei(total - 8, false);
        if (pieces[pad_at].size() != size_t(total)) {
            error = "padding SEI size";
            return false;
        }
        pad_at = SIZE_MAX;
        return true;
    };
    for (size_t k = 0; k < units.size(); ++k) {
        SourceNal &nal = units[k];
        if (nal.picture != current) {
            current    = nal.picture;
            unit_begin = pieces.size();
            edits      = unit_edits[current];
            if (edits.aud) {
                Piece aud;
                aud.payload = make_payload(9, {0xF0});
                pieces.push_back(aud);
            }
        }
        bool first_slice = nal.slice == 0;
        if (first_slice) {
            if (edits.sets && current > 0) {
                for (size_t at : {last_sps, last_pps}) {
                    Piece set;
                    set.payload        = units[at].payload;
                    set.trailing_zeros = edits.sets_zeros;
                    pieces.push_back(set);
                }
            }
            for (int size : edits.sei) {
                Piece sei;
                sei.payload = user_data_sei(size, true);
                pieces.push_back(sei);
            }
            if (edits.pad_modulus) {
                pad_at = pieces.size();
                pieces.push_back(Piece());
            }
        }

        Piece piece;
        piece.start_code = nal.edits.start_code ? nal.edits.start_code : nal.start_code;
        piece.payload    = nal.payload;
        if (nal.edits.zero_words) {
            if (piece.payload.back() == 0) {
                error = "slice ends in a zero byte";
                return false;
            }
            for (int w = 0; w < nal.edits.zero_words; ++w) piece.payload.insert(piece.payload.end(), {0, 0, 3});
        }
        piece.trailing_zeros = nal.edits.trailing_zeros;
        bool needs_zero_byte = nal.type == 7 || nal.type == 8 || pieces.size() == unit_begin;
        if (piece.start_code == 3 && needs_zero_byte) {
            error = "NAL unit " + std::to_string(k) + " (type " + std::to_string(nal.type) +
                    ") needs a zero_byte before its start code";
            return false;
        }
        pieces.push_back(piece);
        if (first_slice && !finish_pad(pieces.size() - 1)) return false;
        for (const Inserted &unit : nal.edits.after) {
            Piece extra;
            extra.start_code = 3;
            extra.payload    = ignored_nal(unit);
            pieces.push_back(extra);
        }
        add_grid(pieces, nal.edits.grid);
    }

    for (const Piece &piece : pieces) {
        static const uint8_t kStart[4] = {0, 0, 0, 1};
        out.insert(out.end(), kStart + 4 - piece.start_code, kStart + 4);
        out.insert(out.end(), piece.payload.begin(), piece.payload.end());
        out.insert(out.end(), size_t(piece.trailing_zeros), 0);
    }

    // Counts of the stream written
    std::vector<SourceNal> written = split_source(out);
    int                    pictures_out = -1;
    size_t                 sps_out = SIZE_MAX, pps_out = SIZE_MAX;
    counts.clear();
    if (!scan_units(written, pictures_out, sps_out, pps_out, counts, error)) return false;
    if (pictures_out != picture) {
        error = "framing changed the picture count";
        return false;
    }

    std::ostringstream line;
    line << "ep";
    for (auto &c : counts) line << " " << c.first << "=" << c.second;
    info = line.str() + "\n";
    for (const std::string &name : required) {
        if (!counts[name]) {
            error = "source stream has no " + name + " (" + line.str() + ")";
            return false;
        }
    }
    return true;
}

}  // namespace ids_sg
