// ============================================================================
// ids_dbf_chk.sv : ids_dbf protocol, order, hazard and bank checks
// ============================================================================

module ids_dbf_chk
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic      [     MB_X_W:0]      width_mbs,
    input logic      [     MB_Y_W:0]      height_mbs,
    input logic                           info_valid,
    input logic                           info_ready,
    input dbf_info_t                      info_info,
    input logic                           recon_valid,
    input logic                           recon_ready,
    input logic      [MB_ADDR_W-1:0]      recon_mb_addr,
    input logic      [    BLK_W-1:0]      recon_blk,
    input blk_pix_t                       recon_pix,
    input logic                           pix_valid,
    input logic                           pix_ready,
    input logic                           pix_plane,
    input logic      [   MB_X_W-1:0]      pix_mb_x,
    input logic      [         11:0]      pix_y,
    input logic      [         15:0][7:0] pix_data,
    input logic                           pix_last,
    input logic                           start_mb,
    input dbf_info_t                      rx_info,
    input logic                           first_mb,
    input logic                           mbaff,
    input logic      [         11:0]      bank_rd_on,
    input logic      [         11:0][4:0] bank_rd,
    input logic      [         11:0]      bank_wr_on,
    input logic      [         11:0][4:0] bank_wr,
    input logic                           op_later_group,
    input logic                           row_push,
    input logic                           row_room,
    input logic      [          7:0]      op_held,
    input logic      [         11:0][4:0] held_bank,
    input logic                           ds_valid,
    input logic      [          5:0]      ds_n,
    input logic      [          1:0]      ds_p_src,
    input logic                           ds_p_mb,
    input logic      [          3:0][6:0] ds_p_ptr,
    input logic      [          3:0][6:0] ds_q_ptr,
    input logic                           rs_valid,
    input logic      [          5:0]      rs_n,
    input logic      [          1:0]      rs_p_src,
    input logic                           rs_p_mb,
    input logic      [          3:0][6:0] rs_p_ptr,
    input logic      [          3:0][6:0] rs_q_ptr,
    input logic                           f1_valid,
    input logic      [          5:0]      f1_n,
    input logic      [          1:0]      f1_p_src,
    input logic                           f1_p_mb,
    input logic      [          3:0][6:0] f1_p_ptr,
    input logic      [          3:0][6:0] f1_q_ptr
);

  localparam logic [BLK_W-1:0] LAST_BLK = BLK_W'(23);
  localparam logic [1:0] SRC_CUR = 2'd0;
  localparam logic [1:0] SRC_LEFT = 2'd1;
  localparam int unsigned QUEUE = 16;

  // ==========================================================================
  // Port protocols
  // ==========================================================================
  a_info_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && !info_ready |=> info_valid && $stable(
      info_info
  ));

  a_recon_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_valid && !recon_ready |=> recon_valid && $stable(
      recon_mb_addr
  ) && $stable(
      recon_blk
  ) && $stable(
      recon_pix
  ));

  a_pix_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_valid && !pix_ready |=> pix_valid && $stable(
      pix_plane
  ) && $stable(
      pix_mb_x
  ) && $stable(
      pix_y
  ) && $stable(
      pix_data
  ) && $stable(
      pix_last
  ));

  a_line_store_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      info_valid && info_ready |-> 32'(info_info.mb_x) < max_width_mbs(
      SMALL
  ));

  // ==========================================================================
  // Reconstructed blocks in order, one macroblock per slot
  // ==========================================================================
  logic [    BLK_W-1:0] expect_blk;
  logic [MB_ADDR_W-1:0] blk_addr;
  logic [MB_ADDR_W-1:0] mb_queue   [QUEUE];
  logic [          3:0] queue_in;
  logic [          3:0] queue_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_blk <= '0;
      queue_in   <= '0;
    end else if (recon_valid && recon_ready) begin
      expect_blk <= (recon_blk == LAST_BLK) ? '0 : recon_blk + 1'b1;
      if (recon_blk == '0) blk_addr <= recon_mb_addr;
      if (recon_blk == LAST_BLK) begin
        mb_queue[queue_in] <= recon_mb_addr;
        queue_in           <= queue_in + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) queue_out <= '0;
    else if (start_mb) queue_out <= queue_out + 1'b1;
  end

  a_recon_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_valid && recon_ready |-> recon_blk == expect_blk);

  a_recon_same_mb :
  assert property (@(posedge clk) disable iff (!rst_n)
      recon_valid && recon_ready && recon_blk != '0 |-> recon_mb_addr == blk_addr);

  // A macroblock starts only once all its blocks are in, in reception order
  a_mb_received :
  assert property (@(posedge clk) disable iff (!rst_n) start_mb |-> queue_out != queue_in);

  a_record_matches_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_mb |-> mb_queue[queue_out] == rx_info.mb_addr);

  // ==========================================================================
  // Raster order of the records, by pairs in MBAFF
  // ==========================================================================
  logic [MB_X_W-1:0] prev_x;
  logic [MB_Y_W-1:0] prev_y;
  logic              prev_field;

  always_ff @(posedge clk) begin
    if (start_mb) begin
      prev_x     <= rx_info.mb_x;
      prev_y     <= rx_info.mb_y;
      prev_field <= rx_info.field;
    end
  end

  a_first_mb_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_mb && first_mb |-> rx_info.mb_x == '0 && rx_info.mb_y == '0);

  a_raster_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_mb && !first_mb && !mbaff |->
      ((MB_X_W + 1)'(prev_x) + 1'b1 < width_mbs) ?
        (rx_info.mb_x == prev_x + 1'b1 && rx_info.mb_y == prev_y) :
        (rx_info.mb_x == '0 && rx_info.mb_y == prev_y + 1'b1));

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_mb && !first_mb && mbaff |->
      (!prev_y[0]) ? (rx_info.mb_x == prev_x && rx_info.mb_y == prev_y + 1'b1) :
      ((MB_X_W + 1)'(prev_x) + 1'b1 < width_mbs) ?
        (rx_info.mb_x == prev_x + 1'b1 && rx_info.mb_y == prev_y - 1'b1) :
        (rx_info.mb_x == '0 && rx_info.mb_y == prev_y + 1'b1));

  a_pair_bottom_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_mb && mbaff |-> rx_info.bottom == rx_info.mb_y[0]);

  // The two macroblocks of a pair each send their part of the left pair by
  // the pair's field flag, so they must carry the same flag
  a_pair_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_mb && !first_mb && mbaff && rx_info.bottom |-> rx_info.field == prev_field);

  // ==========================================================================
  // Edge pipeline
  // ==========================================================================
  // An op reads its row slices in the read stage. No other op still in
  // flight may write one of them.
  function automatic logic hit(input logic [1:0] src_a, input logic mb_a, input logic [6:0] ptr_a,
                               input logic [1:0] src_b, input logic mb_b, input logic [6:0] ptr_b);
    return (src_a == src_b) && (src_a != SRC_LEFT || mb_a == mb_b) && (ptr_a == ptr_b);
  endfunction

  function automatic logic overlap(input logic [1:0] rd_p_src, input logic rd_p_mb,
                                   input logic [3:0][6:0] rd_p, input logic [3:0][6:0] rd_q,
                                   input logic [1:0] wr_p_src, input logic wr_p_mb,
                                   input logic [3:0][6:0] wr_p, input logic [3:0][6:0] wr_q);
    logic o;
    o = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        o |= hit(rd_p_src, rd_p_mb, rd_p[i], wr_p_src, wr_p_mb, wr_p[j]);
        o |= hit(rd_p_src, rd_p_mb, rd_p[i], SRC_CUR, 1'b0, wr_q[j]);
        o |= hit(SRC_CUR, 1'b0, rd_q[i], wr_p_src, wr_p_mb, wr_p[j]);
        o |= (rd_q[i] == wr_q[j]);
      end
    end
    return o;
  endfunction

  a_no_hazard_rs :
  assert property (@(posedge clk) disable iff (!rst_n)
      ds_valid && rs_valid && ds_n != rs_n |->
      !overlap(
      ds_p_src, ds_p_mb, ds_p_ptr, ds_q_ptr, rs_p_src, rs_p_mb, rs_p_ptr, rs_q_ptr
  ));

  a_no_hazard_f1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ds_valid && f1_valid && ds_n != f1_n |->
      !overlap(
      ds_p_src, ds_p_mb, ds_p_ptr, ds_q_ptr, f1_p_src, f1_p_mb, f1_p_ptr, f1_q_ptr
  ));

  // ==========================================================================
  // Sample banks
  // ==========================================================================
  // Requesters 0..3 are the p slices of an op, 4..7 its q slices and 8..11
  // the slices of a row read or of a received block. A bank has one read and
  // one write address, so no two requests may meet one bank in a cycle.
  function automatic logic banks_meet(input logic [11:0] on, input logic [11:0][4:0] bank,
                                      input int unsigned count);
    logic meet;
    meet = 1'b0;
    for (int a = 0; a < 12; a++) begin
      for (int b = a + 1; b < 12; b++) begin
        if (a < count && b < count) meet |= on[a] && on[b] && (bank[a] == bank[b]);
      end
    end
    return meet;
  endfunction

  a_op_slices_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !banks_meet(bank_rd_on, bank_rd, 8));

  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !banks_meet(bank_rd_on, bank_rd, 12));

  a_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !banks_meet(bank_wr_on, bank_wr, 12));

  // Later line groups of an op filter the data its first group read, which
  // the banks hold only while no row read enters them.
  function automatic logic held_lost(input logic [7:0] held, input logic [11:0][4:0] held_at,
                                     input logic [11:0] on, input logic [11:0][4:0] bank);
    logic lost;
    lost = 1'b0;
    for (int r = 8; r < 12; r++) begin
      for (int l = 0; l < 8; l++) lost |= on[r] && held[l] && (bank[r] == held_at[l]);
    end
    return lost;
  endfunction

  // A row is taken from the bank outputs in the cycle after its read, so the
  // queue must have room for it then
  a_row_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_room);

  a_op_reads_held :
  assert property (@(posedge clk) disable iff (!rst_n) op_later_group |-> !held_lost(
      op_held, held_bank, bank_rd_on, bank_rd
  ));

  // ==========================================================================
  // Segments of a picture
  // ==========================================================================
  logic [23:0] seg_count;

  always_ff @(posedge clk) begin
    if (!rst_n) seg_count <= '0;
    else if (pix_valid && pix_ready) seg_count <= pix_last ? '0 : seg_count + 1'b1;
  end

  a_picture_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_valid && pix_ready && pix_last |->
      32'(seg_count) + 1 == 24 * 32'(width_mbs) * 32'(height_mbs));

