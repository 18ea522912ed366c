// ============================================================================
// ids_mci_bank_chk.sv : slice bank release by ids_mci
// ============================================================================

module ids_mci_bank_chk
  import ids_pkg::*;
#(
    parameter int unsigned RELEASE_MAX = 3
) (
    input logic clk,
    input logic rst_n,
    input logic pic_start,

    input logic       hdr_valid,
    input slice_hdr_t hdr,
    input logic       release_valid,
    input logic       release_bank,

    input logic     part_valid,
    input logic     part_ready,
    input mv_part_t part
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Banks taken by a header and not yet released by this unit
  // ==========================================================================
  logic                      fire;
  logic                      inter;
  logic                      marker;
  logic [1:0]                busy;
  logic [1:0]                held;
  logic [1:0][MB_ADDR_W-1:0] first_mb;
  logic [1:0]                due;
  logic [1:0][          3:0] wait_cycles;

  assign fire   = part_valid && part_ready;
  assign inter  = part.pred != 2'b00 && !part.conceal;
  assign marker = part.pred == 2'b00 && !part.conceal;

  always_comb begin
    for (int b = 0; b < 2; b++) held[b] = busy[b] && !(release_valid && release_bank == 1'(b));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      busy <= '0;
      due  <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (release_valid && release_bank == 1'(b)) begin
          busy[b] <= 1'b0;
          due[b]  <= 1'b0;
        end
        if (hdr_valid && hdr.bank == 1'(b)) busy[b] <= 1'b1;
        if (fire && marker && part.bank == 1'(b) && held[b]) due[b] <= 1'b1;
        if (fire && part.pic_last && held[b]) due[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_valid) first_mb[hdr.bank] <= hdr.first_mb;
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n || !due[b]) wait_cycles[b] <= '0;
      else if (wait_cycles[b] != '1) wait_cycles[b] <= wait_cycles[b] + 4'd1;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // A partition that reads the tables finds its own slice in its bank. The
  // slice is told by its first macroblock, since slices arrive in address
  // order.
  a_bank_current :
  assert property (fire && inter |-> busy[part.bank] && part.mb_addr >= first_mb[part.bank]);

  a_release_taken :
  assert property (release_valid |-> busy[release_bank]);

  a_release_bound :
  assert property (wait_cycles[0] <= 4'(RELEASE_MAX) && wait_cycles[1] <= 4'(RELEASE_MAX));

endmodule

bind ids_mci ids_mci_bank_chk u_ids_mci_bank_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pic_start    (pic.start),
    .hdr_valid    (slice.hdr_valid),
    .hdr          (slice.hdr),
    .release_valid(slice.mci_release),
    .release_bank (slice.mci_release_bank),
    .part_valid   (part.valid),
    .part_ready   (part.ready),
    .part         (part.part)
);
