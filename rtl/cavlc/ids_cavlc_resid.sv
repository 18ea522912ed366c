// ============================================================================
// ids_cavlc_resid.sv : residual_block_cavlc parse stage and pipeline
// ============================================================================

module ids_cavlc_resid
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
  import ids_cavlc_tables_pkg::*;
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
    output logic                      accept,       // coeff_token read or failed
    output logic        [        4:0] total_coeff,  // of the token accepted
    output logic                      fail,
    output err_vec_t                  fail_err,
    output logic                      parsed,       // the block's last element is read
    output logic                      range,
    output logic                      idle,

    // Bit window
    input  logic [63:0] win,
    input  logic [ 6:0] avail,
    input  logic        win_ok,
    output logic        want,
    output logic [ 5:0] len,

    // Chunk writes
    output logic                 wr_valid,
    input  logic                 wr_ready,
    output logic   [CHUNK_W-1:0] wr_chunk,
    output chunk_t               wr_data
);

  typedef enum logic [1:0] {
    P_TOKEN,
    P_LEVEL,
    P_ZEROS,
    P_RUN
  } state_e;

  state_e       state_q;
  logic   [4:0] max_q;
  logic   [4:0] tc_q;
  logic   [1:0] t1_q;
  logic   [3:0] idx_q;  // level index, then run index
  logic   [2:0] suffix_len_q;
  logic   [3:0] zeros_left_q;

  logic         go;
  logic         take;
  logic         stall;
  logic         bad;
  logic         trunc;
  logic         emit;
  entry_t       entry;
  logic         entry_valid_q;
  entry_t       entry_q;
  logic         level_busy;
  logic         place_busy;

  assign go = win_ok && !abort && !stall;

  // ==========================================================================
  // coeff_token: the four tables in parallel, nC picks one late
  // ==========================================================================
  token_t            tok;
  token_t [3:0]      tok_vlc;
  logic   [3:0][4:0] take_vlc;
  logic   [4:0]      take_flc;
  logic              flc_sel;
  logic   [1:0]      table_sel;
  logic   [6:0]      tok_take;
  logic   [4:0]      tok_max_len;

  always_comb begin
    for (int t = 0; t < 4; t++) begin
      tok_vlc[t]  = token_lookup(2'(t), win[63:48]);
      take_vlc[t] = token_take(2'(t), win[63:48]);
    end
  end

  assign take_flc    = (win[63:58] == 6'b000011) ? 5'd6 : 5'd6 + 5'(win[59:58]);
  assign flc_sel     = (nc >= 6'sd8);
  assign table_sel   = (nc < 6'sd0) ? 2'd3 : (nc < 6'sd2) ? 2'd0 : (nc < 6'sd4) ? 2'd1 : 2'd2;
  assign tok         = flc_sel ? token_flc(win[63:58]) : tok_vlc[table_sel];
  assign tok_take    = 7'(flc_sel ? take_flc : take_vlc[table_sel]);
  assign tok_max_len = flc_sel ? 5'd6 : (table_sel == 2'd3) ? 5'd8 : 5'd16;

  // ==========================================================================
  // level_prefix and the lengths it sets, values follow in ids_cavlc_level
  // ==========================================================================
  logic [LZ_W-1:0] prefix;
  logic [     4:0] suffix_size;
  logic [     6:0] level_take;
  logic            first_level;
  logic [     2:0] suffix_len_next;

  assign prefix          = lzc64(win);
  assign suffix_size     = level_suffix_size(prefix, suffix_len_q);
  assign level_take      = 7'(prefix) + 7'd1 + 7'(suffix_size);
  assign first_level     = (idx_q == 4'(t1_q)) && (t1_q != 2'd3);
  assign suffix_len_next = level_suffix_next(prefix, suffix_len_q, first_level);

  // A second level is read behind a first one of at most eight bits. Its
  // prefix is counted at each of the eight offsets and the first level's
  // length, found from the first byte alone, picks one. Levels of these
  // lengths never saturate.
  localparam int unsigned SHORT_LEN = 8;

  logic [          4:0]      head_zeros;
  logic [          4:0]      short_len;
  logic                      short_level;
  logic [          2:0]      short_suffix_len;
  logic [SHORT_LEN-1:0][4:0] zeros_at;
  logic [          4:0]      prefix_two;
  logic [          4:0]      len_two;
  logic [          2:0]      suffix_len_two_next;
  logic                      two_levels;

  assign head_zeros       = lzc16({win[63:56], 8'hff});
  assign short_len        = head_zeros + 5'd1 + 5'(suffix_len_q);
  assign short_level      = (head_zeros < 5'd8) && (short_len <= 5'(SHORT_LEN));
  assign short_suffix_len = level_suffix_next(LZ_W'(head_zeros), suffix_len_q, first_level);

  always_comb begin
    for (int o = 0; o < int'(SHORT_LEN); o++) zeros_at[o] = lzc16(win[62-o-:16]);
  end

  assign prefix_two = zeros_at[short_len[2:0]-3'd1];
  assign len_two = prefix_two + 5'd1 + 5'(short_suffix_len);
  assign suffix_len_two_next = level_suffix_next(LZ_W'(prefix_two), short_suffix_len, 1'b0);
  assign two_levels = short_level && (prefix_two < 5'd14) && (5'(idx_q) + 5'd2 <= tc_q) &&
      (7'(short_len) + 7'(len_two) <= avail);

  // ==========================================================================
  // total_zeros with the first run_before, or up to two run_before a cycle
  // ==========================================================================
  vlc_t        tz;
  logic        runs_needed;
  vlc_t        run_a;
  vlc_t        run_b;
  logic [ 3:0] zeros_a;
  logic [ 3:0] zeros_b;
  logic        end_a;
  logic        end_b;
  logic [10:0] head_b;
  logic        two;

  assign tz          = total_zeros_lookup((max_q == 5'd4) ? 5'd16 + tc_q : tc_q, win[63:55]);
  assign runs_needed = (tz.value != '0) && (tc_q > 5'd1);

  // The first run is read at each length total_zeros can have
  logic [10:0] head_first;
  vlc_t        run_first;
  logic [ 3:0] zeros_first;
  logic        end_first;
  logic        with_run;

  always_comb begin
    head_first = win[62:52];
    for (int l = 2; l <= 9; l++) begin
      if (tz.len == 4'(l)) head_first = win[63-l-:11];
    end
  end

  assign run_first = run_lookup(tz.value, head_first);
  assign zeros_first = tz.value - run_first.value;
  assign end_first = (zeros_first == '0) || (tc_q <= 5'd2);
  assign with_run    = runs_needed && run_first.hit && (run_first.value <= tz.value) &&
      (7'(tz.len) + 7'(run_first.len) <= avail);

  assign run_a = run_lookup(zeros_left_q, win[63:53]);
  assign zeros_a = zeros_left_q - run_a.value;
  assign end_a = (zeros_a == '0) || (5'(idx_q) + 5'd2 >= tc_q);

  // A second run is read behind a first code of up to three bits only
  always_comb begin
    case (run_a.len)
      4'd1:    head_b = win[62:52];
      4'd2:    head_b = win[61:51];
      default: head_b = win[60:50];
    endcase
  end

  assign run_b = run_lookup(zeros_a, head_b);
  assign zeros_b = zeros_a - run_b.value;
  assign end_b = (zeros_b == '0) || (5'(idx_q) + 5'd3 >= tc_q);
  assign two     = !end_a && (run_a.len <= 4'd3) && run_b.hit && (run_b.value <= zeros_a) &&
      (7'(run_a.len) + 7'(run_b.len) <= avail);

  // ==========================================================================
  // Window claim and element length, from the state alone
  // ==========================================================================
  assign want = !abort && !stall && (state_q != P_TOKEN || start);

  always_comb begin
    case (state_q)
      P_TOKEN: len = 6'(tok_take);
      P_LEVEL: len = two_levels ? 6'(short_len) + 6'(len_two) : 6'(level_take);
      P_ZEROS: len = 6'(tz.len) + (with_run ? 6'(run_first.len) : 6'd0);
      default: len = 6'(run_a.len) + (two ? 6'(run_b.len) : 6'd0);
    endcase
  end

  // ==========================================================================
  // Parser
  // ==========================================================================
  always_comb begin
    take                       = 1'b0;
    bad                        = 1'b0;
    trunc                      = 1'b0;
    emit                       = 1'b0;
    entry                      = '0;
    entry.elem.idx             = idx_q;
    entry.elem.tc              = tc_q;
    entry.elem.t1              = t1_q;
    entry.elem.ac              = ac;
    entry.elem.chunk           = chunk;
    entry.elem.zeros           = zeros_a;
    entry.elem.two             = two;
    entry.elem.zeros_two       = zeros_b;
    entry.level.win            = win;
    entry.level.prefix         = prefix;
    entry.level.suffix_len     = suffix_len_q;
    entry.level.first          = first_level;
    entry.level_two.win        = win << short_len;
    entry.level_two.prefix     = LZ_W'(prefix_two);
    entry.level_two.suffix_len = short_suffix_len;

    if (go) begin
      case (state_q)
        P_TOKEN: begin
          entry.elem.kind = E_TOKEN;
          entry.elem.tc = tok.total_coeff;
          entry.elem.t1 = tok.trailing_ones;
          entry.elem.last = (tok.total_coeff == 5'(tok.trailing_ones)) &&
              (tok.total_coeff == max_coeff);
          entry.level.prefix = LZ_W'(tok.len);
          if (!start) begin
          end else if (!tok.hit) begin
            bad   = 1'b1;
            trunc = (avail < 7'(tok_max_len));
          end else if (tok_take > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (tok.total_coeff > max_coeff) begin
            bad = 1'b1;
          end else begin
            take = 1'b1;
            emit = (tok.total_coeff != '0);
          end
        end

        P_LEVEL: begin
          entry.elem.kind = E_LEVEL;
          entry.elem.two  = two_levels;
          entry.elem.last = (5'(idx_q) + (two_levels ? 5'd2 : 5'd1) == tc_q) && (tc_q == max_q);
          if (prefix > LZ_W'(MAX_PREFIX)) begin
            bad   = 1'b1;
            trunc = (7'(prefix) >= avail);
          end else if (level_take > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else begin
            take = 1'b1;
            emit = 1'b1;
          end
        end

        P_ZEROS: begin
          entry.elem.kind      = E_ZEROS;
          entry.elem.zeros     = tz.value;
          entry.elem.two       = with_run;
          entry.elem.zeros_two = zeros_first;
          entry.elem.last      = !runs_needed || (with_run && end_first);
          if (!tz.hit) begin
            bad   = 1'b1;
            trunc = (avail < 7'd9);
          end else if (7'(tz.len) > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (5'(tz.value) + tc_q > max_q) begin
            bad = 1'b1;
          end else begin
            take = 1'b1;
            emit = 1'b1;
          end
        end

        default: begin
          entry.elem.kind = E_RUNS;
          entry.elem.last = two ? end_b : end_a;
          if (!run_a.hit) begin
            bad   = 1'b1;
            trunc = (avail < 7'd11);
          end else if (7'(run_a.len) > avail) begin
            bad   = 1'b1;
            trunc = 1'b1;
          end else if (run_a.value > zeros_left_q) begin
            bad = 1'b1;
          end else begin
            take = 1'b1;
            emit = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= P_TOKEN;
    end else if (abort || bad) begin
      state_q <= P_TOKEN;
    end else if (take) begin
      case (state_q)
        P_TOKEN: begin
          if (tok.total_coeff > 5'(tok.trailing_ones)) state_q <= P_LEVEL;
          else if (tok.total_coeff != '0 && tok.total_coeff < max_coeff) state_q <= P_ZEROS;
        end
        P_LEVEL: begin
          if (5'(idx_q) + (two_levels ? 5'd2 : 5'd1) == tc_q) begin
            state_q <= (tc_q < max_q) ? P_ZEROS : P_TOKEN;
          end
        end
        P_ZEROS: state_q <= entry.elem.last ? P_TOKEN : P_RUN;
        default: if (entry.elem.last) state_q <= P_TOKEN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      case (state_q)
        P_TOKEN: begin
          max_q        <= max_coeff;
          tc_q         <= tok.total_coeff;
          t1_q         <= tok.trailing_ones;
          idx_q        <= 4'(tok.trailing_ones);
          suffix_len_q <= (tok.total_coeff > 5'd10 && tok.trailing_ones != 2'd3) ? 3'd1 : 3'd0;
        end
        P_LEVEL: begin
          idx_q        <= idx_q + (two_levels ? 4'd2 : 4'd1);
          suffix_len_q <= two_levels ? suffix_len_two_next : suffix_len_next;
        end
        P_ZEROS: begin
          zeros_left_q <= with_run ? zeros_first : tz.value;
          idx_q        <= with_run ? 4'd1 : 4'd0;
        end
        default: begin
          zeros_left_q <= two ? zeros_b : zeros_a;
          idx_q        <= idx_q + (two ? 4'd2 : 4'd1);
        end
      endcase
    end
  end

  // ==========================================================================
  // Level values and placement, behind the parse stage
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) entry_valid_q <= 1'b0;
    else if (!stall) entry_valid_q <= emit;
  end

  always_ff @(posedge clk) begin
    if (emit && !stall) entry_q <= entry;
  end

  value_entry_t level;
  logic         level_valid;

  ids_cavlc_level u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .stall    (stall),
      .in_valid (entry_valid_q),
      .in       (entry_q),
      .out_valid(level_valid),
      .out      (level),
      .busy     (level_busy)
  );

  ids_cavlc_place u_place (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(level_valid),
      .in      (level),
      .stall   (stall),
      .range   (range),
      .busy    (place_busy),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_chunk(wr_chunk),
      .wr_data (wr_data)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  assign accept      = (state_q == P_TOKEN) && (take || bad);
  assign total_coeff = tok.total_coeff;
  assign parsed      = (state_q == P_TOKEN);
  assign idle        = parsed && !entry_valid_q && !level_busy && !place_busy;
  assign fail        = bad;

  always_comb begin
    fail_err = '0;
    if (bad) fail_err[trunc?ERR_TRUNC : ERR_SYNTAX] = 1'b1;
  end

endmodule
