# ============================================================================
# elab.tcl : Yosys structural checks of the shipped build
# ============================================================================

set file_list {}
set fh [open rtl/mdt_top.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} { lappend file_list $line }
}
close $fh

# Behavioural RAM models keep the check independent of the macro views
yosys read_slang -D MDT_RAM_MODEL -I rtl/include --top mdt_top {*}$file_list
yosys hierarchy -check -top mdt_top
yosys proc
yosys flatten
yosys opt_clean -purge

# No latch, no loop, no undriven or multiply driven net
yosys select -assert-none {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
yosys check -assert -noinit
yosys log "ELAB CLEAN"
