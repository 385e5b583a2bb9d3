+incdir+.
kvr_bps_pkg.sv
kvr_bps_trig_pkg.sv
kvr_ram_pkg.sv
kvr_bps_csr.sv
kvr_bps_ingest.sv
kvr_bps_metric.sv
kvr_bps_metric_pol.sv
kvr_bps_window.sv
kvr_bps_track.sv
kvr_bps_derot.sv
kvr_bps_egress.sv
kvr_icg.sv
kvr_ram_1r1w.sv
kvr_ram_flops.sv
kvr_ram_macro.sv
kvr_ram_tiled.sv
kvr_bps_top.sv
