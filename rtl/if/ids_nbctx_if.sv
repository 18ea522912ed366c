// ============================================================================
// ids_nbctx_if.sv : entropy neighbour context service of ids_mbp
// ============================================================================

// The entropy decoder asks for the context of the macroblock it is about to
// decode. ids_mbp accepts a request only once every earlier syntax record has
// updated its store, and answers with rsp_valid a fixed latency later. In
// MBAFF the request carries the field flag in use (inferred first, then as
// decoded), and the decoder asks again when the decoded flag differs.
interface ids_nbctx_if;
  import ids_pkg::*;

  logic                    req_valid;
  logic                    req_ready;
  logic    [MB_ADDR_W-1:0] req_mb_addr;
  logic                    req_field;
  logic                    rsp_valid;
  nb_ctx_t                 rsp;

  modport ent(
      output req_valid,
      input req_ready,
      output req_mb_addr,
      output req_field,
      input rsp_valid,
      input rsp
  );

  modport mbp(
      input req_valid,
      output req_ready,
      input req_mb_addr,
      input req_field,
      output rsp_valid,
      output rsp
  );
endinterface
