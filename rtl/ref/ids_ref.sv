// ============================================================================
// ids_ref.sv : reference cache, partition windows to window rows
// ============================================================================

module ids_ref
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
          ids_pic_if.cache  pic,
          ids_mvpart_if.dst part,
          ids_rd_if.client  rd,
          ids_refpix_if.src pix
);

  localparam int unsigned SET_W = $clog2(sets_per_bank(SMALL));
  localparam int unsigned LOC_W = SET_W + WAY_W;
  localparam int unsigned RAM_A_W = 1 + LOC_W;
  localparam int unsigned ENTRY_W = 3 + $bits(xplace_t) + 2 * (2 + 2 * LOC_W);

  // ==========================================================================
  // Windows
  // ==========================================================================
  logic  beat_valid;
  logic  beat_ready;
  beat_t beat;

  ids_ref_win u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .width_mbs (pic.params.width_mbs),
      .part_valid(part.valid),
      .part_ready(part.ready),
      .part      (part.part),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat      (beat)
  );

  // ==========================================================================
  // Tags and misses
  // ==========================================================================
  logic                            miss_free;
  logic                            alloc_valid;
  logic [ ADDR_W-1:0]              alloc_addr;
  logic                            alloc_pair;
  logic [        1:0][TBANK_W-1:0] alloc_tbank;
  logic [        1:0][  LOC_W-1:0] alloc_loc;
  logic                            present_set;
  logic [TBANK_W-1:0]              present_tbank;
  logic [  LOC_W-1:0]              present_loc;
  logic                            queue_push;
  logic                            queue_ready;
  logic [ENTRY_W-1:0]              queue_entry;
  logic [        3:0]              query_need;
  logic [        3:0][TBANK_W-1:0] query_tbank;
  logic [        3:0][  LOC_W-1:0] query_loc;
  logic [        3:0]              query_present;
  logic [        3:0]              unlock;
  logic [        3:0][TBANK_W-1:0] unlock_tbank;
  logic [        3:0][  LOC_W-1:0] unlock_loc;
  logic                            tag_idle;

  ids_ref_tag #(
      .SMALL(SMALL)
  ) u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_start    (pic.start),
      .height_mbs   (pic.params.height_mbs),
      .pitch        (pic.params.pitch),
      .dpb          (pic.dpb),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat         (beat),
      .miss_free    (miss_free),
      .alloc_valid  (alloc_valid),
      .alloc_addr   (alloc_addr),
      .alloc_pair   (alloc_pair),
      .alloc_tbank  (alloc_tbank),
      .alloc_loc    (alloc_loc),
      .present_set  (present_set),
      .present_tbank(present_tbank),
      .present_loc  (present_loc),
      .queue_push   (queue_push),
      .queue_ready  (queue_ready),
      .queue_entry  (queue_entry),
      .query_need   (query_need),
      .query_tbank  (query_tbank),
      .query_loc    (query_loc),
      .query_present(query_present),
      .unlock       (unlock),
      .unlock_tbank (unlock_tbank),
      .unlock_loc   (unlock_loc),
      .idle         (tag_idle)
  );

  logic                  fill_valid;
  logic [           1:0] fill_row_bank;
  logic [           1:0] fill_word;
  logic [   RAM_A_W-1:0] fill_addr;
  logic [AXI_DATA_W-1:0] fill_data;
  logic                  fill_err;
  logic                  miss_idle;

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
      .idle         (miss_idle)
  );

  // ==========================================================================
  // Data
  // ==========================================================================
  logic data_idle;

  ids_ref_data #(
      .SMALL(SMALL),
      .LOC_W(LOC_W)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .queue_push   (queue_push),
      .queue_ready  (queue_ready),
      .queue_entry  (queue_entry),
      .query_need   (query_need),
      .query_tbank  (query_tbank),
      .query_loc    (query_loc),
      .query_present(query_present),
      .unlock       (unlock),
      .unlock_tbank (unlock_tbank),
      .unlock_loc   (unlock_loc),
      .fill_valid   (fill_valid),
      .fill_row_bank(fill_row_bank),
      .fill_word    (fill_word),
      .fill_addr    (fill_addr),
      .fill_data    (fill_data),
      .pix          (pix),
      .idle         (data_idle)
  );

  // Observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic idle;
  /* verilator lint_on UNUSEDSIGNAL */

  assign idle = tag_idle && miss_idle && data_idle;

  // ==========================================================================
  // Errors
  // ==========================================================================
  // ids_axi counts AXI error responses for every client, so a failed fill is
  // not reported here a second time. A partition that names a slot the DPB
  // table does not hold is flagged.
  logic slot_missing;

  /* verilator lint_off UNUSEDSIGNAL */
  logic fill_err_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill_err_seen = fill_err;
  assign slot_missing = part.valid && part.ready &&
      ((part.part.pred[0] && (part.part.slot[0] >= SLOT_W'(NUM_SLOTS) || !pic.dpb[part.part.slot[0]].valid)) ||
       (part.part.pred[1] && (part.part.slot[1] >= SLOT_W'(NUM_SLOTS) || !pic.dpb[part.part.slot[1]].valid)));

  always_ff @(posedge clk) begin
    if (!rst_n) pic.ref_err <= '0;
    else pic.ref_err <= slot_missing ? err_vec_t'(1) << ERR_REF_MISSING : '0;
  end

endmodule
