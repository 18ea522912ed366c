rtl/dbf/ids_dbf_pkg.sv
rtl/dbf/ids_dbf_bs.sv
rtl/dbf/ids_dbf_thresh.sv
rtl/dbf/ids_dbf_line.sv
rtl/dbf/ids_dbf_op.sv
rtl/dbf/ids_dbf_strength.sv
rtl/dbf/ids_dbf_buf.sv
rtl/dbf/ids_dbf_store.sv
rtl/dbf/ids_dbf_emit.sv
rtl/dbf/ids_dbf_edge.sv
rtl/dbf/ids_dbf.sv
