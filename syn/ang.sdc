# one clock for both axi ports and the register port
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]

# port delays refer to a virtual copy of the clock. the layout gives it the
# insertion delay of the tree, so that a port path sees neighbours clocked
# like the registers inside the block instead of an ideal edge.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# ports are registered on both sides of the block boundary, except m_axi ar,
# which an engine read reaches through an empty slice within the output budget
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay -max [expr {$clock_period * 0.30}] -clock clk_ports $non_clock_inputs
set_input_delay -min [expr {$clock_period * 0.05}] -clock clk_ports $non_clock_inputs
set_output_delay -max [expr {$clock_period * 0.30}] -clock clk_ports [all_outputs]
set_output_delay -min [expr {$clock_period * 0.05}] -clock clk_ports [all_outputs]

# the asynchronous reset is released through a synchronizer outside the block
set_false_path -from [get_ports rst_ni]

set_load 2.0 [all_outputs]
