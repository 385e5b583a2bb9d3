+incdir+.
kvr_pkg.sv
kvr_ram_pkg.sv
kvr_cnu.sv
kvr_cnu_lanes.sv
kvr_cnu_recode.sv
kvr_csr.sv
kvr_csr_bus.sv
kvr_csr_gated_reg.sv
kvr_csr_irq.sv
kvr_csr_prof.sv
kvr_csr_queue.sv
kvr_egress.sv
kvr_icg.sv
kvr_ingest.sv
kvr_ram_1r1w.sv
kvr_ram_1rw.sv
kvr_ram_flops.sv
kvr_ram_macro.sv
kvr_ram_tiled.sv
kvr_rot.sv
kvr_sched.sv
kvr_sched_fetch.sv
kvr_sched_issue.sv
kvr_sched_verdict.sv
kvr_sched_wback.sv
kvr_wram.sv
kvr_wram_stream.sv
kvr_top.sv