endmodule

bind ids_dbf ids_dbf_chk #(
    .SMALL(SMALL)
) u_dbf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .width_mbs     (pic.params.width_mbs),
    .height_mbs    (pic.params.height_mbs),
    .info_valid    (info.valid),
    .info_ready    (info.ready),
    .info_info     (info.info),
    .recon_valid   (recon.valid),
    .recon_ready   (recon.ready),
    .recon_mb_addr (recon.mb_addr),
    .recon_blk     (recon.blk),
    .recon_pix     (recon.pix),
    .pix_valid     (pix.valid),
    .pix_ready     (pix.ready),
    .pix_plane     (pix.plane),
    .pix_mb_x      (pix.mb_x),
    .pix_y         (pix.y),
    .pix_data      (pix.data),
    .pix_last      (pix.last),
    .start_mb      (start_mb),
    .rx_info       (rx_info),
    .first_mb      (first_mb),
    .mbaff         (mbaff),
    .bank_rd_on    (u_buf.rd_on),
    .bank_rd       (u_buf.rd_bank),
    .bank_wr_on    (u_buf.wr_on),
    .bank_wr       (u_buf.wr_bank),
    .op_later_group(u_edge.ds_valid && u_edge.ds_g != '0),
    .op_held       (u_buf.op_held),
    .row_push      (u_emit.emit_push),
    .row_room      (u_emit.pix_in_ready),
    .held_bank     (u_buf.rd_sel),
    .ds_valid      (u_edge.ds_valid),
    .ds_n          (u_edge.ds_n),
    .ds_p_src      (u_edge.ds_p_src),
    .ds_p_mb       (u_edge.ds_p_mb),
    .ds_p_ptr      (u_edge.ds_p_ptr),
    .ds_q_ptr      (u_edge.ds_q_ptr),
    .rs_valid      (u_edge.rs_valid),
    .rs_n          (u_edge.rs_n),
    .rs_p_src      (u_edge.rs_p_src),
    .rs_p_mb       (u_edge.rs_p_mb),
    .rs_p_ptr      (u_edge.rs_p_ptr),
    .rs_q_ptr      (u_edge.rs_q_ptr),
    .f1_valid      (u_edge.f1_valid),
    .f1_n          (u_edge.f1_n),
    .f1_p_src      (u_edge.f1_p_src),
    .f1_p_mb       (u_edge.f1_p_mb),
    .f1_p_ptr      (u_edge.f1_p_ptr),
    .f1_q_ptr      (u_edge.f1_q_ptr)
);
