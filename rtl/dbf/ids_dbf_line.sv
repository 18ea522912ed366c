// ============================================================================
// ids_dbf_line.sv : one line of the edge filter, two pipeline stages
// ============================================================================

// Sample index 0 is next to the edge (p0, q0). The first stage computes the
// decisions and every candidate value, the second stage clips and selects. The
// outputs are combinational from the stage register. Chroma lines change p0
// and q0 only, through zero p1 and q1 deltas and cleared long-filter flags.
module ids_dbf_line (
    input  logic            clk,
    input  logic [3:0][7:0] p,
    input  logic [3:0][7:0] q,
    input  logic [2:0]      bs,
    input  logic            chroma,
    input  logic [7:0]      alpha,
    input  logic [4:0]      beta,
    input  logic [4:0]      tc0,
    output logic [2:0][7:0] p_out,
    output logic [2:0][7:0] q_out,
    output logic            filtered
);

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [7:0] absdiff(input logic [7:0] a, input logic [7:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic logic [7:0] clip1(input logic signed [10:0] v);
    if (v < 0) return 8'd0;
    if (v > 255) return 8'd255;
    return v[7:0];
  endfunction

  function automatic logic signed [10:0] clip3(input logic signed [10:0] lim,
                                               input logic signed [10:0] v);
    if (v < -lim) return -lim;
    if (v > lim) return lim;
    return v;
  endfunction

  // ==========================================================================
  // Stage 1: decisions and candidates
  // ==========================================================================
  logic                    st_filter;
  logic                    st_strong_edge;
  logic                    st_p_long;
  logic                    st_q_long;
  logic signed [10:0]      st_tc;
  logic signed [10:0]      st_tc0;
  logic signed [10:0]      st_delta;
  logic signed [10:0]      st_p1_delta;
  logic signed [10:0]      st_q1_delta;
  logic        [ 2:0][7:0] st_p;
  logic        [ 2:0][7:0] st_q;
  logic        [ 2:0][7:0] st_p_strong;
  logic        [ 2:0][7:0] st_q_strong;
  logic        [ 7:0]      st_p_weak;
  logic        [ 7:0]      st_q_weak;

  always_ff @(posedge clk) begin
    logic        [ 7:0] diff_pq;
    logic               ap_small;
    logic               aq_small;
    logic signed [10:0] sp0;
    logic signed [10:0] sp1;
    logic signed [10:0] sp2;
    logic signed [10:0] sp3;
    logic signed [10:0] sq0;
    logic signed [10:0] sq1;
    logic signed [10:0] sq2;
    logic signed [10:0] sq3;
    logic signed [10:0] avg;

    sp0      = 11'(p[0]);
    sp1      = 11'(p[1]);
    sp2      = 11'(p[2]);
    sp3      = 11'(p[3]);
    sq0      = 11'(q[0]);
    sq1      = 11'(q[1]);
    sq2      = 11'(q[2]);
    sq3      = 11'(q[3]);
    diff_pq  = absdiff(p[0], q[0]);
    ap_small = absdiff(p[2], p[0]) < 8'(beta);
    aq_small = absdiff(q[2], q[0]) < 8'(beta);
    avg      = (sp0 + sq0 + 11'sd1) >>> 1;

    st_filter <= (bs != 3'd0) && (diff_pq < alpha) && (absdiff(
        p[1], p[0]
    ) < 8'(beta)) && (absdiff(
        q[1], q[0]
    ) < 8'(beta));
    st_strong_edge <= (bs == 3'd4);
    st_p_long <= !chroma && ap_small && (diff_pq < (alpha >> 2) + 8'd2);
    st_q_long <= !chroma && aq_small && (diff_pq < (alpha >> 2) + 8'd2);
    st_tc0 <= 11'(tc0);
    st_tc <= chroma ? 11'(tc0) + 11'sd1 : 11'(tc0) + 11'(ap_small) + 11'(aq_small);
    st_delta <= (((sq0 - sp0) <<< 2) + (sp1 - sq1) + 11'sd4) >>> 3;
    st_p1_delta <= chroma || !ap_small ? 11'sd0 : (sp2 + avg - (sp1 <<< 1)) >>> 1;
    st_q1_delta <= chroma || !aq_small ? 11'sd0 : (sq2 + avg - (sq1 <<< 1)) >>> 1;
    st_p <= p[2:0];
    st_q <= q[2:0];
    st_p_strong[0] <= 8'((sp2 + ((sp1 + sp0 + sq0) <<< 1) + sq1 + 11'sd4) >>> 3);
    st_p_strong[1] <= 8'((sp2 + sp1 + sp0 + sq0 + 11'sd2) >>> 2);
    st_p_strong[2] <= 8'((((sp3 + sp2) <<< 1) + sp2 + sp1 + sp0 + sq0 + 11'sd4) >>> 3);
    st_q_strong[0] <= 8'((sq2 + ((sq1 + sq0 + sp0) <<< 1) + sp1 + 11'sd4) >>> 3);
    st_q_strong[1] <= 8'((sq2 + sq1 + sq0 + sp0 + 11'sd2) >>> 2);
    st_q_strong[2] <= 8'((((sq3 + sq2) <<< 1) + sq2 + sq1 + sq0 + sp0 + 11'sd4) >>> 3);
    st_p_weak <= 8'(((sp1 <<< 1) + sp0 + sq1 + 11'sd2) >>> 2);
    st_q_weak <= 8'(((sq1 <<< 1) + sq0 + sp1 + 11'sd2) >>> 2);
  end

  // ==========================================================================
  // Stage 2: clipping and selection
  // ==========================================================================
  always_comb begin
    logic signed [10:0] delta;
    p_out    = st_p;
    q_out    = st_q;
    filtered = st_filter;
    delta    = clip3(st_tc, st_delta);
    if (st_filter && !st_strong_edge) begin
      p_out[0] = clip1(11'(st_p[0]) + delta);
      q_out[0] = clip1(11'(st_q[0]) - delta);
      p_out[1] = 8'(11'(st_p[1]) + clip3(st_tc0, st_p1_delta));
      q_out[1] = 8'(11'(st_q[1]) + clip3(st_tc0, st_q1_delta));
    end else if (st_filter) begin
      if (st_p_long) p_out = st_p_strong;
      else p_out[0] = st_p_weak;
      if (st_q_long) q_out = st_q_strong;
      else q_out[0] = st_q_weak;
    end
  end

endmodule
