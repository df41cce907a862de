set clk_period 2220

# clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# port timing
# The maximum delays leave 20% of the period outside every port, and the
# minimum delays stand for a clock-to-q at the fast corner and an external hold
# of 20 ps. That covers a port that meets a register of a neighbouring block.
# A unit port with logic of another unit behind it is not covered, and such a
# path is timed whole only in a hub run.
set input_max [expr {0.2 * $clk_period}]
set input_min 30
set output_max [expr {0.2 * $clk_period}]
set output_min -20

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay -clock clk_i -max $input_max $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max $output_max $outputs
set_output_delay -clock clk_i -min $output_min $outputs

# unit runs
# Inside the hub the inputs of a unit are launched by registers of other units
# on the same clock tree, so a unit run takes their minimum delay from the
# clock at one of its own registers. The hubs time their ports from clk_i.
if {![string match lnh_hub_* $::env(DESIGN_NAME)]} {
  set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
  set_input_delay -clock clk_i -min $input_min -reference_pin $reference_pin $inputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4.0 $outputs

# reset before placement
# The reset nets are buffered only at placement, so an unplaced netlist has its
# recovery and removal checks turned off and only data pins are timed. The
# setting is a tool variable that the SDC written by the flow does not keep.
proc lnh_placed {} {
  foreach inst [[ord::get_db_block] getInsts] {
    if {[$inst isPlaced]} {
      return 1
    }
  }
  return 0
}

if {![lnh_placed]} {
  set ::sta_recovery_removal_checks_enabled 0
}
