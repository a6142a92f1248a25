# Rubellite-DBA constraints, times in picoseconds (ASAP7)

# 622.08 MHz main clock
set main_period 1607
create_clock -name main_clk -period $main_period [get_ports i_clk]
set_clock_uncertainty 40 [get_clocks main_clk]

# Inputs, with a budget of a quarter period for the sender
set main_inputs [get_ports {i_rst_n i_p* i_frame_start i_map_ready i_report_* i_onu_* \
  i_directed_*}]
set_input_delay -max 400 -clock main_clk $main_inputs
set_input_delay -min 50 -clock main_clk $main_inputs

# Outputs. The ready and valid outputs also pass one gate on the reset, so they
# are low in the first reset cycle.
set_output_delay -max 400 -clock main_clk [all_outputs]
set_output_delay -min -50 -clock main_clk [all_outputs]

set_load 2 [all_outputs]
