// ============================================================================
// ids_cavlc_resid.sv : residual_block_cavlc parser and chunk placement
// ============================================================================

module ids_cavlc_resid
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Block request
    input  logic                      start,
    input  logic signed [        5:0] nc,
    input  logic        [        4:0] max_coeff,
    input  logic                      ac,
    input  logic        [CHUNK_W-1:0] chunk,
    input  logic                      abort,
    output logic                      accept,
    output logic                      done,
    output logic        [        4:0] total_coeff,
    output logic                      fail,
    output err_vec_t                  fail_err,
    output logic                      range,
    output logic                      idle,

    // Bit window
    input  logic [63:0] win,
    input  logic [ 6:0] avail,
    input  logic        win_ok,
    output logic        take,
    output logic [ 6:0] take_len,

    // Chunk writes
    output logic                 wr_valid,
    input  logic                 wr_ready,
    output logic   [CHUNK_W-1:0] wr_chunk,
    output chunk_t               wr_data
);

  localparam int unsigned MAX_PREFIX = 32;
  localparam int unsigned CODE_W = 32;

  // The coeff_token is read in the cycle the block starts, from R_IDLE
  typedef enum logic [1:0] {
    R_IDLE,
    R_LEVEL,
    R_ZEROS,
    R_RUN
  } state_e;

  typedef logic signed [LEVEL_W-1:0] level_t;

  state_e                    state_q;
  logic   [        1:0]      table_sel;  // coeff_token table, 3 for chroma DC
  logic                      flc_sel;  // nC of 8 or more
  logic   [        4:0]      max_q;
  logic                      ac_q;
  logic   [CHUNK_W-1:0]      chunk_q;
  logic   [        4:0]      tc_q;
  logic   [        1:0]      t1_q;
  logic   [        4:0]      idx_q;
  logic   [        2:0]      suffix_len_q;
  logic   [        3:0]      zeros_left_q;
  logic   [        4:0]      run_sum_q;
  level_t [       15:0]      level_q;
  logic   [       15:0][4:0] prior_q;  // zeros ahead of each level, from the top

  // Placement stage
  logic                      place_q;
  level_t [       15:0]      place_level_q;
  logic   [       15:0][4:0] place_prior_q;
  logic   [        4:0]      place_tc_q;
  logic   [        4:0]      place_top_q;
  logic   [CHUNK_W-1:0]      place_chunk_q;

  logic                      wr_fire;
  logic                      place_free;
  logic                      finish;

  assign wr_fire    = wr_valid && wr_ready;
  assign place_free = !place_q || wr_fire;
  assign idle       = (state_q == R_IDLE) && !place_q;

  // ==========================================================================
  // coeff_token and trailing ones
  // ==========================================================================
  logic        tok_hit;
  logic [ 4:0] tok_len;
  logic [ 4:0] tok_tc;
  logic [ 1:0] tok_t1;
  logic [ 6:0] tok_take;
  logic [ 4:0] tok_max_len;
  logic [15:0] top16;

  assign top16     = win[63:48];
  assign flc_sel   = (nc >= 6'sd8);
  assign table_sel = (nc < 6'sd0) ? 2'd3 : (nc < 6'sd2) ? 2'd0 : (nc < 6'sd4) ? 2'd1 : 2'd2;

  always_comb begin
    logic [ 1:0] cls;
    logic [ 4:0] len;
    logic [15:0] code;
    logic [ 4:0] tc;
    logic [ 1:0] t1;
    tok_hit = 1'b0;
    tok_len = '0;
    tok_tc  = '0;
    tok_t1  = '0;
    cls     = '0;
    len     = '0;
    code    = '0;
    tc      = '0;
    t1      = '0;
    if (flc_sel) begin
      // 6-bit fixed-length code, 000011 for no coefficients
      tok_len = 5'd6;
      if (win[63:58] == 6'b000011) begin
        tok_hit = 1'b1;
      end else begin
        tok_tc  = {1'b0, win[63:60]} + 5'd1;
        tok_t1  = win[59:58];
        tok_hit = ({3'b000, tok_t1} <= tok_tc);
      end
    end else begin
      for (int e = 0; e < $size(COEFF_TOKEN); e++) begin
        {cls, len, code, tc, t1} = COEFF_TOKEN[e];
        if (cls == table_sel && (top16 >> (5'd16 - len)) == code) begin
          tok_hit = 1'b1;
          tok_len = len;
          tok_tc  = tc;
          tok_t1  = t1;
        end
      end
    end
    tok_take    = 7'(tok_len) + 7'(tok_t1);
    tok_max_len = flc_sel ? 5'd6 : (table_sel == 2'd3) ? 5'd8 : 5'd16;
  end

  // Trailing ones signs follow the token
  logic [2:0] tok_signs;
  assign tok_signs = 3'((win << tok_len) >> 61);

  // ==========================================================================
  // level_prefix and level_suffix
  // ==========================================================================
  logic   [  LZ_W-1:0] prefix;
  logic   [       4:0] suffix_size;
  logic   [      28:0] suffix_bits;
  logic   [CODE_W-1:0] suffix;
  logic   [CODE_W-1:0] level_code;
  logic   [CODE_W-1:0] magnitude;
  level_t              level_value;
  logic                level_sat;
  logic   [       2:0] suffix_len_next;
  logic   [       2:0] suffix_len_first;
  logic   [       6:0] level_take;

  assign prefix      = lzc64(win);
  assign suffix_bits = 29'((win << (prefix[5:0] + 6'd1)) >> 35);

  always_comb begin
    if (prefix == LZ_W'(14) && suffix_len_q == 3'd0) suffix_size = 5'd4;
    else if (prefix >= LZ_W'(15)) suffix_size = 5'(prefix - LZ_W'(3));
    else suffix_size = {2'b00, suffix_len_q};

    suffix = (suffix_size == '0) ? '0 : CODE_W'(suffix_bits >> (5'd29 - suffix_size));

    level_code = (CODE_W'((prefix > LZ_W'(15)) ? 4'd15 : prefix[3:0]) << suffix_len_q) + suffix;
    if (prefix >= LZ_W'(15) && suffix_len_q == 3'd0) level_code = level_code + CODE_W'(15);
    if (prefix >= LZ_W'(16))
      level_code = level_code + (CODE_W'(1) << (prefix - LZ_W'(3))) - CODE_W'(4096);
    if (idx_q == 5'(t1_q) && t1_q != 2'd3) level_code = level_code + CODE_W'(2);

    // |levelVal| = levelCode / 2 + 1, negative for odd levelCode
    magnitude = (level_code >> 1) + CODE_W'(1);
    if (level_code[0]) begin
      level_sat   = (magnitude > CODE_W'(32768));
      level_value = level_sat ? level_t'(16'h8000) : level_t'(-magnitude[LEVEL_W-1:0]);
    end else begin
      level_sat   = (magnitude > CODE_W'(32767));
      level_value = level_sat ? level_t'(16'h7fff) : level_t'(magnitude[LEVEL_W-1:0]);
    end

    suffix_len_next = (suffix_len_q == 3'd0) ? 3'd1 : suffix_len_q;
    if (suffix_len_next < 3'd6 && magnitude > (CODE_W'(3) << (suffix_len_next - 3'd1))) begin
      suffix_len_next = suffix_len_next + 3'd1;
    end

    level_take = 7'(prefix) + 7'd1 + 7'(suffix_size);
  end

  assign suffix_len_first = (tok_tc > 5'd10 && tok_t1 != 2'd3) ? 3'd1 : 3'd0;

  // ==========================================================================
  // total_zeros and run_before
  // ==========================================================================
  logic       tz_hit;
  logic [3:0] tz_len;
  logic [3:0] tz_value;
  logic [4:0] tz_table;
  logic       run_hit;
  logic [3:0] run_len;
  logic [3:0] run_value;
  logic [2:0] run_table;

  assign tz_table  = (max_q == 5'd4) ? 5'd16 + tc_q : tc_q;
  assign run_table = (zeros_left_q > 4'd6) ? 3'd7 : zeros_left_q[2:0];

  always_comb begin
    logic [4:0] tab;
    logic [3:0] len;
    logic [8:0] code;
    logic [3:0] value;
    tz_hit   = 1'b0;
    tz_len   = '0;
    tz_value = '0;
    for (int e = 0; e < $size(TOTAL_ZEROS); e++) begin
      {tab, len, code, value} = TOTAL_ZEROS[e];
      if (tab == tz_table && (win[63:55] >> (4'd9 - len)) == code) begin
        tz_hit   = 1'b1;
        tz_len   = len;
        tz_value = value;
      end
    end
  end

  always_comb begin
    logic [ 2:0] zl;
    logic [ 3:0] len;
    logic [10:0] code;
    logic [ 3:0] value;
    run_hit   = 1'b0;
    run_len   = '0;
    run_value = '0;
    for (int e = 0; e < $size(RUN_BEFORE); e++) begin
      {zl, len, code, value} = RUN_BEFORE[e];
      if (zl == run_table && (win[63:53] >> (4'd11 - len)) == code) begin
        run_hit   = 1'b1;
        run_len   = len;
        run_value = value;
      end
    end
  end

  // ==========================================================================
  // Parser
  // ==========================================================================
  logic       bad;
  logic       trunc;
  logic       last_fill;  // last level of a block without zeros
  logic       zeros_needed;
  logic       runs_needed;
  logic [4:0] zeros_total;

  assign zeros_needed = (tc_q != max_q);
  assign last_fill    = (idx_q + 5'd1 == tc_q) && !zeros_needed;
  assign zeros_total  = zeros_needed ? 5'(tz_value) : 5'd0;
  assign runs_needed  = (zeros_total != 5'd0) && (tc_q > 5'd1);

  always_comb begin
    take     = 1'b0;
    take_len = '0;
    bad      = 1'b0;
    trunc    = 1'b0;
    finish   = 1'b0;
    if (win_ok && !abort) begin
      case (state_q)
        R_IDLE: begin
          if (!start) begin
          end else if (!tok_hit) begin
            bad   = 1'b1;
            trunc = (avail < 7'(tok_max_len));
          end else if (tok_take > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (tok_tc > max_coeff) begin
            bad = 1'b1;
          end else begin
            take     = 1'b1;
            take_len = tok_take;
            finish   = (tok_tc == '0);
          end
        end

        R_LEVEL: begin
          if (prefix > LZ_W'(MAX_PREFIX)) begin
            bad   = 1'b1;
            trunc = (7'(prefix) >= avail);
          end else if (level_take > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (!last_fill || place_free) begin
            take     = 1'b1;
            take_len = level_take;
            finish   = last_fill;
          end
        end

        R_ZEROS: begin
          if (!zeros_needed) begin
            finish = place_free;
          end else if (!tz_hit) begin
            bad   = 1'b1;
            trunc = (avail < 7'd9);
          end else if (7'(tz_len) > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (5'(tz_value) + tc_q > max_q) begin
            bad = 1'b1;
          end else if (runs_needed || place_free) begin
            take     = 1'b1;
            take_len = 7'(tz_len);
            finish   = !runs_needed;
          end
        end

        R_RUN: begin
          if (!run_hit) begin
            bad   = 1'b1;
            trunc = (avail < 7'd11);
          end else if (7'(run_len) > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (run_value > zeros_left_q) begin
            bad = 1'b1;
          end else if (place_free) begin
            take     = 1'b1;
            take_len = 7'(run_len);
            finish   = (run_value == zeros_left_q) || (idx_q + 5'd2 >= tc_q);
          end
        end

        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
    end else if (abort || bad) begin
      state_q <= R_IDLE;
    end else begin
      case (state_q)
        R_IDLE: begin
          if (take) begin
            if (tok_tc == '0) state_q <= R_IDLE;
            else if (tok_t1 == tok_tc[1:0] && tok_tc <= 5'd3) state_q <= R_ZEROS;
            else state_q <= R_LEVEL;
          end
        end
        R_LEVEL: begin
          if (finish) state_q <= R_IDLE;
          else if (take && idx_q + 5'd1 == tc_q) state_q <= R_ZEROS;
        end
        R_ZEROS: begin
          if (finish) state_q <= R_IDLE;
          else if (take) state_q <= R_RUN;
        end
        R_RUN:   if (finish) state_q <= R_IDLE;
        default: state_q <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == R_IDLE && take) begin
      max_q        <= max_coeff;
      ac_q         <= ac;
      chunk_q      <= chunk;
      tc_q         <= tok_tc;
      t1_q         <= tok_t1;
      idx_q        <= 5'(tok_t1);
      suffix_len_q <= suffix_len_first;
      level_q      <= '0;
      for (int k = 0; k < 3; k++) begin
        if (k < int'(tok_t1)) level_q[k] <= tok_signs[2-k] ? level_t'(-1) : level_t'(1);
      end
    end

    if (state_q == R_LEVEL && take) begin
      level_q[idx_q[3:0]] <= level_value;
      idx_q               <= idx_q + 5'd1;
      suffix_len_q        <= suffix_len_next;
    end

    // Zeros ahead of level k count from the top: all of total_zeros for the
    // levels past the last run read, the running sum otherwise.
    if (state_q == R_ZEROS && (take || finish)) begin
      zeros_left_q <= 4'(zeros_total);
      run_sum_q    <= '0;
      idx_q        <= '0;
      prior_q[0]   <= '0;
      for (int k = 1; k < 16; k++) prior_q[k] <= zeros_total;
    end

    if (state_q == R_RUN && take) begin
      zeros_left_q             <= zeros_left_q - run_value;
      run_sum_q                <= run_sum_q + 5'(run_value);
      prior_q[idx_q[3:0]+4'd1] <= run_sum_q + 5'(run_value);
      idx_q                    <= idx_q + 5'd1;
    end
  end

  // ==========================================================================
  // Placement: level k lands at start + tc - 1 + total_zeros - k - zeros ahead
  // ==========================================================================
  level_t [15:0] level_last;

  always_comb begin
    level_last             = level_q;
    level_last[idx_q[3:0]] = level_value;
  end

  logic [15:0][4:0] final_prior;
  logic [ 4:0]      final_zeros;

  always_comb begin
    final_prior = prior_q;
    final_zeros = (state_q == R_ZEROS) ? zeros_total : 5'(run_sum_q) + 5'(zeros_left_q);
    if (state_q == R_LEVEL) begin
      final_prior = '0;
      final_zeros = '0;
    end else if (state_q == R_ZEROS) begin
      final_prior[0] = '0;
      for (int k = 1; k < 16; k++) final_prior[k] = zeros_total;
    end else if (state_q == R_RUN) begin
      final_prior[idx_q[3:0]+4'd1] = run_sum_q + 5'(run_value);
    end
  end

  // A placed chunk is always written, also when a later element fails, so
  // that the write port keeps its handshake; the slot is discarded after.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_q <= 1'b0;
    end else if (finish && state_q != R_IDLE) begin
      place_q <= 1'b1;
    end else if (wr_fire) begin
      place_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (finish && state_q != R_IDLE) begin
      place_level_q <= (state_q == R_LEVEL) ? level_last : level_q;
      place_prior_q <= final_prior;
      place_tc_q    <= tc_q;
      place_top_q   <= 5'(ac_q) + tc_q - 5'd1 + final_zeros;
      place_chunk_q <= chunk_q;
    end
  end

  always_comb begin
    wr_data = '0;
    for (int p = 0; p < 16; p++) begin
      for (int k = 0; k < 16; k++) begin
        if (5'(k) < place_tc_q && place_top_q - 5'(k) - place_prior_q[k] == 5'(p)) begin
          wr_data[p] = wr_data[p] | place_level_q[k];
        end
      end
    end
  end

  assign wr_valid    = place_q;
  assign wr_chunk    = place_chunk_q;

  // ==========================================================================
  // Results
  // ==========================================================================
  assign done        = finish;
  assign accept      = (state_q == R_IDLE) && (take || bad);
  assign total_coeff = (state_q == R_IDLE) ? 5'd0 : tc_q;
  assign fail        = bad;
  assign range       = (state_q == R_LEVEL) && take && level_sat;

  always_comb begin
    fail_err = '0;
    if (bad) fail_err[trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
  end

endmodule
