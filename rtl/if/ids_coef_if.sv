// ============================================================================
// ids_coef_if.sv : residual buffer writes from an entropy decoder
// ============================================================================

// Writes fill the open slot of the residual buffer in ids_itq. A commit closes
// it with its coded mask, a discard drops it, and the next write opens the
// following slot. wr_ready is low while no slot is free.
interface ids_coef_if;
  import ids_pkg::*;

  logic                      wr_valid;
  logic                      wr_ready;
  logic        [CHUNK_W-1:0] wr_chunk;
  chunk_t                    wr_data;
  logic                      commit;
  chunk_mask_t               commit_mask;
  logic                      commit_pcm;
  logic                      discard;

  modport ent(
      output wr_valid,
      input wr_ready,
      output wr_chunk,
      output wr_data,
      output commit,
      output commit_mask,
      output commit_pcm,
      output discard
  );

  modport itq(
      input wr_valid,
      output wr_ready,
      input wr_chunk,
      input wr_data,
      input commit,
      input commit_mask,
      input commit_pcm,
      input discard
  );
endinterface
