# Hold repair after clock tree synthesis, with room for more buffers. The completion queue writes each record from its
# ports straight into its RAM, whose data inputs need 50 ps of hold, so most of the 256 record bits take two buffers.
# That is more than the repair's default share of the cells allows in a unit this small. The hard decoder's frame
# buffers take wide words from their ports into registers at the far end of a long clock tree, and each such bit needs
# a chain of buffers. The hard decoder's flip module passes its decisions down long register chains, where the
# default share left thousands of bits inside the hold margin.
repair_timing -hold -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose
