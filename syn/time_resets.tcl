# Time the reset ports from here on

# The SDC cuts the paths from rst and rst_por until their nets are buffered. The repair after global placement has
# built those trees by now, so the cut is taken back and clock tree synthesis and the repairs after it see the reset
# paths like any other input.
set reset_ports [get_ports -quiet {rst rst_por}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
