rtl/cmd/ids_cmd_regs.sv
rtl/cmd/ids_cmd_reader.sv
rtl/cmd/ids_cmd_fetch.sv
rtl/cmd/ids_cmd_seq.sv
rtl/cmd/ids_cmd.sv
