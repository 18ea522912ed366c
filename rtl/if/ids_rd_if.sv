// ============================================================================
// ids_rd_if.sv : memory read client port to ids_axi
// ============================================================================

// A client issues a request only when it has room for the whole response,
// so the response channel has no ready.
interface ids_rd_if;
  import ids_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [    ADDR_W-1:0] req_addr;
  logic [           3:0] req_len;  // beats minus one
  logic [           4:0] req_tag;

  logic                  rsp_valid;
  logic [AXI_DATA_W-1:0] rsp_data;
  logic                  rsp_last;
  logic                  rsp_err;
  logic [           4:0] rsp_tag;

  modport client(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_len,
      output req_tag,
      input rsp_valid,
      input rsp_data,
      input rsp_last,
      input rsp_err,
      input rsp_tag
  );

  modport server(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_len,
      input req_tag,
      output rsp_valid,
      output rsp_data,
      output rsp_last,
      output rsp_err,
      output rsp_tag
  );
endinterface
