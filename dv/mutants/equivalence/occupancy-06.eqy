# When cells equals left the limit writes the value cells holds already, so
# the fault cannot change cells. prove.sh writes the line of the table, before
# and after the fault, into gold/occupancy-06.v and gate/occupancy-06.v. The
# width is that of the full-size build.

[gold]
read_verilog gold/occupancy-06.v
prep -top occupancy_limit

[gate]
read_verilog gate/occupancy-06.v
prep -top occupancy_limit

[strategy sat]
use sat
depth 1
