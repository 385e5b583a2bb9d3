+incdir+.
kvr_frm_pkg.sv
kvr_ram_pkg.sv
kvr_frm_csr.sv
kvr_frm_tx.sv
kvr_frm_switch.sv
kvr_frm_lane.sv
kvr_frm_deskew.sv
kvr_frm_deframe.sv
kvr_frm_egress.sv
kvr_icg.sv
kvr_ram_1r1w.sv
kvr_ram_flops.sv
kvr_ram_macro.sv
kvr_ram_tiled.sv
kvr_frm_top.sv
