// ============================================================================
// ids_dpb.cpp : host picture order count, marking and output order
// ============================================================================
#include "ids_dpb.h"

#include <algorithm>

namespace harness {

// ----------------------------------------------------------------------------
// Sizing
// ----------------------------------------------------------------------------
static int max_dpb_mbs(const Sps &sps) {
  struct Level {
    int idc;
    int mbs;
  };
  static const Level kLevels[] = {{9, 396},     {10, 396},    {11, 900},    {12, 2376},
                                  {13, 2376},   {20, 2376},   {21, 4752},   {22, 8100},
                                  {30, 8100},   {31, 18000},  {32, 20480},  {40, 32768},
                                  {41, 32768},  {42, 34816},  {50, 110400}, {51, 184320},
                                  {52, 184320}, {60, 696320}, {61, 696320}, {62, 696320}};
  if (sps.level_idc == 11 && (sps.constraint_flags & 0x10)) return 396;
  for (const Level &level : kLevels)
    if (level.idc == sps.level_idc) return level.mbs;
  return 696320;
}

void Dpb::configure(const Sps &sps) {
  max_frame_num_     = 1 << sps.log2_max_frame_num;
  max_num_ref_frames = std::max(sps.max_num_ref_frames, 1);
  if (sps.max_dec_frame_buffering >= 0) {
    size = sps.max_dec_frame_buffering;
  } else {
    size = max_dpb_mbs(sps) / (sps.width_mbs * sps.height_mbs());
  }
  size        = std::min(std::max(size, max_num_ref_frames), 16);
  configured_ = true;
}

void Dpb::clear() {
  pictures_.clear();
  outputs.clear();
  removed.clear();
  state_                  = PocState();
  max_long_term_frame_idx = -1;
}

// ----------------------------------------------------------------------------
// Picture order count (clause 8.2.1)
// ----------------------------------------------------------------------------
void Dpb::compute_poc(const Sps &sps, const SliceHeader &header, DpbPicture &current,
                      PocState &used) {
  used = header.idr ? PocState() : state_;
  current.frame_num         = header.frame_num;
  current.reference_picture = header.nal_ref_idc != 0;

  if (header.idr) {
    current.frame_num_offset = 0;
  } else if (state_.prev_frame_num > header.frame_num) {
    current.frame_num_offset = state_.prev_frame_num_offset + max_frame_num_;
  } else {
    current.frame_num_offset = state_.prev_frame_num_offset;
  }

  if (sps.poc_type == 0) {
    int max_lsb  = 1 << sps.log2_max_poc_lsb;
    int prev_msb = used.prev_poc_msb;
    int prev_lsb = used.prev_poc_lsb;
    int lsb      = header.poc_lsb;
    int msb      = prev_msb;
    if (lsb < prev_lsb && (prev_lsb - lsb) >= max_lsb / 2) {
      msb = prev_msb + max_lsb;
    } else if (lsb > prev_lsb && (lsb - prev_lsb) > max_lsb / 2) {
      msb = prev_msb - max_lsb;
    }
    current.poc_msb    = msb;
    current.poc_lsb    = lsb;
    current.top_poc    = msb + lsb;
    current.bottom_poc = current.top_poc + header.delta_poc_bottom;
  } else if (sps.poc_type == 1) {
    int cycle = sps.num_ref_frames_in_poc_cycle;
    int abs_frame_num = (cycle != 0) ? current.frame_num_offset + header.frame_num : 0;
    if (header.nal_ref_idc == 0 && abs_frame_num > 0) abs_frame_num -= 1;
    int expected = 0;
    if (abs_frame_num > 0) {
      int delta_per_cycle = 0;
      for (int offset : sps.offset_for_ref_frame) delta_per_cycle += offset;
      int cycle_count    = (abs_frame_num - 1) / cycle;
      int frame_in_cycle = (abs_frame_num - 1) % cycle;
      expected           = cycle_count * delta_per_cycle;
      for (int i = 0; i <= frame_in_cycle; ++i) expected += sps.offset_for_ref_frame[i];
    }
    if (header.nal_ref_idc == 0) expected += sps.offset_for_non_ref_pic;
    current.top_poc    = expected + header.delta_poc[0];
    current.bottom_poc = current.top_poc + sps.offset_for_top_to_bottom_field + header.delta_poc[1];
  } else {
    int temp = 0;
    if (!header.idr) {
      temp = 2 * (current.frame_num_offset + header.frame_num);
      if (header.nal_ref_idc == 0) temp -= 1;
    }
    current.top_poc    = temp;
    current.bottom_poc = temp;
  }
}

// ----------------------------------------------------------------------------
// Output (Annex C.4.5.3 bumping)
// ----------------------------------------------------------------------------
bool Dpb::full() const { return int(pictures_.size()) >= size; }

bool Dpb::bump() {
  auto best = pictures_.end();
  for (auto it = pictures_.begin(); it != pictures_.end(); ++it) {
    if (it->needed_for_output && (best == pictures_.end() || it->poc() < best->poc())) best = it;
  }
  if (best == pictures_.end()) return false;
  outputs.push_back(*best);
  best->needed_for_output = false;
  if (!best->reference()) {
    removed.push_back(*best);
    pictures_.erase(best);
  }
  return true;
}

void Dpb::remove_unused() {
  for (auto it = pictures_.begin(); it != pictures_.end();) {
    if (!it->reference() && !it->needed_for_output) {
      removed.push_back(*it);
      it = pictures_.erase(it);
    } else {
      ++it;
    }
  }
}

void Dpb::flush() {
  for (DpbPicture &picture : pictures_) {
    picture.short_term = false;
    picture.long_term  = false;
  }
  remove_unused();
  while (bump()) {
  }
}

void Dpb::begin_picture(const SliceHeader &header) {
  if (!header.idr) return;
  if (header.no_output_of_prior_pics) {
    for (const DpbPicture &picture : pictures_) removed.push_back(picture);
    pictures_.clear();
  } else {
    flush();
  }
  max_long_term_frame_idx = -1;
}

// ----------------------------------------------------------------------------
// Marking (clause 8.2.5) and storage (Annex C.4.4, C.4.5)
// ----------------------------------------------------------------------------
std::string Dpb::finish_picture(const SliceHeader &header, DpbPicture current) {
  std::string error;

  // Gaps in frame_num
  if (!header.idr && header.frame_num != state_.prev_ref_frame_num &&
      header.frame_num != (state_.prev_ref_frame_num + 1) % max_frame_num_)
    error = "gap in frame_num, which the host does not fill";

  // Frame number wrap
  for (DpbPicture &picture : pictures_) {
    picture.frame_num_wrap = picture.frame_num > header.frame_num
                                 ? picture.frame_num - max_frame_num_
                                 : picture.frame_num;
  }

  // Marking
  if (current.reference_picture) {
    if (header.idr) {
      if (header.long_term_reference) {
        current.long_term           = true;
        current.long_term_frame_idx = 0;
        max_long_term_frame_idx     = 0;
      } else {
        current.short_term      = true;
        max_long_term_frame_idx = -1;
      }
    } else if (header.adaptive_marking) {
      int curr_pic_num = header.frame_num;
      for (const Mmco &mmco : header.mmco) {
        int pic_num_x = curr_pic_num - (mmco.difference_of_pic_nums_minus1 + 1);
        switch (mmco.op) {
          case 1: {
            bool found = false;
            for (DpbPicture &picture : pictures_) {
              if (picture.short_term && picture.frame_num_wrap == pic_num_x) {
                picture.short_term = false;
                found              = true;
              }
            }
            if (!found) error = "MMCO 1 names no short-term picture";
            break;
          }
          case 2: {
            bool found = false;
            for (DpbPicture &picture : pictures_) {
              if (picture.long_term && picture.long_term_frame_idx == mmco.long_term_pic_num) {
                picture.long_term = false;
                found             = true;
              }
            }
            if (!found) error = "MMCO 2 names no long-term picture";
            break;
          }
          case 3: {
            for (DpbPicture &picture : pictures_) {
              if (picture.long_term && picture.long_term_frame_idx == mmco.long_term_frame_idx &&
                  !(picture.short_term && picture.frame_num_wrap == pic_num_x))
                picture.long_term = false;
            }
            bool found = false;
            for (DpbPicture &picture : pictures_) {
              if (picture.short_term && picture.frame_num_wrap == pic_num_x) {
                picture.short_term          = false;
                picture.long_term           = true;
                picture.long_term_frame_idx = mmco.long_term_frame_idx;
                found                       = true;
              }
            }
            if (!found) error = "MMCO 3 names no short-term picture";
            break;
          }
          case 4:
            max_long_term_frame_idx = mmco.max_long_term_frame_idx_plus1 - 1;
            for (DpbPicture &picture : pictures_) {
              if (picture.long_term && picture.long_term_frame_idx > max_long_term_frame_idx)
                picture.long_term = false;
            }
            break;
          case 5:
            for (DpbPicture &picture : pictures_) {
              picture.short_term = false;
              picture.long_term  = false;
            }
            max_long_term_frame_idx = -1;
            current.mmco5           = true;
            break;
          case 6:
            for (DpbPicture &picture : pictures_) {
              if (picture.long_term && picture.long_term_frame_idx == mmco.long_term_frame_idx)
                picture.long_term = false;
            }
            current.long_term           = true;
            current.long_term_frame_idx = mmco.long_term_frame_idx;
            break;
          default:
            error = "bad MMCO";
        }
      }
      if (!current.long_term) current.short_term = true;
    } else {
      int references = 0;
      for (const DpbPicture &picture : pictures_) references += picture.reference() ? 1 : 0;
      if (references >= max_num_ref_frames) {
        auto oldest = pictures_.end();
        for (auto it = pictures_.begin(); it != pictures_.end(); ++it) {
          if (it->short_term && (oldest == pictures_.end() ||
                                 it->frame_num_wrap < oldest->frame_num_wrap))
            oldest = it;
        }
        if (oldest != pictures_.end()) {
          oldest->short_term = false;
        } else {
          error = "sliding window with no short-term picture";
        }
      }
      current.short_term = true;
    }
  }

  // Memory management operation 5
  if (current.mmco5) {
    int temp = std::min(current.top_poc, current.bottom_poc);
    current.top_poc -= temp;
    current.bottom_poc -= temp;
    current.frame_num = 0;
    flush();
  }

  // POC state for the next picture
  if (current.reference_picture) {
    state_.prev_poc_msb       = current.mmco5 ? 0 : current.poc_msb;
    state_.prev_poc_lsb       = current.mmco5 ? current.top_poc : current.poc_lsb;
    state_.prev_ref_frame_num = current.frame_num;
  }
  state_.prev_frame_num_offset = current.mmco5 ? 0 : current.frame_num_offset;
  state_.prev_frame_num        = current.frame_num;

  // Storage
  remove_unused();
  current.needed_for_output = true;
  if (current.reference()) {
    while (full()) {
      if (!bump()) {
        error = "DPB full of reference pictures";
        break;
      }
    }
    pictures_.push_back(current);
  } else {
    // A non-reference picture goes straight out once it precedes every
    // picture waiting for output, checked again after each bump
    bool direct = false;
    while (full() && !direct) {
      direct = true;
      for (const DpbPicture &picture : pictures_)
        if (picture.needed_for_output && picture.poc() < current.poc()) direct = false;
      if (!direct && !bump()) {
        error = "DPB full of reference pictures";
        break;
      }
    }
    if (direct) {
      current.needed_for_output = false;
      outputs.push_back(current);
      removed.push_back(current);
    } else {
      pictures_.push_back(current);
    }
  }
  return error;
}

}  // namespace harness
