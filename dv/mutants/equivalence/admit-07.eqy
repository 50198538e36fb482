# When least equals MAX_CELLS the clamp writes the value capped holds
# already, so the fault cannot change capped. prove.sh writes the line of the
# table, before and after the fault, into gold/admit-07.v and gate/admit-07.v
# below the two lines that precede it in the design.

[gold]
read_verilog -I gold gold/admit-07.v
prep -top admit_cap

[gate]
read_verilog -I gate gate/admit-07.v
prep -top admit_cap

[strategy sat]
use sat
depth 1
