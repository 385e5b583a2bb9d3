// -----------------------------------------------------------------------------
// kvr_lint.vlt : Verilator lint waivers with reasons
// -----------------------------------------------------------------------------

`verilator_config
