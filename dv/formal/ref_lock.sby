# ============================================================================
# ref_lock.sby : reference cache line locks, replacement and release
# ============================================================================
# Small build (four sets of four ways in each of eight tag banks). The tag
# task takes the data stage's release order as given and is an unbounded
# proof by k-induction, with helper properties on the tag pipeline. The data
# task counts entries held and is an unbounded proof by PDR. The order task
# is a bounded check of depth 16, because PDR did not converge on the
# 32-entry beat queue. ref_queue.sby proves the queue order at small depths.

[tasks]
tag
data
order

[options]
tag: mode prove
tag: depth 3
data: mode prove
order: mode bmc
order: depth 16
timeout 900

[engines]
tag: smtbmc yices
data: abc pdr
order: abc bmc3

[script]
tag: read_slang -G SMALL=1 --top ids_ref_tag_formal ids_pkg.sv ids_ref_pkg.sv ids_ram_1r1w.sv ids_ref_tag_bank.sv ids_ref_tag.sv ids_ref_tag_formal.sv
data: read_slang -G SMALL=1 -G ORDER=0 --top ids_ref_data_formal ids_pkg.sv ids_ref_pkg.sv ids_refpix_if.sv ids_fifo.sv ids_ram_1r1w.sv ids_ref_queue.sv ids_ref_data.sv ids_ref_data_formal.sv
order: read_slang -G SMALL=1 -G ORDER=1 --top ids_ref_data_formal ids_pkg.sv ids_ref_pkg.sv ids_refpix_if.sv ids_fifo.sv ids_ram_1r1w.sv ids_ref_queue.sv ids_ref_data.sv ids_ref_data_formal.sv
tag: prep -top ids_ref_tag_formal
data: prep -top ids_ref_data_formal
order: prep -top ids_ref_data_formal

[files]
../../rtl/ids_pkg.sv
../../rtl/ref/ids_ref_pkg.sv
../../rtl/if/ids_refpix_if.sv
../../rtl/common/ids_fifo.sv
../../rtl/common/ids_ram_1r1w.sv
../../rtl/ref/ids_ref_tag_bank.sv
../../rtl/ref/ids_ref_tag.sv
../../rtl/ref/ids_ref_queue.sv
../../rtl/ref/ids_ref_data.sv
ids_ref_tag_formal.sv
ids_ref_data_formal.sv
