rtl/bsr/ids_bsr_pkg.sv
rtl/bsr/ids_bsr_dma.sv
rtl/bsr/ids_bsr_nal.sv
rtl/bsr/ids_bsr_window.sv
rtl/bsr/ids_bsr_exp.sv
rtl/bsr/ids_bsr_poc.sv
rtl/bsr/ids_bsr_list.sv
rtl/bsr/ids_bsr_pwt.sv
rtl/bsr/ids_bsr_hdr.sv
rtl/bsr/ids_bsr.sv
