../../tb/kvr_tb_pkg.sv
../../tb/kvr_axil_master.sv
../../tb/kvr_axis_source.sv
../../tb/kvr_axis_sink.sv
../../tb/kvr_tb_watchdog.sv
kvr_bps_tb_checks.sv
kvr_bps_tb.sv
