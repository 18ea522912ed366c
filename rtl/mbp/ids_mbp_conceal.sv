// ============================================================================
// ids_mbp_conceal.sv : nearest reference slot for concealment
// ============================================================================

module ids_mbp_conceal
  import ids_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic signed [    POC_W-1:0] cur_poc,
    input  dpb_slot_t   [NUM_SLOTS-1:0] dpb,
    input  logic        [   SLOT_W-1:0] cur_slot,
    output logic                        done,
    output logic                        found,
    output logic        [   SLOT_W-1:0] slot
);

  // One slot a cycle in rising order, in two stages: the slot's POC is
  // registered, then its distance is compared. A strict compare keeps the
  // lower slot on a tie.
  logic                     busy;
  logic        [SLOT_W-1:0] index;
  logic signed [ POC_W-1:0] poc_q;
  logic        [   POC_W:0] best;
  logic        [   POC_W:0] distance;
  logic signed [   POC_W:0] diff;
  logic                     cand_valid;
  logic                     cand_usable;
  logic        [SLOT_W-1:0] cand_index;
  logic signed [ POC_W-1:0] cand_poc;
  // Only the validity, marking and POCs of a slot are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  dpb_slot_t                entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry    = dpb[index];
  assign diff     = (POC_W + 1)'(cand_poc) - (POC_W + 1)'(poc_q);
  assign distance = diff[POC_W] ? (POC_W + 1)'(-diff) : (POC_W + 1)'(diff);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      done        <= 1'b0;
      found       <= 1'b0;
      slot        <= '0;
      index       <= '0;
      poc_q       <= '0;
      best        <= '0;
      cand_valid  <= 1'b0;
      cand_usable <= 1'b0;
      cand_index  <= '0;
      cand_poc    <= '0;
    end else if (start) begin
      busy       <= 1'b1;
      done       <= 1'b0;
      found      <= 1'b0;
      slot       <= '0;
      index      <= '0;
      poc_q      <= cur_poc;
      cand_valid <= 1'b0;
    end else begin
      // Stage 1: slot POC
      cand_valid  <= busy;
      cand_index  <= index;
      cand_usable <= entry.valid && (entry.ref_top || entry.ref_bottom) && (index != cur_slot);
      cand_poc    <= (entry.poc_top < entry.poc_bottom) ? entry.poc_top : entry.poc_bottom;
      if (busy) begin
        if (index == SLOT_W'(NUM_SLOTS - 1)) busy <= 1'b0;
        else index <= index + 1'b1;
      end

      // Stage 2: distance
      if (cand_valid) begin
        if (cand_usable && (!found || (distance < best))) begin
          found <= 1'b1;
          slot  <= cand_index;
          best  <= distance;
        end
        if (cand_index == SLOT_W'(NUM_SLOTS - 1)) done <= 1'b1;
      end
    end
  end

endmodule
