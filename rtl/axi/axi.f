rtl/axi/ids_axi_rd.sv
rtl/axi/ids_axi_wr.sv
rtl/axi/ids_axi_wb.sv
rtl/axi/ids_axi_spill.sv
rtl/axi/ids_axi.sv
