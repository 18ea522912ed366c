// ============================================================================
// ids_spill_model.sv : behavioural spill memory for unit tests
// ============================================================================

// Keeps spilled beats in order and returns each record a fixed delay after
// its last beat, one beat a cycle, into slots the store has released.
module ids_spill_model
  import ids_pkg::*;
#(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned DELAY = 60
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pic_start,
          ids_spill_if.engine spill
);

  logic            [AXI_DATA_W-1:0] beats     [$];
  longint unsigned                  due       [$];
  longint unsigned                  cycle;
  int                               credit;
  int                               put_beat;
  int                               fill_beat;
  logic                             sending;

  assign spill.put_ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || pic_start) begin
      beats.delete();
      due.delete();
      credit    <= SLOTS;
      put_beat  <= 0;
      fill_beat <= 0;
      cycle     <= 0;
    end else begin
      cycle <= cycle + 1;
      if (spill.put_valid) begin
        beats.push_back(spill.put_data);
        if (put_beat == int'(spill.rec_beats) - 1) begin
          due.push_back(cycle + DELAY);
          put_beat <= 0;
        end else begin
          put_beat <= put_beat + 1;
        end
      end
      if (sending) begin
        void'(beats.pop_front());
        if (fill_beat == int'(spill.rec_beats) - 1) begin
          void'(due.pop_front());
          fill_beat <= 0;
        end else begin
          fill_beat <= fill_beat + 1;
        end
      end
      credit <= credit + int'(spill.slot_free) -
          ((sending && (fill_beat == int'(spill.rec_beats) - 1)) ? 1 : 0);
    end
  end

  always_comb begin
    sending = rst_n && (due.size() != 0) && (due[0] <= cycle) && ((fill_beat != 0) || (credit > 0));
    spill.fill_valid = sending;
    spill.fill_data = sending ? beats[0] : '0;
  end

endmodule
