// ============================================================================
// ids_dbf_bs.sv : boundary strength of the lines of one edge step
// ============================================================================

// Motion is compared once per step, because only a left edge between frame
// and field pairs has lines of different blocks, and there mixedModeEdgeFlag
// decides without motion.
module ids_dbf_bs
  import ids_pkg::*;
#(
    parameter int unsigned LINES = 4
) (
    input  logic                               mb_edge,
    input  logic                               bs4_allowed,
    input  logic                               mixed,
    input  logic                               field,
    input  logic                               p_intra,
    input  logic    [LINES-1:0]                p_coded,
    input  ref_id_t [      1:0]                p_ref,
    input  logic    [      1:0][1:0][MV_W-1:0] p_mv,
    input  logic                               q_intra,
    input  logic    [LINES-1:0]                q_coded,
    input  ref_id_t [      1:0]                q_ref,
    input  logic    [      1:0][1:0][MV_W-1:0] q_mv,
    output logic    [LINES-1:0][2:0]           bs
);

  // ==========================================================================
  // Motion comparison
  // ==========================================================================
  // Vertical components of field macroblocks count in field lines, so their
  // limit is half the frame limit.
  function automatic logic far(input logic [1:0][MV_W-1:0] a, input logic [1:0][MV_W-1:0] b,
                               input logic half_y);
    logic signed [MV_W:0] dx;
    logic signed [MV_W:0] dy;
    logic signed [MV_W:0] lim_y;
    dx    = (MV_W + 1)'(signed'(a[0])) - (MV_W + 1)'(signed'(b[0]));
    dy    = (MV_W + 1)'(signed'(a[1])) - (MV_W + 1)'(signed'(b[1]));
    lim_y = half_y ? (MV_W + 1)'(2) : (MV_W + 1)'(4);
    return (dx >= (MV_W + 1)'(4)) || (dx <= -(MV_W + 1)'(4)) || (dy >= lim_y) || (dy <= -lim_y);
  endfunction

  function automatic logic same_pic(input logic [SLOT_W-1:0] slot_a, input logic parity_a,
                                    input logic [SLOT_W-1:0] slot_b, input logic parity_b);
    return (slot_a == slot_b) && (parity_a == parity_b);
  endfunction

  logic [1:0] p_count;
  logic [1:0] q_count;
  logic       motion;

  assign p_count = 2'(p_ref[0].used) + 2'(p_ref[1].used);
  assign q_count = 2'(q_ref[0].used) + 2'(q_ref[1].used);

  always_comb begin
    logic [       1:0][MV_W-1:0] p_one;
    logic [       1:0][MV_W-1:0] q_one;
    logic [SLOT_W-1:0]           p_slot;
    logic                        p_parity;
    logic [SLOT_W-1:0]           q_slot;
    logic                        q_parity;
    logic                        straight;
    logic                        crossed;

    p_slot = p_ref[0].used ? p_ref[0].slot : p_ref[1].slot;
    p_parity = p_ref[0].used ? p_ref[0].parity : p_ref[1].parity;
    q_slot = q_ref[0].used ? q_ref[0].slot : q_ref[1].slot;
    q_parity = q_ref[0].used ? q_ref[0].parity : q_ref[1].parity;
    p_one = p_ref[0].used ? p_mv[0] : p_mv[1];
    q_one = q_ref[0].used ? q_mv[0] : q_mv[1];
    straight = same_pic(p_ref[0].slot, p_ref[0].parity, q_ref[0].slot, q_ref[0].parity) &&
        same_pic(p_ref[1].slot, p_ref[1].parity, q_ref[1].slot, q_ref[1].parity);
    crossed = same_pic(p_ref[0].slot, p_ref[0].parity, q_ref[1].slot, q_ref[1].parity) &&
        same_pic(p_ref[1].slot, p_ref[1].parity, q_ref[0].slot, q_ref[0].parity);

    if (p_count != q_count) begin
      motion = 1'b1;
    end else if (p_count == 2'd1) begin
      motion = !same_pic(p_slot, p_parity, q_slot, q_parity) || far(p_one, q_one, field);
    end else if (p_count == 2'd2) begin
      if (!straight && !crossed) begin
        motion = 1'b1;
      end else if (!same_pic(p_ref[0].slot, p_ref[0].parity, p_ref[1].slot, p_ref[1].parity)) begin
        // Two different pictures: compare the vectors of the same picture
        motion = straight ? far(p_mv[0], q_mv[0], field) || far(p_mv[1], q_mv[1], field) :
            far(p_mv[0], q_mv[1], field) || far(p_mv[1], q_mv[0], field);
      end else begin
        // Both vectors refer to one picture: either pairing may match
        motion = (far(p_mv[0], q_mv[0], field) || far(p_mv[1], q_mv[1], field)) &&
            (far(p_mv[0], q_mv[1], field) || far(p_mv[1], q_mv[0], field));
      end
    end else begin
      motion = 1'b0;
    end
  end

  // ==========================================================================
  // Strength
  // ==========================================================================
  // bS 4 needs a vertical edge or frame macroblocks on both sides
  always_comb begin
    for (int k = 0; k < LINES; k++) begin
      if (p_intra || q_intra) bs[k] = (mb_edge && bs4_allowed) ? 3'd4 : 3'd3;
      else if (p_coded[k] || q_coded[k]) bs[k] = 3'd2;
      else if (mixed || motion) bs[k] = 3'd1;
      else bs[k] = 3'd0;
    end
  end

endmodule
