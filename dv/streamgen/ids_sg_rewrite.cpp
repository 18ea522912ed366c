// ============================================================================
// ids_sg_rewrite.cpp : header rewriting of existing Annex B streams
// ============================================================================
#include "ids_sg_rewrite.h"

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
// Edit file
// ============================================================================
// A line is "pps NAME=VALUE ...", "stream NAME=VALUE ..." or
// "slice [pic=LIST] [slice=LIST] [type=I|P|B] NAME=VALUE ...", where LIST is
// "*" or comma-separated decode-order indices. Later lines win. A slice rule
// that matches no slice is an error, so a changed source cannot make an edit
// silently vanish. The names are listed below.
//
//   pps    deblocking_filter_control_present_flag, weighted_pred_flag,
//          weighted_bipred_idc, num_ref_idx_l0_default_active,
//          num_ref_idx_l1_default_active
//   stream keep_pictures (drops every later picture)
//   slice  disable_deblocking_filter_idc, slice_alpha_c0_offset_div2,
//          slice_beta_offset_div2, slice_qp_delta, first_mb_in_slice,
//          frame_num, long_term_reference_flag, num_ref_idx_l0_active,
//          num_ref_idx_l1_active, mmco=OP[:ARG[:ARG]],... or none (ARGs as
//          coded, operation 6 takes long_term_frame_idx), mod_l0 and
//          mod_l1=IDC:VALUE,... or none, explicit_weights=LUMA_DENOM:
//          CHROMA_DENOM:SEED, cabac_zero_words, trailing_zero_bytes, drop,
//          cut_after_header (no slice data), truncate=PERCENT% and
//          corrupt=PERCENT%:XOR of the NAL unit
struct Selector {
    bool          all = true;
    std::set<int> values;
    bool match(int v) const { return all || values.count(v); }
};

struct SliceRule {
    Selector                                         pics;
    Selector                                         slices;
    int                                              type = -1;
    std::vector<std::pair<std::string, std::string>> edits;
    int                                              line = 0;
};

struct EditSet {
    std::vector<std::pair<std::string, std::string>> pps;
    std::vector<SliceRule>                           slices;
    int                                              keep_pictures = -1;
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

bool load_edits(const std::string &path, EditSet &set, std::string &error) {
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
        std::string        scope;
        if (!(words >> scope)) continue;

        SliceRule   rule;
        std::string word;
        rule.line = line;
        while (words >> word) {
            size_t eq = word.find('=');
            if (eq == std::string::npos) {
                error = path + ":" + std::to_string(line) + ": expected NAME=VALUE";
                return false;
            }
            std::string name = word.substr(0, eq), value = word.substr(eq + 1);
            bool        ok = true;
            if (scope == "slice" && name == "pic")
                ok = parse_selector(value, rule.pics);
            else if (scope == "slice" && name == "slice")
                ok = parse_selector(value, rule.slices);
            else if (scope == "slice" && name == "type")
                rule.type = value == "P" ? kSliceP : value == "B" ? kSliceB : value == "I" ? kSliceI : -2;
            else
                rule.edits.push_back({name, value});
            if (!ok || rule.type == -2) {
                error = path + ":" + std::to_string(line) + ": bad selector " + word;
                return false;
            }
        }

        if (scope == "pps") {
            set.pps.insert(set.pps.end(), rule.edits.begin(), rule.edits.end());
        } else if (scope == "stream") {
            for (auto &e : rule.edits) {
                if (e.first != "keep_pictures" || !to_int(e.second, set.keep_pictures)) {
                    error = path + ":" + std::to_string(line) + ": unknown stream edit " + e.first;
                    return false;
                }
            }
        } else if (scope == "slice") {
            set.slices.push_back(rule);
        } else {
            error = path + ":" + std::to_string(line) + ": unknown scope " + scope;
            return false;
        }
    }
    return true;
}

// ============================================================================
// Field edits
// ============================================================================
bool edit_pps(Pps &pps, const std::string &name, const std::string &value) {
    int v;
    if (!to_int(value, v)) return false;
    if (name == "deblocking_filter_control_present_flag")
        pps.deblocking_control = v;
    else if (name == "weighted_bipred_idc")
        pps.weighted_bipred_idc = v;
    else if (name == "weighted_pred_flag")
        pps.weighted_pred = v;
    else if (name == "num_ref_idx_l0_default_active")
        pps.num_ref_idx_default[0] = v;
    else if (name == "num_ref_idx_l1_default_active")
        pps.num_ref_idx_default[1] = v;
    else
        return false;
    return true;
}

