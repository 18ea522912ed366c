// ============================================================================
// ids_ram_1r1w.sv : one-read one-write RAM wrapper, registered read
// ============================================================================

// Behavioural model. A read of the address written in the same cycle returns
// the old data. With IDS_ASAP7_MACROS defined, as the ASAP7 synthesis flow
// does, an array of 4,096 bits or more is built from tiles of the fakeregfile
// macro of least floorplan cost (syn/ids_ram_macros.v), and smaller ones stay
// in flops.
module ids_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef IDS_ASAP7_MACROS

  // --------------------------------------------------------------------------
  // Macro shapes and tile choice
  // --------------------------------------------------------------------------
  // The flow refuses flop memories over 4,096 bits. Arrays of exactly 4,096
  // bits, such as the small build's cache banks, take three 32x46 tiles in a
  // fraction of the flop area.
  localparam int unsigned MACRO_BITS_MIN = 4096;
  localparam int MACROS = 3;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{32, 64, 128};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{46, 64, 64};
  // Floorplan cost of one tile in 0.001 um2: LEF outline grown by the 2 um
  // macro placement halo, which makes many small tiles costlier than the
  // liberty area alone suggests.
  localparam longint unsigned MACRO_COST[MACROS] = '{209664, 395520, 464736};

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

  if (WIDTH * DEPTH >= MACRO_BITS_MIN) begin : g_macro

    // ------------------------------------------------------------------------
    // Address split
    // ------------------------------------------------------------------------
    logic [    TILE_ADDR_W-1:0]                      tile_wr_addr;
    logic [    TILE_ADDR_W-1:0]                      tile_rd_addr;
    logic [          ROW_W-1:0]                      wr_row;
    logic [          ROW_W-1:0]                      rd_row;
    logic [          ROW_W-1:0]                      rd_row_q;
    logic [COLS*TILE_WIDTH-1:0]                      tile_wr_data;
    // Padding bits of the last column are never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [           ROWS-1:0][COLS*TILE_WIDTH-1:0] row_rd_data;
    /* verilator lint_on UNUSEDSIGNAL */

    if (ADDR_W > TILE_ADDR_W) begin : g_rows
      assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
      assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
      assign wr_row       = ROW_W'(wr_addr[ADDR_W-1:TILE_ADDR_W]);
      assign rd_row       = ROW_W'(rd_addr[ADDR_W-1:TILE_ADDR_W]);
    end else begin : g_one_row
      assign tile_wr_addr = TILE_ADDR_W'(wr_addr);
      assign tile_rd_addr = TILE_ADDR_W'(rd_addr);
      assign wr_row       = '0;
      assign rd_row       = '0;
    end

    assign tile_wr_data = (COLS * TILE_WIDTH)'(wr_data);

    // ------------------------------------------------------------------------
    // Tiles
    // ------------------------------------------------------------------------
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en && (wr_row == ROW_W'(row));
      assign row_rd_en = rd_en && (rd_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        logic [TILE_WIDTH-1:0] wr_word;
        logic [TILE_WIDTH-1:0] rd_word;

        assign wr_word = tile_wr_data[col*TILE_WIDTH+:TILE_WIDTH];
        assign row_rd_data[row][col*TILE_WIDTH+:TILE_WIDTH] = rd_word;

        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(rd_word),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_word),
              .wmask_in ('1)
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(rd_word),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_word),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(rd_word),
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (wr_word),
              .wmask_in ('1)
          );
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read row select
    // ------------------------------------------------------------------------
    // Unselected rows keep their read data, so the row register only moves
    // with a read and rd_data holds between reads as in the model.
    always_ff @(posedge clk) begin
      if (rd_en) rd_row_q <= rd_row;
    end

    assign rd_data = row_rd_data[rd_row_q][WIDTH-1:0];

  end else begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) mem[wr_addr] <= wr_data;
    end

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
    end

  end

`else

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= wr_data;
  end

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= mem[rd_addr];
  end

`endif

endmodule
