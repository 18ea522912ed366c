// ============================================================================
// ids_dpb.h : host picture order count, marking and output order
// ============================================================================
#pragma once
#include <deque>
#include <string>
#include <vector>

#include "ids_syntax.h"

namespace harness {

constexpr int kSlotCount = 17;

struct DpbPicture {
  int  index               = -1;  // decode order
  int  slot                = -1;
  int  frame_num           = 0;
  int  frame_num_wrap      = 0;
  int  long_term_frame_idx = 0;
  bool short_term          = false;
  bool long_term           = false;
  bool needed_for_output   = false;
  int  top_poc             = 0;
  int  bottom_poc          = 0;
  int  poc_msb             = 0;
  int  poc_lsb             = 0;
  int  frame_num_offset    = 0;
  bool reference_picture   = false;
  bool mmco5               = false;
  int  poc() const { return top_poc < bottom_poc ? top_poc : bottom_poc; }
  bool reference() const { return short_term || long_term; }
};

// POC state that the next picture derives its own POC from
struct PocState {
  int prev_poc_msb          = 0;
  int prev_poc_lsb          = 0;
  int prev_frame_num_offset = 0;
  int prev_frame_num        = 0;
  int prev_ref_frame_num    = 0;
};

class Dpb {
 public:
  void configure(const Sps &sps);
  void clear();

  // Picture order count of a picture about to be decoded; fills the state
  // used for it and the current picture's fields
  void compute_poc(const Sps &sps, const SliceHeader &header, DpbPicture &current,
                   PocState &used);

  // Before storing: frees a slot for the current picture (IDR flush)
  void begin_picture(const SliceHeader &header);

  // Reference pictures as the current picture sees them
  const std::vector<DpbPicture> &pictures() const { return pictures_; }

  // After decoding: marking, then storage with bumping; outputs are
  // appended to the output list in display order
  std::string finish_picture(const SliceHeader &header, DpbPicture current);

  // End of stream: every remaining picture in display order
  void flush();

  std::deque<DpbPicture>  outputs;
  std::vector<DpbPicture> removed;
  int                    max_long_term_frame_idx = -1;
  int                    size                    = 16;
  int                    max_num_ref_frames      = 1;

 private:
  bool bump();
  void remove_unused();
  bool full() const;

  std::vector<DpbPicture> pictures_;
  PocState                state_;
  int                     max_frame_num_ = 16;
  bool                    configured_    = false;
};

}  // namespace harness
