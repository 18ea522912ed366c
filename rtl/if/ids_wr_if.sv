// ============================================================================
// ids_wr_if.sv : memory write client port to ids_axi
// ============================================================================

// Data beats follow their requests in order. ids_axi issues AW only once the
// whole burst is buffered, and returns one response per request.
interface ids_wr_if;
  import ids_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [    ADDR_W-1:0] req_addr;
  logic [           3:0] req_len;  // beats minus one
  logic [           4:0] req_tag;

  logic                  dat_valid;
  logic                  dat_ready;
  logic [AXI_DATA_W-1:0] dat_data;
  logic [AXI_STRB_W-1:0] dat_strb;
  logic                  dat_last;

  logic                  rsp_valid;
  logic                  rsp_err;
  logic [           4:0] rsp_tag;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      output req_tag,
      output dat_valid,
      input dat_ready,
      output dat_data,
      output dat_strb,
      output dat_last,
      input rsp_valid,
      input rsp_err,
      input rsp_tag
  );

  modport server(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      input req_tag,
      input dat_valid,
      output dat_ready,
      input dat_data,
      input dat_strb,
      input dat_last,
      output rsp_valid,
      output rsp_err,
      output rsp_tag
  );
endinterface