// Explicit weights that keep w0 + w1 inside the bi-prediction limit
void make_weights(SliceHeader &sh, int luma_denom, int chroma_denom, uint64_t seed) {
    Random rng(seed * 7919 + uint64_t(sh.first_mb));
    sh.luma_log2_wd   = luma_denom;
    sh.chroma_log2_wd = chroma_denom;
    for (int l = 0; l < 2; ++l) {
        for (WeightEntry &e : sh.weights[l]) {
            // A default weight of 128 would break the limit with logWD 7.
            e.luma_flag   = luma_denom == 7 || rng.chance(80);
            e.luma_weight = rng.range(-64, 63);
            e.luma_offset = rng.range(-128, 127);
            e.chroma_flag = chroma_denom == 7 || rng.chance(70);
            for (int c = 0; c < 2; ++c) {
                e.chroma_weight[c] = rng.range(-64, 63);
                e.chroma_offset[c] = rng.range(-128, 127);
            }
        }
    }
}

struct ByteEdits {
    int  truncate_percent = -1;
    int  corrupt_percent  = -1;
    int  corrupt_xor      = 0;
    int  zero_words       = 0;
    int  trailing_zeros   = 0;
    bool drop             = false;
    bool header_only      = false;
};

bool edit_slice(SliceHeader &sh, ByteEdits &bytes, const std::string &name, const std::string &value) {
    int v = 0;
    if (name == "mmco") {
        sh.mmco.clear();
        sh.adaptive_marking = value != "none";
        if (!sh.adaptive_marking) return true;
        for (const std::string &op : split(value, ',')) {
            std::vector<std::string> f = split(op, ':');
            Mmco                     m;
            if (!to_int(f[0], m.op) || m.op < 1 || m.op > 6) return false;
            size_t need = (m.op == 3) ? 3 : (m.op == 5) ? 1 : 2;
            if (f.size() != need) return false;
            if (m.op == 6) {
                if (!to_int(f[1], m.arg1)) return false;
            } else {
                if (need > 1 && !to_int(f[1], m.arg0)) return false;
                if (need > 2 && !to_int(f[2], m.arg1)) return false;
            }
            sh.mmco.push_back(m);
        }
        return true;
    }
    if (name == "mod_l0" || name == "mod_l1") {
        int l = name == "mod_l1";
        sh.mods[l].clear();
        sh.mod_flag[l] = value != "none";
        if (!sh.mod_flag[l]) return true;
        for (const std::string &op : split(value, ',')) {
            std::vector<std::string> f = split(op, ':');
            ListMod                  m;
            if (f.size() != 2 || !to_int(f[0], m.idc) || !to_int(f[1], m.value)) return false;
            sh.mods[l].push_back(m);
        }
        return true;
    }
    if (name == "explicit_weights") {
        std::vector<std::string> f = split(value, ':');
        int                      luma, chroma, seed;
        if (f.size() != 3 || !to_int(f[0], luma) || !to_int(f[1], chroma) || !to_int(f[2], seed)) return false;
        make_weights(sh, luma, chroma, uint64_t(seed));
        return true;
    }
    if (name == "truncate" || name == "corrupt") {
        std::vector<std::string> f = split(value, ':');
        if (f.empty() || f[0].empty() || f[0].back() != '%') return false;
        f[0].pop_back();
        if (!to_int(f[0], v) || v < 1 || v > 99) return false;
        if (name == "truncate") {
            bytes.truncate_percent = v;
            return f.size() == 1;
        }
        bytes.corrupt_percent = v;
        return f.size() == 2 && to_int(f[1], bytes.corrupt_xor) && bytes.corrupt_xor > 0 && bytes.corrupt_xor < 256;
    }

    if (!to_int(value, v)) return false;
    if (name == "disable_deblocking_filter_idc")
        sh.disable_deblocking = v;
    else if (name == "slice_alpha_c0_offset_div2")
        sh.alpha_offset_div2 = v;
    else if (name == "slice_beta_offset_div2")
        sh.beta_offset_div2 = v;
    else if (name == "long_term_reference_flag")
        sh.long_term_reference = v;
    else if (name == "num_ref_idx_l0_active" || name == "num_ref_idx_l1_active") {
        sh.num_ref_override                                    = true;
        sh.num_ref_idx_active[name == "num_ref_idx_l1_active"] = v;
    } else if (name == "first_mb_in_slice")
        sh.first_mb = v;
    else if (name == "frame_num")
        sh.frame_num = v;
    else if (name == "slice_qp_delta")
        sh.slice_qp_delta = v;
    else if (name == "cabac_zero_words")
        bytes.zero_words = v;
    else if (name == "trailing_zero_bytes")
        bytes.trailing_zeros = v;
    else if (name == "drop")
        bytes.drop = v != 0;
    else if (name == "cut_after_header")
        bytes.header_only = v != 0;
    else
        return false;
    return true;
}

