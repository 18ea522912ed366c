// ============================================================================
// ids_ref_tag_bank.sv : one tag bank with its line state
// ============================================================================

module ids_ref_tag_bank
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL = 1'b0,
    localparam int unsigned SETS  = sets_per_bank(SMALL),
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned LOC_W = SET_W + WAY_W
) (
    input logic clk,
    input logic rst_n,
    input logic pic_start,

    // Tag read for the beat entering T1
    input logic             read_en,
    input logic [SET_W-1:0] read_set,

    // Lookup of the beat in T1
    input  logic             look_valid,
    input  logic [SET_W-1:0] look_set,
    input  logic [TAG_W-1:0] look_tag,
    output logic             look_hit,
    output logic [WAY_W-1:0] look_hit_way,
    output logic             victim_ok,
    output logic [WAY_W-1:0] victim,
    output logic             lock_full,

    // Allocation and lock in the looked-up set
    input logic             alloc,
    input logic             lock_inc,
    input logic [WAY_W-1:0] lock_inc_way,

    // Release, fill completion and presence query
    input  logic             lock_dec,
    input  logic [LOC_W-1:0] lock_dec_loc,
    input  logic             present_set,
    input  logic [LOC_W-1:0] present_loc,
    input  logic [LOC_W-1:0] query_loc,
    output logic             query_present
);

  localparam logic [LOCK_W-1:0] LOCK_MAX = '1;

  typedef logic [WAYS-1:0][TAG_W-1:0] set_word_t;

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic      [SETS-1:0][ WAYS-1:0]             line_valid;
  logic      [SETS-1:0][ WAYS-1:0]             line_present;
  logic      [SETS-1:0][ WAYS-1:0][LOCK_W-1:0] line_lock;
  logic      [SETS-1:0][WAY_W-1:0]             next_victim;

  // ==========================================================================
  // Tag RAM, one set of four ways a word
  // ==========================================================================
  set_word_t                                   tag_word;
  set_word_t                                   write_word;

  ids_ram_1r1w #(
      .WIDTH(WAYS * TAG_W),
      .DEPTH(SETS)
  ) u_tag_ram (
      .clk    (clk),
      .wr_en  (alloc),
      .wr_addr(look_set),
      .wr_data(write_word),
      .rd_en  (read_en),
      .rd_addr(read_set),
      .rd_data(tag_word)
  );

  // ==========================================================================
  // Lookup
  // ==========================================================================
  logic [ WAYS-1:0]             set_valid;
  logic [ WAYS-1:0][LOCK_W-1:0] set_lock;
  logic [WAY_W-1:0]             set_next;

  assign set_valid = line_valid[look_set];
  assign set_lock  = line_lock[look_set];
  assign set_next  = next_victim[look_set];

  always_comb begin
    look_hit     = 1'b0;
    look_hit_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (set_valid[w] && tag_word[w] == look_tag) begin
        look_hit     = 1'b1;
        look_hit_way = WAY_W'(w);
      end
    end
  end

  // Victim: an unlocked way, invalid ones first, else from the rotation
  always_comb begin
    logic found_invalid;
    victim_ok     = 1'b0;
    victim        = '0;
    found_invalid = 1'b0;
    for (int i = WAYS - 1; i >= 0; i--) begin
      logic [WAY_W-1:0] w;
      w = set_next + WAY_W'(i);
      if (set_lock[w] == '0) begin
        victim_ok = 1'b1;
        victim    = w;
      end
    end
    for (int i = WAYS - 1; i >= 0; i--) begin
      if (set_lock[i] == '0 && !set_valid[i]) begin
        found_invalid = 1'b1;
        victim        = WAY_W'(i);
      end
    end
    if (found_invalid) victim_ok = 1'b1;
  end

  // Any way at the limit holds the beat back, so the check need not wait
  // for the tag compare
  always_comb begin
    lock_full = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (look_valid && set_lock[w] == LOCK_MAX) lock_full = 1'b1;
    end
  end

  always_comb begin
    write_word         = tag_word;
    write_word[victim] = look_tag;
  end

  // ==========================================================================
  // Line state updates
  // ==========================================================================
  // One lock and one release a cycle. Each is a read-modify-write of one
  // counter, and the two cancel where they meet on one line.
  logic [ SET_W-1:0] dec_set;
  logic [ WAY_W-1:0] dec_way;
  logic [LOCK_W-1:0] inc_count;
  logic [LOCK_W-1:0] dec_count;

  assign dec_set   = lock_dec_loc[LOC_W-1:WAY_W];
  assign dec_way   = lock_dec_loc[WAY_W-1:0];
  assign inc_count = set_lock[lock_inc_way] + 1'b1;
  assign dec_count = line_lock[dec_set][dec_way] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid   <= '0;
      line_present <= '0;
      line_lock    <= '0;
      next_victim  <= '0;
    end else begin
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          logic inc;
          logic dec;
          inc = lock_inc && look_set == SET_W'(s) && lock_inc_way == WAY_W'(w);
          dec = lock_dec && lock_dec_loc == LOC_W'({s[SET_W-1:0], w[WAY_W-1:0]});
          if (inc && !dec) line_lock[s][w] <= inc_count;
          else if (dec && !inc) line_lock[s][w] <= dec_count;
          if (present_set && present_loc == LOC_W'({s[SET_W-1:0], w[WAY_W-1:0]})) begin
            line_present[s][w] <= 1'b1;
          end
        end
      end

      if (alloc) begin
        line_valid[look_set][victim]   <= 1'b1;
        line_present[look_set][victim] <= 1'b0;
        next_victim[look_set]          <= victim + 1'b1;
      end

      // Buffers are reused across pictures, so no line survives a start
      if (pic_start) line_valid <= '0;
    end
  end

  assign query_present = line_present[query_loc[LOC_W-1:WAY_W]][query_loc[WAY_W-1:0]];

endmodule
