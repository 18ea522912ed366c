// ============================================================================
// ids_ref_tag_formal.sv : ids_ref_tag line lock proof harness at its ports
// ============================================================================

module ids_ref_tag_formal
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b1,
    localparam int unsigned SETS    = sets_per_bank(SMALL),
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned LOC_W   = SET_W + WAY_W,
    localparam int unsigned ENTRY_W = 3 + $bits(xplace_t) + 2 * (2 + 2 * LOC_W)
) (
    input logic clk,
    input logic reset_request,

    input logic                      pic_start,
    input logic      [     MB_Y_W:0] height_mbs,
    input logic      [  PITCH_W-1:0] pitch,
    input dpb_slot_t [NUM_SLOTS-1:0] dpb,

    input logic  beat_valid,
    input beat_t beat,

    input logic               miss_free,
    input logic               present_set,
    input logic [TBANK_W-1:0] present_tbank,
    input logic [  LOC_W-1:0] present_loc,

    input logic                    queue_ready,
    input logic [3:0]              query_need,
    input logic [3:0][TBANK_W-1:0] query_tbank,
    input logic [3:0][  LOC_W-1:0] query_loc,
    input logic [3:0]              unlock,
    input logic [3:0][TBANK_W-1:0] unlock_tbank,
    input logic [3:0][  LOC_W-1:0] unlock_loc
);

  // Beat entry as the data stage reads it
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

  // ==========================================================================
  // Reset in the first cycle and at any later time
  // ==========================================================================
  logic started;
  logic rst_n;

  initial started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  assign rst_n = started && !reset_request;

  // ==========================================================================
  // Device under proof
  // ==========================================================================
  logic                            beat_ready;
  logic                            alloc_valid;
  logic [ ADDR_W-1:0]              alloc_addr;
  logic                            alloc_pair;
  logic [        1:0][TBANK_W-1:0] alloc_tbank;
  logic [        1:0][  LOC_W-1:0] alloc_loc;
  logic                            queue_push;
  logic [ENTRY_W-1:0]              queue_entry;
  logic [        3:0]              query_present;
  logic                            tag_idle;

  ids_ref_tag #(
      .SMALL(SMALL)
  ) u_tag (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_start    (pic_start),
      .height_mbs   (height_mbs),
      .pitch        (pitch),
      .dpb          (dpb),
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

  // ==========================================================================
  // Watched line, chosen once by the solver
  // ==========================================================================
  logic [TBANK_W-1:0] watch_tbank;
  logic [  LOC_W-1:0] watch_loc;

  always_ff @(posedge clk) begin
    watch_tbank <= watch_tbank;
    watch_loc   <= watch_loc;
  end

  // ==========================================================================
  // Outstanding references to the watched line
  // ==========================================================================
  entry_t                    entry;
  logic   [3:0]              entry_need;
  logic   [3:0][TBANK_W-1:0] entry_tbank;
  logic   [3:0][  LOC_W-1:0] entry_loc;
  logic                      push_watch;
  logic   [3:0]              unlock_lane;
  logic                      unlock_watch;
  logic   [1:0]              alloc_lane;
  logic                      alloc_watch;
  logic   [7:0]              held;

  assign entry          = entry_t'(queue_entry);
  assign entry_need     = {entry.use1 && entry.x.need_b, entry.use1, entry.x.need_b, 1'b1};
  assign entry_tbank[0] = {entry.rb0, entry.x.band[0]};
  assign entry_tbank[1] = {entry.rb0, !entry.x.band[0]};
  assign entry_tbank[2] = {entry.rb1, entry.x.band[0]};
  assign entry_tbank[3] = {entry.rb1, !entry.x.band[0]};
  assign entry_loc      = {entry.loc_b1, entry.loc_a1, entry.loc_b0, entry.loc_a0};

  always_comb begin
    push_watch = 1'b0;
    for (int l = 0; l < 4; l++) begin
      unlock_lane[l] = unlock[l] && unlock_tbank[l] == watch_tbank && unlock_loc[l] == watch_loc;
      if (queue_push && entry_need[l] && entry_tbank[l] == watch_tbank
          && entry_loc[l] == watch_loc) begin
        push_watch = 1'b1;
      end
    end
    for (int a = 0; a < 2; a++) begin
      alloc_lane[a] = alloc_valid && (a == 0 || alloc_pair) && alloc_tbank[a] == watch_tbank
                   && alloc_loc[a] == watch_loc;
    end
  end

  assign unlock_watch = unlock_lane != '0;
  assign alloc_watch  = alloc_lane != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) held <= '0;
    else held <= held + 8'(push_watch) - 8'(unlock_watch);
  end

  // ==========================================================================
  // Lock count of the watched line
  // ==========================================================================
  logic [TAG_BANKS-1:0][SETS-1:0][WAYS-1:0][LOCK_W-1:0] bank_lock;
  logic [    SET_W-1:0]                                 watch_set;
  logic [    WAY_W-1:0]                                 watch_way;
  logic [   LOCK_W-1:0]                                 watch_lock;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank_lock
    assign bank_lock[b] = u_tag.g_bank[b].u_bank.line_lock;
  end

  assign watch_set  = watch_loc[LOC_W-1:WAY_W];
  assign watch_way  = watch_loc[WAY_W-1:0];
  assign watch_lock = bank_lock[watch_tbank][watch_set][watch_way];

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The data stage releases the lines of each entry once, in push order,
  // and the lines of one entry sit in four different tag banks.
  logic release_banks_apart;

  always_comb begin
    release_banks_apart = 1'b1;
    for (int l = 0; l < 4; l++) begin
      for (int m = l + 1; m < 4; m++) begin
        if (unlock[l] && unlock[m] && unlock_tbank[l] == unlock_tbank[m])
          release_banks_apart = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      e_release_held : assume (!unlock_watch || held != '0);
      e_release_banks : assume (release_banks_apart);
    end
  end

  // ==========================================================================
  // Pipeline invariants
  // ==========================================================================
  // Helper properties on the pipeline registers of the tag stage. They make
  // the lock count inductive: every valid stage holds four lines whose tag
  // banks follow from its band and row bits.
  function automatic logic lines_sound(input logic [3:0][TBANK_W-1:0] tbank, input logic [3:0] need,
                                       input logic use1, input xplace_t x);
    return tbank[0][0] == x.band[0] && tbank[1] == {tbank[0][2:1], !x.band[0]}
        && tbank[2][0] == x.band[0] && tbank[3] == {tbank[2][2:1], !x.band[0]}
        && need == {use1 && x.need_b, use1, x.need_b, 1'b1}
        && (!use1 || tbank[2][2:1] != tbank[0][2:1]);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      h_rows_apart :
      assert (!(u_tag.c1_valid && u_tag.c1_use1) || u_tag.c1_row[0][1:0] != u_tag.c1_row[1][1:0]);
      h_c2_lines :
      assert (!u_tag.c2_valid || lines_sound(
          u_tag.c2_tbank, u_tag.c2_need, u_tag.c2_use1, u_tag.c2_beat.x
      ));
      h_c3_lines :
      assert (!u_tag.c3_valid || lines_sound(
          u_tag.c3_tbank, u_tag.c3_need, u_tag.c3_use1, u_tag.c3_beat.x
      ));
      h_t1_lines :
      assert (!u_tag.t1_valid || lines_sound(
          u_tag.t1_tbank, u_tag.t1_need, u_tag.t1_use1, u_tag.t1_beat.x
      ));
    end
  end

  // ==========================================================================
  // Bank ports
  // ==========================================================================
  // Every needed line of the beat in T1 reaches the lookup port of its own
  // tag bank, and a port carries only such a line, so no lookup is lost,
  // served twice or served to another beat.
  logic lookups_served;

  always_comb begin
    lookups_served = 1'b1;
    for (int l = 0; l < 4; l++) begin
      if (u_tag.t1_valid && u_tag.t1_need[l]
          && !(u_tag.look_valid[u_tag.t1_tbank[l]] && u_tag.look_line[u_tag.t1_tbank[l]] == 2'(l)))
        lookups_served = 1'b0;
    end
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (u_tag.look_valid[b] && !(u_tag.t1_valid && u_tag.t1_need[u_tag.look_line[b]]
                                   && u_tag.t1_tbank[u_tag.look_line[b]] == TBANK_W'(b)))
        lookups_served = 1'b0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_entry_banks : assert (!(queue_push && entry.use1) || entry.rb0 != entry.rb1);
      p_lookup_served : assert (lookups_served);
      p_lock_count : assert (8'(watch_lock) == held);
      p_victim_free : assert (!alloc_watch || held == '0);
    end
  end

endmodule