// Start code emulation created by a corrupted byte would split the NAL unit
bool has_start_code(const std::vector<uint8_t> &payload) {
    for (size_t i = 0; i + 2 < payload.size(); ++i)
        if (payload[i] == 0 && payload[i + 1] == 0 && payload[i + 2] <= 2) return true;
    return false;
}

}  // namespace

// ============================================================================
// Rewrite
// ============================================================================
bool rewrite_stream(const std::string &edit_path, const std::vector<uint8_t> &in, std::vector<uint8_t> &out,
                    std::string &error) {
    EditSet set;
    if (!load_edits(edit_path, set, error)) return false;

    Sps              sps_table[32];
    Pps              pps_old[256], pps_new[256];
    int              picture   = -1;
    int              slice     = 0;
    std::vector<int> rule_hits(set.slices.size(), 0);

    for (const Nal &nal : split_annexb(in)) {
        std::vector<uint8_t> rbsp = nal.rbsp;

        // parameter sets
        if (nal.type == 7) {
            Sps sps;
            if (!parse_sps(rbsp, sps)) {
                error = "bad SPS";
                return false;
            }
            sps_table[sps.id] = sps;
        } else if (nal.type == 8) {
            Pps pps;
            if (!parse_pps(rbsp, sps_table, pps)) {
                error = "bad PPS";
                return false;
            }
            pps_old[pps.id] = pps;
            for (auto &e : set.pps) {
                if (!edit_pps(pps, e.first, e.second)) {
                    error = "unknown PPS edit " + e.first + "=" + e.second;
                    return false;
                }
            }
            pps_new[pps.id] = pps;
            BitWriter w;
            write_pps(w, pps);
            rbsp = w.data();
        }
        if (nal.type != 1 && nal.type != 5) {
            append_nal(out, nal.ref_idc, nal.type, rbsp);
            continue;
        }

        // slice header
        BitReader   r(rbsp.data(), rbsp.size());
        SliceHeader sh;
        int         pps_id = 0;
        {
            BitReader peek(rbsp.data(), rbsp.size());
            peek.ue();
            peek.ue();
            pps_id = int(peek.ue());
        }
        if (pps_id > 255 || !pps_old[pps_id].valid) {
            error = "slice refers to a missing PPS";
            return false;
        }
        const Pps &po  = pps_old[pps_id];
        const Pps &pn  = pps_new[pps_id];
        const Sps &sps = sps_table[po.sps_id];
        if (!parse_slice_header(r, nal.type, nal.ref_idc, sps, po, sh)) {
            error = "bad slice header";
            return false;
        }
        size_t data_start = r.pos();
        if (sh.first_mb == 0) {
            ++picture;
            slice = 0;
        } else {
            ++slice;
        }
        if (set.keep_pictures >= 0 && picture >= set.keep_pictures) continue;

        // edits; weight tables are sized first so explicit_weights can fill them
        ByteEdits bytes;
        if (sh.has_weights(pn)) {
            for (int l = 0; l < 2; ++l) sh.weights[l].resize(size_t(sh.num_ref_idx_active[l]));
        }
        for (size_t k = 0; k < set.slices.size(); ++k) {
            const SliceRule &rule = set.slices[k];
            if (!rule.pics.match(picture) || !rule.slices.match(slice)) continue;
            if (rule.type >= 0 && rule.type != sh.type()) continue;
            ++rule_hits[k];
            for (auto &e : rule.edits) {
                if (!edit_slice(sh, bytes, e.first, e.second)) {
                    error = edit_path + ":" + std::to_string(rule.line) + ": bad slice edit " + e.first + "=" +
                            e.second;
                    return false;
                }
            }
        }
        if (sh.has_weights(pn)) {
            for (int l = 0; l < 2; ++l) sh.weights[l].resize(size_t(sh.num_ref_idx_active[l]));
        }
        if (bytes.drop) continue;

        // header, then the original slice data
        BitWriter w;
        write_slice_header(w, sps, pn, sh);
        if (bytes.header_only) {
            if (po.cabac) w.align_one();
            w.trailing();
        } else if (po.cabac) {
            size_t aligned = (data_start + 7) & ~size_t(7);
            w.align_one();
            for (size_t i = aligned / 8; i < rbsp.size(); ++i) w.put(rbsp[i], 8);
        } else {
            copy_bits(w, rbsp, data_start, r.stop_bit());
            w.trailing();
        }
        std::vector<uint8_t> body = w.data();
        body.insert(body.end(), size_t(2 * bytes.zero_words), 0);

        std::vector<uint8_t> payload;
        payload.push_back(uint8_t((nal.ref_idc << 5) | nal.type));
        std::vector<uint8_t> ep = add_emulation_prevention(body);
        payload.insert(payload.end(), ep.begin(), ep.end());

        // byte damage
        if (bytes.corrupt_percent > 0) {
            size_t at = 1 + (payload.size() - 1) * size_t(bytes.corrupt_percent) / 100;
            payload[at] ^= uint8_t(bytes.corrupt_xor);
            if (has_start_code(payload)) {
                error = "corruption at byte " + std::to_string(at) + " forms a start code";
                return false;
            }
        }
        if (bytes.truncate_percent > 0) {
            payload.resize(1 + (payload.size() - 1) * size_t(bytes.truncate_percent) / 100);
        }
        append_payload(out, payload);
        out.insert(out.end(), size_t(bytes.trailing_zeros), 0);
    }

    for (size_t k = 0; k < rule_hits.size(); ++k) {
        if (!rule_hits[k]) {
            error = edit_path + ":" + std::to_string(set.slices[k].line) + ": rule matched no slice";
            return false;
        }
    }
    return true;
}

