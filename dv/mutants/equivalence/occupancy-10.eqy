# The retired count is the smaller of the batch count and the reports left.
# When the two are equal, both forms of the compare select the same value.
# prove.sh writes the first line of the statement, before and after the
# fault, into gold/occupancy-10.v and gate/occupancy-10.v, and the template
# holds the rest of it. The width is that of the full-size build.

[gold]
read_verilog gold/occupancy-10.v
prep -top occupancy_retire

[gate]
read_verilog gate/occupancy-10.v
prep -top occupancy_retire

[strategy sat]
use sat
depth 1
