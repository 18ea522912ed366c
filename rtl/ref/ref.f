rtl/ref/ids_ref_pkg.sv
rtl/ref/ids_ref_win.sv
rtl/ref/ids_ref_tag_bank.sv
rtl/ref/ids_ref_tag.sv
rtl/ref/ids_ref_miss.sv
rtl/ref/ids_ref_queue.sv
rtl/ref/ids_ref_data.sv
rtl/ref/ids_ref.sv
