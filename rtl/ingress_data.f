// Slice ingress and data array
rtl/slice/kn_data_pkg.sv
rtl/slice/kn_ingress_port.sv
rtl/slice/kn_wdb.sv
rtl/slice/kn_regulator.sv
rtl/slice/kn_ingress.sv
rtl/slice/kn_amo_alu.sv
rtl/slice/kn_data_row_enc.sv
rtl/slice/kn_data_row_dec.sv
rtl/slice/kn_data_bank.sv
rtl/slice/kn_rsp_fifo.sv
rtl/slice/kn_fill_merge.sv
rtl/slice/kn_data_issue.sv
rtl/slice/kn_data_port.sv
rtl/slice/kn_data_read.sv
rtl/slice/kn_data_rsp.sv
rtl/slice/kn_data.sv
