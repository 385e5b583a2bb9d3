../../tb/kvr_tb_pkg.sv
../../tb/kvr_axil_master.sv
kvr_frm_line.sv
kvr_frm_tb.sv
