// ============================================================================
// ids_ref_miss_formal.sv : ids_ref_miss proof harness at its ports
// ============================================================================

module ids_ref_miss_formal
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter bit          SMALL = 1'b1,
    parameter int unsigned LOC_W = 2
) (
    input logic clk,

    input logic                           alloc_valid,
    input logic [ADDR_W-1:0]              alloc_addr,
    input logic                           alloc_pair,
    input logic [       1:0][TBANK_W-1:0] alloc_tbank,
    input logic [       1:0][  LOC_W-1:0] alloc_loc,
    input logic                           watch_now,

    input logic                  req_ready,
    input logic                  rsp_valid,
    input logic [           4:0] rsp_tag,
    input logic [AXI_DATA_W-1:0] rsp_data,
    input logic                  rsp_err
);

  localparam int unsigned ENTRIES = max_reads(SMALL);
  localparam int unsigned RAM_A_W = 1 + LOC_W;

  // ==========================================================================
  // Device under proof
  // ==========================================================================
  logic                  rst_n;
  logic                  miss_free;
  logic                  fill_valid;
  logic [           1:0] fill_row_bank;
  logic [           1:0] fill_word;
  logic [   RAM_A_W-1:0] fill_addr;
  logic [AXI_DATA_W-1:0] fill_data;
  logic                  present_set;
  logic [   TBANK_W-1:0] present_tbank;
  logic [     LOC_W-1:0] present_loc;
  logic                  fill_err;
  logic                  idle;
  logic                  rsp_last;

  ids_rd_if rd ();

  assign rd.req_ready = req_ready;
  assign rd.rsp_valid = rsp_valid;
  assign rd.rsp_tag   = rsp_tag;
  assign rd.rsp_data  = rsp_data;
  assign rd.rsp_err   = rsp_err;
  assign rd.rsp_last  = rsp_last;

  ids_ref_miss #(
      .SMALL(SMALL),
      .LOC_W(LOC_W)
  ) u_miss (
      .clk          (clk),
      .rst_n        (rst_n),
      .miss_free    (miss_free),
      .alloc_valid  (alloc_valid),
      .alloc_addr   (alloc_addr),
      .alloc_pair   (alloc_pair),
      .alloc_tbank  (alloc_tbank),
      .alloc_loc    (alloc_loc),
      .rd           (rd),
      .fill_valid   (fill_valid),
      .fill_row_bank(fill_row_bank),
      .fill_word    (fill_word),
      .fill_addr    (fill_addr),
      .fill_data    (fill_data),
      .present_set  (present_set),
      .present_tbank(present_tbank),
      .present_loc  (present_loc),
      .fill_err     (fill_err),
      .idle         (idle)
  );

  // ==========================================================================
  // Reset in the first cycle
  // ==========================================================================
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started;

  // ==========================================================================
  // Requests open at memory, beats still to come per tag
  // ==========================================================================
  logic                    req_fire;
  logic [ENTRIES-1:0]      open;
  logic [ENTRIES-1:0][3:0] left;
  logic [        7:0]      allocs_queued;

  assign req_fire = rd.req_valid && rd.req_ready;
  assign rsp_last = (left[rsp_tag[2:0]] == 4'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open          <= '0;
      allocs_queued <= '0;
    end else begin
      if (rsp_valid) begin
        left[rsp_tag[2:0]] <= left[rsp_tag[2:0]] - 4'd1;
        if (rsp_last) open[rsp_tag[2:0]] <= 1'b0;
      end
      if (req_fire) begin
        open[rd.req_tag[2:0]] <= 1'b1;
        left[rd.req_tag[2:0]] <= 4'(rd.req_len) + 4'd1;
      end
      allocs_queued <= allocs_queued + 8'(alloc_valid) - 8'(req_fire);
    end
  end

  // ==========================================================================
  // One watched allocation, followed to its request and its fill
  // ==========================================================================
  logic                    waiting;
  logic                    filling;
  logic                    done;
  logic [7:0]              ahead;
  logic                    watch_pair;
  logic [1:0][TBANK_W-1:0] watch_tbank;
  logic [1:0][  LOC_W-1:0] watch_loc;
  logic [2:0]              watch_tag;
  logic [3:0]              beats;
  logic                    beat_seen;
  logic [3:0]              beat_index;
  logic [3:0]              lines_present;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting       <= 1'b0;
      filling       <= 1'b0;
      done          <= 1'b0;
      beat_seen     <= 1'b0;
      lines_present <= '0;
    end else begin
      if (!waiting && !filling && !done && watch_now && alloc_valid) begin
        waiting     <= 1'b1;
        ahead       <= allocs_queued - 8'(req_fire);
        watch_pair  <= alloc_pair;
        watch_tbank <= alloc_tbank;
        watch_loc   <= alloc_loc;
      end else if (waiting && req_fire) begin
        if (ahead == '0) begin
          waiting   <= 1'b0;
          filling   <= 1'b1;
          watch_tag <= rd.req_tag[2:0];
          beats     <= '0;
        end
        ahead <= ahead - 8'd1;
      end
      beat_seen <= filling && rsp_valid && (rsp_tag[2:0] == watch_tag);
      if (filling && rsp_valid && (rsp_tag[2:0] == watch_tag)) begin
        beat_index <= beats;
        beats      <= beats + 4'd1;
        if (rsp_last) begin
          filling <= 1'b0;
          done    <= 1'b1;
        end
      end
      if (beat_seen && present_set) lines_present <= lines_present + 4'd1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  always_comb begin
    if (rst_n) begin
      e_alloc_free : assume (!alloc_valid || miss_free);
      e_rsp_open : assume (!rsp_valid || (rsp_tag < 5'(ENTRIES) && open[rsp_tag[2:0]]));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic expect_line;

  assign expect_line = beat_index[2];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_tag_free : assert (!req_fire || (rd.req_tag < 5'(ENTRIES) && !open[rd.req_tag[2:0]]));
      p_watch_queued : assert (!waiting || ahead < allocs_queued);
      p_watch_length :
      assert (!(waiting && req_fire && ahead == '0) || rd.req_len == (watch_pair ? 4'd7 : 4'd3));
      p_fill_place :
      assert (!beat_seen || (fill_valid && fill_word == beat_index[1:0] &&
                                           present_set == (beat_index[1:0] == 2'd3) &&
                                           fill_addr == {watch_tbank[expect_line][0],
                                                         watch_loc[expect_line]} &&
                                           fill_row_bank == watch_tbank[expect_line][2:1]));
      p_present_place :
      assert (!(beat_seen && present_set) ||
                                (present_tbank == watch_tbank[expect_line] &&
                                 present_loc == watch_loc[expect_line]));
      p_filled_once : assert (lines_present <= (watch_pair ? 4'd2 : 4'd1));
      p_entry_held : assert (!filling || beats <= (watch_pair ? 4'd8 : 4'd4));
    end
  end

endmodule
