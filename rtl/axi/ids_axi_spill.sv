// ============================================================================
// ids_axi_spill.sv : row spill engine of the small build
// ============================================================================

module ids_axi_spill
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               pic_start,
    // Only the picture size and spill base are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pic_params_t        params,
    /* verilator lint_on UNUSEDSIGNAL */
           ids_spill_if.engine nbr_spill,
           ids_spill_if.engine nbctx_spill,
           ids_spill_if.engine ipr_spill,
           ids_spill_if.engine dbf_spill,
           ids_rd_if.client    rd,
           ids_wr_if.client    wr,
    output logic               idle
);

  localparam int unsigned STORES = SPILL_STORES;
  localparam int unsigned WIN = line_store_mbs(SMALL);
  localparam int unsigned LIN_W = MB_ADDR_W + 1;
  localparam int unsigned CREDIT_W = $clog2(WIN + 1) + 1;
  localparam int unsigned COL_W = MB_X_W + 1;
  localparam int unsigned TAG_W = 5;

  // ==========================================================================
  // Store ports as arrays
  // ==========================================================================
  logic [    STORES-1:0][           4:0] rec_beats;
  logic [    STORES-1:0]                 pair_rows;
  logic [    STORES-1:0]                 put_valid;
  logic [    STORES-1:0]                 put_ready;
  logic [    STORES-1:0][AXI_DATA_W-1:0] put_data;
  logic [    STORES-1:0][           4:0] put_recs;
  logic [    STORES-1:0]                 fill_valid;
  logic [    STORES-1:0]                 slot_free;
  logic [AXI_DATA_W-1:0]                 fill_data;

  assign rec_beats = {
    dbf_spill.rec_beats, ipr_spill.rec_beats, nbctx_spill.rec_beats, nbr_spill.rec_beats
  };
  assign pair_rows = {
    dbf_spill.pair_rows, ipr_spill.pair_rows, nbctx_spill.pair_rows, nbr_spill.pair_rows
  };
  assign put_valid = {
    dbf_spill.put_valid, ipr_spill.put_valid, nbctx_spill.put_valid, nbr_spill.put_valid
  };
  assign put_data = {
    dbf_spill.put_data, ipr_spill.put_data, nbctx_spill.put_data, nbr_spill.put_data
  };
  assign put_recs = {
    dbf_spill.put_recs, ipr_spill.put_recs, nbctx_spill.put_recs, nbr_spill.put_recs
  };
  assign slot_free = {
    dbf_spill.slot_free, ipr_spill.slot_free, nbctx_spill.slot_free, nbr_spill.slot_free
  };

  assign nbr_spill.put_ready = put_ready[0];
  assign nbctx_spill.put_ready = put_ready[1];
  assign ipr_spill.put_ready = put_ready[2];
  assign dbf_spill.put_ready = put_ready[3];
  assign nbr_spill.fill_valid = fill_valid[0];
  assign nbctx_spill.fill_valid = fill_valid[1];
  assign ipr_spill.fill_valid = fill_valid[2];
  assign dbf_spill.fill_valid = fill_valid[3];
  assign nbr_spill.fill_data = fill_data;
  assign nbctx_spill.fill_data = fill_data;
  assign ipr_spill.fill_data = fill_data;
  assign dbf_spill.fill_data = fill_data;

  // ==========================================================================
  // Picture geometry
  // ==========================================================================
  logic                          spill_on;
  logic [ COL_W-1:0]             width;
  logic [STORES-1:0][MB_Y_W-1:0] last_row;
  logic [STORES-1:0][ADDR_W-1:0] store_base;
  logic [STORES-1:0][       2:0] stride_log2;
  logic [STORES-1:0][       4:0] burst_cols;
  logic [STORES-1:0]             two_bursts;
  logic [STORES-1:0][       3:0] tail_len;

  assign width    = params.width_mbs;
  assign spill_on = (width > COL_W'(WIN));

  always_comb begin
    logic [MB_Y_W:0] rows;
    for (int s = 0; s < STORES; s++) begin
      rows = (pair_rows[s] && params.mbaff) ? (params.height_mbs >> 1) : params.height_mbs;
      last_row[s] = MB_Y_W'(rows - 1'b1);
      store_base[s] = params.spill_base +
          (ADDR_W'(width) * ADDR_W'(s) << $clog2(SPILL_STORE_BYTES));
      stride_log2[s] = (rec_beats[s] <= 5'd1) ? 3'd0 : (rec_beats[s] <= 5'd2) ? 3'd1 :
          (rec_beats[s] <= 5'd4) ? 3'd2 : (rec_beats[s] <= 5'd8) ? 3'd3 :
          (rec_beats[s] <= 5'd16) ? 3'd4 : 3'd5;
      // A record past one burst goes as a full burst and a tail burst.
      two_bursts[s] = (stride_log2[s] == 3'd5);
      tail_len[s] = 4'(rec_beats[s] - 5'd17);
      burst_cols[s] = two_bursts[s] ? 5'd1 : 5'(SPILL_MAX_BEATS >> stride_log2[s]);
    end
  end

  // Columns in the next burst: a full aligned group, or one column at the
  // end of a row.
  function automatic logic [4:0] group_cols(input logic [COL_W-1:0] col, input logic [4:0] cols,
                                            input logic [COL_W-1:0] row_width);
    logic aligned;
    aligned = ((col & COL_W'(cols - 1'b1)) == '0) && ((col + COL_W'(cols)) <= row_width);
    return aligned ? cols : 5'd1;
  endfunction

  // ==========================================================================
  // Per-store positions
  // ==========================================================================
  logic [STORES-1:0][   COL_W-1:0] wr_col;
  logic [STORES-1:0][  MB_Y_W-1:0] wr_row;
  logic [STORES-1:0][   LIN_W-1:0] wr_lin;
  logic [STORES-1:0][   LIN_W-1:0] acked;
  logic [STORES-1:0][         4:0] wr_cols;
  logic [STORES-1:0]               wr_busy;
  logic [STORES-1:0][   COL_W-1:0] rd_col;
  logic [STORES-1:0][  MB_Y_W-1:0] rd_row;
  logic [STORES-1:0][   LIN_W-1:0] rd_lin;
  logic [STORES-1:0][   LIN_W-1:0] filled;
  logic [STORES-1:0][CREDIT_W-1:0] credit;
  logic [STORES-1:0]               rd_busy;
  logic [STORES-1:0]               rd_tail;
  logic [STORES-1:0]               wr_tail;
  logic [STORES-1:0][         4:0] wr_k;
  logic [STORES-1:0][         4:0] rd_k;
  logic [STORES-1:0]               wr_drop;
  logic [STORES-1:0]               wr_elig;
  logic [STORES-1:0]               rd_elig;

  always_comb begin
    for (int s = 0; s < STORES; s++) begin
      wr_k[s] = group_cols(wr_col[s], burst_cols[s], width);
      rd_k[s] = group_cols(rd_col[s], burst_cols[s], width);
      // The last row is never read back, so its records are dropped.
      wr_drop[s] = (wr_row[s] == last_row[s]);
      // A column is written again only after its previous record came back.
      wr_elig[s] = spill_on && !wr_drop[s] && !wr_busy[s] &&
          (put_recs[s] >= wr_k[s]) && ((wr_lin[s] + LIN_W'(wr_k[s])) <= (filled[s] + LIN_W'(width)));
      // A record is read only after its write's B response, into slots
      // already released.
      // The tail burst of a record follows once its first burst is in.
      rd_elig[s] = spill_on && (rd_row[s] != last_row[s]) && !rd_busy[s] &&
          (rd_tail[s] || (((rd_lin[s] + LIN_W'(rd_k[s])) <= acked[s]) &&
          (credit[s] >= CREDIT_W'(rd_k[s]))));
    end
  end

  // ==========================================================================
  // Write bursts
  // ==========================================================================
  typedef enum logic [1:0] {
    W_IDLE,
    W_REQ,
    W_DATA
  } wstate_e;

  wstate_e                      wstate;
  logic    [$clog2(STORES)-1:0] w_store;
  logic    [        STORES-1:0] w_rr;
  logic    [        STORES-1:0] w_pick;
  logic    [               4:0] w_cols_left;
  logic    [               4:0] w_beat;
  logic    [               4:0] w_col_last;
  logic                         w_two;
  logic                         w_pad;
  logic                         w_split;
  logic                         w_beat_fire;
  logic                         w_col_end;

  always_comb begin
    logic [STORES-1:0] masked;
    logic [STORES-1:0] pool;
    masked = wr_elig & ~w_rr;
    pool   = (masked != '0) ? masked : wr_elig;
    w_pick = pool & (~pool + 1'b1);
  end

  // A two-burst record carries no padding.
  assign w_two = two_bursts[w_store];
  assign w_col_last = w_two ? (rec_beats[w_store] - 1'b1) :
      5'((6'(1) << stride_log2[w_store]) - 1'b1);
  assign w_pad = !w_two && (w_beat >= rec_beats[w_store]);
  assign wr.dat_valid = (wstate == W_DATA) && (w_pad || put_valid[w_store]);
  assign wr.dat_data = w_pad ? '0 : put_data[w_store];
  assign wr.dat_strb = '1;
  assign wr.dat_last = ((w_cols_left == 5'd1) && (w_beat == w_col_last)) ||
      (w_two && (w_beat == 5'(SPILL_MAX_BEATS - 1)));
  assign w_beat_fire = wr.dat_valid && wr.dat_ready;
  assign w_col_end = w_beat_fire && (w_beat == w_col_last);
  assign w_split = w_beat_fire && w_two && (w_beat == 5'(SPILL_MAX_BEATS - 1));

  always_comb begin
    for (int s = 0; s < STORES; s++) begin
      if ((wstate != W_IDLE) && (w_store == $clog2(STORES)'(s))) begin
        put_ready[s] = (wstate == W_DATA) && !w_pad && wr.dat_ready;
      end else begin
        put_ready[s] = wr_drop[s] && spill_on;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      wstate       <= W_IDLE;
      w_store      <= '0;
      w_rr         <= '0;
      w_cols_left  <= '0;
      w_beat       <= '0;
      wr.req_valid <= 1'b0;
      wr.req_addr  <= '0;
      wr.req_len   <= '0;
      wr.req_tag   <= '0;
    end else begin
      case (wstate)
        W_IDLE: begin
          if (w_pick != '0) begin
            for (int s = 0; s < STORES; s++) begin
              if (w_pick[s]) begin
                w_store <= $clog2(STORES)'(s);
                w_cols_left <= wr_k[s];
                wr.req_valid <= 1'b1;
                wr.req_addr <= store_base[s] + (ADDR_W'(wr_col[s]) << (4 + stride_log2[s]));
                wr.req_len   <= two_bursts[s] ? 4'(SPILL_MAX_BEATS - 1) :
                    4'((wr_k[s] << stride_log2[s]) - 1'b1);
                wr.req_tag <= TAG_W'(s);
              end
            end
            w_rr   <= w_pick | (w_pick - 1'b1);
            w_beat <= '0;
            wstate <= W_REQ;
          end
        end
        W_REQ: begin
          if (wr.req_ready) begin
            wr.req_valid <= 1'b0;
            wstate       <= W_DATA;
          end
        end
        W_DATA: begin
          if (w_split) begin
            w_beat       <= w_beat + 1'b1;
            wr.req_valid <= 1'b1;
            wr.req_addr  <= wr.req_addr + ADDR_W'(SPILL_MAX_BEATS * 16);
            wr.req_len   <= tail_len[w_store];
            wstate       <= W_REQ;
          end else if (w_beat_fire) begin
            w_beat <= w_col_end ? '0 : w_beat + 1'b1;
            if (w_col_end) begin
              w_cols_left <= w_cols_left - 1'b1;
              if (w_cols_left == 5'd1) wstate <= W_IDLE;
            end
          end
        end
        default: wstate <= W_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Read bursts
  // ==========================================================================
  logic [STORES-1:0] r_rr;
  logic [STORES-1:0] r_pick;
  logic              r_issue;

  always_comb begin
    logic [STORES-1:0] masked;
    logic [STORES-1:0] pool;
    masked = rd_elig & ~r_rr;
    pool   = (masked != '0) ? masked : rd_elig;
    r_pick = pool & (~pool + 1'b1);
  end

  assign r_issue = (r_pick != '0) && (!rd.req_valid || rd.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      r_rr         <= '0;
      rd.req_valid <= 1'b0;
      rd.req_addr  <= '0;
      rd.req_len   <= '0;
      rd.req_tag   <= '0;
    end else if (r_issue) begin
      r_rr         <= r_pick | (r_pick - 1'b1);
      rd.req_valid <= 1'b1;
      for (int s = 0; s < STORES; s++) begin
        if (r_pick[s]) begin
          rd.req_addr <= store_base[s] + (ADDR_W'(rd_col[s]) << (4 + stride_log2[s])) +
              (rd_tail[s] ? ADDR_W'(SPILL_MAX_BEATS * 16) : '0);
          rd.req_len <= rd_tail[s] ? tail_len[s] : two_bursts[s] ? 4'(SPILL_MAX_BEATS - 1) :
              4'((rd_k[s] << stride_log2[s]) - 1'b1);
          rd.req_tag <= TAG_W'(s);
        end
      end
    end else if (rd.req_ready) begin
      rd.req_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Read responses
  // ==========================================================================
  // Beats past the record in each column slot are padding.
  logic [STORES-1:0][4:0] r_beat;
  logic [STORES-1:0]      r_col_end;

  assign fill_data = rd.rsp_data;

  always_comb begin
    for (int s = 0; s < STORES; s++) begin
      logic mine;
      mine = rd.rsp_valid && (rd.rsp_tag == TAG_W'(s));
      fill_valid[s] = mine && (r_beat[s] < rec_beats[s]);
      r_col_end[s] = mine && (r_beat[s] == (two_bursts[s] ? (rec_beats[s] - 1'b1) :
          5'((6'(1) << stride_log2[s]) - 1'b1)));
    end
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      wr_col  <= '0;
      wr_row  <= '0;
      wr_lin  <= '0;
      acked   <= '0;
      wr_cols <= '0;
      wr_busy <= '0;
      rd_col  <= '0;
      rd_row  <= '0;
      rd_lin  <= '0;
      filled  <= '0;
      credit  <= {STORES{CREDIT_W'(WIN)}};
      rd_busy <= '0;
      rd_tail <= '0;
      wr_tail <= '0;
      r_beat  <= '0;
    end else begin
      for (int s = 0; s < STORES; s++) begin
        // Write position
        if ((wstate == W_IDLE) && w_pick[s]) begin
          wr_lin[s]  <= wr_lin[s] + LIN_W'(wr_k[s]);
          wr_cols[s] <= wr_k[s];
          wr_busy[s] <= 1'b1;
          wr_tail[s] <= two_bursts[s];
          if (wr_col[s] + COL_W'(wr_k[s]) == width) begin
            wr_col[s] <= '0;
            wr_row[s] <= wr_row[s] + 1'b1;
          end else begin
            wr_col[s] <= wr_col[s] + COL_W'(wr_k[s]);
          end
        end
        if (wr.rsp_valid && (wr.rsp_tag == TAG_W'(s))) begin
          if (wr_tail[s]) begin
            wr_tail[s] <= 1'b0;
          end else begin
            wr_busy[s] <= 1'b0;
            acked[s]   <= acked[s] + LIN_W'(wr_cols[s]);
          end
        end

        // Read position
        // A two-burst record moves the position at its tail burst.
        if (r_issue && r_pick[s]) begin
          rd_busy[s] <= 1'b1;
          rd_tail[s] <= two_bursts[s] && !rd_tail[s];
        end
        if (r_issue && r_pick[s] && (rd_tail[s] || !two_bursts[s])) begin
          rd_lin[s] <= rd_lin[s] + LIN_W'(rd_k[s]);
          if (rd_col[s] + COL_W'(rd_k[s]) == width) begin
            rd_col[s] <= '0;
            rd_row[s] <= rd_row[s] + 1'b1;
          end else begin
            rd_col[s] <= rd_col[s] + COL_W'(rd_k[s]);
          end
        end
        credit[s] <= credit[s] + CREDIT_W'(slot_free[s]) -
            ((r_issue && r_pick[s] && (rd_tail[s] || !two_bursts[s])) ? CREDIT_W'(rd_k[s]) : '0);
        if (rd.rsp_valid && (rd.rsp_tag == TAG_W'(s))) begin
          r_beat[s] <= r_col_end[s] ? '0 : r_beat[s] + 1'b1;
          if (r_col_end[s]) filled[s] <= filled[s] + 1'b1;
          if (rd.rsp_last) rd_busy[s] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Idle
  // ==========================================================================
  logic any_put;

  always_comb begin
    any_put = 1'b0;
    for (int s = 0; s < STORES; s++) any_put = any_put || (put_recs[s] != '0);
  end

  assign idle = (wstate == W_IDLE) && (wr_busy == '0) && (rd_busy == '0) && (rd_tail == '0) &&
      !rd.req_valid && !any_put;

  logic unused;
  assign unused = ^{rd.rsp_err, wr.rsp_err};

endmodule
