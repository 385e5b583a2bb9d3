kvr_tb_pkg.sv
kvr_axil_master.sv
kvr_axis_source.sv
kvr_axis_sink.sv
kvr_tb_watchdog.sv
kvr_tb_checks.sv
kvr_tb.sv
