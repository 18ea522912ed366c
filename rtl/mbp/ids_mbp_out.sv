// ============================================================================
// ids_mbp_out.sv : macroblock records and merged partitions to the back end
// ============================================================================

module ids_mbp_out
  import ids_pkg::*;
  import ids_mbp_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              res_valid,
    output logic              res_ready,
    input  res_t              res,
    input  logic              marker_valid,
    input  logic              marker_bank,
    input  logic              marker_last,
    output logic              marker_busy,
           ids_mbinfo_if.src  itq_info,
           ids_mbinfo_if.src  ipr_info,
           ids_dbfinfo_if.src dbf_info,
           ids_mvpart_if.src  ref_part,
           ids_mvpart_if.src  mci_part
);

  localparam int unsigned INFO_DEPTH = 4;
  localparam int unsigned DBF_DEPTH = 2;
  localparam int unsigned REF_DEPTH = 2;
  localparam int unsigned MCI_DEPTH = 16;

  // ==========================================================================
  // Current macroblock
  // ==========================================================================
  // The inter flag is read from the incoming result instead.
  /* verilator lint_off UNUSEDSIGNAL */
  res_t       cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       cur_valid;
  logic       info_sent;
  logic       dbf_sent;
  logic       parts_sent;
  logic [3:0] part_index;
  logic       done;

  // ==========================================================================
  // Partition merging
  // ==========================================================================
  // Motion of one block, with the unused list cleared so that equal motion
  // compares equal.
  typedef struct packed {
    logic [1:0]                pred;
    logic [1:0][REF_IDX_W-1:0] ref_idx;
    logic [1:0][1:0][MV_W-1:0] mv;
  } blk_mot_t;

  blk_mot_t [15:0]      motion;
  logic     [ 3:0]      quad_uniform;
  logic     [ 3:0]      quad_rows;  // top and bottom halves uniform
  logic     [ 3:0]      quad_cols;  // left and right halves uniform
  logic                 mb_uniform;
  logic                 mb_16x8;
  logic                 mb_8x16;
  logic     [15:0][9:0] part_list;  // x4, y4, w4, h4
  logic     [ 4:0]      part_count;
  logic     [15:0][9:0] plan_list;
  logic     [ 4:0]      plan_count;
  logic                 plan_valid;

  always_comb begin
    for (int b = 0; b < 16; b++) begin
      for (int l = 0; l < 2; l++) begin
        motion[b].pred[l]    = cur.pred[l][b/4];
        motion[b].ref_idx[l] = cur.pred[l][b/4] ? cur.ref_idx[l][b/4] : '0;
        motion[b].mv[l]      = cur.pred[l][b/4] ? cur.mv[l][b] : '0;
      end
    end
    for (int q = 0; q < 4; q++) begin
      quad_rows[q]    = (motion[4*q] == motion[4*q+1]) && (motion[4*q+2] == motion[4*q+3]);
      quad_cols[q]    = (motion[4*q] == motion[4*q+2]) && (motion[4*q+1] == motion[4*q+3]);
      quad_uniform[q] = quad_rows[q] && quad_cols[q];
    end
    mb_16x8    = (quad_uniform == 4'hf) && (motion[0] == motion[4]) && (motion[8] == motion[12]);
    mb_8x16    = (quad_uniform == 4'hf) && (motion[0] == motion[8]) && (motion[4] == motion[12]);
    mb_uniform = mb_16x8 && mb_8x16;
  end

  function automatic logic [9:0] part_entry(input logic [1:0] x4, input logic [1:0] y4,
                                            input logic [2:0] w4, input logic [2:0] h4);
    return {x4, y4, w4, h4};
  endfunction

  always_comb begin
    int count;
    logic [1:0] qx;
    logic [1:0] qy;
    part_list = '0;
    count     = 0;
    qx        = '0;
    qy        = '0;
    if (mb_uniform) begin
      part_list[0] = part_entry(0, 0, 4, 4);
      count = 1;
    end else if (mb_16x8) begin
      part_list[0] = part_entry(0, 0, 4, 2);
      part_list[1] = part_entry(0, 2, 4, 2);
      count = 2;
    end else if (mb_8x16) begin
      part_list[0] = part_entry(0, 0, 2, 4);
      part_list[1] = part_entry(2, 0, 2, 4);
      count = 2;
    end else begin
      for (int q = 0; q < 4; q++) begin
        qx = {q[0], 1'b0};
        qy = {q[1], 1'b0};
        if (quad_uniform[q]) begin
          part_list[count] = part_entry(qx, qy, 2, 2);
          count = count + 1;
        end else if (quad_rows[q]) begin
          part_list[count] = part_entry(qx, qy, 2, 1);
          part_list[count+1] = part_entry(qx, qy + 1'b1, 2, 1);
          count = count + 2;
        end else if (quad_cols[q]) begin
          part_list[count] = part_entry(qx, qy, 1, 2);
          part_list[count+1] = part_entry(qx + 1'b1, qy, 1, 2);
          count = count + 2;
        end else begin
          for (int s = 0; s < 4; s++) begin
            part_list[count+s] = part_entry(qx + {1'b0, s[0]}, qy + {1'b0, s[1]}, 1, 1);
          end
          count = count + 4;
        end
      end
    end
    part_count = 5'(count);
  end

  // ==========================================================================
  // Records
  // ==========================================================================
  mv_part_t  part_d;
  dbf_info_t dbf_d;

  always_comb begin
    logic [1:0] x4;
    logic [1:0] y4;
    logic [3:0] first;
    {x4, y4}       = plan_list[part_index][9:6];
    first          = blk_idx(x4, y4);
    part_d         = '0;
    part_d.mb_addr = cur.info.mb_addr;
    part_d.mb_x    = cur.info.mb_x;
    part_d.mb_y    = cur.info.mb_y;
    part_d.field   = cur.info.field;
    part_d.bottom  = cur.info.bottom;
    part_d.x4      = x4;
    part_d.y4      = y4;
    part_d.w4      = plan_list[part_index][5:3];
    part_d.h4      = plan_list[part_index][2:0];
    part_d.bank    = cur.ctx.bank;
    part_d.conceal = cur.grey || (cur.info.mb_class == MBC_CONCEAL);
    part_d.mb_last = (5'(part_index) + 1'b1 == plan_count);
    for (int l = 0; l < 2; l++) begin
      part_d.pred[l]       = cur.pred[l][first[3:2]];
      part_d.ref_idx[l]    = motion[first].ref_idx[l];
      part_d.slot[l]       = cur.pred[l][first[3:2]] ? cur.slot[l][first[3:2]] : '0;
      part_d.ref_parity[l] = cur.pred[l][first[3:2]] && cur.parity[l][first[3:2]];
      part_d.mv[l]         = motion[first].mv[l];
    end
  end

  // A marker carries no prediction. ids_mbp sends one when it releases a
  // slice bank, after every partition of that slice, so ids_mci releases the
  // bank even when the slice held no inter macroblock. The one at the end of
  // the picture carries pic_last.
  logic     mk_pending;
  logic     mk_bank;
  logic     mk_last;
  mv_part_t marker_d;

  always_comb begin
    marker_d          = '0;
    marker_d.mb_last  = 1'b1;
    marker_d.bank     = mk_bank;
    marker_d.pic_last = mk_last;
  end

  always_comb begin
    dbf_d                        = '0;
    dbf_d.mb_addr                = cur.info.mb_addr;
    dbf_d.mb_x                   = cur.info.mb_x;
    dbf_d.mb_y                   = cur.info.mb_y;
    dbf_d.field                  = cur.info.field;
    dbf_d.bottom                 = cur.info.bottom;
    dbf_d.intra                  = cur.info.intra;
    dbf_d.transform_8x8          = cur.info.transform_8x8;
    dbf_d.qp_y                   = cur.info.qp_y;
    dbf_d.slice_num              = cur.ctx.slice_num;
    dbf_d.disable_deblocking_idc = cur.ctx.disable_deblocking_idc;
    dbf_d.filter_offset_a        = cur.ctx.filter_offset_a;
    dbf_d.filter_offset_b        = cur.ctx.filter_offset_b;
    dbf_d.nonzero                = cur.nonzero;
    dbf_d.last                   = cur.info.last;
    for (int l = 0; l < 2; l++) begin
      for (int q = 0; q < 4; q++) begin
        dbf_d.ref_id[l][q].used   = cur.pred[l][q];
        dbf_d.ref_id[l][q].slot   = cur.pred[l][q] ? cur.slot[l][q] : '0;
        dbf_d.ref_id[l][q].parity = cur.pred[l][q] && cur.parity[l][q];
      end
      for (int b = 0; b < 16; b++) dbf_d.mv[l][b] = motion[b].mv[l];
    end
  end

  // ==========================================================================
  // Output queues
  // ==========================================================================
  logic     itq_in_ready;
  logic     ipr_in_ready;
  logic     dbf_in_ready;
  logic     ref_in_ready;
  logic     mci_in_ready;
  logic     info_push;
  logic     dbf_push;
  logic     part_push;

  mv_part_t part_out;
  logic     marker_push;
  logic     stream_push;

  assign marker_push = mk_pending && !cur_valid && ref_in_ready && mci_in_ready;
  assign part_out = marker_push ? marker_d : part_d;

  assign info_push = cur_valid && !info_sent && itq_in_ready && ipr_in_ready;
  assign dbf_push = cur_valid && !dbf_sent && dbf_in_ready;
  assign part_push = cur_valid && plan_valid && !parts_sent && ref_in_ready && mci_in_ready;
  assign stream_push = part_push || marker_push;
  assign done      = cur_valid && (info_sent || info_push) && (dbf_sent || dbf_push) &&
      (parts_sent || (part_push && part_d.mb_last));
  assign res_ready = (!cur_valid || done) && !mk_pending;
  assign marker_busy = mk_pending;

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(mb_info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_itq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (info_push),
      .in_ready (itq_in_ready),
      .in_data  (cur.info),
      .out_valid(itq_info.valid),
      .out_ready(itq_info.ready),
      .out_data (itq_info.info),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(mb_info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_ipr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (info_push),
      .in_ready (ipr_in_ready),
      .in_data  (cur.info),
      .out_valid(ipr_info.valid),
      .out_ready(ipr_info.ready),
      .out_data (ipr_info.info),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(dbf_info_t)),
      .DEPTH(DBF_DEPTH)
  ) u_dbf_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dbf_push),
      .in_ready (dbf_in_ready),
      .in_data  (dbf_d),
      .out_valid(dbf_info.valid),
      .out_ready(dbf_info.ready),
      .out_data (dbf_info.info),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(mv_part_t)),
      .DEPTH(REF_DEPTH)
  ) u_ref_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_push),
      .in_ready (ref_in_ready),
      .in_data  (part_out),
      .out_valid(ref_part.valid),
      .out_ready(ref_part.ready),
      .out_data (ref_part.part),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The FIFO occupancy is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  ids_fifo #(
      .WIDTH($bits(mv_part_t)),
      .DEPTH(MCI_DEPTH)
  ) u_mci_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_push),
      .in_ready (mci_in_ready),
      .in_data  (part_out),
      .out_valid(mci_part.valid),
      .out_ready(mci_part.ready),
      .out_data (mci_part.part),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Progress through the macroblock
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur        <= '0;
      cur_valid  <= 1'b0;
      info_sent  <= 1'b0;
      dbf_sent   <= 1'b0;
      parts_sent <= 1'b0;
      part_index <= '0;
      plan_valid <= 1'b0;
      plan_list  <= '0;
      plan_count <= '0;
      mk_pending <= 1'b0;
      mk_bank    <= 1'b0;
      mk_last    <= 1'b0;
    end else begin
      // Slice end marker, sent once the macroblock in hand is out
      if (marker_valid) begin
        mk_pending <= 1'b1;
        mk_bank    <= marker_bank;
        mk_last    <= marker_last;
      end else if (marker_push) begin
        mk_pending <= 1'b0;
      end

      // The partition plan is registered a cycle after the macroblock arrives.
      if (cur_valid && !plan_valid) begin
        plan_list  <= part_list;
        plan_count <= part_count;
        plan_valid <= 1'b1;
      end
      if (res_valid && res_ready) begin
        plan_valid <= 1'b0;
        cur        <= res;
        cur_valid  <= 1'b1;
        info_sent  <= 1'b0;
        dbf_sent   <= 1'b0;
        parts_sent <= !res.inter;
        part_index <= '0;
      end else begin
        if (done) cur_valid <= 1'b0;
        if (info_push) info_sent <= 1'b1;
        if (dbf_push) dbf_sent <= 1'b1;
        if (part_push) begin
          if (part_d.mb_last) parts_sent <= 1'b1;
          else part_index <= part_index + 1'b1;
        end
      end
    end
  end

endmodule
