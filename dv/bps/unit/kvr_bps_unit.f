+incdir+../../../rtl
+incdir+.
../../../rtl/kvr_bps_pkg.sv
../../../rtl/kvr_bps_trig_pkg.sv
../../../rtl/kvr_ram_pkg.sv
../../../rtl/kvr_ram_1r1w.sv
../../../rtl/kvr_ram_flops.sv
../../../rtl/kvr_ram_macro.sv
../../../rtl/kvr_ram_tiled.sv
