// -----------------------------------------------------------------------------
// cov.vlt : coverage waivers of the coverage builds
// -----------------------------------------------------------------------------

`verilator_config

// Only the RTL is measured, and instrumenting the testbenches slows the builds
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/macros/*"
