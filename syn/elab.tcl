# ============================================================================
# elab.tcl : Yosys structural checks of the shipped build
# ============================================================================
yosys -import

set file_list {}
set fh [open rtl/mdt_top.f r]
foreach line [split [read $fh] "\n"] {
  set line [string trim [regsub {#.*} $line ""]]
  if {$line ne ""} { lappend file_list $line }
}
close $fh

# Behavioural RAM models keep the check independent of the macro views
read_slang -D MDT_RAM_MODEL -I rtl/include --top mdt_top {*}$file_list
hierarchy -check -top mdt_top
proc
flatten
opt_clean -purge

# No latch, no loop, no undriven or multiply driven net
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
log "ELAB CLEAN"
