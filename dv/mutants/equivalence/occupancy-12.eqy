# The window count is the tracked count limited to the window's 16 entries.
# At exactly 16 both forms of the compare give 16. prove.sh writes the first
# line of the statement, before and after the fault, into gold/occupancy-12.v
# and gate/occupancy-12.v, and the template holds the else branch.

[gold]
read_verilog -Igold gold/occupancy-12.v
prep -top occupancy_window_count

[gate]
read_verilog -Igate gate/occupancy-12.v
prep -top occupancy_window_count

[strategy sat]
use sat
depth 1
