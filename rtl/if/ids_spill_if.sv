// ============================================================================
// ids_spill_if.sv : line store spill port to ids_axi
// ============================================================================

// Records travel as 16-byte beats in the order the unit wrote them, and come
// back in the same order. The engine fills only window slots the store has
// released, so the fill channel has no ready.
interface ids_spill_if;
  import ids_pkg::*;

  logic [           4:0] rec_beats;  // beats per record, 1..31
  logic                  pair_rows;  // one record per MBAFF pair column

  logic                  put_valid;
  logic                  put_ready;
  logic [AXI_DATA_W-1:0] put_data;
  logic [           4:0] put_recs;  // whole records buffered

  logic                  fill_valid;
  logic [AXI_DATA_W-1:0] fill_data;
  logic                  slot_free;

  modport store(
      output rec_beats,
      output pair_rows,
      output put_valid,
      input put_ready,
      output put_data,
      output put_recs,
      input fill_valid,
      input fill_data,
      output slot_free
  );

  modport engine(
      input rec_beats,
      input pair_rows,
      input put_valid,
      output put_ready,
      input put_data,
      input put_recs,
      output fill_valid,
      output fill_data,
      input slot_free
  );
endinterface
