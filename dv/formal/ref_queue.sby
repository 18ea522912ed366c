# ============================================================================
# ref_queue.sby : ids_ref_queue order, loss, duplication and occupancy
# ============================================================================
# Unbounded proof by PDR at WIDTH 4, depths 3 and 4.

[tasks]
depth3
depth4

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
depth3: read_slang -G WIDTH=4 -G DEPTH=3 --top ids_ref_queue_formal ids_fifo.sv ids_ram_1r1w.sv ids_ref_queue.sv ids_ref_queue_formal.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 --top ids_ref_queue_formal ids_fifo.sv ids_ram_1r1w.sv ids_ref_queue.sv ids_ref_queue_formal.sv
prep -top ids_ref_queue_formal

[files]
../../rtl/common/ids_fifo.sv
../../rtl/common/ids_ram_1r1w.sv
../../rtl/ref/ids_ref_queue.sv
ids_ref_queue_formal.sv
