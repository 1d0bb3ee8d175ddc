# times in picoseconds and loads in femtofarads, the units of the kit's libraries

# clock, 425 MHz
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# port budgets
set data_inputs [get_ports -quiet {evt_* slot_start_i m_axis_tready p*_i fuse_*_i boot_test_i bank_pwr_ack_i* mtb_*_i*}]
set reset_inputs [get_ports rst_ni]
set data_outputs [all_outputs]
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 20
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max $data_outputs
set_output_delay -clock clk -min $output_delay_min $data_outputs

# Each power acknowledge is asynchronous to clk and feeds nothing but the first flop of its
# two-flop synchronizer, so paths from these ports are not timed.
set_false_path -from [get_ports {bank_pwr_ack_i*}]

# The reset port feeds every register through one net that is only buffered during placement, so before
# that its delays are left off and the reset paths stay untimed. This file is read once more ahead of the
# clock tree, and from then on the reset port has the same budget as the data inputs.
proc layout_is_placed {} {
  if {[info commands ::ord::get_db_block] eq ""} {
    return 0
  }
  set block [::ord::get_db_block]
  if {$block eq "NULL"} {
    return 0
  }
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getType] eq "CORE" && [$inst getPlacementStatus] eq "PLACED"} {
      return 1
    }
  }
  return 0
}

if {[layout_is_placed]} {
  set_input_delay -clock clk -max $input_delay_max $reset_inputs
  set_input_delay -clock clk -min $input_delay_min $reset_inputs
}

# port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs $reset_inputs]
set_load 4 $data_outputs
