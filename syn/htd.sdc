# -----------------------------------------------------------------------------
# htd.sdc : timing constraints, one clock at 80 MHz
# -----------------------------------------------------------------------------

set clk_period 12.5
set clk_port   [get_ports i_clk]

create_clock -name core_clk -period $clk_period $clk_port
set_clock_uncertainty 0.25 [get_clocks core_clk]

# port budgets
set in_max  [expr {0.30 * $clk_period}]
set in_min  0.20
set out_max [expr {0.30 * $clk_period}]
set out_min 0.20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

set_input_delay  -max $in_max  -clock core_clk $data_inputs
set_input_delay  -min $in_min  -clock core_clk $data_inputs
set_output_delay -max $out_max -clock core_clk [all_outputs]
set_output_delay -min $out_min -clock core_clk [all_outputs]

set_load 0.01 [all_outputs]
