// ============================================================================
// ids_dbf_buf.sv : banked deblocking sample buffers
// ============================================================================

// Macroblock slots are held in sixteen 1R1W banks of row slices, in two
// groups of eight. A slot of an MBAFF picture belongs to group slot[1], the
// parity of its pair, and otherwise to group slot[0], so the left macroblock
// or pair is never in the group of the current one. In a group, slice row of
// block blk lies in half blk[1]^blk[0] and lane {row[1]^blk[2], row[0]}, at
// entry blk[4:1] of the slot. The rows above sit in eight small flop banks
// with the same rule on their own block numbers (half blk[2]^blk[0], lane
// {row[1]^blk[1], row[0]}). Every op, row and block access then meets each
// bank at most once; the bound checker asserts it.
module ids_dbf_buf
  import ids_pkg::*;
  import ids_dbf_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     mbaff,
    input  logic   [             1:0][MB_SLOT_W-1:0] left_slot,
    input  logic   [   MB_SLOT_W-1:0]                cur_slot,
    input  logic   [   MB_SLOT_W-1:0]                pair_slot,
    input  logic                                     rx_wr,
    input  logic   [   MB_SLOT_W-1:0]                rx_slot,
    input  logic   [             4:0]                rx_blk,
    input  blk_t                                     rx_data,
    output logic                                     rx_free,
    input  logic                                     top_load,
    input  logic   [128*TOP_BLKS-1:0]                top_data,
    input  logic                                     rd_valid,
    input  logic                                     rd_p_en,
    input  logic   [             1:0]                rd_p_src,
    input  logic                                     rd_p_mb,
    input  logic   [             3:0][          6:0] rd_p_ptr,
    input  logic   [             3:0][          6:0] rd_q_ptr,
    output blk_t                                     p_read,
    output blk_t                                     q_read,
    input  logic                                     wb_valid,
    input  logic   [             1:0]                wb_p_src,
    input  logic                                     wb_p_mb,
    input  logic   [             3:0][          6:0] wb_p_ptr,
    input  logic   [             3:0][          6:0] wb_q_ptr,
    input  slice_t [             3:0]                wb_p_data,
    input  slice_t [             3:0]                wb_q_data,
    input  logic   [             3:0]                wb_p_en,
    input  logic   [             3:0]                wb_q_en,
    input  logic                                     row_rd,
    input  logic                                     row_top,
    input  logic                                     row_mb,
    input  logic                                     row_chroma,
    input  logic   [             3:0]                row_n,
    output slice_t [             3:0]                row_data
);

  // ==========================================================================
  // Sizes and requesters
  // ==========================================================================
  localparam int unsigned BANKS = 16;
  localparam int unsigned TOP_BANKS = 8;
  localparam int unsigned BANK_DEPTH = 128;
  localparam int unsigned TOP_DEPTH = 6;
  localparam int unsigned REQS = 12;

  // Requesters: 0..3 p slices, 4..7 q slices, 8..11 row slices (reads) or
  // the four rows of a received block (writes)
  localparam int unsigned REQ_P = 0;
  localparam int unsigned REQ_Q = 4;
  localparam int unsigned REQ_X = 8;

  typedef struct packed {
    logic                 valid;
    logic                 top;
    logic [MB_SLOT_W-1:0] slot;
    logic [6:0]           ptr;
  } req_t;

  // Bank number {top, group, half, lane} and word address
  typedef struct packed {
    logic       top;
    logic       group;
    logic       half;
    logic [1:0] lane;
  } bank_t;

  function automatic logic group_of(input logic [1:0] slot_low, input logic mbaff_pic);
    return mbaff_pic ? slot_low[1] : slot_low[0];
  endfunction

  // Half and lane of a top store slice
  function automatic logic [2:0] top_bank_of(input logic [4:0] ptr);
    return {ptr[4] ^ ptr[2], ptr[1] ^ ptr[3], ptr[0]};
  endfunction

  function automatic bank_t bank_of(input logic top, input logic [1:0] slot_low,
                                    input logic [4:0] ptr, input logic mbaff_pic);
    bank_t b;
    b.top = top;
    if (top) begin
      b.group = 1'b0;
      {b.half, b.lane} = top_bank_of(ptr);
    end else begin
      b.group = group_of(slot_low, mbaff_pic);
      b.half  = ptr[3] ^ ptr[2];
      b.lane  = {ptr[1] ^ ptr[4], ptr[0]};
    end
    return b;
  endfunction

  function automatic logic [6:0] addr_of(input logic top, input logic [MB_SLOT_W-1:0] slot,
                                         input logic [3:0] entry, input logic mbaff_pic);
    logic [2:0] slot_index;
    slot_index = mbaff_pic ? {slot[3:2], slot[0]} : slot[3:1];
    if (top) return {4'd0, entry[2:0]};
    return {slot_index, entry};
  endfunction

  // Slot of a p source
  function automatic logic [MB_SLOT_W-1:0] src_slot(
      input logic [1:0] src, input logic mb, input logic [1:0][MB_SLOT_W-1:0] left,
      input logic [MB_SLOT_W-1:0] cur, input logic [MB_SLOT_W-1:0] pair);
    case (src)
      SRC_LEFT: return left[mb];
      SRC_PAIR: return pair;
      default:  return cur;
    endcase
  endfunction

  // ==========================================================================
  // Read requests
  // ==========================================================================
  req_t [REQS-1:0] rd_req;
  bank_t [REQS-1:0] rd_bank;
  logic [REQS-1:0][6:0] rd_addr;

  always_comb begin
    logic [MB_SLOT_W-1:0] p_slot;
    p_slot = src_slot(rd_p_src, rd_p_mb, left_slot, cur_slot, pair_slot);
    for (int i = 0; i < 4; i++) begin
      rd_req[REQ_P+i].valid = rd_valid && rd_p_en;
      rd_req[REQ_P+i].top   = (rd_p_src == SRC_TOP);
      rd_req[REQ_P+i].slot  = p_slot;
      rd_req[REQ_P+i].ptr   = rd_p_ptr[i];
      rd_req[REQ_Q+i].valid = rd_valid;
      rd_req[REQ_Q+i].top   = 1'b0;
      rd_req[REQ_Q+i].slot  = cur_slot;
      rd_req[REQ_Q+i].ptr   = rd_q_ptr[i];
    end

    // Row slices in column order, chroma as Cb 0, Cb 1, Cr 0, Cr 1
    for (int i = 0; i < 4; i++) begin
      rd_req[REQ_X+i].valid = row_rd;
      rd_req[REQ_X+i].top   = row_top;
      rd_req[REQ_X+i].slot  = left_slot[row_mb];
      if (row_top && !row_chroma) begin
        rd_req[REQ_X+i].ptr = {2'b00, row_n[2], 2'(i), row_n[1:0]};
      end else if (row_top) begin
        rd_req[REQ_X+i].ptr = {3'b010, 2'(i), row_n[1:0]};
      end else if (!row_chroma) begin
        rd_req[REQ_X+i].ptr = {1'b0, row_n[3], 1'(i / 2), row_n[2], 1'(i % 2), row_n[1:0]};
      end else begin
        rd_req[REQ_X+i].ptr = {2'b10, 1'(i / 2), row_n[2], 1'(i % 2), row_n[1:0]};
      end
    end

    for (int r = 0; r < REQS; r++) begin
      rd_bank[r] = bank_of(rd_req[r].top, rd_req[r].slot[1:0], rd_req[r].ptr[4:0], mbaff);
      rd_addr[r] = addr_of(rd_req[r].top, rd_req[r].slot, rd_req[r].ptr[6:3], mbaff);
    end
  end

  // ==========================================================================
  // Write requests
  // ==========================================================================
  req_t   [     REQS-1:0]      wr_req;
  bank_t  [     REQS-1:0]      wr_bank;
  logic   [     REQS-1:0][6:0] wr_addr;
  slice_t [     REQS-1:0]      wr_data;

  logic   [MB_SLOT_W-1:0]      wb_p_slot;

  assign wb_p_slot = src_slot(wb_p_src, wb_p_mb, left_slot, cur_slot, pair_slot);

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      wr_req[REQ_P+i].valid = wb_valid && wb_p_en[i];
      wr_req[REQ_P+i].top   = (wb_p_src == SRC_TOP);
      wr_req[REQ_P+i].slot  = wb_p_slot;
      wr_req[REQ_P+i].ptr   = wb_p_ptr[i];
      wr_data[REQ_P+i]      = wb_p_data[i];
      wr_req[REQ_Q+i].valid = wb_valid && wb_q_en[i];
      wr_req[REQ_Q+i].top   = 1'b0;
      wr_req[REQ_Q+i].slot  = cur_slot;
      wr_req[REQ_Q+i].ptr   = wb_q_ptr[i];
      wr_data[REQ_Q+i]      = wb_q_data[i];
      wr_req[REQ_X+i].valid = rx_wr;
      wr_req[REQ_X+i].top   = 1'b0;
      wr_req[REQ_X+i].slot  = rx_slot;
      wr_req[REQ_X+i].ptr   = {rx_blk, 2'(i)};
      wr_data[REQ_X+i]      = rx_data[4*i+:4];
    end
    for (int r = 0; r < REQS; r++) begin
      wr_bank[r] = bank_of(wr_req[r].top, wr_req[r].slot[1:0], wr_req[r].ptr[4:0], mbaff);
      wr_addr[r] = addr_of(wr_req[r].top, wr_req[r].slot, wr_req[r].ptr[6:3], mbaff);
    end
  end

  // A received block fills all four lanes of one half, so it waits for a
  // cycle in which no write-back enters that half of its group.
  logic rx_group;
  logic rx_half;

  assign rx_group = group_of(rx_slot[1:0], mbaff);
  assign rx_half  = rx_blk[1] ^ rx_blk[0];

  always_comb begin
    logic p_group;
    logic q_group;
    p_group = group_of(wb_p_slot[1:0], mbaff);
    q_group = group_of(cur_slot[1:0], mbaff);
    rx_free = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (wb_valid && wb_p_en[i] && wb_p_src != SRC_TOP && p_group == rx_group &&
          (wb_p_ptr[i][3] ^ wb_p_ptr[i][2]) == rx_half)
        rx_free = 1'b0;
      if (wb_valid && wb_q_en[i] && q_group == rx_group &&
          (wb_q_ptr[i][3] ^ wb_q_ptr[i][2]) == rx_half)
        rx_free = 1'b0;
    end
  end

  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REQS-1:0] rd_on;
  logic [REQS-1:0] wr_on;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int r = 0; r < REQS; r++) begin
      rd_on[r] = rd_req[r].valid;
      wr_on[r] = wr_req[r].valid;
    end
  end

  // ==========================================================================
  // Bank ports
  // ==========================================================================
  // Banks 0 to 15 are the slot banks {group, half, lane}, 16 to 23 the top
  // store banks. At most one request meets a bank, so each port takes the
  // request that names it.
  localparam int unsigned PORTS = BANKS + TOP_BANKS;

  logic   [PORTS-1:0]      bank_rd_en;
  logic   [PORTS-1:0][6:0] bank_rd_addr;
  logic   [PORTS-1:0]      bank_wr_en;
  logic   [PORTS-1:0][6:0] bank_wr_addr;
  slice_t [PORTS-1:0]      bank_wr_data;
  slice_t [BANKS-1:0]      bank_rd_data;

  always_comb begin
    bank_rd_en   = '0;
    bank_rd_addr = '0;
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    for (int b = 0; b < PORTS; b++) begin
      for (int r = 0; r < REQS; r++) begin
        if (rd_req[r].valid && rd_bank[r] == bank_t'(b)) begin
          bank_rd_en[b]   = 1'b1;
          bank_rd_addr[b] = rd_addr[r];
        end
        if (wr_req[r].valid && wr_bank[r] == bank_t'(b)) begin
          bank_wr_en[b]   = 1'b1;
          bank_wr_addr[b] = wr_addr[r];
          bank_wr_data[b] = wr_data[r];
        end
      end
    end
  end

  // ==========================================================================
  // Slot banks
  // ==========================================================================

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    ids_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b]),
        .rd_data(bank_rd_data[b])
    );
  end

  // ==========================================================================
  // Rows above
  // ==========================================================================
  // Loaded whole from one line store word, otherwise one write and one
  // registered read per bank and cycle, like the slot banks.
  slice_t [TOP_BANKS-1:0][TOP_DEPTH-1:0] top_mem;
  slice_t [TOP_BANKS-1:0]                top_rd_data;

  // Word e of top bank {half, lane} is row {lane[1] ^ e[0], lane[0]} of
  // block {e, half ^ e[1]}
  for (genvar t = 0; t < TOP_BANKS; t++) begin : g_top
    for (genvar e = 0; e < TOP_DEPTH; e++) begin : g_word
      localparam int unsigned BLK = 2 * e + ((t / 4) ^ ((e / 2) % 2));
      localparam int unsigned ROW = 2 * (((t / 2) % 2) ^ (e % 2)) + (t % 2);

      always_ff @(posedge clk) begin
        if (top_load) top_mem[t][e] <= top_data[128*BLK+32*ROW+:32];
        else if (bank_wr_en[BANKS+t] && bank_wr_addr[BANKS+t][2:0] == 3'(e))
          top_mem[t][e] <= bank_wr_data[BANKS+t];
      end
    end

    always_ff @(posedge clk) begin
      if (bank_rd_en[BANKS+t]) top_rd_data[t] <= top_mem[t][bank_rd_addr[BANKS+t][2:0]];
    end
  end

  // ==========================================================================
  // Read data to the requesters
  // ==========================================================================
  // The bank of each requester is registered with its read and held until
  // its next read, as the banks hold their read data.
  bank_t [REQS-1:0] rd_sel;

  always_ff @(posedge clk) begin
    for (int r = 0; r < REQS; r++) begin
      if (rd_req[r].valid) rd_sel[r] <= rd_bank[r];
    end
  end

  // Op lanes that hold read data, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [REQ_X-1:0] op_held;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      for (int r = 0; r < REQ_X; r++) op_held[r] <= rd_req[r].valid;
    end
  end

  function automatic slice_t sel_data(input bank_t sel, input slice_t [BANKS-1:0] banks,
                                      input slice_t [TOP_BANKS-1:0] tops);
    if (sel.top) return tops[{sel.half, sel.lane}];
    return banks[{sel.group, sel.half, sel.lane}];
  endfunction

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      p_read[4*i+:4] = sel_data(rd_sel[REQ_P+i], bank_rd_data, top_rd_data);
      q_read[4*i+:4] = sel_data(rd_sel[REQ_Q+i], bank_rd_data, top_rd_data);
      row_data[i]    = sel_data(rd_sel[REQ_X+i], bank_rd_data, top_rd_data);
    end
  end

endmodule
