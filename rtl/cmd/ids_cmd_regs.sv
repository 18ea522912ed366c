// ============================================================================
// ids_cmd_regs.sv : APB4 completer, registers, queue pointers, counters
// ============================================================================

module ids_cmd_regs
  import ids_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // Control
    output logic                   enable,
    output logic                   soft_reset_req,
    output logic [     ADDR_W-1:0] queue_base,
    output logic [QUEUE_PTR_W-1:0] queue_tail,
    output logic [QUEUE_PTR_W-1:0] queue_head,
    output logic                   desc_halt,
    output logic                   irq,

    // Events
    input logic                        busy,
    input logic                        soft_reset_active,
    input logic                        soft_reset_done,
    input logic                        pic_done,
    input logic                        pic_error,
    input logic [    MB_ADDR_W:0]      pic_mbs,
    input logic                        desc_fail,
    input logic [QUEUE_PTR_W-1:0]      desc_fail_head,
    input logic                        desc_fail_read,
    input logic                        desc_fail_align,
    input logic [    NUM_ERR-1:0][3:0] err_inc
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [APB_ADDR_W-1:2] REG_ID = 10'h000;
  localparam logic [APB_ADDR_W-1:2] REG_BUILD = 10'h001;
  localparam logic [APB_ADDR_W-1:2] REG_CTRL = 10'h002;
  localparam logic [APB_ADDR_W-1:2] REG_STATUS = 10'h003;
  localparam logic [APB_ADDR_W-1:2] REG_QUEUE_BASE_LO = 10'h004;
  localparam logic [APB_ADDR_W-1:2] REG_QUEUE_BASE_HI = 10'h005;
  localparam logic [APB_ADDR_W-1:2] REG_QUEUE_TAIL = 10'h006;
  localparam logic [APB_ADDR_W-1:2] REG_QUEUE_HEAD = 10'h007;
  localparam logic [APB_ADDR_W-1:2] REG_IRQ_STATUS = 10'h008;
  localparam logic [APB_ADDR_W-1:2] REG_IRQ_ENABLE = 10'h009;
  localparam logic [APB_ADDR_W-1:2] REG_DESC_ERROR = 10'h00A;
  localparam logic [APB_ADDR_W-1:2] REG_BUSY_CYCLES = 10'h00C;
  localparam logic [APB_ADDR_W-1:2] REG_MB_COUNT = 10'h00D;
  localparam logic [APB_ADDR_W-1:2] REG_PIC_COUNT = 10'h00E;
  localparam logic [APB_ADDR_W-1:2] REG_ERR_COUNT0 = 10'h010;

  localparam logic [31:0] ID_VALUE = 32'h4944_5301;
  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned IRQ_PIC_DONE = 0;
  localparam int unsigned IRQ_PIC_ERROR = 1;
  localparam int unsigned IRQ_DESC_ERROR = 2;
  localparam int unsigned IRQ_SOFT_RESET_DONE = 3;
  localparam logic [QUEUE_PTR_W-1:0] QUEUE_DEPTH_P = QUEUE_PTR_W'(QUEUE_DEPTH);

  function automatic logic [31:0] build_value();
    logic [31:0] value;
    value        = '0;
    value[0]     = SMALL;
    value[12:4]  = 9'(max_width_mbs(SMALL));
    value[21:16] = 6'(cache_bytes(SMALL) / 1024);
    value[23:22] = 2'(cabac_bins(SMALL));
    value[29:24] = 6'(max_reads(SMALL));
    return value;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  logic                         ctrl_enable;
  logic [     ADDR_W-1:6]       base;
  logic [QUEUE_PTR_W-1:0]       tail;
  logic [QUEUE_PTR_W-1:0]       head;
  logic [   IRQ_BITS-1:0]       irq_status;
  logic [   IRQ_BITS-1:0]       irq_enable;
  logic                         derr_valid;
  logic [QUEUE_PTR_W-1:0]       derr_head;
  logic                         derr_read;
  logic                         derr_align;
  logic [           31:0]       busy_cycles;
  logic [           31:0]       mb_count;
  logic [           31:0]       pic_count;
  logic [    NUM_ERR-1:0][31:0] err_count;

  // ==========================================================================
  // APB phases
  // ==========================================================================
  // Read data and the write decision are taken in the setup phase, so
  // PRDATA and PSLVERR come from registers with no wait state.
  logic                         setup;
  logic                         access;
  logic                         write_ok;
  logic                         write_en;
  logic [ APB_ADDR_W-1:2]       word;
  logic                         mapped;
  logic                         refused;
  logic [           31:0]       read_value;
  logic [QUEUE_PTR_W-1:0]       occupancy;
  logic [QUEUE_PTR_W-1:0]       new_tail;
  logic [QUEUE_PTR_W-1:0]       new_occupancy;
  logic                         any_strobe;

  assign setup         = psel && !pready;
  assign access        = psel && penable && pready;
  assign word          = paddr[APB_ADDR_W-1:2];
  assign occupancy     = tail - head;
  assign new_tail      = pwdata[QUEUE_PTR_W-1:0];
  assign new_occupancy = new_tail - head;
  assign any_strobe    = |pstrb;
  assign write_en      = access && pwrite && write_ok;

  always_comb begin
    mapped = 1'b1;
    unique case (word)
      REG_ID, REG_BUILD, REG_CTRL, REG_STATUS, REG_QUEUE_BASE_LO, REG_QUEUE_BASE_HI,
      REG_QUEUE_TAIL, REG_QUEUE_HEAD, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_DESC_ERROR,
      REG_BUSY_CYCLES, REG_MB_COUNT, REG_PIC_COUNT:
      mapped = 1'b1;
      default:
      mapped = (word >= REG_ERR_COUNT0) && (word < REG_ERR_COUNT0 + (APB_ADDR_W - 2)'(NUM_ERR));
    endcase
  end

  always_comb begin
    refused = 1'b0;
    if (pwrite && any_strobe) begin
      unique case (word)
        REG_QUEUE_BASE_LO, REG_QUEUE_BASE_HI:
        refused = (occupancy != '0) || busy || soft_reset_active;
        REG_QUEUE_TAIL:
        refused = pstrb[0] && ((new_occupancy > QUEUE_DEPTH_P) || (new_occupancy < occupancy) ||
                               soft_reset_active);
        default: refused = 1'b0;
      endcase
    end
  end

  always_comb begin
    read_value = '0;
    unique case (word)
      REG_ID:            read_value = ID_VALUE;
      REG_BUILD:         read_value = build_value();
      REG_CTRL:          read_value[0] = ctrl_enable;
      REG_STATUS: begin
        read_value[0]    = busy;
        read_value[1]    = soft_reset_active;
        read_value[2]    = (occupancy == QUEUE_DEPTH_P);
        read_value[3]    = (occupancy == '0);
        read_value[4]    = derr_valid;
        read_value[10:8] = occupancy;
      end
      REG_QUEUE_BASE_LO: read_value[31:6] = base[31:6];
      REG_QUEUE_BASE_HI: read_value[7:0] = base[ADDR_W-1:32];
      REG_QUEUE_TAIL:    read_value[QUEUE_PTR_W-1:0] = tail;
      REG_QUEUE_HEAD:    read_value[QUEUE_PTR_W-1:0] = head;
      REG_IRQ_STATUS:    read_value[IRQ_BITS-1:0] = irq_status;
      REG_IRQ_ENABLE:    read_value[IRQ_BITS-1:0] = irq_enable;
      REG_DESC_ERROR: begin
        read_value[QUEUE_PTR_W-1:0] = derr_head;
        read_value[8]               = derr_read;
        read_value[9]               = derr_align;
        read_value[31]              = derr_valid;
      end
      REG_BUSY_CYCLES:   read_value = busy_cycles;
      REG_MB_COUNT:      read_value = mb_count;
      REG_PIC_COUNT:     read_value = pic_count;
      default: begin
        for (int c = 0; c < NUM_ERR; c++) begin
          if (word == REG_ERR_COUNT0 + (APB_ADDR_W - 2)'(c)) read_value = err_count[c];
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready   <= 1'b0;
      pslverr  <= 1'b0;
      prdata   <= '0;
      write_ok <= 1'b0;
    end else begin
      pready  <= setup;
      pslverr <= setup && (!mapped || refused);
      if (setup) begin
        prdata   <= (mapped && !pwrite) ? read_value : '0;
        write_ok <= mapped && !refused;
      end
    end
  end

  // ==========================================================================
  // Byte-strobed register writes
  // ==========================================================================
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strobe[b] ? data[8*b+:8] : old_value[8*b+:8];
    return value;
  endfunction

  logic               wr_ctrl;
  logic               wr_base_lo;
  logic               wr_base_hi;
  logic               wr_tail;
  logic               wr_irq_status;
  logic               wr_irq_enable;
  logic               clr_desc_error;
  logic               clr_busy_cycles;
  logic               clr_mb_count;
  logic               clr_pic_count;
  logic [NUM_ERR-1:0] clr_err;

  assign wr_ctrl         = write_en && (word == REG_CTRL) && pstrb[0];
  assign wr_base_lo      = write_en && (word == REG_QUEUE_BASE_LO);
  assign wr_base_hi      = write_en && (word == REG_QUEUE_BASE_HI) && pstrb[0];
  assign wr_tail         = write_en && (word == REG_QUEUE_TAIL) && pstrb[0];
  assign wr_irq_status   = write_en && (word == REG_IRQ_STATUS) && pstrb[0];
  assign wr_irq_enable   = write_en && (word == REG_IRQ_ENABLE) && pstrb[0];
  assign clr_desc_error  = write_en && (word == REG_DESC_ERROR) && any_strobe;
  assign clr_busy_cycles = write_en && (word == REG_BUSY_CYCLES) && any_strobe;
  assign clr_mb_count    = write_en && (word == REG_MB_COUNT) && any_strobe;
  assign clr_pic_count   = write_en && (word == REG_PIC_COUNT) && any_strobe;

  always_comb begin
    for (int c = 0; c < NUM_ERR; c++) begin
      clr_err[c] = write_en && (word == REG_ERR_COUNT0 + (APB_ADDR_W - 2)'(c)) && any_strobe;
    end
  end

  // ==========================================================================
  // Control, queue and interrupt state
  // ==========================================================================
  logic [        31:0] base_lo_merged;
  logic [IRQ_BITS-1:0] irq_set;

  assign base_lo_merged = merge({base[31:6], 6'b0}, pwdata, pstrb);

  always_comb begin
    irq_set                      = '0;
    irq_set[IRQ_PIC_DONE]        = pic_done;
    irq_set[IRQ_PIC_ERROR]       = pic_done && pic_error;
    irq_set[IRQ_DESC_ERROR]      = desc_fail;
    irq_set[IRQ_SOFT_RESET_DONE] = soft_reset_done;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable    <= 1'b0;
      soft_reset_req <= 1'b0;
      base           <= '0;
      tail           <= '0;
      head           <= '0;
      irq_status     <= '0;
      irq_enable     <= '0;
      irq            <= 1'b0;
      derr_valid     <= 1'b0;
      derr_head      <= '0;
      derr_read      <= 1'b0;
      derr_align     <= 1'b0;
    end else begin
      soft_reset_req <= wr_ctrl && pwdata[1] && !soft_reset_active;

      if (wr_ctrl) ctrl_enable <= pwdata[0];
      if (wr_base_lo) base[31:6] <= base_lo_merged[31:6];
      if (wr_base_hi) base[ADDR_W-1:32] <= pwdata[ADDR_W-33:0];
      if (wr_irq_enable) irq_enable <= pwdata[IRQ_BITS-1:0];

      // Queue pointers
      if (soft_reset_done) begin
        tail <= '0;
        head <= '0;
      end else begin
        if (wr_tail) tail <= new_tail;
        if (pic_done) head <= head + 1'b1;
      end

      // Interrupt causes, an event wins over a clear
      irq_status <= (wr_irq_status ? (irq_status & ~pwdata[IRQ_BITS-1:0]) : irq_status) | irq_set;
      irq        <= |(irq_status & irq_enable);

      // Descriptor error record
      if (soft_reset_done || clr_desc_error) begin
        derr_valid <= 1'b0;
        derr_head  <= '0;
        derr_read  <= 1'b0;
        derr_align <= 1'b0;
      end else if (desc_fail) begin
        derr_valid <= 1'b1;
        derr_head  <= desc_fail_head;
        derr_read  <= desc_fail_read;
        derr_align <= desc_fail_align;
      end
    end
  end

  assign enable = ctrl_enable;

  // Byte lane bits and the low base bits have no storage.
  logic unused;
  assign unused = ^{paddr[1:0], base_lo_merged[5:0]};

  assign queue_base = {base, 6'b0};
  assign queue_tail = tail;
  assign queue_head = head;
  assign desc_halt = derr_valid;

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Increments are registered first so that the 32-bit adders start from flops.
  function automatic logic [31:0] sat_add(input logic [31:0] count, input logic [31:0] inc);
    logic [32:0] sum;
    sum = {1'b0, count} + {1'b0, inc};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  logic                    busy_q;
  logic                    pic_done_q;
  logic [MB_ADDR_W:0]      pic_mbs_q;
  logic [NUM_ERR-1:0][3:0] err_inc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      pic_done_q <= 1'b0;
      pic_mbs_q  <= '0;
      err_inc_q  <= '0;
    end else begin
      busy_q     <= busy;
      pic_done_q <= pic_done;
      pic_mbs_q  <= pic_done ? pic_mbs : '0;
      err_inc_q  <= err_inc;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles <= '0;
      mb_count    <= '0;
      pic_count   <= '0;
      err_count   <= '0;
    end else begin
      busy_cycles <= sat_add(clr_busy_cycles ? '0 : busy_cycles, 32'(busy_q));
      mb_count    <= sat_add(clr_mb_count ? '0 : mb_count, 32'(pic_mbs_q));
      pic_count   <= sat_add(clr_pic_count ? '0 : pic_count, 32'(pic_done_q));
      for (int c = 0; c < NUM_ERR; c++) begin
        err_count[c] <= sat_add(clr_err[c] ? '0 : err_count[c], 32'(err_inc_q[c]));
      end
    end
  end

endmodule
