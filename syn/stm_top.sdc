# Stettler-TM timing constraints

# Core clock
set clock_period 2222
create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Reserve 50 ps for jitter and for the skew of the clock tree, which is not
# built before placement
set_clock_uncertainty 50 [get_clocks core_clk]

# Port budgets
# The blocks on the far side are taken to register their ports, and their own
# register-to-port or port-to-register logic and wiring to use 40% of the
# period (889 ps), which leaves 60% to this block. The minimum input delay is
# the clock-to-output of a register with no logic behind it (20 ps), so hold
# is timed against a real register and not against zero.
set port_max [expr {0.4 * $clock_period}]
set port_min 20

# Minimum output delay
# A far register right at the port captures the output, so its hold check
# needs the shortest wire delay, taken as zero, less its own hold time. The
# kit's smallest flip-flop needs up to 28.6 ps of hold at the slow corner and
# 15.3 ps at the fast one for slews up to 40 ps, so -30 ps covers both.
set port_out_min -30

# The synchronous reset i_rst_n is timed as one more data input
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock core_clk -max $port_max $data_inputs
set_input_delay -clock core_clk -min $port_min $data_inputs

# Reset budget
# The reset is driven by the system's reset synchronizer, a register with no
# logic behind it, so its far side takes 20% of the period (444 ps) and not
# 40%. The rest is left for the buffer tree that carries the reset to every
# register, which the gate of each AXI4-Lite ready sits behind on its way to
# the output port.
set reset_max [expr {0.2 * $clock_period}]
set_input_delay -clock core_clk -max $reset_max [get_ports i_rst_n]
set_output_delay -clock core_clk -max $port_max [all_outputs]
set_output_delay -clock core_clk -min $port_out_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
