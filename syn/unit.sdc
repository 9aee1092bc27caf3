# Unit layout constraints, 520 MHz core clock (times in ps, as in the ASAP7 Liberty files)

set clock_period 1923
create_clock -name clk -period $clock_period [get_ports clk]
# Skew and jitter left over after the clock tree
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# A unit port faces a flop of the neighbouring unit, so we give an input 15%
# of the period for that flop's clock-to-out and the wire between the units
# (about 60 ps and up to 200 ps at WC), and an output the same 15% for the
# wire and the flop's setup. Ports that are also block pins keep the block's
# own budget of 30% and 20 ps, so a unit is never timed looser than the block.
# On the short side a unit input arrives at least 20 ps after the edge, and a
# unit output must hold for 20 ps, the same figure seen from the other end.
# The block's output pins instead keep the block's short-side figure of
# syn/mt_conc.sdc: at least 20 ps of wire in front of the serializer's flop.
set unit_share 0.15
set pin_share 0.30
set short_side 20

set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]

set_input_delay -clock clk -max [expr {$unit_share * $clock_period}] $unit_inputs
set_input_delay -clock clk -min $short_side $unit_inputs
set_output_delay -clock clk -max [expr {$unit_share * $clock_period}] $unit_outputs
set_output_delay -clock clk -min [expr {-$short_side}] $unit_outputs

# Block pins, set after the unit figures so these win
set pin_inputs [get_ports -quiet {s_link_data[*] s_link_strobe s_fast_cmd[*] i2c_addr[*] i2c_scl i2c_sda_in}]
set pin_outputs [get_ports -quiet {m_link_data[*] m_link_strobe i2c_sda_oe}]
if {[llength $pin_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$pin_share * $clock_period}] $pin_inputs
  set_input_delay -clock clk -min $short_side $pin_inputs
}
if {[llength $pin_outputs] > 0} {
  set_output_delay -clock clk -max [expr {$pin_share * $clock_period}] $pin_outputs
  set_output_delay -clock clk -min $short_side $pin_outputs
}

# Asynchronous inputs
# i2c_scl and i2c_sda_in reach the configuration unit straight from pads with
# no relation to clk and land on the first flop of their two-flop
# synchronizer, which absorbs the metastability window. Only the ports are
# excluded, and their delays stay so the router still loads and budgets them.
set async_inputs [get_ports -quiet {i2c_scl i2c_sda_in}]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 $unit_outputs
