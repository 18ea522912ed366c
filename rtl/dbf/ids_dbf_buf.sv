// ============================================================================
// ids_dbf_buf.sv : deblocking sample buffers, slice reads and writes
// ============================================================================

// The current, pair, left and top buffers are registers, because an op reads
// and writes four row slices of any of them per cycle. A stream write never
// meets an op write on the same block.
module ids_dbf_buf
  import ids_pkg::*;
  import ids_dbf_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    mbaff,
    input  logic                                    stream_wr,
    input  logic   [             4:0]               stream_blk,
    input  blk_t                                    stream_data,
    input  logic                                    pair_load,
    input  logic                                    left_load,
    input  logic                                    top_load,
    input  logic   [128*TOP_BLKS-1:0]               top_data,
    input  logic                                    wb_valid,
    input  logic   [             1:0]               wb_p_src,
    input  logic                                    wb_p_mb,
    input  logic   [             3:0][         6:0] wb_p_ptr,
    input  logic   [             3:0][         6:0] wb_q_ptr,
    input  slice_t [             3:0]               wb_p_data,
    input  slice_t [             3:0]               wb_q_data,
    input  logic   [             3:0][         3:0] wb_p_mask,
    input  logic   [             3:0][         3:0] wb_q_mask,
    input  logic   [             1:0]               rd_p_src,
    input  logic                                    rd_p_mb,
    input  logic   [             3:0][         6:0] rd_p_ptr,
    input  logic   [             3:0][         6:0] rd_q_ptr,
    output blk_t                                    p_read,
    output blk_t                                    q_read,
    output blk_t   [             1:0][NUM_BLKS-1:0] left_blk,
    output blk_t   [    TOP_BLKS-1:0]               top_blk
);

  blk_t [NUM_BLKS-1:0] cur_blk;
  blk_t [NUM_BLKS-1:0] pair_blk;

  // ==========================================================================
  // Loads and write-back
  // ==========================================================================
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BLKS; b++) begin
      if (stream_wr && stream_blk == 5'(b)) begin
        cur_blk[b] <= stream_data;
      end else if (wb_valid) begin
        for (int i = 0; i < 4; i++) begin
          for (int k = 0; k < 4; k++) begin
            if (wb_q_ptr[i][6:2] == 5'(b) && wb_q_mask[i][k])
              cur_blk[b][{wb_q_ptr[i][1:0], 2'(k)}] <= wb_q_data[i][k];
            if (wb_p_src == SRC_CUR && wb_p_ptr[i][6:2] == 5'(b) && wb_p_mask[i][k])
              cur_blk[b][{wb_p_ptr[i][1:0], 2'(k)}] <= wb_p_data[i][k];
          end
        end
      end
    end

    for (int b = 0; b < NUM_BLKS; b++) begin
      if (pair_load) begin
        pair_blk[b] <= cur_blk[b];
      end else if (wb_valid && wb_p_src == SRC_PAIR) begin
        for (int i = 0; i < 4; i++) begin
          for (int k = 0; k < 4; k++) begin
            if (wb_p_ptr[i][6:2] == 5'(b) && wb_p_mask[i][k])
              pair_blk[b][{wb_p_ptr[i][1:0], 2'(k)}] <= wb_p_data[i][k];
          end
        end
      end
    end

    for (int m = 0; m < 2; m++) begin
      for (int b = 0; b < NUM_BLKS; b++) begin
        if (left_load) begin
          if (m == 0) left_blk[m][b] <= mbaff ? pair_blk[b] : cur_blk[b];
          else left_blk[m][b] <= cur_blk[b];
        end else if (wb_valid && wb_p_src == SRC_LEFT && wb_p_mb == 1'(m)) begin
          for (int i = 0; i < 4; i++) begin
            for (int k = 0; k < 4; k++) begin
              if (wb_p_ptr[i][6:2] == 5'(b) && wb_p_mask[i][k])
                left_blk[m][b][{wb_p_ptr[i][1:0], 2'(k)}] <= wb_p_data[i][k];
            end
          end
        end
      end
    end

    for (int b = 0; b < TOP_BLKS; b++) begin
      if (top_load) begin
        top_blk[b] <= top_data[128*b+:128];
      end else if (wb_valid && wb_p_src == SRC_TOP) begin
        for (int i = 0; i < 4; i++) begin
          for (int k = 0; k < 4; k++) begin
            if (wb_p_ptr[i][6:2] == 5'(b) && wb_p_mask[i][k])
              top_blk[b][{wb_p_ptr[i][1:0], 2'(k)}] <= wb_p_data[i][k];
          end
        end
      end
    end

  end

  // ==========================================================================
  // Slice reads
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      case (rd_p_src)
        SRC_LEFT: p_read[4*i+:4] = left_blk[rd_p_mb][rd_p_ptr[i][6:2]][4*rd_p_ptr[i][1:0]+:4];
        SRC_TOP:  p_read[4*i+:4] = top_blk[4'(rd_p_ptr[i][6:2])][4*rd_p_ptr[i][1:0]+:4];
        SRC_PAIR: p_read[4*i+:4] = pair_blk[rd_p_ptr[i][6:2]][4*rd_p_ptr[i][1:0]+:4];
        default:  p_read[4*i+:4] = cur_blk[rd_p_ptr[i][6:2]][4*rd_p_ptr[i][1:0]+:4];
      endcase
      q_read[4*i+:4] = cur_blk[rd_q_ptr[i][6:2]][4*rd_q_ptr[i][1:0]+:4];
    end
  end

endmodule
