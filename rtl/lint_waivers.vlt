// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Full-width products and snapshot slices whose upper or lower bits are
// dropped on purpose after rounding or field selection
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pil.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pil_bg.v"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_fir.v"

// Outputs that a parent does not need are left open by name on purpose
lint_off -rule PINCONNECTEMPTY

// Lane interface parameter; the transforms are built for 2,048 points
lint_off -rule UNUSEDPARAM -file "*rtl/mdt_ffw.v" -match "*'MAX_BINS'"
lint_off -rule UNUSEDPARAM -file "*rtl/mdt_fiv.v" -match "*'MAX_BINS'"

// RAM request flags read only by the bound checker, constant in flop stages
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_sdf_bf.v" -match "*'fb_*'"
