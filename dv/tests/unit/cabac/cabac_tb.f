rtl/ids_pkg.sv
rtl/if/ids_pic_if.sv
rtl/if/ids_bits_if.sv
rtl/if/ids_mbsyn_if.sv
rtl/if/ids_nbctx_if.sv
rtl/if/ids_coef_if.sv
