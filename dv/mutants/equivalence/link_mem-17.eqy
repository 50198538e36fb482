# The unlink's records are chosen from the granted walker. The value set
# ahead of the walker loop is left only in a cycle without an unlink, and
# sbm_link_queues reads the records only with an unlink (write_pred,
# write_succ and the head and tail updates), so the fault is proved on the
# select and that gating alone. prove.sh writes the statement before and
# after the fault into gold/link_mem-17.v and gate/link_mem-17.v.

[gold]
read_verilog gold/link_mem-17.v
prep -top link_mem_unlink_select

[gate]
read_verilog gate/link_mem-17.v
prep -top link_mem_unlink_select

# the selected values are compared only through the outputs they reach
[match *]
gold-nomatch unlink_pred_record
gold-nomatch unlink_succ_valid
gate-nomatch unlink_pred_record
gate-nomatch unlink_succ_valid
gold-nomatch unlink
gate-nomatch unlink

[collect *]
join *

[strategy sat]
use sat
depth 1
