`verilator_config
// Each waiver gives its reason.

// IHP SRAM models are third-party files read only in the macro build
lint_off -file "*/sg13g2_sram/*"
