// -----------------------------------------------------------------------------
// cov.vlt : coverage waivers of the coverage builds
// -----------------------------------------------------------------------------

`verilator_config

// Only the RTL is measured, and instrumenting the testbenches slows the builds.
// Unit testbench sources are also named relative to their own folder.
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/bps/*"
coverage_off -file "*/dv/macros/*"
coverage_off -file "tb_*"

// The Kinvara-BPS unit cover modules share one file with the port points
lint_off -rule DECLFILENAME -file "*/dv/coverage/kvr_bps_cover.sv"
