rtl/ids_pkg.sv
rtl/if/ids_pic_if.sv
rtl/if/ids_rd_if.sv
rtl/if/ids_bits_if.sv
rtl/if/ids_slice_if.sv
rtl/common/ids_fifo.sv
rtl/common/ids_ram_1r1w.sv
-f rtl/bsr/bsr.f
dv/checkers/ids_bsr_chk.sv
dv/checkers/ids_bsr_bind.sv
dv/tests/unit/bsr/ids_bsr_tb.sv
