// ============================================================================
// ids_cmd_reader.sv : splits a memory region into aligned read bursts
// ============================================================================

module ids_cmd_reader
  import ids_pkg::*;
#(
    parameter int unsigned INDEX_W = 7,
    parameter int unsigned TAGS    = 4
) (
    input logic clk,
    input logic rst_n,

    // Region to read, beats of 16 bytes
    input  logic               load,
    input  logic [ ADDR_W-1:0] load_addr,
    input  logic [INDEX_W-1:0] load_beats,
    input  logic               stop,
    output logic               done,
    output logic               error,

    // Returned beats
    output logic                  beat_valid,
    output logic [   INDEX_W-1:0] beat_index,
    output logic [AXI_DATA_W-1:0] beat_data,

    ids_rd_if.client rd
);

  localparam int unsigned TAG_W = $clog2(TAGS);

  logic [ ADDR_W-1:4]              addr;
  logic [INDEX_W-1:0]              left;
  logic [INDEX_W-1:0]              next_index;
  logic [  TAG_W-1:0]              next_tag;
  logic [   TAGS-1:0]              busy;
  logic [   TAGS-1:0][INDEX_W-1:0] base_index;
  logic [   TAGS-1:0][        3:0] count;
  logic                            req_valid;
  logic                            req_held;
  logic [        4:0]              burst_beats;

  // ==========================================================================
  // Burst size
  // ==========================================================================
  // The largest power of two that the address alignment and the beats left
  // both allow, so every burst is aligned to its own size.
  always_comb begin
    logic [4:0] align_beats;
    logic [4:0] left_beats;
    if (addr[4]) align_beats = 5'd1;
    else if (addr[5]) align_beats = 5'd2;
    else if (addr[6]) align_beats = 5'd4;
    else if (addr[7]) align_beats = 5'd8;
    else align_beats = 5'd16;
    if (left >= INDEX_W'(16)) left_beats = 5'd16;
    else if (left >= INDEX_W'(8)) left_beats = 5'd8;
    else if (left >= INDEX_W'(4)) left_beats = 5'd4;
    else if (left >= INDEX_W'(2)) left_beats = 5'd2;
    else left_beats = 5'd1;
    burst_beats = (align_beats < left_beats) ? align_beats : left_beats;
  end

  // A request already shown stays up through a stop.
  assign req_valid    = (left != '0) && !busy[next_tag] && (!stop || req_held);
  assign rd.req_valid = req_valid;
  assign rd.req_addr  = {addr, 4'b0};
  assign rd.req_len   = 4'(burst_beats - 5'd1);
  assign rd.req_tag   = 5'(next_tag);

  // ==========================================================================
  // Issue and return
  // ==========================================================================
  logic             issue;
  logic [TAG_W-1:0] rsp_tag;
  logic             rsp_hit;

  assign issue   = rd.req_valid && rd.req_ready;
  assign rsp_tag = rd.rsp_tag[TAG_W-1:0];
  assign rsp_hit = rd.rsp_valid && (rd.rsp_tag < 5'(TAGS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr       <= '0;
      left       <= '0;
      next_index <= '0;
      next_tag   <= '0;
      busy       <= '0;
      base_index <= '0;
      count      <= '0;
      error      <= 1'b0;
      req_held   <= 1'b0;
    end else begin
      req_held <= req_valid && !rd.req_ready;

      if (load) begin
        addr       <= load_addr[ADDR_W-1:4];
        left       <= load_beats;
        next_index <= '0;
        error      <= 1'b0;
      end else if (issue) begin
        addr       <= addr + (ADDR_W - 4)'(burst_beats);
        left       <= left - INDEX_W'(burst_beats);
        next_index <= next_index + INDEX_W'(burst_beats);
      end

      if (issue) begin
        next_tag             <= next_tag + 1'b1;
        base_index[next_tag] <= next_index;
        count[next_tag]      <= '0;
      end

      if (rsp_hit) begin
        count[rsp_tag] <= count[rsp_tag] + 1'b1;
        if (rd.rsp_err) error <= 1'b1;
      end

      for (int t = 0; t < TAGS; t++) begin
        if (issue && (next_tag == TAG_W'(t))) busy[t] <= 1'b1;
        else if (rsp_hit && rd.rsp_last && (rsp_tag == TAG_W'(t))) busy[t] <= 1'b0;
      end
    end
  end

  assign beat_valid = rsp_hit;
  assign beat_index = base_index[rsp_tag] + INDEX_W'(count[rsp_tag]);
  assign beat_data  = rd.rsp_data;
  assign done       = (left == '0) && (busy == '0);

  // Unused bits of the shared port widths
  logic unused;
  assign unused = ^{rd.rsp_tag, load_addr[3:0]};

endmodule
