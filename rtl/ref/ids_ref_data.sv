// ============================================================================
// ids_ref_data.sv : line data banks and window row delivery
// ============================================================================

module ids_ref_data
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b0,
    parameter  int unsigned LOC_W   = 6,
    localparam int unsigned RAM_A_W = 1 + LOC_W,
    localparam int unsigned RAM_D   = 1 << RAM_A_W,
    localparam int unsigned ENTRY_W = 3 + $bits(xplace_t) + 2 * (2 + 2 * LOC_W)
) (
    input logic clk,
    input logic rst_n,

    // Beat entries from the tag stage
    input  logic               queue_push,
    output logic               queue_ready,
    input  logic [ENTRY_W-1:0] queue_entry,

    // Line presence and unlock
    output logic [3:0]              query_need,
    output logic [3:0][TBANK_W-1:0] query_tbank,
    output logic [3:0][  LOC_W-1:0] query_loc,
    input  logic [3:0]              query_present,
    output logic [3:0]              unlock,
    output logic [3:0][TBANK_W-1:0] unlock_tbank,
    output logic [3:0][  LOC_W-1:0] unlock_loc,

    // Fills
    input logic                  fill_valid,
    input logic [           1:0] fill_row_bank,
    input logic [           1:0] fill_word,
    input logic [   RAM_A_W-1:0] fill_addr,
    input logic [AXI_DATA_W-1:0] fill_data,

    // Window rows
           ids_refpix_if.src pix,
    output logic             idle
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_W = 2 + 2 * $bits(ref_row_t);
  localparam int unsigned WORD_W = 128;

  typedef struct packed {
    logic             two;
    logic             use1;
    logic             last;
    xplace_t          x;
    logic [1:0]       rb0;
    logic [LOC_W-1:0] loc_a0;
    logic [LOC_W-1:0] loc_b0;
    logic [1:0]       rb1;
    logic [LOC_W-1:0] loc_a1;
    logic [LOC_W-1:0] loc_b1;
  } entry_t;

  typedef logic [REF_ROW_BYTES-1:0][INDEX_W-1:0] index_row_t;

  // ==========================================================================
  // Beat queue
  // ==========================================================================
  entry_t head;
  logic   head_valid;
  logic   go;
  logic   queue_empty;

  ids_ref_queue #(
      .WIDTH(ENTRY_W),
      .DEPTH(queue_depth(SMALL))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (queue_entry),
      .out_valid(head_valid),
      .out_ready(go),
      .out_data (head),
      .empty    (queue_empty)
  );

  // ==========================================================================
  // D0: wait for lines, read words, release locks
  // ==========================================================================
  logic       [                    3:0] line_need;
  logic                                 lines_ready;
  logic                                 credit;
  logic       [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                                 d1_valid;
  index_row_t                           index;

  assign line_need      = {head.use1 && head.x.need_b, head.use1, head.x.need_b, 1'b1};

  assign query_need     = line_need;
  assign query_tbank[0] = {head.rb0, head.x.band[0]};
  assign query_tbank[1] = {head.rb0, !head.x.band[0]};
  assign query_tbank[2] = {head.rb1, head.x.band[0]};
  assign query_tbank[3] = {head.rb1, !head.x.band[0]};
  assign query_loc[0]   = head.loc_a0;
  assign query_loc[1]   = head.loc_b0;
  assign query_loc[2]   = head.loc_a1;
  assign query_loc[3]   = head.loc_b1;

  assign lines_ready    = (query_present | ~line_need) == 4'b1111;
  assign credit         = 32'(out_count) + 32'(d1_valid) < OUT_DEPTH;
  assign go             = head_valid && lines_ready && credit;

  assign unlock         = go ? line_need : 4'b0000;
  assign unlock_tbank   = query_tbank;
  assign unlock_loc     = query_loc;

  // Byte j of a row comes from buffer byte clamp(dc + u, lo, hi), u = j for
  // luma and j / 2 for CbCr pairs, which replicates the picture edge.
  always_comb begin
    for (int j = 0; j < REF_ROW_BYTES; j++) begin
      logic signed [6:0] t;
      logic        [5:0] q;
      t = 7'(head.x.dc) + (head.x.chroma ? 7'(j / 2) : 7'(j));
      if (t < $signed({1'b0, head.x.lo})) q = head.x.lo;
      else if (t > $signed({1'b0, head.x.hi})) q = head.x.hi;
      else q = 6'(t);
      index[j] = head.x.chroma ? {q[4:0], 1'(j % 2)} : q;
    end
  end

  // Word k of a row lives in word bank (wb0 + k) mod 4, in line B once it
  // wraps past the end of line A.
  logic [ROW_BANKS-1:0][WORD_BANKS-1:0]              ram_rd_en;
  logic [ROW_BANKS-1:0][WORD_BANKS-1:0][RAM_A_W-1:0] ram_rd_addr;
  logic [ROW_BANKS-1:0][WORD_BANKS-1:0][ WORD_W-1:0] ram_rd_data;

  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    for (int r = 0; r < 2; r++) begin
      logic [      1:0] rb;
      logic [LOC_W-1:0] loc_a;
      logic [LOC_W-1:0] loc_b;
      rb    = r == 0 ? head.rb0 : head.rb1;
      loc_a = r == 0 ? head.loc_a0 : head.loc_a1;
      loc_b = r == 0 ? head.loc_b0 : head.loc_b1;
      for (int wb = 0; wb < WORD_BANKS; wb++) begin
        logic [1:0] k;
        k = 2'(wb) - head.x.wb0;
        if (go && (r == 0 || head.use1) && k <= head.x.nwords) begin
          ram_rd_en[rb][wb] = 1'b1;
          ram_rd_addr[rb][wb] = 2'(wb) < head.x.wb0 ? {!head.x.band[0], loc_b}
                                                     : {head.x.band[0], loc_a};
        end
      end
    end
  end

  for (genvar rb = 0; rb < ROW_BANKS; rb++) begin : g_row_bank
    for (genvar wb = 0; wb < WORD_BANKS; wb++) begin : g_word_bank
      ids_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(RAM_D)
      ) u_ram (
          .clk    (clk),
          .wr_en  (fill_valid && fill_row_bank == 2'(rb) && fill_word == 2'(wb)),
          .wr_addr(fill_addr),
          .wr_data(fill_data),
          .rd_en  (ram_rd_en[rb][wb]),
          .rd_addr(ram_rd_addr[rb][wb]),
          .rd_data(ram_rd_data[rb][wb])
      );
    end
  end

  // ==========================================================================
  // D1: byte selection
  // ==========================================================================
  logic             d1_two;
  logic             d1_use1;
  logic             d1_last;
  logic       [1:0] d1_rb0;
  logic       [1:0] d1_rb1;
  logic       [1:0] d1_wb0;
  index_row_t       d1_index;

  always_ff @(posedge clk) begin
    if (!rst_n) d1_valid <= 1'b0;
    else d1_valid <= go;
  end

  always_ff @(posedge clk) begin
    if (go) begin
      d1_two   <= head.two;
      d1_use1  <= head.use1;
      d1_last  <= head.last;
      d1_rb0   <= head.rb0;
      d1_rb1   <= head.rb1;
      d1_wb0   <= head.x.wb0;
      d1_index <= index;
    end
  end

  ref_row_t [1:0] rows;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic [ 1:0]      rb;
      logic [47:0][7:0] buffer;
      rb = (r == 1 && d1_use1) ? d1_rb1 : d1_rb0;
      for (int k = 0; k < 3; k++) begin
        buffer[k*16+:16] = ram_rd_data[rb][2'(d1_wb0+2'(k))];
      end
      for (int j = 0; j < REF_ROW_BYTES; j++) begin
        rows[r][j] = buffer[d1_index[j]];
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  logic [OUT_W-1:0] out_data;

  // The credit check above reserves the slot of every row in flight
  /* verilator lint_off UNUSEDSIGNAL */
  logic             out_ready_in;
  /* verilator lint_on UNUSEDSIGNAL */

  ids_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d1_valid),
      .in_ready (out_ready_in),
      .in_data  ({d1_two, d1_last, rows}),
      .out_valid(pix.valid),
      .out_ready(pix.ready),
      .out_data (out_data),
      .count    (out_count)
  );

  assign pix.two = out_data[OUT_W-1];
  assign pix.last = out_data[OUT_W-2];
  assign pix.rows = out_data[OUT_W-3:0];

  assign idle = queue_empty && !d1_valid && out_count == '0;

endmodule
