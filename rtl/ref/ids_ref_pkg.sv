// ============================================================================
// ids_ref_pkg.sv : types shared inside the reference cache
// ============================================================================

package ids_ref_pkg;
  import ids_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam int unsigned COORD_W = 16;  // signed window coordinates
  localparam int unsigned ROW_W = 12;  // picture row within a plane
  localparam int unsigned BAND_W = 6;  // 64-byte column band
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned TAG_BANKS = 8;  // row[1:0] and band[0]
  localparam int unsigned TBANK_W = 3;
  localparam int unsigned ROW_BANKS = 4;
  localparam int unsigned WORD_BANKS = 4;  // 16-byte words of a line
  localparam int unsigned INDEX_W = 6;  // byte index into three words
  localparam int unsigned LOCK_W = 5;
  localparam int unsigned TAG_W = SLOT_W + 1 + ROW_W + BAND_W;

  typedef logic signed [COORD_W-1:0] coord_t;

  function automatic int unsigned sets_per_bank(input bit is_small);
    return cache_bytes(is_small) / 64 / WAYS / TAG_BANKS;
  endfunction

  function automatic int unsigned queue_depth(input bit is_small);
    return is_small ? 32 : 128;
  endfunction

  // ==========================================================================
  // Window and beat records
  // ==========================================================================
  // Horizontal placement of a window, shared by all of its rows. The data
  // stage reads up to three 16-byte words from word bank wb0 on and picks
  // byte j at clamp(dc + u, lo, hi) in units (bytes, or CbCr pairs).
  typedef struct packed {
    logic              chroma;
    logic signed [5:0] dc;
    logic [5:0]        lo;
    logic [5:0]        hi;
    logic [1:0]        wb0;
    logic [1:0]        nwords;  // words read minus one
    logic [BAND_W-1:0] band;    // band of the first line
    logic              need_b;  // second line in use
  } xplace_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              field;
    logic              parity;
    coord_t            y0;
    logic [4:0]        rows;
    logic              narrow;  // byte width at most 13
    xplace_t           x;
  } window_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              field;
    logic              parity;
    coord_t            y;       // window row of rows[0]
    logic              two;
    logic              last;
    xplace_t           x;
  } beat_t;

  // ==========================================================================
  // Cache line addressing
  // ==========================================================================
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              chroma;
    logic [ROW_W-1:0]  row;
    logic [BAND_W-1:0] band;
  } tag_t;

endpackage
