# Rubellite-PSM constraints, times in picoseconds (ASAP7)

# Clocks: 622.08 MHz main clock and the 32.768 kHz always-on sleep clock
set main_period 1607
set sleep_period 30517578
create_clock -name main_clk -period $main_period [get_ports i_clk]
create_clock -name sleep_clk -period $sleep_period [get_ports i_sleep_clk]
set_clock_uncertainty 40 [get_clocks main_clk]
set_clock_uncertainty 40 [get_clocks sleep_clk]

# Crossings. Every path between the clocks goes through a bit synchronizer, the
# Gray tick synchronizer or a handshake whose payload is held while requested.
# Into the main clock we allow one main period, so the Gray bits arrive within
# one capture of each other. Into the sleep clock a payload is sampled three
# sleep cycles after it was set, so half a sleep period is ample.
set_max_delay $main_period -from [get_clocks sleep_clk] -to [get_clocks main_clk]
set_max_delay [expr {$sleep_period / 2}] -from [get_clocks main_clk] -to [get_clocks sleep_clk]
set_min_delay 0 -from [get_clocks sleep_clk] -to [get_clocks main_clk]
set_min_delay 0 -from [get_clocks main_clk] -to [get_clocks sleep_clk]

# Main-clock inputs, with a budget of a quarter period for the sender
set main_inputs [get_ports {i_rst_n i_p* i_olt_* i_req_ready i_grant_* i_rx_sync i_frame_sync \
  i_sfc* i_class_occ* i_pwr_ack*}]
set_input_delay -max 400 -clock main_clk $main_inputs
set_input_delay -min 50 -clock main_clk $main_inputs

# Sleep-domain reset
set_input_delay -max 400 -clock sleep_clk [get_ports i_sleep_rst_n]
set_input_delay -min 50 -clock sleep_clk [get_ports i_sleep_rst_n]

# Both resets reach thousands of flops through one unbuffered net until
# placement repairs it, so their paths are cut here and given back to timing
# from clock tree synthesis on. Only data pins are timed before placement.
set_false_path -from [get_ports {i_rst_n i_sleep_rst_n}]

# Outputs, registered on the main clock. Some ready and valid outputs also pass
# one gate on the main reset, so they are low in the first reset cycle.
set_output_delay -max 400 -clock main_clk [all_outputs]
set_output_delay -min -50 -clock main_clk [all_outputs]

set_load 2 [all_outputs]
