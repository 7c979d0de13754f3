`verilator_config
// Each waiver gives its reason.

// IHP SRAM models are third-party files read only in the macro build
lint_off -file "*/sg13g2_sram/*"

// FIFOs that never look past their head leave the peek outputs open
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'next_valid'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/*" -match "*'next_data'"
