// ============================================================================
// ids_cavlc_level.sv : level suffix and value stages
// ============================================================================

module ids_cavlc_level
  import ids_pkg::*;
  import ids_cavlc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stall,

    input logic   in_valid,
    input entry_t in,

    output logic         out_valid,
    output value_entry_t out,
    output logic         busy
);

  logic        code_valid_q;
  code_entry_t code_q;

  assign busy = code_valid_q || out_valid;

  // ==========================================================================
  // Stage 1: suffix bits and the levelCode base (clause 9.2.2.1)
  // ==========================================================================
  function automatic level_code_t level_code(input level_raw_t raw);
    logic [         4:0] size;
    logic [SUFFIX_W-1:0] bits;
    logic [  CODE_W-1:0] offset;
    logic [  CODE_W-1:0] escape;
    size = level_suffix_size(raw.prefix, raw.suffix_len);
    bits = SUFFIX_W'((raw.win << (7'(raw.prefix) + 7'd1)) >> (64 - SUFFIX_W));

    // Plus 2, so that the magnitude is one shift of the sum
    offset = (CODE_W'((raw.prefix > LZ_W'(15)) ? 4'd15 : raw.prefix[3:0]) << raw.suffix_len) +
        CODE_W'(2);
    if (raw.first) offset = offset + CODE_W'(2);
    if (raw.prefix >= LZ_W'(15) && raw.suffix_len == 3'd0) offset = offset + CODE_W'(15);
    escape = '0;
    if (raw.prefix >= LZ_W'(16)) escape = (CODE_W'(1) << (raw.prefix - LZ_W'(3))) - CODE_W'(4096);

    level_code.base   = escape + offset;
    level_code.suffix = (size == '0) ? '0 : bits >> (5'(SUFFIX_W) - size);
  endfunction

  code_entry_t code;

  always_comb begin
    code           = '0;
    code.elem      = in.elem;
    code.signs     = 3'((in.level.win << in.level.prefix[4:0]) >> 61);
    code.level     = level_code(in.level);
    code.level_two = level_code(in.level_two);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) code_valid_q <= 1'b0;
    else if (!stall) code_valid_q <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid && !stall) code_q <= code;
  end

  // ==========================================================================
  // Stage 2: |levelVal| = levelCode / 2 + 1, negative for odd levelCode,
  // saturated to the level width
  // ==========================================================================
  function automatic level_val_t level_value(input level_code_t coded);
    logic [CODE_W-1:0] sum;
    logic [CODE_W-2:0] magnitude;
    sum                  = coded.base + CODE_W'(coded.suffix);
    magnitude            = sum[CODE_W-1:1];
    level_value.negative = sum[0];
    if (sum[0]) begin
      level_value.sat       = (magnitude > (CODE_W - 1)'(32768));
      level_value.magnitude = level_value.sat ? LEVEL_W'(16'h8000) : magnitude[LEVEL_W-1:0];
    end else begin
      level_value.sat       = (magnitude > (CODE_W - 1)'(32767));
      level_value.magnitude = level_value.sat ? LEVEL_W'(16'h7fff) : magnitude[LEVEL_W-1:0];
    end
  endfunction

  value_entry_t value;

  always_comb begin
    value.elem      = code_q.elem;
    value.signs     = code_q.signs;
    value.level     = level_value(code_q.level);
    value.level_two = level_value(code_q.level_two);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (!stall) out_valid <= code_valid_q;
  end

  always_ff @(posedge clk) begin
    if (code_valid_q && !stall) out <= value;
  end

endmodule
