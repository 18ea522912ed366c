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
    input  logic [        3:0]              query_need,
    input  logic [        3:0][TBANK_W-1:0] query_tbank,
    input  logic [        3:0][  LOC_W-1:0] query_loc,
    output logic [        3:0]              query_present,
    input  logic [        3:0]              unlock,
    input  logic [        3:0][TBANK_W-1:0] unlock_tbank,
    input  logic [        3:0][  LOC_W-1:0] unlock_loc,
    output logic                            idle
);

  localparam int unsigned LINE_ADDR_W = ADDR_W;
  typedef struct packed {
    logic    two;
    logic    last;
    xplace_t x;
  } tail_t;

  logic                           en;

  // ==========================================================================
  // C1: row clamping
  // ==========================================================================
  logic                           c1_valid;
  logic   [SLOT_W-1:0]            c1_slot;
  tail_t                          c1_beat;
  logic   [       1:0][ROW_W-1:0] c1_row;
  logic                           c1_use1;

  logic   [ ROW_W-1:0]            row_max;
  coord_t [       1:0]            y_in;
  logic   [       1:0][ROW_W-1:0] row_in;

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

  // Every needed line of a beat names its own tag bank, so each bank gets
  // at most one read
  logic [TAG_BANKS-1:0]            read_en;
  logic [TAG_BANKS-1:0][SET_W-1:0] read_set;

  always_comb begin
    read_en  = '0;
    read_set = '0;
    for (int l = 3; l >= 0; l--) begin
      if (en && c3_valid && c3_need[l]) begin
        read_en[c3_tbank[l]]  = 1'b1;
        read_set[c3_tbank[l]] = c3_set[l];
      end
    end
  end

  // ==========================================================================
  // Tag banks
  // ==========================================================================
  logic [TAG_BANKS-1:0]            look_valid;
  logic [TAG_BANKS-1:0][      1:0] look_line;
  logic [TAG_BANKS-1:0][SET_W-1:0] look_set;
  logic [TAG_BANKS-1:0][TAG_W-1:0] look_tag;
  logic [TAG_BANKS-1:0]            look_hit;
  logic [TAG_BANKS-1:0][WAY_W-1:0] look_hit_way;
  logic [TAG_BANKS-1:0]            bank_victim_ok;
  logic [TAG_BANKS-1:0][WAY_W-1:0] bank_victim;
  logic [TAG_BANKS-1:0]            bank_full;
  logic [TAG_BANKS-1:0]            bank_alloc;
  logic [TAG_BANKS-1:0]            lock_inc;
  logic [TAG_BANKS-1:0][WAY_W-1:0] lock_inc_way;
  logic [TAG_BANKS-1:0]            lock_dec;
  logic [TAG_BANKS-1:0][LOC_W-1:0] lock_dec_loc;
  logic [TAG_BANKS-1:0]            bank_present_set;
  logic [TAG_BANKS-1:0][LOC_W-1:0] bank_query_loc;
  logic [TAG_BANKS-1:0]            bank_query_present;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank
    ids_ref_tag_bank #(
        .SMALL(SMALL)
    ) u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .pic_start    (pic_start),
        .read_en      (read_en[b]),
        .read_set     (read_set[b]),
        .look_valid   (look_valid[b]),
        .look_set     (look_set[b]),
        .look_tag     (look_tag[b]),
        .look_hit     (look_hit[b]),
        .look_hit_way (look_hit_way[b]),
        .victim_ok    (bank_victim_ok[b]),
        .victim       (bank_victim[b]),
        .lock_full    (bank_full[b]),
        .alloc        (bank_alloc[b]),
        .lock_inc     (lock_inc[b]),
        .lock_inc_way (lock_inc_way[b]),
        .lock_dec     (lock_dec[b]),
        .lock_dec_loc (lock_dec_loc[b]),
        .present_set  (bank_present_set[b]),
        .present_loc  (present_loc),
        .query_loc    (bank_query_loc[b]),
        .query_present(bank_query_present[b])
    );
  end

  // ==========================================================================
  // T1: hit detection, allocation and lock
  // ==========================================================================
  logic                         t1_valid;
  tail_t                        t1_beat;
  logic                         t1_use1;
  logic  [1:0][LINE_ADDR_W-1:0] t1_addr;
  logic  [3:0]                  t1_need;
  logic  [3:0][    TBANK_W-1:0] t1_tbank;
  logic  [3:0][      SET_W-1:0] t1_set;
  logic  [3:0][      TAG_W-1:0] t1_tag;
  logic  [3:0]                  t1_alloc_done;
  logic  [3:0][      WAY_W-1:0] t1_alloc_way;

  logic  [3:0]                  hit;
  logic  [3:0][      WAY_W-1:0] hit_way;
  logic  [3:0]                  resolved;
  logic  [3:0][      WAY_W-1:0] way;
  logic  [3:0]                  victim_ok;
  logic  [3:0][      WAY_W-1:0] victim;
  logic  [3:0]                  open_miss;
  logic  [1:0]                  cand;
  logic                         cand_any;
  logic                         cand_pair;
  logic                         do_alloc;
  logic  [3:0]                  alloc_line;
  logic                         lock_full;
  logic                         finish;

  // Bank ports of the beat. The four lines of a beat lie in four different
  // tag banks (row bits and band bit), so no two needed lines meet on a bank.
  always_comb begin
    look_valid = '0;
    look_line  = '0;
    look_set   = '0;
    look_tag   = '0;
    for (int l = 3; l >= 0; l--) begin
      if (t1_valid && t1_need[l]) begin
        look_valid[t1_tbank[l]] = 1'b1;
        look_line[t1_tbank[l]]  = 2'(l);
        look_set[t1_tbank[l]]   = t1_set[l];
        look_tag[t1_tbank[l]]   = t1_tag[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      hit[l]       = look_hit[t1_tbank[l]];
      hit_way[l]   = look_hit_way[t1_tbank[l]];
      victim_ok[l] = bank_victim_ok[t1_tbank[l]];
      victim[l]    = bank_victim[t1_tbank[l]];
      resolved[l]  = !t1_need[l] || hit[l] || t1_alloc_done[l];
      way[l]       = t1_alloc_done[l] ? t1_alloc_way[l] : hit_way[l];
      open_miss[l] = !resolved[l];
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

  // A line counts one lock per beat; saturation holds the beat back
  assign lock_full      = bank_full != '0;

  assign finish         = t1_valid && (resolved == 4'b1111) && !lock_full && queue_ready;
  assign en             = !t1_valid || finish;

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
  // Bank updates
  // ==========================================================================
  // A release names the lines of one entry and a fill one line, so neither
  // meets another of its kind on a bank. A lock and a release of one line in
  // one cycle cancel inside the bank.
  always_comb begin
    bank_alloc       = '0;
    lock_dec         = '0;
    lock_dec_loc     = '0;
    bank_present_set = '0;
    bank_query_loc   = '0;
    for (int l = 3; l >= 0; l--) begin
      if (alloc_line[l]) bank_alloc[t1_tbank[l]] = 1'b1;
      if (unlock[l]) begin
        lock_dec[unlock_tbank[l]]     = 1'b1;
        lock_dec_loc[unlock_tbank[l]] = unlock_loc[l];
      end
      if (query_need[l]) bank_query_loc[query_tbank[l]] = query_loc[l];
    end
    if (present_set) bank_present_set[present_tbank] = 1'b1;
  end

  always_comb begin
    for (int b = 0; b < TAG_BANKS; b++) begin
      lock_inc[b]     = finish && look_valid[b];
      lock_inc_way[b] = way[look_line[b]];
    end
  end

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      query_present[q] = bank_query_present[query_tbank[q]];
    end
  end

  assign idle = !c1_valid && !c2_valid && !c3_valid && !t1_valid;

endmodule
