// ============================================================================
// ids_ref_chk.sv : reference cache fills, locks and handshakes
// ============================================================================

module ids_ref_chk
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b0,
    localparam int unsigned SETS    = sets_per_bank(SMALL),
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned LOC_W   = SET_W + WAY_W,
    localparam int unsigned ENTRIES = max_reads(SMALL)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pic_start,
    input logic      [     MB_Y_W:0] height_mbs,
    input logic      [  PITCH_W-1:0] pitch,
    input dpb_slot_t [NUM_SLOTS-1:0] dpb,
    input err_vec_t                  ref_err,

    input logic     part_valid,
    input logic     part_ready,
    input mv_part_t part,

    input logic              req_valid,
    input logic              req_ready,
    input logic [ADDR_W-1:0] req_addr,
    input logic [       3:0] req_len,
    input logic [       4:0] req_tag,
    input logic              rsp_valid,
    input logic              rsp_last,
    input logic              rsp_err,
    input logic [       4:0] rsp_tag,

    input logic           pix_valid,
    input logic           pix_ready,
    input ref_row_t [1:0] pix_rows,
    input logic           pix_two,
    input logic           pix_last,

    input logic                                                  idle,
    input logic [TAG_BANKS-1:0][ SETS-1:0][WAYS-1:0][LOCK_W-1:0] line_lock,
    input logic [TAG_BANKS-1:0]                                  lock_inc,
    input logic [TAG_BANKS-1:0][SET_W-1:0]                       lock_inc_set,
    input logic [TAG_BANKS-1:0][WAY_W-1:0]                       lock_inc_way,
    input logic [TAG_BANKS-1:0]                                  lock_dec,
    input logic [TAG_BANKS-1:0][LOC_W-1:0]                       lock_dec_loc
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Bytes read, per picture and in total, for the test reports
  // ==========================================================================
  logic [63:0] bytes_picture  /* verilator public_flat_rd */;
  logic [63:0] bytes_total  /* verilator public_flat_rd */;
  logic [31:0] fills_total  /* verilator public_flat_rd */;

  logic req_fire;
  assign req_fire = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bytes_picture <= '0;
      bytes_total   <= '0;
      fills_total   <= '0;
    end else begin
      if (pic_start) bytes_picture <= '0;
      else if (req_fire) bytes_picture <= bytes_picture + (64'(req_len) + 64'd1) * 64'd16;
      if (req_fire) begin
        bytes_total <= bytes_total + (64'(req_len) + 64'd1) * 64'd16;
        fills_total <= fills_total + 1;
      end
    end
  end

  // ==========================================================================
  // Fill placement
  // ==========================================================================
  function automatic logic fill_inside(input logic [ADDR_W-1:0] addr, input logic [3:0] len);
    logic [ADDR_W:0] first;
    logic [ADDR_W:0] last;
    logic [ADDR_W:0] luma_size;
    logic [ADDR_W:0] chroma_size;
    first       = {1'b0, addr};
    last        = first + ((ADDR_W + 1)'(len) + 1) * 16 - 1;
    luma_size   = (ADDR_W + 1)'(pitch) * (ADDR_W + 1)'({height_mbs, 4'd0});
    chroma_size = (ADDR_W + 1)'(pitch) * (ADDR_W + 1)'({height_mbs, 3'd0});
    fill_inside = 1'b0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (first >= {1'b0, dpb[s].luma_base} && last < {1'b0, dpb[s].luma_base} + luma_size) begin
        fill_inside = 1'b1;
      end
      if (first >= {1'b0, dpb[s].chroma_base} && last < {1'b0, dpb[s].chroma_base} + chroma_size) begin
        fill_inside = 1'b1;
      end
    end
  endfunction

  a_fill_inside_plane :
  assert property (req_fire |-> fill_inside(req_addr, req_len));

  a_fill_size :
  assert property (req_valid |-> req_len == 4'd3 || req_len == 4'd7);

  a_fill_aligned :
  assert property (req_valid |-> req_addr[5:0] == 6'd0 && (req_len == 4'd3 || !req_addr[6]));

  a_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable({req_addr, req_len, req_tag}));

  // ==========================================================================
  // Read tags
  // ==========================================================================
  logic [31:0] outstanding;
  err_vec_t    err_axi;

  assign err_axi = err_vec_t'(1) << ERR_AXI;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (req_fire) outstanding[req_tag] <= 1'b1;
      if (rsp_valid && rsp_last) outstanding[rsp_tag] <= 1'b0;
    end
  end

  a_tag_range :
  assert property (req_valid |-> 32'(req_tag) < ENTRIES);

  a_tag_free :
  assert property (req_fire |-> !outstanding[req_tag]);

  a_rsp_expected :
  assert property (rsp_valid |-> outstanding[rsp_tag]);

  a_err_only_axi :
  assert property (ref_err != '0 |-> ref_err == err_axi && $past(rsp_valid && rsp_err, 2));

  // ==========================================================================
  // Window rows
  // ==========================================================================
  a_pix_stable :
  assert property (pix_valid && !pix_ready |=> pix_valid && $stable({pix_rows, pix_two, pix_last}));

  a_part_stable :
  assert property (part_valid && !part_ready |=> part_valid && $stable(part));

  // A picture starts only after every row of the previous one was taken
  a_idle_at_start :
  assert property (pic_start |-> idle && outstanding == '0);

  // ==========================================================================
  // Line locks
  // ==========================================================================
  // A bank locks a line of the set it looks up
  logic [TAG_BANKS-1:0][LOC_W-1:0] lock_inc_loc;

  always_comb begin
    for (int b = 0; b < TAG_BANKS; b++) lock_inc_loc[b] = {lock_inc_set[b], lock_inc_way[b]};
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < TAG_BANKS; b++) begin
        a_lock_underflow :
        assert (!lock_dec[b] || lock_inc[b] && lock_inc_loc[b] == lock_dec_loc[b]
                || line_lock[b][lock_dec_loc[b][LOC_W-1:WAY_W]][lock_dec_loc[b][WAY_W-1:0]] != '0);
        a_lock_overflow :
        assert (!lock_inc[b] || lock_dec[b] && lock_inc_loc[b] == lock_dec_loc[b]
                || line_lock[b][lock_inc_loc[b][LOC_W-1:WAY_W]][lock_inc_loc[b][WAY_W-1:0]] != '1);
      end
      if (idle) begin
        a_no_lock_when_idle : assert (line_lock == '0);
      end
    end
  end

endmodule

// verilog_format: off
bind ids_ref ids_ref_chk #(
    .SMALL(SMALL)
) u_ids_ref_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pic_start   (pic.start),
    .height_mbs  (pic.params.height_mbs),
    .pitch       (pic.params.pitch),
    .dpb         (pic.dpb),
    .ref_err     (pic.ref_err),
    .part_valid  (part.valid),
    .part_ready  (part.ready),
    .part        (part.part),
    .req_valid   (rd.req_valid),
    .req_ready   (rd.req_ready),
    .req_addr    (rd.req_addr),
    .req_len     (rd.req_len),
    .req_tag     (rd.req_tag),
    .rsp_valid   (rd.rsp_valid),
    .rsp_last    (rd.rsp_last),
    .rsp_err     (rd.rsp_err),
    .rsp_tag     (rd.rsp_tag),
    .pix_valid   (pix.valid),
    .pix_ready   (pix.ready),
    .pix_rows    (pix.rows),
    .pix_two     (pix.two),
    .pix_last    (pix.last),
    .idle        (idle),
    .line_lock   ({
        u_tag.g_bank[7].u_bank.line_lock,
        u_tag.g_bank[6].u_bank.line_lock,
        u_tag.g_bank[5].u_bank.line_lock,
        u_tag.g_bank[4].u_bank.line_lock,
        u_tag.g_bank[3].u_bank.line_lock,
        u_tag.g_bank[2].u_bank.line_lock,
        u_tag.g_bank[1].u_bank.line_lock,
        u_tag.g_bank[0].u_bank.line_lock
    }),
    .lock_inc    (u_tag.lock_inc),
    .lock_inc_set(u_tag.look_set),
    .lock_inc_way(u_tag.lock_inc_way),
    .lock_dec    (u_tag.lock_dec),
    .lock_dec_loc(u_tag.lock_dec_loc)
);
// verilog_format: on
