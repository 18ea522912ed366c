// ============================================================================
// ids_ref_lock_chk.sv : reference cache line locks against entries held
// ============================================================================

module ids_ref_lock_chk
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b0,
    localparam int unsigned SETS    = sets_per_bank(SMALL),
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned LOC_W   = SET_W + WAY_W,
    localparam int unsigned ENTRY_W = 3 + $bits(xplace_t) + 2 * (2 + 2 * LOC_W)
) (
    input logic clk,
    input logic rst_n,

    input logic                            alloc_valid,
    input logic                            alloc_pair,
    input logic [        1:0][TBANK_W-1:0] alloc_tbank,
    input logic [        1:0][  LOC_W-1:0] alloc_loc,
    input logic                            queue_push,
    input logic [ENTRY_W-1:0]              queue_entry,
    input logic [        3:0]              unlock,
    input logic [        3:0][TBANK_W-1:0] unlock_tbank,
    input logic [        3:0][  LOC_W-1:0] unlock_loc,
    input logic                            idle,

    input logic                    query_valid,
    input logic [3:0]              query_need,
    input logic [3:0][TBANK_W-1:0] query_tbank,

    input logic                                                    beat_valid,
    input logic [          3:0]                                    beat_need,
    input logic [          3:0][TBANK_W-1:0]                       beat_tbank,
    input logic [TAG_BANKS-1:0]                                    look_valid,
    input logic [TAG_BANKS-1:0][        1:0]                       look_line,
    input logic [TAG_BANKS-1:0][   SETS-1:0][WAYS-1:0][LOCK_W-1:0] line_lock
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

  typedef struct packed {
    logic [3:0]              need;
    logic [3:0][TBANK_W-1:0] tbank;
    logic [3:0][LOC_W-1:0]   loc;
  } lines_t;

  function automatic lines_t lines_of(input entry_t entry);
    lines_of.need     = {entry.use1 && entry.x.need_b, entry.use1, entry.x.need_b, 1'b1};
    lines_of.tbank[0] = {entry.rb0, entry.x.band[0]};
    lines_of.tbank[1] = {entry.rb0, !entry.x.band[0]};
    lines_of.tbank[2] = {entry.rb1, entry.x.band[0]};
    lines_of.tbank[3] = {entry.rb1, !entry.x.band[0]};
    lines_of.loc      = {entry.loc_b1, entry.loc_a1, entry.loc_b0, entry.loc_a0};
  endfunction

  // ==========================================================================
  // Entries pushed to the data stage and not yet released, oldest first
  // ==========================================================================
  entry_t                                          pushed;
  lines_t                                          pushed_lines;
  lines_t                                          head_lines;
  entry_t                                          pending       [$];
  logic   [         31:0]                          pending_count;
  logic   [TAG_BANKS-1:0][SETS-1:0][WAYS-1:0][7:0] held;
  logic   [TAG_BANKS-1:0][SETS-1:0][WAYS-1:0][7:0] held_next;
  logic                                            release_any;

  assign pushed       = entry_t'(queue_entry);
  assign pushed_lines = lines_of(pushed);
  assign release_any  = unlock != '0;

  always_comb begin
    head_lines = '0;
    if (pending.size() != 0) head_lines = lines_of(pending[0]);
  end

  always_comb begin
    held_next = held;
    for (int l = 0; l < 4; l++) begin
      if (queue_push && pushed_lines.need[l]) begin
        held_next[pushed_lines.tbank[l]][pushed_lines.loc[l][LOC_W-1:WAY_W]][pushed_lines.loc[l][WAY_W-1:0]] += 8'd1;
      end
      if (unlock[l]) begin
        held_next[unlock_tbank[l]][unlock_loc[l][LOC_W-1:WAY_W]][unlock_loc[l][WAY_W-1:0]] -= 8'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      pending_count <= '0;
      held          <= '0;
    end else begin
      if (release_any && pending.size() != 0) void'(pending.pop_front());
      if (queue_push) pending.push_back(pushed);
      pending_count <= pending_count + 32'(queue_push) - 32'(release_any && pending_count != '0);
      held          <= held_next;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  logic release_matches;
  logic locks_match;
  logic victims_unheld;

  always_comb begin
    release_matches = unlock == head_lines.need;
    for (int l = 0; l < 4; l++) begin
      if (head_lines.need[l] && (unlock_tbank[l] != head_lines.tbank[l]
                                 || unlock_loc[l] != head_lines.loc[l])) begin
        release_matches = 1'b0;
      end
    end
  end

  always_comb begin
    locks_match = 1'b1;
    for (int b = 0; b < TAG_BANKS; b++) begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (8'(line_lock[b][s][w]) != held[b][s][w]) locks_match = 1'b0;
        end
      end
    end
  end

  always_comb begin
    victims_unheld = 1'b1;
    for (int a = 0; a < 2; a++) begin
      if ((a == 0 || alloc_pair)
          && held[alloc_tbank[a]][alloc_loc[a][LOC_W-1:WAY_W]][alloc_loc[a][WAY_W-1:0]] != '0) begin
        victims_unheld = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Bank ports
  // ==========================================================================
  // Each tag bank serves one lookup, one presence query and one release a
  // cycle. Every needed line of the beat in T1 must reach its own bank's
  // port, and no port may carry a line that is not needed there.
  logic lookups_apart;
  logic lookups_served;
  logic queries_apart;
  logic releases_apart;

  always_comb begin
    lookups_apart  = 1'b1;
    lookups_served = 1'b1;
    queries_apart  = 1'b1;
    releases_apart = 1'b1;
    for (int l = 0; l < 4; l++) begin
      for (int m = l + 1; m < 4; m++) begin
        if (query_need[l] && query_need[m] && query_tbank[l] == query_tbank[m])
          queries_apart = 1'b0;
        if (beat_need[l] && beat_need[m] && beat_tbank[l] == beat_tbank[m]) lookups_apart = 1'b0;
        if (unlock[l] && unlock[m] && unlock_tbank[l] == unlock_tbank[m]) releases_apart = 1'b0;
      end
      if (beat_valid && beat_need[l]
          && !(look_valid[beat_tbank[l]] && look_line[beat_tbank[l]] == 2'(l))) begin
        lookups_served = 1'b0;
      end
    end
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (look_valid[b] && !(beat_valid && beat_need[look_line[b]]
                             && beat_tbank[look_line[b]] == TBANK_W'(b))) begin
        lookups_served = 1'b0;
      end
    end
  end

  a_lookup_apart :
  assert property (beat_valid |-> lookups_apart);

  a_lookup_served :
  assert property (lookups_served);

  a_query_apart :
  assert property (query_valid |-> queries_apart);

  a_release_apart :
  assert property (releases_apart);

  a_entry_banks :
  assert property (queue_push && pushed.use1 |-> pushed.rb0 != pushed.rb1);

  a_release_pushed :
  assert property (release_any |-> pending_count != '0);

  a_release_lines :
  assert property (release_any |-> release_matches);

  a_lock_count :
  assert property (locks_match);

  a_victim_unheld :
  assert property (alloc_valid |-> victims_unheld);

  a_idle_released :
  assert property (idle |-> pending_count == '0);

endmodule

// verilog_format: off
bind ids_ref ids_ref_lock_chk #(
    .SMALL(SMALL)
) u_ids_ref_lock_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .alloc_valid (alloc_valid),
    .alloc_pair  (alloc_pair),
    .alloc_tbank (alloc_tbank),
    .alloc_loc   (alloc_loc),
    .queue_push  (queue_push),
    .queue_entry (queue_entry),
    .unlock      (unlock),
    .unlock_tbank(unlock_tbank),
    .unlock_loc  (unlock_loc),
    .idle        (idle),
    .query_valid (u_data.head_valid),
    .query_need  (query_need),
    .query_tbank (query_tbank),
    .beat_valid  (u_tag.t1_valid),
    .beat_need   (u_tag.t1_need),
    .beat_tbank  (u_tag.t1_tbank),
    .look_valid  (u_tag.look_valid),
    .look_line   (u_tag.look_line),
    .line_lock   ({
        u_tag.g_bank[7].u_bank.line_lock,
        u_tag.g_bank[6].u_bank.line_lock,
        u_tag.g_bank[5].u_bank.line_lock,
        u_tag.g_bank[4].u_bank.line_lock,
        u_tag.g_bank[3].u_bank.line_lock,
        u_tag.g_bank[2].u_bank.line_lock,
        u_tag.g_bank[1].u_bank.line_lock,
        u_tag.g_bank[0].u_bank.line_lock
    })
);
// verilog_format: on
