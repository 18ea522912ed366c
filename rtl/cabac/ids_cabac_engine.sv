// ============================================================================
// ids_cabac_engine.sv : arithmetic decoder, up to two bins per cycle
// ============================================================================

module ids_cabac_engine
  import ids_cabac_tables_pkg::*;
#(
    parameter bit TWO_BINS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Bit window, bit 63 next
    input  logic        bits_valid,
    input  logic [63:0] bits_window,
    output logic        bits_advance,
    output logic [ 5:0] bits_advance_len,

    // Engine initialization, reads nine bits
    input  logic init,
    output logic init_done,

    // Bin request
    input  logic       req_valid,
    output logic       req_ready,
    input  logic [1:0] req_kind1,
    input  logic [6:0] req_state1,
    input  logic       req_two_if0,
    input  logic       req_two_if1,
    input  logic [1:0] req_kind2_if0,
    input  logic [1:0] req_kind2_if1,
    input  logic [6:0] req_state2_if0,
    input  logic [6:0] req_state2_if1,
    input  logic       req_same2_if0,
    input  logic       req_same2_if1,

    // Result, registered
    output logic       rsp_valid,
    output logic       rsp_bin1,
    output logic       rsp_bin2,
    output logic       rsp_two,
    output logic       rsp_terminated,
    output logic [6:0] rsp_state1,
    output logic [6:0] rsp_state2,

    // Engine state for the bound checker
    output logic [8:0] range_q,
    output logic [8:0] offset_q
);

  // ==========================================================================
  // Bin kinds and context state encoding
  // ==========================================================================
  // A context state is {valMPS, pStateIdx[5:0]}.
  localparam logic [1:0] KIND_DECISION = 2'd0;
  localparam logic [1:0] KIND_BYPASS = 2'd1;
  localparam logic [1:0] KIND_TERMINATE = 2'd2;

  localparam int unsigned PEEK_W = 14;

  typedef struct packed {
    logic       bin;
    logic [8:0] range;
    logic [8:0] offset;
    logic [3:0] shift;
    logic [6:0] state;
  } step_t;

  // Engine state after one known value of bin 1
  typedef struct packed {
    logic [8:0] range;
    logic [8:0] offset;
    logic [3:0] shift;
    logic [6:0] state;
  } outcome_t;

  // ==========================================================================
  // One-bin step helpers
  // ==========================================================================
  function automatic logic [3:0] lps_shift(input logic [7:0] lps);
    logic [3:0] shift;
    shift = 4'd0;
    for (int i = 7; i >= 0; i--) begin
      if (lps[i]) begin
        shift = 4'(8 - i);
        break;
      end
    end
    return shift;
  endfunction

  // Take `count` bits from `peek` below `value`
  function automatic logic [8:0] shift_in(input logic [9:0] value, input logic [3:0] count,
                                          input logic [PEEK_W-1:0] peek);
    return 9'(({value, peek} << count) >> PEEK_W);
  endfunction

  // Both outcomes of a decision bin, computed ahead of the compare
  typedef struct packed {
    logic [8:0] r_mps;
    logic [8:0] r_mps_norm;
    logic       mps_shift;
    logic [8:0] r_lps_norm;
    logic [3:0] lps_shift_n;
    logic [6:0] s_mps;
    logic [6:0] s_lps;
  } branch_t;

  function automatic branch_t branches(input logic [8:0] range, input logic [6:0] state);
    branch_t    b;
    logic [7:0] lps;
    lps           = RANGE_TAB_LPS[state[5:0]][range[7:6]];
    b.r_mps       = range - {1'b0, lps};
    b.mps_shift   = ~b.r_mps[8];
    b.r_mps_norm  = b.mps_shift ? {b.r_mps[7:0], 1'b0} : b.r_mps;
    b.lps_shift_n = lps_shift(lps);
    b.r_lps_norm  = 9'({1'b0, lps} << b.lps_shift_n);
    b.s_mps       = {state[6], trans_idx_mps(state[5:0])};
    b.s_lps       = {(state[5:0] == 6'd0) ? ~state[6] : state[6], TRANS_IDX_LPS[state[5:0]]};
    return b;
  endfunction

  function automatic step_t decide(input logic [1:0] kind, input logic [8:0] range,
                                   input logic [8:0] offset, input logic [6:0] state,
                                   input logic [PEEK_W-1:0] peek);
    step_t         s;
    branch_t       b;
    logic    [9:0] doubled;
    logic    [8:0] r_term;
    s = '0;
    unique case (kind)
      KIND_BYPASS: begin
        doubled = {offset, peek[PEEK_W-1]};
        s.range = range;
        s.shift = 4'd1;
        s.state = state;
        if (doubled >= {1'b0, range}) begin
          s.bin    = 1'b1;
          s.offset = 9'(doubled - {1'b0, range});
        end else begin
          s.bin    = 1'b0;
          s.offset = doubled[8:0];
        end
      end
      KIND_TERMINATE: begin
        r_term  = range - 9'd2;
        s.state = state;
        if (offset >= r_term) begin
          s.bin    = 1'b1;
          s.range  = r_term;
          s.offset = offset;
          s.shift  = 4'd0;
        end else begin
          s.bin    = 1'b0;
          s.shift  = {3'd0, ~r_term[8]};
          s.range  = r_term[8] ? r_term : {r_term[7:0], 1'b0};
          s.offset = shift_in({1'b0, offset}, s.shift, peek);
        end
      end
      default: begin
        b = branches(range, state);
        if (offset >= b.r_mps) begin
          s.bin    = ~state[6];
          s.range  = b.r_lps_norm;
          s.shift  = b.lps_shift_n;
          s.offset = shift_in({1'b0, offset - b.r_mps}, b.lps_shift_n, peek);
          s.state  = b.s_lps;
        end else begin
          s.bin    = state[6];
          s.range  = b.r_mps_norm;
          s.shift  = {3'd0, b.mps_shift};
          s.offset = shift_in({1'b0, offset}, {3'd0, b.mps_shift}, peek);
          s.state  = b.s_mps;
        end
      end
    endcase
    return s;
  endfunction

  // ==========================================================================
  // Engine registers
  // ==========================================================================
  logic     [       8:0] range_r;
  logic     [       8:0] offset_r;
  logic                  ready_r;

  logic     [PEEK_W-1:0] peek1;
  logic     [PEEK_W-1:0] peek2_if0;
  logic     [PEEK_W-1:0] peek2_if1;
  logic                  bin1;
  outcome_t              step1_as0;
  outcome_t              step1_as1;
  step_t                 step2_if0;
  step_t                 step2_if1;
  logic                  bin2;
  logic     [       6:0] state1;
  logic     [       6:0] state2;
  logic     [       6:0] state2_if0;
  logic     [       6:0] state2_if1;
  logic                  fire;
  logic                  two_if0;
  logic                  two_if1;
  logic                  use_two;
  logic     [       5:0] consumed;

  assign peek1 = bits_window[63-:PEEK_W];

  // ==========================================================================
  // Bin 1, both outcomes
  // ==========================================================================
  // Each outcome's range, offset and state are formed from the request alone,
  // so bin 2 can start from both at the beginning of the cycle. The compare
  // that decides bin 1 only selects at the end.
  always_comb begin
    branch_t    b1;
    logic [8:0] r_term;
    logic [9:0] doubled;
    b1        = branches(range_r, req_state1);
    r_term    = range_r - 9'd2;
    doubled   = {offset_r, peek1[PEEK_W-1]};
    step1_as0 = '0;
    step1_as1 = '0;
    unique case (req_kind1)
      KIND_BYPASS: begin
        bin1             = (doubled >= {1'b0, range_r});
        step1_as0.range  = range_r;
        step1_as0.shift  = 4'd1;
        step1_as0.offset = doubled[8:0];
        step1_as0.state  = req_state1;
        step1_as1.range  = range_r;
        step1_as1.shift  = 4'd1;
        step1_as1.offset = 9'(doubled - {1'b0, range_r});
        step1_as1.state  = req_state1;
      end
      KIND_TERMINATE: begin
        bin1             = (offset_r >= r_term);
        step1_as0.shift  = {3'd0, ~r_term[8]};
        step1_as0.range  = r_term[8] ? r_term : {r_term[7:0], 1'b0};
        step1_as0.offset = shift_in({1'b0, offset_r}, step1_as0.shift, peek1);
        step1_as0.state  = req_state1;
        step1_as1.range  = r_term;
        step1_as1.offset = offset_r;
        step1_as1.state  = req_state1;
      end
      KIND_DECISION: begin
        // The outcome equal to valMPS is the MPS path
        bin1 = (offset_r >= b1.r_mps) ? ~req_state1[6] : req_state1[6];
        if (req_state1[6]) begin
          step1_as1.range  = b1.r_mps_norm;
          step1_as1.shift  = {3'd0, b1.mps_shift};
          step1_as1.offset = shift_in({1'b0, offset_r}, {3'd0, b1.mps_shift}, peek1);
          step1_as1.state  = b1.s_mps;
          step1_as0.range  = b1.r_lps_norm;
          step1_as0.shift  = b1.lps_shift_n;
          step1_as0.offset = shift_in({1'b0, offset_r - b1.r_mps}, b1.lps_shift_n, peek1);
          step1_as0.state  = b1.s_lps;
        end else begin
          step1_as0.range  = b1.r_mps_norm;
          step1_as0.shift  = {3'd0, b1.mps_shift};
          step1_as0.offset = shift_in({1'b0, offset_r}, {3'd0, b1.mps_shift}, peek1);
          step1_as0.state  = b1.s_mps;
          step1_as1.range  = b1.r_lps_norm;
          step1_as1.shift  = b1.lps_shift_n;
          step1_as1.offset = shift_in({1'b0, offset_r - b1.r_mps}, b1.lps_shift_n, peek1);
          step1_as1.state  = b1.s_lps;
        end
      end
      default: begin
        bin1 = 1'b0;
      end
    endcase
  end

  assign state1 = bin1 ? step1_as1.state : step1_as0.state;

  // ==========================================================================
  // Bin 2 for both values of bin 1
  // ==========================================================================
  // Each value of bin 1 names its own second bin (kind, context, or none), so a
  // unary prefix can pair with the bypass sign that follows its last bin. A
  // repeated context takes the state that bin 1 leaves behind.
  assign state2_if0 = req_same2_if0 ? step1_as0.state : req_state2_if0;
  assign state2_if1 = req_same2_if1 ? step1_as1.state : req_state2_if1;
  assign peek2_if0 = bits_window[6'd63-6'(step1_as0.shift)-:PEEK_W];
  assign peek2_if1 = bits_window[6'd63-6'(step1_as1.shift)-:PEEK_W];
  assign step2_if0 = decide(
      req_kind2_if0, step1_as0.range, step1_as0.offset, state2_if0, peek2_if0
  );
  assign step2_if1 = decide(
      req_kind2_if1, step1_as1.range, step1_as1.offset, state2_if1, peek2_if1
  );

  // Bin 1 only selects between results formed for both of its values
  assign two_if0 = TWO_BINS && req_two_if0 && (req_kind1 != KIND_TERMINATE);
  assign two_if1 = TWO_BINS && req_two_if1 && (req_kind1 != KIND_TERMINATE);
  assign bin2 = bin1 ? step2_if1.bin : step2_if0.bin;
  assign state2 = bin1 ? step2_if1.state : step2_if0.state;
  assign use_two = bin1 ? two_if1 : two_if0;
  assign fire = req_valid && ready_r && bits_valid;
  assign consumed = bin1 ?
      (two_if1 ? 6'(step1_as1.shift) + 6'(step2_if1.shift) : 6'(step1_as1.shift)) :
      (two_if0 ? 6'(step1_as0.shift) + 6'(step2_if0.shift) : 6'(step1_as0.shift));

  assign req_ready = ready_r && bits_valid;

  // ==========================================================================
  // Bit window
  // ==========================================================================
  assign bits_advance = (fire && (consumed != 6'd0)) || (init && bits_valid);
  assign bits_advance_len = init ? 6'd9 : consumed;

  // ==========================================================================
  // State update
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      range_r   <= 9'd510;
      offset_r  <= 9'd0;
      ready_r   <= 1'b0;
      rsp_valid <= 1'b0;
      init_done <= 1'b0;
    end else begin
      rsp_valid <= 1'b0;
      init_done <= 1'b0;
      if (init) begin
        if (bits_valid) begin
          range_r   <= 9'd510;
          offset_r  <= bits_window[63:55];
          ready_r   <= 1'b1;
          init_done <= 1'b1;
        end else begin
          ready_r <= 1'b0;
        end
      end else if (fire) begin
        rsp_valid <= 1'b1;
        if (bin1) begin
          range_r  <= two_if1 ? step2_if1.range : step1_as1.range;
          offset_r <= two_if1 ? step2_if1.offset : step1_as1.offset;
        end else begin
          range_r  <= two_if0 ? step2_if0.range : step1_as0.range;
          offset_r <= two_if0 ? step2_if0.offset : step1_as0.offset;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      rsp_bin1 <= bin1;
      rsp_bin2 <= bin2;
      rsp_two <= use_two;
      rsp_terminated <= ((req_kind1 == KIND_TERMINATE) && bin1) ||
          (use_two && ((bin1 ? req_kind2_if1 : req_kind2_if0) == KIND_TERMINATE) && bin2);
      rsp_state1 <= state1;
      rsp_state2 <= state2;
    end
  end

  assign range_q  = range_r;
  assign offset_q = offset_r;

endmodule