// ============================================================================
// Dump
// ============================================================================
void dump_stream(const std::vector<uint8_t> &in, FILE *out) {
    Sps sps_table[32];
    Pps pps_table[256];
    int picture = -1, slice = 0;
    for (const Nal &nal : split_annexb(in)) {
        if (nal.type == 7) {
            Sps sps;
            if (parse_sps(nal.rbsp, sps)) sps_table[sps.id] = sps;
            fprintf(out, "SPS id=%d profile=%d %dx%d mbs poc_type=%d max_refs=%d frame_num_bits=%d\n", sps.id,
                    sps.profile_idc, sps.width_mbs, sps.height_mbs, sps.poc_type, sps.max_num_ref_frames,
                    sps.log2_max_frame_num);
            continue;
        }
        if (nal.type == 8) {
            Pps pps;
            if (parse_pps(nal.rbsp, sps_table, pps)) pps_table[pps.id] = pps;
            fprintf(out, "PPS id=%d cabac=%d refs=%d,%d weighted=%d,%d deblock_ctrl=%d t8x8=%d\n", pps.id, pps.cabac,
                    pps.num_ref_idx_default[0], pps.num_ref_idx_default[1], pps.weighted_pred,
                    pps.weighted_bipred_idc, pps.deblocking_control, pps.transform_8x8_mode);
            continue;
        }
        if (nal.type != 1 && nal.type != 5) {
            fprintf(out, "NAL type=%d size=%zu\n", nal.type, nal.rbsp.size());
            continue;
        }
        BitReader peek(nal.rbsp.data(), nal.rbsp.size());
        peek.ue();
        peek.ue();
        int pps_id = int(peek.ue());
        if (pps_id > 255 || !pps_table[pps_id].valid) {
            fprintf(out, "SLICE without PPS\n");
            continue;
        }
        const Pps  &pps = pps_table[pps_id];
        BitReader   r(nal.rbsp.data(), nal.rbsp.size());
        SliceHeader sh;
        bool        ok = parse_slice_header(r, nal.type, nal.ref_idc, sps_table[pps.sps_id], pps, sh);
        if (sh.first_mb == 0) {
            ++picture;
            slice = 0;
        } else {
            ++slice;
        }
        fprintf(out, "SLICE pic=%d slice=%d %s first_mb=%d type=%c ref_idc=%d frame_num=%d poc_lsb=%d", picture,
                slice, ok ? "ok" : "bad", sh.first_mb, "PBI"[sh.type()], sh.nal_ref_idc, sh.frame_num, sh.poc_lsb);
        fprintf(out, " refs=%d,%d", sh.num_ref_idx_active[0], sh.num_ref_idx_active[1]);
        for (int l = 0; l < 2; ++l) {
            if (!sh.mod_flag[l]) continue;
            fprintf(out, " mod_l%d=", l);
            for (const ListMod &m : sh.mods[l]) fprintf(out, "%d:%d,", m.idc, m.value);
        }
        if (sh.idr()) fprintf(out, " long_term=%d", sh.long_term_reference);
        if (sh.adaptive_marking) {
            fprintf(out, " mmco=");
            for (const Mmco &m : sh.mmco) fprintf(out, "%d:%d:%d,", m.op, m.arg0, m.arg1);
        }
        if (sh.has_weights(pps)) fprintf(out, " wp=%d,%d", sh.luma_log2_wd, sh.chroma_log2_wd);
        fprintf(out, " direct_spatial=%d qp_delta=%d deblock=%d,%d,%d bytes=%zu\n",
                sh.type() == kSliceB ? int(sh.direct_spatial) : -1, sh.slice_qp_delta, sh.disable_deblocking,
                sh.alpha_offset_div2, sh.beta_offset_div2, nal.rbsp.size());
    }
}

}  // namespace ids_sg
