// ============================================================================
// ids_dbf_op.sv : edge op decode into row slice pointers
// ============================================================================

// An op filters one 4-line segment. Its p and q sides are four row slices of
// four samples each. For a vertical edge slice i is line i; for a horizontal
// edge q slice i is q_i and p slice i is p_(3-i). A slice pointer is a block
// index and a row within the block. Left-edge ops of a frame macroblock beside
// a field pair take the lines of one parity, so that every line of an op has
// its p sample in one macroblock.
module ids_dbf_op
  import ids_pkg::*;
(
    input  logic [5:0]      op_n,
    input  logic            mbaff,
    input  logic            cur_field,
    input  logic            cur_bottom,
    input  logic            left_field,
    input  logic            above_field,
    output logic            vertical,
    output logic            chroma,
    output logic            comp,
    output logic [1:0]      edge_n,
    output logic [1:0]      seg,
    output logic            mb_edge,
    output logic [1:0]      p_src,
    output logic            p_mb,
    output logic [3:0][6:0] p_ptr,
    output logic [3:0][6:0] q_ptr,
    output logic [3:0][3:0] q_luma_row,
    output logic [1:0]      bs_slot
);

  // ==========================================================================
  // Slice addresses
  // ==========================================================================
  localparam logic [1:0] SRC_CUR = 2'd0;
  localparam logic [1:0] SRC_LEFT = 2'd1;
  localparam logic [1:0] SRC_TOP = 2'd2;
  localparam logic [1:0] SRC_PAIR = 2'd3;

  function automatic logic [6:0] luma_slice(input logic [3:0] row, input logic [1:0] col);
    return {1'b0, row[3], col[1], row[2], col[0], row[1:0]};
  endfunction

  function automatic logic [6:0] chroma_slice(input logic c, input logic [2:0] row,
                                              input logic col);
    return {2'b10, c, row[2], col, row[1:0]};
  endfunction

  // Top store: luma rows 0..7 in blocks 0..7, chroma rows 0..3 in 8..11
  function automatic logic [6:0] top_luma_slice(input logic [2:0] row, input logic [1:0] col);
    return {2'b00, row[2], col, row[1:0]};
  endfunction

  function automatic logic [6:0] top_chroma_slice(input logic c, input logic [1:0] row,
                                                  input logic col);
    return {3'b010, c, col, row};
  endfunction

  // ==========================================================================
  // Op classes
  // ==========================================================================
  // 0..3 luma left, 4..7 chroma left, 8..19 luma inner vertical, 20..23
  // chroma inner vertical, 24..27 luma top, 28..31 its second field pass,
  // 32..43 luma inner horizontal, 44..47 chroma top, 48..51 its second pass,
  // 52..55 chroma inner horizontal.
  logic [3:0] m;
  logic       frame_mixed;
  logic       field_mixed;
  logic       two_pass;
  logic       parity;

  assign frame_mixed = mbaff && !cur_field && left_field;
  assign field_mixed = mbaff && cur_field && !left_field;
  assign two_pass    = mbaff && !cur_field && !cur_bottom && above_field;
  assign parity      = cur_bottom;

  always_comb begin
    logic [3:0] qr;
    logic [3:0] pair_row;
    logic [2:0] t;
    logic       b;
    logic       pass;

    vertical = (op_n < 6'd24);
    chroma = (op_n >= 6'd4 && op_n < 6'd8) || (op_n >= 6'd20 && op_n < 6'd24) || (op_n >= 6'd44);
    mb_edge = (op_n < 6'd8) || (op_n >= 6'd24 && op_n < 6'd32) || (op_n >= 6'd44 && op_n < 6'd52);
    m = '0;
    comp = 1'b0;
    edge_n = '0;
    seg = '0;
    pass = 1'b0;
    p_src = SRC_CUR;
    p_mb = 1'b0;
    p_ptr = '0;
    q_ptr = '0;
    q_luma_row = '0;
    bs_slot = '0;
    qr = '0;
    pair_row = '0;
    t = '0;
    b = 1'b0;

    if (op_n < 6'd4) begin
      // Luma left edge
      seg   = op_n[1:0];
      p_src = SRC_LEFT;
      p_mb  = mbaff && cur_bottom;
      if (frame_mixed) p_mb = seg[0];
      if (field_mixed) p_mb = seg[1];
      for (int i = 0; i < 4; i++) begin
        qr = frame_mixed ? 4'({seg[1], 3'b000} + {3'b000, seg[0]} + 4'(2 * i)) : {seg, 2'(i)};
        q_ptr[i] = luma_slice(qr, 2'd0);
        q_luma_row[i] = qr;
        if (frame_mixed) begin
          p_ptr[i] = luma_slice({cur_bottom, seg[1], 2'(i)}, 2'd3);
        end else if (field_mixed) begin
          pair_row = {qr[2:0], parity};
          p_ptr[i] = luma_slice(pair_row, 2'd3);
        end else begin
          p_ptr[i] = luma_slice(qr, 2'd3);
        end
      end
    end else if (op_n < 6'd8) begin
      // Chroma left edge
      m     = 4'(op_n - 6'd4);
      comp  = m[1];
      seg   = {1'b0, m[0]};
      p_src = SRC_LEFT;
      p_mb  = (frame_mixed || field_mixed) ? m[0] : (mbaff && cur_bottom);
      for (int i = 0; i < 4; i++) begin
        qr = frame_mixed ? 4'({3'b000, m[0]} + 4'(2 * i)) : {1'b0, m[0], 2'(i)};
        q_ptr[i] = chroma_slice(comp, qr[2:0], 1'b0);
        q_luma_row[i] = field_mixed ? {qr[2:0], 1'b0} : {qr[2:1], 1'b0, qr[0]};
        if (frame_mixed) p_ptr[i] = chroma_slice(comp, {cur_bottom, 2'(i)}, 1'b1);
        else if (field_mixed) p_ptr[i] = chroma_slice(comp, {2'(i), parity}, 1'b1);
        else p_ptr[i] = chroma_slice(comp, qr[2:0], 1'b1);
      end
    end else if (op_n < 6'd20) begin
      // Luma inner vertical edges
      m       = 4'(op_n - 6'd8);
      edge_n  = m[3:2] + 2'd1;
      seg     = m[1:0];
      bs_slot = 2'd3;
      for (int i = 0; i < 4; i++) begin
        q_ptr[i] = luma_slice({seg, 2'(i)}, edge_n);
        p_ptr[i] = luma_slice({seg, 2'(i)}, edge_n - 2'd1);
        q_luma_row[i] = {seg, 2'(i)};
      end
    end else if (op_n < 6'd24) begin
      // Chroma inner vertical edge
      m       = 4'(op_n - 6'd20);
      comp    = m[1];
      edge_n  = 2'd1;
      seg     = {1'b0, m[0]};
      bs_slot = 2'd3;
      for (int i = 0; i < 4; i++) begin
        q_ptr[i] = chroma_slice(comp, {m[0], 2'(i)}, 1'b1);
        p_ptr[i] = chroma_slice(comp, {m[0], 2'(i)}, 1'b0);
      end
    end else if (op_n < 6'd32) begin
      // Luma top edge, once or per field
      m       = 4'(op_n - 6'd24);
      pass    = m[2];
      seg     = m[1:0];
      bs_slot = {1'b0, pass};
      b       = two_pass ? pass : parity;
      for (int i = 0; i < 4; i++) begin
        qr = two_pass ? 4'({3'b000, pass} + 4'(2 * i)) : 4'(i);
        q_ptr[i] = luma_slice(qr, seg);
        if (mbaff && cur_bottom && !cur_field) begin
          p_ptr[i] = luma_slice(4'(12 + i), seg);
        end else begin
          t        = (two_pass || (mbaff && cur_field)) ? 3'({2'(i), b}) : 3'(4 + i);
          p_ptr[i] = top_luma_slice(t, seg);
        end
      end
      p_src = (mbaff && cur_bottom && !cur_field) ? SRC_PAIR : SRC_TOP;
      if (two_pass) p_mb = pass;
      else p_mb = !(mbaff && cur_field && !cur_bottom && above_field);
    end else if (op_n < 6'd44) begin
      // Luma inner horizontal edges
      m       = 4'(op_n - 6'd32);
      edge_n  = m[3:2] + 2'd1;
      seg     = m[1:0];
      bs_slot = 2'd2;
      for (int i = 0; i < 4; i++) begin
        q_ptr[i] = luma_slice({edge_n, 2'(i)}, seg);
        p_ptr[i] = luma_slice({edge_n - 2'd1, 2'(i)}, seg);
      end
    end else if (op_n < 6'd52) begin
      // Chroma top edge, once or per field
      m       = 4'(op_n - 6'd44);
      pass    = m[2];
      comp    = m[1];
      seg     = {1'b0, m[0]};
      bs_slot = {1'b0, pass};
      b       = two_pass ? pass : parity;
      for (int i = 0; i < 4; i++) begin
        qr = two_pass ? 4'({3'b000, pass} + 4'(2 * i)) : 4'(i);
        q_ptr[i] = chroma_slice(comp, qr[2:0], m[0]);
        if (mbaff && cur_bottom && !cur_field) begin
          p_ptr[i] = chroma_slice(comp, 3'(4 + i), m[0]);
        end else if (two_pass || (mbaff && cur_field)) begin
          // p1 and p0 of one field. p3 and p2 are never used, and take the
          // other field's rows so that the four slices fall in four banks.
          p_ptr[i] = top_chroma_slice(comp, {i[0], b ^ !i[1]}, m[0]);
        end else begin
          p_ptr[i] = top_chroma_slice(comp, 2'(i), m[0]);
        end
      end
      p_src = (mbaff && cur_bottom && !cur_field) ? SRC_PAIR : SRC_TOP;
      if (two_pass) p_mb = pass;
      else p_mb = !(mbaff && cur_field && !cur_bottom && above_field);
    end else begin
      // Chroma inner horizontal edge
      m       = 4'(op_n - 6'd52);
      comp    = m[1];
      edge_n  = 2'd1;
      seg     = {1'b0, m[0]};
      bs_slot = 2'd2;
      for (int i = 0; i < 4; i++) begin
        q_ptr[i] = chroma_slice(comp, {1'b1, 2'(i)}, m[0]);
        p_ptr[i] = chroma_slice(comp, {1'b0, 2'(i)}, m[0]);
      end
    end
  end

endmodule
