// ============================================================================
// ids_cavlc_blkseq.sv : residual block order and nC of each block
// ============================================================================

module ids_cavlc_blkseq
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input logic                        clk,
    input logic                        init,       // the macroblock's residual begins
    input logic                        advance,
    input logic                        i16,
    input logic       [ 5:0]           cbp,
    input logic       [15:0][4:0]      tc_luma,    // counts of this macroblock so far
    input logic       [ 1:0][3:0][4:0] tc_chroma,
    input nb_counts_t                  nb,

    output blk_phase_e                phase,
    output logic        [        3:0] idx,        // luma block, or {Cr, AC block}
    output logic                      coded,
    output logic                      last,       // this step ends the residual
    output logic signed [        5:0] nc,
    output logic        [        4:0] max_coeff,
    output logic                      ac,
    output logic        [CHUNK_W-1:0] chunk
);

  blk_phase_e       phase_q;
  logic       [3:0] idx_q;
  logic       [3:0] quads_after;  // coded quadrants past the current block
  logic       [1:0] first_quad;
  logic       [1:0] next_quad;
  logic             luma_more;

  assign phase = phase_q;
  assign idx   = idx_q;

  // ==========================================================================
  // Coded 8x8 quadrants, so that uncoded ones take no step. The lowest
  // quadrant of a nonzero set is 3 when bits 0 to 2 are clear.
  // ==========================================================================
  function automatic logic [1:0] lowest(input logic [2:0] quads);
    return quads[0] ? 2'd0 : quads[1] ? 2'd1 : quads[2] ? 2'd2 : 2'd3;
  endfunction

  assign quads_after = cbp[3:0] & (4'b1110 << idx_q[3:2]);
  assign first_quad  = lowest(cbp[2:0]);
  assign next_quad   = lowest(quads_after[2:0]);
  assign luma_more   = (idx_q[1:0] != 2'd3) || (quads_after != '0);

  // ==========================================================================
  // Block of the current step and its nC (clause 9.2.1)
  // ==========================================================================
  always_comb begin
    logic [1:0] x;
    logic [1:0] y;
    logic       avail_a;
    logic       avail_b;
    logic [4:0] n_a;
    logic [4:0] n_b;
    logic       cr;
    coded     = 1'b0;
    max_coeff = 5'd16;
    ac        = 1'b0;
    chunk     = '0;
    x         = {idx_q[2], idx_q[0]};
    y         = {idx_q[3], idx_q[1]};
    cr        = idx_q[2];
    n_a       = '0;
    n_b       = '0;
    avail_a   = 1'b0;
    avail_b   = 1'b0;

    case (phase_q)
      B_LUMA_DC, B_LUMA: begin
        if (phase_q == B_LUMA_DC) begin
          x     = '0;
          y     = '0;
          coded = 1'b1;
          chunk = CHUNK_W'(CHUNK_LUMA_DC);
        end else begin
          coded     = 1'b1;
          chunk     = CHUNK_W'(idx_q);
          max_coeff = i16 ? 5'd15 : 5'd16;
          ac        = i16;
        end
        // Neighbours inside the macroblock are blocks (x - 1, y) and (x, y - 1)
        if (x != 2'd0) begin
          avail_a = 1'b1;
          n_a     = tc_luma[{y[1], x[1]^(x==2'd2), y[0], ~x[0]}];
        end else begin
          avail_a = nb.a_avail[y];
          n_a     = nb.a_luma[y];
        end
        if (y != 2'd0) begin
          avail_b = 1'b1;
          n_b     = tc_luma[{y[1]^(y==2'd2), x[1], ~y[0], x[0]}];
        end else begin
          avail_b = nb.b_avail[x];
          n_b     = nb.b_luma[x];
        end
      end

      B_CHROMA_DC: begin
        coded     = (cbp[5:4] != 2'd0);
        max_coeff = 5'd4;
        chunk     = CHUNK_W'(CHUNK_CB_DC) + CHUNK_W'(idx_q[0]);
      end

      default: begin
        coded     = (cbp[5:4] == 2'd2);
        max_coeff = 5'd15;
        ac        = 1'b1;
        chunk     = CHUNK_W'(CHUNK_CB_AC0) + CHUNK_W'(idx_q[2:0]);
        if (idx_q[0]) begin
          avail_a = 1'b1;
          n_a     = tc_chroma[cr][{idx_q[1], 1'b0}];
        end else begin
          avail_a = nb.a_chroma_avail[cr][idx_q[1]];
          n_a     = nb.a_chroma[cr][idx_q[1]];
        end
        if (idx_q[1]) begin
          avail_b = 1'b1;
          n_b     = tc_chroma[cr][{1'b0, idx_q[0]}];
        end else begin
          avail_b = nb.b_chroma_avail[cr][idx_q[0]];
          n_b     = nb.b_chroma[cr][idx_q[0]];
        end
      end
    endcase

    if (phase_q == B_CHROMA_DC) nc = -6'sd1;
    else if (avail_a && avail_b) nc = 6'(({1'b0, n_a} + {1'b0, n_b} + 6'd1) >> 1);
    else if (avail_a) nc = 6'(n_a);
    else if (avail_b) nc = 6'(n_b);
    else nc = 6'sd0;

    case (phase_q)
      B_LUMA_DC:   last = (cbp == '0);
      B_LUMA:      last = (cbp[5:4] == 2'd0) && !luma_more;
      B_CHROMA_DC: last = idx_q[0] && (cbp[5:4] != 2'd2);
      default:     last = (idx_q[2:0] == 3'd7);
    endcase
  end

  // ==========================================================================
  // Order: Intra16x16 DC, the blocks of coded luma quadrants, chroma DC,
  // chroma AC
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (init) begin
      if (i16) begin
        phase_q <= B_LUMA_DC;
        idx_q   <= '0;
      end else if (cbp[3:0] != '0) begin
        phase_q <= B_LUMA;
        idx_q   <= {first_quad, 2'b00};
      end else begin
        phase_q <= B_CHROMA_DC;
        idx_q   <= '0;
      end
    end else if (advance) begin
      case (phase_q)
        B_LUMA_DC: begin
          phase_q <= (cbp[3:0] != '0) ? B_LUMA : B_CHROMA_DC;
          idx_q   <= (cbp[3:0] != '0) ? {first_quad, 2'b00} : '0;
        end
        B_LUMA: begin
          if (idx_q[1:0] != 2'd3) begin
            idx_q <= idx_q + 4'd1;
          end else if (quads_after != '0) begin
            idx_q <= {next_quad, 2'b00};
          end else begin
            phase_q <= B_CHROMA_DC;
            idx_q   <= '0;
          end
        end
        B_CHROMA_DC: begin
          if (idx_q[0]) begin
            phase_q <= B_CHROMA_AC;
            idx_q   <= '0;
          end else begin
            idx_q <= 4'd1;
          end
        end
        default: idx_q <= idx_q + 4'd1;
      endcase
    end
  end

endmodule
