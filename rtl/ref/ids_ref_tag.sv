// ============================================================================
// ids_ref_tag.sv : row clamping, tag lookup, line locks and miss allocation
// ============================================================================

module ids_ref_tag
  import ids_pkg::*;
  import ids_ref_pkg::*;
#(
    parameter  bit          SMALL   = 1'b0,
    localparam int unsigned SETS    = sets_per_bank(SMALL),
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned LOC_W   = SET_W + WAY_W,
    localparam int unsigned ENTRY_W = 3 + $bits(xplace_t) + 2 * (2 + 2 * LOC_W)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pic_start,
    input logic      [     MB_Y_W:0] height_mbs,
    input logic      [  PITCH_W-1:0] pitch,
    input dpb_slot_t [NUM_SLOTS-1:0] dpb,

    // Beats from the window stage
    input  logic  beat_valid,
    output logic  beat_ready,
    input  beat_t beat,

    // Miss allocation
    input  logic                           miss_free,
    output logic                           alloc_valid,
    output logic [ADDR_W-1:0]              alloc_addr,
    output logic                           alloc_pair,
    output logic [       1:0][TBANK_W-1:0] alloc_tbank,
    output logic [       1:0][  LOC_W-1:0] alloc_loc,

    // Fill completion
    input logic               present_set,
    input logic [TBANK_W-1:0] present_tbank,
    input logic [  LOC_W-1:0] present_loc,

    // Data stage: queue push, presence query, unlock
    output logic                            queue_push,
    input  logic                            queue_ready,
    output logic [ENTRY_W-1:0]              queue_entry,
    input  logic [        3:0][TBANK_W-1:0] query_tbank,
    input  logic [        3:0][  LOC_W-1:0] query_loc,
    output logic [        3:0]              query_present,
    input  logic [        3:0]              unlock,
    input  logic [        3:0][TBANK_W-1:0] unlock_tbank,
    input  logic [        3:0][  LOC_W-1:0] unlock_loc,
    output logic                            idle
);

  localparam int unsigned LINE_ADDR_W = ADDR_W;
  localparam logic [LOCK_W-1:0] LOCK_MAX = '1;

  typedef logic [WAYS-1:0][TAG_W-1:0] set_word_t;

  typedef struct packed {
    logic    two;
    logic    last;
    xplace_t x;
  } tail_t;

  // ==========================================================================
  // Line state
  // ==========================================================================
  logic   [TAG_BANKS-1:0][ SETS-1:0][ WAYS-1:0]             line_valid;
  logic   [TAG_BANKS-1:0][ SETS-1:0][ WAYS-1:0]             line_present;
  logic   [TAG_BANKS-1:0][ SETS-1:0][ WAYS-1:0][LOCK_W-1:0] line_lock;
  logic   [TAG_BANKS-1:0][ SETS-1:0][WAY_W-1:0]             next_victim;

  logic                                                     en;

  // ==========================================================================
  // C1: row clamping
  // ==========================================================================
  logic                                                     c1_valid;
  logic   [   SLOT_W-1:0]                                   c1_slot;
  tail_t                                                    c1_beat;
  logic   [          1:0][ROW_W-1:0]                        c1_row;
  logic                                                     c1_use1;

  logic   [    ROW_W-1:0]                                   row_max;
  coord_t [          1:0]                                   y_in;
  logic   [          1:0][ROW_W-1:0]                        row_in;

  // Last row of the addressed plane, frame rows or field rows
  always_comb begin
    logic [ROW_W:0] frame_rows;
    frame_rows = beat.x.chroma ? {1'b0, height_mbs, 3'd0} : {height_mbs, 4'd0};
    row_max    = beat.field ? ROW_W'(frame_rows[ROW_W:1] - 1'b1) : ROW_W'(frame_rows - 1'b1);
  end

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      logic [ROW_W-1:0] clamped;
      y_in[r] = beat.y + coord_t'(r);
      if (y_in[r] < 0) clamped = '0;
      else if (y_in[r] > coord_t'({1'b0, row_max})) clamped = row_max;
      else clamped = ROW_W'(y_in[r]);
      row_in[r] = beat.field ? {clamped[ROW_W-2:0], beat.parity} : clamped;
    end
  end

  assign beat_ready = en;

  always_ff @(posedge clk) begin
    if (!rst_n) c1_valid <= 1'b0;
    else if (en) c1_valid <= beat_valid;
  end

  always_ff @(posedge clk) begin
    if (en && beat_valid) begin
      c1_slot <= beat.slot;
      c1_beat <= '{two: beat.two, last: beat.last, x: beat.x};
      c1_row  <= row_in;
      c1_use1 <= beat.two && row_in[1] != row_in[0];
    end
  end

  // ==========================================================================
  // C2: row offsets, sets and tags
  // ==========================================================================
  // Line order inside a beat: row 0 band A, row 0 band B, row 1 band A,
  // row 1 band B. The four lines always sit in four different tag banks.
  logic                                  c2_valid;
  tail_t                                 c2_beat;
  logic                                  c2_use1;
  logic  [       1:0][ROW_W+PITCH_W-1:0] c2_row_offset;
  logic  [ADDR_W-1:0]                    c2_base;
  logic  [       3:0]                    c2_need;
  logic  [       3:0][      TBANK_W-1:0] c2_tbank;
  logic  [       3:0][        SET_W-1:0] c2_set;
  logic  [       3:0][        TAG_W-1:0] c2_tag;

  logic  [       3:0]                    need_in;
  logic  [       3:0][      TBANK_W-1:0] tbank_in;
  logic  [       3:0][        SET_W-1:0] set_in;
  logic  [       3:0][        TAG_W-1:0] tag_in;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      logic [ ROW_W-1:0] row;
      logic [BAND_W-1:0] band;
      logic [ SET_W-1:0] fold;
      tag_t              tag;
      row = c1_row[l/2];
      band = c1_beat.x.band + BAND_W'(l % 2);
      fold = row[2+:SET_W] ^ band[1+:SET_W] ^ SET_W'(c1_slot)
           ^ {c1_beat.x.chroma, {(SET_W - 1) {1'b0}}};
      tag.slot = c1_slot;
      tag.chroma = c1_beat.x.chroma;
      tag.row = row;
      tag.band = band;
      need_in[l] = (l % 2 == 0 || c1_beat.x.need_b) && (l < 2 || c1_use1);
      tbank_in[l] = {row[1:0], band[0]};
      set_in[l] = fold;
      tag_in[l] = tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) c2_valid <= 1'b0;
    else if (en) c2_valid <= c1_valid;
  end

  always_ff @(posedge clk) begin
    if (en && c1_valid) begin
      c2_beat          <= c1_beat;
      c2_use1          <= c1_use1;
      c2_row_offset[0] <= c1_row[0] * pitch;
      c2_row_offset[1] <= c1_row[1] * pitch;
      c2_base          <= c1_beat.x.chroma ? dpb[c1_slot].chroma_base : dpb[c1_slot].luma_base;
      c2_need          <= need_in;
      c2_tbank         <= tbank_in;
      c2_set           <= set_in;
      c2_tag           <= tag_in;
    end
  end

  // ==========================================================================
  // C3: line addresses, tag read
  // ==========================================================================
  logic                         c3_valid;
  tail_t                        c3_beat;
  logic                         c3_use1;
  logic  [1:0][LINE_ADDR_W-1:0] c3_addr;
  logic  [3:0]                  c3_need;
  logic  [3:0][    TBANK_W-1:0] c3_tbank;
  logic  [3:0][      SET_W-1:0] c3_set;
  logic  [3:0][      TAG_W-1:0] c3_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) c3_valid <= 1'b0;
    else if (en) c3_valid <= c2_valid;
  end

  always_ff @(posedge clk) begin
    if (en && c2_valid) begin
      c3_beat <= c2_beat;
      c3_use1 <= c2_use1;
      for (int r = 0; r < 2; r++) begin
        c3_addr[r] <= c2_base + ADDR_W'(c2_row_offset[r]) + ADDR_W'({c2_beat.x.band, 6'd0});
      end
      c3_need  <= c2_need;
      c3_tbank <= c2_tbank;
      c3_set   <= c2_set;
      c3_tag   <= c2_tag;
    end
  end

  // Tag RAM, one set of four ways a word, one RAM per tag bank
  logic      [TAG_BANKS-1:0]            tag_rd_en;
  logic      [TAG_BANKS-1:0][SET_W-1:0] tag_rd_set;
  set_word_t [TAG_BANKS-1:0]            tag_rd_word;
  logic      [TAG_BANKS-1:0]            tag_wr_en;
  logic      [TAG_BANKS-1:0][SET_W-1:0] tag_wr_set;
  set_word_t [TAG_BANKS-1:0]            tag_wr_word;

  always_comb begin
    tag_rd_en  = '0;
    tag_rd_set = '0;
    for (int l = 0; l < 4; l++) begin
      if (en && c3_valid && c3_need[l]) begin
        tag_rd_en[c3_tbank[l]]  = 1'b1;
        tag_rd_set[c3_tbank[l]] = c3_set[l];
      end
    end
  end

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_tag_ram
    ids_ram_1r1w #(
        .WIDTH(WAYS * TAG_W),
        .DEPTH(SETS)
    ) u_tag_ram (
        .clk    (clk),
        .wr_en  (tag_wr_en[b]),
        .wr_addr(tag_wr_set[b]),
        .wr_data(tag_wr_word[b]),
        .rd_en  (tag_rd_en[b]),
        .rd_addr(tag_rd_set[b]),
        .rd_data(tag_rd_word[b])
    );
  end

  // ==========================================================================
  // T1: hit detection, allocation and lock
  // ==========================================================================
  logic                                       t1_valid;
  tail_t                                      t1_beat;
  logic                                       t1_use1;
  logic      [          1:0][LINE_ADDR_W-1:0] t1_addr;
  logic      [          3:0]                  t1_need;
  logic      [          3:0][    TBANK_W-1:0] t1_tbank;
  logic      [          3:0][      SET_W-1:0] t1_set;
  logic      [          3:0][      TAG_W-1:0] t1_tag;
  logic      [          3:0]                  t1_alloc_done;
  logic      [          3:0][      WAY_W-1:0] t1_alloc_way;

  // Writes of the cycle in which the next beat read its sets
  logic      [TAG_BANKS-1:0]                  fwd_valid;
  logic      [TAG_BANKS-1:0][      SET_W-1:0] fwd_set;
  set_word_t [TAG_BANKS-1:0]                  fwd_word;

  set_word_t [          3:0]                  word;
  logic      [          3:0]                  hit;
  logic      [          3:0][      WAY_W-1:0] hit_way;
  logic      [          3:0]                  resolved;
  logic      [          3:0][      WAY_W-1:0] way;
  logic      [          3:0]                  victim_ok;
  logic      [          3:0][      WAY_W-1:0] victim;
  logic      [          3:0]                  open_miss;
  logic      [          1:0]                  cand;
  logic                                       cand_any;
  logic                                       cand_pair;
  logic                                       do_alloc;
  logic      [          3:0]                  alloc_line;
  logic                                       lock_full;
  logic                                       finish;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      word[l] = (fwd_valid[t1_tbank[l]] && fwd_set[t1_tbank[l]] == t1_set[l])
              ? fwd_word[t1_tbank[l]] : tag_rd_word[t1_tbank[l]];
      hit[l] = 1'b0;
      hit_way[l] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (line_valid[t1_tbank[l]][t1_set[l]][w] && word[l][w] == t1_tag[l]) begin
          hit[l]     = 1'b1;
          hit_way[l] = WAY_W'(w);
        end
      end
      resolved[l]  = !t1_need[l] || hit[l] || t1_alloc_done[l];
      way[l]       = t1_alloc_done[l] ? t1_alloc_way[l] : hit_way[l];
      open_miss[l] = !resolved[l];
    end
  end

  // Victim: an unlocked way, invalid ones first, else from the rotation
  always_comb begin
    for (int l = 0; l < 4; l++) begin
      logic [WAY_W-1:0] start;
      logic             found_invalid;
      victim_ok[l]  = 1'b0;
      victim[l]     = '0;
      found_invalid = 1'b0;
      start         = next_victim[t1_tbank[l]][t1_set[l]];
      for (int i = WAYS - 1; i >= 0; i--) begin
        logic [WAY_W-1:0] w;
        w = start + WAY_W'(i);
        if (line_lock[t1_tbank[l]][t1_set[l]][w] == '0) begin
          victim_ok[l] = 1'b1;
          victim[l]    = w;
        end
      end
      for (int i = WAYS - 1; i >= 0; i--) begin
        if (line_lock[t1_tbank[l]][t1_set[l]][i] == '0
            && !line_valid[t1_tbank[l]][t1_set[l]][i]) begin
          found_invalid = 1'b1;
          victim[l]     = WAY_W'(i);
        end
      end
      if (found_invalid) victim_ok[l] = 1'b1;
    end
  end

  // One fill a cycle; both lines of a row in one 128-byte burst when aligned
  always_comb begin
    cand     = 2'd3;
    cand_any = 1'b0;
    for (int l = 3; l >= 0; l--) begin
      if (open_miss[l]) begin
        cand     = 2'(l);
        cand_any = 1'b1;
      end
    end
    cand_pair = cand_any && !cand[0] && open_miss[cand+1] && !t1_addr[cand[1]][6];
    do_alloc  = t1_valid && cand_any && miss_free && victim_ok[cand]
              && (!cand_pair || victim_ok[cand+1]);
    alloc_line = '0;
    if (do_alloc) begin
      alloc_line[cand] = 1'b1;
      if (cand_pair) alloc_line[cand+1] = 1'b1;
    end
  end

  assign alloc_valid    = do_alloc;
  assign alloc_pair     = cand_pair;
  assign alloc_addr     = cand[0] ? t1_addr[cand[1]] + LINE_ADDR_W'(64) : t1_addr[cand[1]];
  assign alloc_tbank[0] = t1_tbank[cand];
  assign alloc_tbank[1] = t1_tbank[{cand[1], 1'b1}];
  assign alloc_loc[0]   = {t1_set[cand], victim[cand]};
  assign alloc_loc[1]   = {t1_set[{cand[1], 1'b1}], victim[{cand[1], 1'b1}]};

  always_comb begin
    tag_wr_en   = '0;
    tag_wr_set  = '0;
    tag_wr_word = '0;
    for (int l = 0; l < 4; l++) begin
      if (alloc_line[l]) begin
        tag_wr_en[t1_tbank[l]]              = 1'b1;
        tag_wr_set[t1_tbank[l]]             = t1_set[l];
        tag_wr_word[t1_tbank[l]]            = word[l];
        tag_wr_word[t1_tbank[l]][victim[l]] = t1_tag[l];
      end
    end
  end

  // A line counts one lock per beat; saturation holds the beat back. The
  // check looks at every way of the set so that it need not wait for the
  // tag compare.
  always_comb begin
    lock_full = 1'b0;
    for (int l = 0; l < 4; l++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (t1_need[l] && line_lock[t1_tbank[l]][t1_set[l]][w] == LOCK_MAX) lock_full = 1'b1;
      end
    end
  end

  assign finish = t1_valid && (resolved == 4'b1111) && !lock_full && queue_ready;
  assign en     = !t1_valid || finish;

  always_ff @(posedge clk) begin
    if (!rst_n) t1_valid <= 1'b0;
    else if (en) t1_valid <= c3_valid;
  end

  always_ff @(posedge clk) begin
    if (en && c3_valid) begin
      t1_beat  <= c3_beat;
      t1_use1  <= c3_use1;
      t1_addr  <= c3_addr;
      t1_need  <= c3_need;
      t1_tbank <= c3_tbank;
      t1_set   <= c3_set;
      t1_tag   <= c3_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_alloc_done <= '0;
    end else if (en) begin
      t1_alloc_done <= '0;
    end else begin
      t1_alloc_done <= t1_alloc_done | alloc_line;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < 4; l++) begin
      if (alloc_line[l]) t1_alloc_way[l] <= victim[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid <= '0;
    end else if (en) begin
      fwd_valid <= tag_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      fwd_set  <= tag_wr_set;
      fwd_word <= tag_wr_word;
    end
  end

  // ==========================================================================
  // Data queue entry
  // ==========================================================================
  assign queue_push = finish;
  assign queue_entry = {
    t1_beat.two,
    t1_use1,
    t1_beat.last,
    t1_beat.x,
    t1_tbank[0][2:1],
    t1_set[0],
    way[0],
    t1_set[1],
    way[1],
    t1_tbank[2][2:1],
    t1_set[2],
    way[2],
    t1_set[3],
    way[3]
  };

  // ==========================================================================
  // Line state updates
  // ==========================================================================
  logic [TAG_BANKS-1:0]            lock_inc;
  logic [TAG_BANKS-1:0][LOC_W-1:0] lock_inc_loc;
  logic [TAG_BANKS-1:0]            lock_dec;
  logic [TAG_BANKS-1:0][LOC_W-1:0] lock_dec_loc;

  always_comb begin
    lock_inc     = '0;
    lock_inc_loc = '0;
    lock_dec     = '0;
    lock_dec_loc = '0;
    for (int l = 0; l < 4; l++) begin
      if (finish && t1_need[l]) begin
        lock_inc[t1_tbank[l]]     = 1'b1;
        lock_inc_loc[t1_tbank[l]] = {t1_set[l], way[l]};
      end
      if (unlock[l]) begin
        lock_dec[unlock_tbank[l]]     = 1'b1;
        lock_dec_loc[unlock_tbank[l]] = unlock_loc[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid   <= '0;
      line_present <= '0;
      line_lock    <= '0;
      next_victim  <= '0;
    end else begin
      for (int b = 0; b < TAG_BANKS; b++) begin
        for (int s = 0; s < SETS; s++) begin
          for (int w = 0; w < WAYS; w++) begin
            logic inc;
            logic dec;
            inc = lock_inc[b] && lock_inc_loc[b] == LOC_W'({s[SET_W-1:0], w[WAY_W-1:0]});
            dec = lock_dec[b] && lock_dec_loc[b] == LOC_W'({s[SET_W-1:0], w[WAY_W-1:0]});
            line_lock[b][s][w] <= line_lock[b][s][w] + LOCK_W'(inc) - LOCK_W'(dec);
            if (present_set && present_tbank == TBANK_W'(b)
                && present_loc == LOC_W'({s[SET_W-1:0], w[WAY_W-1:0]})) begin
              line_present[b][s][w] <= 1'b1;
            end
          end
        end
      end

      for (int l = 0; l < 4; l++) begin
        if (alloc_line[l]) begin
          line_valid[t1_tbank[l]][t1_set[l]][victim[l]]   <= 1'b1;
          line_present[t1_tbank[l]][t1_set[l]][victim[l]] <= 1'b0;
          next_victim[t1_tbank[l]][t1_set[l]]             <= victim[l] + 1'b1;
        end
      end

      // Buffers are reused across pictures, so no line survives a start
      if (pic_start) line_valid <= '0;
    end
  end

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      query_present[q] = line_present[query_tbank[q]][query_loc[q][LOC_W-1:WAY_W]][query_loc[q][WAY_W-1:0]];
    end
  end

  assign idle = !c1_valid && !c2_valid && !c3_valid && !t1_valid;

endmodule
