# The fault replaces one expression of offer and rest in place, so the module
# is unchanged when the two expressions are equal. prove.sh writes the line of
# the table, before and after the fault, into gold/admit-03.v and
# gate/admit-03.v. The width is that of the full-size build.

[gold]
read_verilog gold/admit-03.v
prep -top admit_take

[gate]
read_verilog gate/admit-03.v
prep -top admit_take

[strategy sat]
use sat
depth 1
