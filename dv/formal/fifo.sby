# ============================================================================
# fifo.sby : ids_fifo order, loss, duplication and occupancy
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
depth3: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=3 --top ids_fifo_formal ids_fifo.sv ids_fifo_formal.sv
depth4: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=4 --top ids_fifo_formal ids_fifo.sv ids_fifo_formal.sv
prep -top ids_fifo_formal

[files]
../../rtl/common/ids_fifo.sv
ids_fifo_formal.sv
