# Suhl-ERF timing constraints. Times are in ps, the unit of the ASAP7 libraries.

set clock_period 2222
set input_max [expr {0.3 * $clock_period}]
set input_min [expr {0.03 * $clock_period}]
set output_max [expr {0.3 * $clock_period}]
set output_min 0

# clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# every port but the clock
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# resets

# rst and rst_por are synchronous and reach the data pins of most registers over one net each, which stays unbuffered
# until placement buffers it. Before placement we time data pins only, so the paths from these two ports are cut, to
# keep synthesis from sizing logic against an unbuffered net. Layout takes the cut back before clock tree synthesis
# (syn/time_resets.tcl), once the reset trees exist, and times the resets like any other input from then on.
set reset_ports [get_ports -quiet {rst rst_por}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
