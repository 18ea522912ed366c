// ============================================================================
// ids_mci_pkg.sv : types shared inside motion-compensated interpolation
// ============================================================================

package ids_mci_pkg;
  import ids_pkg::*;

  // ==========================================================================
  // Ranges of ITU-T H.264, clause 8.4.2.2
  // ==========================================================================
  // Six-tap sums of 8-bit samples (b1, h1, m1, s1) lie in [-2550, 10710]. The
  // centre sample j1 filters those sums again and lies in [-214200, 475320].
  localparam int unsigned TAP1_W = 15;
  localparam int unsigned TAP2_W = 20;

  localparam int unsigned WIN_ROWS = 7;  // six taps and one more for two rows a beat
  localparam int unsigned HALF_COLS = 16;  // b1 values kept per window row
  localparam int unsigned BUF_ROWS = 24;  // 16 luma rows, 8 interleaved CbCr rows
  localparam int unsigned BUF_ROW_W = 5;

  typedef logic signed [TAP1_W-1:0] tap1_t;
  typedef logic signed [TAP2_W-1:0] tap2_t;

  // ==========================================================================
  // Weighted sample prediction, clause 8.4.2.3
  // ==========================================================================
  // One parameter set per colour component. Single-list prediction uses w0
  // and o0 for whichever list predicts. Default prediction is w = 1, logWD = 0.
  typedef struct packed {
    logic [2:0]        log_wd;
    logic signed [8:0] w0;
    logic signed [8:0] w1;
    logic signed [7:0] o0;
    logic signed [7:0] o1;
  } wgt_t;

  // Products p * w fit 17 bits and the bi-predictive sum with its rounding
  // term 18 bits, for weights in [-128, 128] and offsets in [-128, 127].
  localparam int unsigned WSUM_W = 18;

  typedef logic signed [WSUM_W-1:0] wsum_t;

  // ==========================================================================
  // Partition context after the weight stage
  // ==========================================================================
  typedef struct packed {
    logic [MB_ADDR_W-1:0] mb_addr;
    logic [1:0]           x4;
    logic [1:0]           y4;
    logic [2:0]           w4;
    logic [2:0]           h4;
    logic [1:0]           pred;
    logic [1:0][1:0]      frac_x;   // luma quarter sample, per list
    logic [1:0][1:0]      frac_y;
    logic [1:0][2:0]      frac_cx;  // chroma eighth sample, per list
    logic [1:0][2:0]      frac_cy;
    logic                 fill;     // concealment without reference, 128
    logic                 mb_last;
    wgt_t                 luma;
    wgt_t                 cb;
    wgt_t                 cr;
  } ctx_t;

  // ==========================================================================
  // Datapath step: one group of output lanes
  // ==========================================================================
  // Group 1 is used only when the large build splits its lanes over two
  // window rows of a narrow window. A group's lanes cover output columns
  // chunk * lanes onwards; off picks the newer (0) or older (1) window row.
  typedef struct packed {
    logic                      chroma;
    logic                      fill;
    logic [1:0]                frac_x;
    logic [1:0]                frac_y;
    logic [2:0]                frac_cx;
    logic [2:0]                frac_cy;
    logic [1:0]                chunk;
    logic [4:0]                ncols;        // output columns of the partition
    logic [3:0]                xbase;        // buffer byte of output column 0
    logic [1:0]                group_valid;
    logic [1:0]                group_off;
    logic [1:0][BUF_ROW_W-1:0] group_row;    // buffer row
    logic                      store_l0;     // first list of a bi-predicted partition
    logic                      combine;      // second list, combine with stored samples
    wgt_t                      wgt_a;        // luma, or Cb lanes
    wgt_t                      wgt_b;        // Cr lanes
    logic                      slot;
    logic                      mb_done;
  } step_t;

  // Lane placement: group, and output column inside the partition
  function automatic logic lane_group(input logic split, input int unsigned lanes,
                                      input int unsigned lane);
    return split && lane >= lanes / 2;
  endfunction

  function automatic logic [4:0] lane_col(input logic split, input logic [1:0] chunk,
                                          input int unsigned lanes, input int unsigned lane);
    int unsigned col;
    col = split ? lane % (lanes / 2) : lane;
    return 5'(col + 32'(chunk) * lanes);
  endfunction

endpackage
