# ============================================================================
# mdt_top.sdc : timing constraints, one 80 MHz clock
# ============================================================================
set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# ============================================================================
# Port budgets
# ============================================================================
# The block outside may use 40 % of the period. The minimum is 0 ns on
# inputs and outputs, because a driving flop on the same clock tree can
# change its output right after the edge at the fast corner.
set io_max [expr {0.4 * $clk_period}]
set io_min 0.0

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

set_input_delay -max $io_max -clock clk [get_ports rst_n]
set_input_delay -min $io_min -clock clk [get_ports rst_n]

# At the top, rst_n only reaches the asynchronous pins of the reset
# synchronizer. A unit takes the synchronized reset, so recovery and
# removal from its rst_n port are timed.
if {[llength [get_cells -quiet {u_rst_sync*}]] > 0} {
  set_false_path -from [get_ports rst_n]
}

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# ============================================================================
# Unit inputs driven from a flip-flop of another unit
# ============================================================================
# In mdt_top these unit inputs are wired straight from a flip-flop of another
# unit, with no logic between. They arrive after the driver's clock insertion
# delay, its clock-to-output delay and the wire between the units, so the
# 40 % budget would starve through paths such as the busy checks of mdt_reg
# that end at pslverr. The maximum is the sum of
#   1.50 ns  clock insertion delay at the driver (the top tree is not built)
#   0.70 ns  sg13g2_dfrbp_1 CLK to Q at the slow corner, 0.33 ns clock
#            transition and 0.065 pF load (the sg13g2_dfrbpq_1 that
#            synthesis puts on these outputs takes 0.66 ns)
#   1.00 ns  wire and buffers between the units
# The minimum is the earliest such an input can change after the receiving
# unit's clock port sees the edge, at the fast corner:
#   0.27 ns  clock insertion delay at the driving flip-flops inside their
#            unit (fast corner, the finished layout of mdt_reg)
#   0.16 ns  sg13g2_dfrbpq_1 CLK to Q at the fast corner
#  -0.13 ns  skew allowed between the clock ports of two units in the top
#            clock tree (Layout, section 3)
# Every other port keeps the 40 % budget and the 0 ns minimum, and mdt_top
# has no such class.
set flop_input_max 3.2
set flop_input_min 0.3

set flop_inputs(mdt_reg) {sch_tpl_job sch_running sch_busy}
set flop_inputs(mdt_wr)  {pk_rec_valid pk_rec_data sch_wr_frame_valid sch_wr_frame
                          reg_ring_base reg_ring_size reg_ring_tail reg_ring_cfg_wr}

set unit mdt_top
if {[info exists ::env(MDT_UNIT)] && $::env(MDT_UNIT) ne ""} {
  set unit $::env(MDT_UNIT)
}
# The rst_n port of every unit is wired to the output flip-flop of the reset
# synchronizer in mdt_top (u_rst_sync), so it belongs to this class too. It
# reaches only the local reset stage of the unit (u_rst_stage), whose output
# drives the unit's own flops, so the recovery and removal checks of the unit
# tree start at that flop with a whole cycle for the buffers. `make sta` on
# the whole top times both parts of the reset path, from the synchronizer to
# every stage and from each stage to the reset pins behind it.
if {$unit ne "mdt_top" && [llength [get_ports -quiet rst_n]] > 0} {
  lappend flop_inputs($unit) rst_n
}
if {[info exists flop_inputs($unit)]} {
  foreach port $flop_inputs($unit) {
    if {[llength [get_ports -quiet $port]] == 0} {
      error "mdt_top.sdc: $unit has no input $port"
    }
    set_input_delay -max $flop_input_max -clock clk [get_ports $port]
    set_input_delay -min $flop_input_min -clock clk [get_ports $port]
  }
}
