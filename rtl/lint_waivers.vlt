// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Multiplier outputs whose low and high bits are dropped after rounding;
// a port cannot be sliced
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pil.v" -match "*'pil_ratio_s7'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pil.v" -match "*'pil_lprod_s12'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_fir.v"

// Outputs that a parent does not need are left open by name on purpose
lint_off -rule PINCONNECTEMPTY

// Lane interface parameter; the transforms are built for 2,048 points
lint_off -rule UNUSEDPARAM -file "*rtl/mdt_ffw.v" -match "*'MAX_BINS'"
lint_off -rule UNUSEDPARAM -file "*rtl/mdt_fiv.v" -match "*'MAX_BINS'"

// RAM request flags read only by the bound checker, constant in flop stages
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_sdf_bf.v" -match "*'fb_*'"
