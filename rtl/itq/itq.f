rtl/itq/ids_itq_pkg.sv
rtl/itq/ids_itq_buf.sv
rtl/itq/ids_itq_seq.sv
rtl/itq/ids_itq_scale_lane.sv
rtl/itq/ids_itq_scale.sv
rtl/itq/ids_itq_idct4.sv
rtl/itq/ids_itq_idct8_1d.sv
rtl/itq/ids_itq_idct8_coll.sv
rtl/itq/ids_itq_idct8_rowbuf.sv
rtl/itq/ids_itq_idct8_outbuf.sv
rtl/itq/ids_itq_idct8.sv
rtl/itq/ids_itq.sv
