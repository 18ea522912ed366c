// ============================================================================
// ids_cavlc_place.sv : block assembly and coefficient placement
// ============================================================================

module ids_cavlc_place
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         in_valid,
    input  value_entry_t in,
    output logic         stall,     // a finished block waits for the chunk register
    output logic         range,
    output logic         busy,

    output logic                 wr_valid,
    input  logic                 wr_ready,
    output logic   [CHUNK_W-1:0] wr_chunk,
    output chunk_t               wr_data
);

  typedef logic signed [LEVEL_W-1:0] level_t;

  level_t [       15:0]      level_q;
  logic   [       15:0][4:0] prior_q;  // zeros ahead of each level, from the top
  logic   [        3:0]      zeros_q;
  logic   [        4:0]      tc_q;
  logic                      ac_q;
  logic   [CHUNK_W-1:0]      chunk_q;

  logic                      place_q;
  level_t [       15:0]      place_level_q;
  logic   [       15:0][4:0] place_prior_q;
  logic   [        4:0]      place_tc_q;
  logic   [        4:0]      place_top_q;
  logic   [CHUNK_W-1:0]      place_chunk_q;

  logic                      wr_fire;
  logic                      consume;

  assign wr_fire = wr_valid && wr_ready;
  assign stall = in_valid && in.elem.last && place_q && !wr_ready;
  assign consume = in_valid && !stall;
  assign busy = in_valid || place_q;
  assign range   = consume && (in.elem.kind == E_LEVEL) &&
      (in.level.sat || (in.elem.two && in.level_two.sat));

  // ==========================================================================
  // Block assembly
  // ==========================================================================
  function automatic level_t signed_level(input logic negative,
                                          input logic [LEVEL_W-1:0] magnitude);
    return negative ? level_t'(-magnitude) : level_t'(magnitude);
  endfunction

  level_t [       15:0]      level_next;
  logic   [       15:0][4:0] prior_next;
  logic   [        3:0]      zeros_next;
  logic   [        4:0]      tc_next;
  logic                      ac_next;
  logic   [CHUNK_W-1:0]      chunk_next;

  always_comb begin
    level_next = level_q;
    prior_next = prior_q;
    zeros_next = zeros_q;
    tc_next    = tc_q;
    ac_next    = ac_q;
    chunk_next = chunk_q;
    case (in.elem.kind)
      E_TOKEN: begin
        tc_next    = in.elem.tc;
        ac_next    = in.elem.ac;
        chunk_next = in.elem.chunk;
        zeros_next = '0;
        prior_next = '0;
        for (int k = 0; k < 3; k++) begin
          if (k < int'(in.elem.t1)) level_next[k] = in.signs[2-k] ? level_t'(-1) : level_t'(1);
        end
      end

      E_LEVEL: begin
        level_next[in.elem.idx] = signed_level(in.level.negative, in.level.magnitude);
        if (in.elem.two)
          level_next[in.elem.idx+4'd1] = signed_level(
            in.level_two.negative, in.level_two.magnitude
          );
      end

      // Levels past the last run read have all of total_zeros ahead of them
      E_ZEROS: begin
        zeros_next    = in.elem.zeros;
        prior_next[0] = '0;
        for (int k = 1; k < 16; k++) prior_next[k] = 5'(in.elem.zeros);
        if (in.elem.two) prior_next[1] = 5'(in.elem.zeros - in.elem.zeros_two);
      end

      default: begin
        prior_next[in.elem.idx+4'd1] = 5'(zeros_q - in.elem.zeros);
        if (in.elem.two) prior_next[in.elem.idx+4'd2] = 5'(zeros_q - in.elem.zeros_two);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (consume) begin
      level_q <= level_next;
      prior_q <= prior_next;
      zeros_q <= zeros_next;
      tc_q    <= tc_next;
      ac_q    <= ac_next;
      chunk_q <= chunk_next;
    end
  end

  // ==========================================================================
  // Placement: level k lands at start + tc - 1 + total_zeros - k - zeros ahead
  // ==========================================================================
  // A placed chunk is always written, also when a later block fails, so that
  // the write port keeps its handshake; the slot is discarded after.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      place_q <= 1'b0;
    end else if (consume && in.elem.last) begin
      place_q <= 1'b1;
    end else if (wr_fire) begin
      place_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (consume && in.elem.last) begin
      place_level_q <= level_next;
      place_prior_q <= prior_next;
      place_tc_q    <= tc_next;
      place_top_q   <= 5'(ac_next) + tc_next - 5'd1 + 5'(zeros_next);
      place_chunk_q <= chunk_next;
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

  assign wr_valid = place_q;
  assign wr_chunk = place_chunk_q;

endmodule
