// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Multiplier outputs whose low and high bits are dropped after rounding;
// a port cannot be sliced
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pil.v" -match "*'pil_ratio_s7'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pil.v" -match "*'pil_lprod_s12'*"

// Outputs that a parent does not need are left open by name on purpose
lint_off -rule PINCONNECTEMPTY

// RAM request flags read only by the bound checker, constant in flop stages
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_sdf_bf.v" -match "*'bf_fb_*'"

// Peak detection. Lane interface parameter; the unit is built for 2,048 bins
lint_off -rule UNUSEDPARAM -file "*rtl/mdt_pk.v" -match "*'MAX_BINS'"

// Peak detection. Bank status and overflow flags read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk.v" -match "*'thr_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk.v" -match "*'thr_chan'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk.v" -match "*'thr_*_overflow'*"

// Peak detection. Snapshots of which one or two fields are read
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_cand.v" -match "*'pk_snap_ch'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_cand.v" -match "*'pk_snap_3'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_rec.v" -match "*'rec_h_snapshot'*"

// Peak detection. Multiplier outputs whose guard bits are zero by the operand
// ranges; a port cannot be sliced
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_thr.v" -match "*'thr_sig_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_thr.v" -match "*'thr_ksig_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_rec.v" -match "*'rec_sig_prod'*"

// Peak detection. The shared divider's quotient is wider than an SNR
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_rec.v" -match "*'pk_div_quotient'*"

// Peak detection. Bits dropped by a floor shift or a clamp, and sign bits
// that the operand ranges keep clear
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_thr.v" -match "*'thr_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_thr.v" -match "*'thr_y_clamp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_thr.v" -match "*'thr_p_norm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_thr.v" -match "*'norm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_cand.v" -match "*'pk_n_ch'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_cand.v" -match "*'pk_reach_seg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_rec.v" -match "*'rec_curv_r0'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mdt_pk_rec.v" -match "*'rec_absdiff_r0'*"

// RAM wrappers. The reset drives only the pin-group registers of the macro
// build, so the behavioural model leaves it unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mdt_ram_2p.v" -match "*'rst_n'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mdt_ram_sp.v" -match "*'rst_n'*"
