// ============================================================================
// ids_ram_1rw.sv : single-port RAM wrapper, registered read
// ============================================================================

// Behavioural model. No write mask, as the macros. With IDS_ASAP7_MACROS
// defined, as the ASAP7 synthesis flow does, an array over 4,096 bits is built
// from tiles of the fakeram macro of least floorplan cost (syn/ids_ram_macros.v),
// and smaller ones stay in flops.
module ids_ram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef IDS_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // Macro shapes and tile choice
  // --------------------------------------------------------------------------
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int MACROS = 15;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{
      32,
      64,
      64,
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      256,
      256,
      512,
      2048
  };
  localparam int unsigned MACRO_WIDTH[MACROS] = '{
      46,
      20,
      22,
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      64,
      128,
      256,
      8,
      39
  };
  // Floorplan cost of one tile in 0.001 um2: LEF outline grown by the 2 um
  // macro placement halo, which makes many small tiles costlier than the
  // liberty area alone suggests.
  localparam longint unsigned MACRO_COST[MACROS] = '{
      153216,
      141664,
      150328,
      144552,
      171100,
      186300,
      1892300,
      530432,
      568560,
      594780,
      953120,
      1823360,
      3278000,
      376280,
      4150698
  };

  function automatic int best_macro();
    longint unsigned best_cost = '1;
    int unsigned     best_tiles = '1;
    int              best = 0;
    for (int i = 0; i < MACROS; i++) begin
      int unsigned     tiles;
      longint unsigned cost;
      tiles = ((DEPTH + MACRO_DEPTH[i] - 1) / MACRO_DEPTH[i]) *
          ((WIDTH + MACRO_WIDTH[i] - 1) / MACRO_WIDTH[i]);
      cost = longint'(tiles) * MACRO_COST[i];
      if (cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best_cost  = cost;
        best_tiles = tiles;
        best       = i;
      end
    end
    return best;
  endfunction

  localparam int MACRO = best_macro();
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH * DEPTH > FLOP_BITS_MAX) begin : g_macro

    // ------------------------------------------------------------------------
    // Address split
    // ------------------------------------------------------------------------
    logic [    TILE_ADDR_W-1:0]                      tile_addr;
    logic [          ROW_W-1:0]                      row_sel;
    logic [          ROW_W-1:0]                      rd_row_q;
    logic [COLS*TILE_WIDTH-1:0]                      tile_wr_data;
    // Padding bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [           ROWS-1:0][COLS*TILE_WIDTH-1:0] row_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign tile_addr = addr[TILE_ADDR_W-1:0];
      assign row_sel   = ROW_W'(addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_addr = TILE_ADDR_W'(addr);
      assign row_sel   = '0;
    end

    assign tile_wr_data = (COLS * TILE_WIDTH)'(wr_data);

    // ------------------------------------------------------------------------
    // Tiles
    // ------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = en && (row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] wr_word;
        logic [TILE_WIDTH-1:0] rd_word;

        assign wr_word = tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH] = rd_word;

        if (MACRO == 0) begin : g_r_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 1) begin : g_r_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 2) begin : g_r_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 3) begin : g_r7_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 4) begin : g_r7_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 5) begin : g_r7_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 6) begin : g_r7_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 7) begin : g_r7_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 8) begin : g_r7_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 9) begin : g_r7_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 10) begin : g_r_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 11) begin : g_r_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 12) begin : g_r7_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else if (MACRO == 13) begin : g_r_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end else begin : g_r7_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (wr_en),
              .addr_in(tile_addr),
              .wd_in  (wr_word),
              .rd_out (rd_word)
          );
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read row select
    // ------------------------------------------------------------------------
    // The macros keep their read data through writes and idle cycles, so the
    // row register only moves with a read and rd_data holds as in the model.
    always_ff @(posedge clk) begin
      if (en && !wr_en) rd_row_q <= row_sel;
    end

    assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (wr_en) mem[addr] <= wr_data;
        else rd_data <= mem[addr];
      end
    end

  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (wr_en) mem[addr] <= wr_data;
      else rd_data <= mem[addr];
    end
  end

`endif

endmodule
