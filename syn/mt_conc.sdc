# Mountaintop-CONC constraints, 520 MHz core clock (times in ps, as in the ASAP7 Liberty files)

set clock_period 1923
create_clock -name clk -period $clock_period [get_ports clk]
# Skew and jitter before the clock tree is built
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# The deserializer and serializer are on-chip and clocked by clk. We give each
# of them 30% of the period for its own flop, logic and wire at the block edge,
# and assume at least 20 ps of clock-to-out and wire on the short side.
set port_max [expr {0.30 * $clock_period}]
set port_min 20

set sync_inputs [get_ports {s_link_data[*] s_link_strobe s_fast_cmd[*] i2c_addr[*]}]
set async_inputs [get_ports {rst_n i2c_scl i2c_sda_in}]
set all_outputs_list [get_ports {m_link_data[*] m_link_strobe i2c_sda_oe}]

set_input_delay -clock clk -max $port_max $sync_inputs
set_input_delay -clock clk -min $port_min $sync_inputs
set_input_delay -clock clk -max $port_max $async_inputs
set_input_delay -clock clk -min $port_min $async_inputs
set_output_delay -clock clk -max $port_max $all_outputs_list
set_output_delay -clock clk -min $port_min $all_outputs_list

# Asynchronous inputs
# rst_n only reaches the asynchronous clear of the three reset chains, whose
# release is resampled by their second flop, so no timing is needed there.
# i2c_scl and i2c_sda_in come from a pad with no relation to clk and land on
# the first flop of their two-flop synchronizer, which is where the
# metastability window is absorbed. The delays above stay so the ports are
# still loaded and budgeted by the router.
set_false_path -from [get_ports rst_n]
set_false_path -from [get_ports {i2c_scl i2c_sda_in}]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
