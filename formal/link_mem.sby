[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -G PIPES=1 -DCHECK_WALK -DCHECK_ORDER -DCHECK_ENDS -DCHECK_LINKS -I. sbm_fifo.v sbm_ram_sp.v sbm_link_arbiter.v sbm_link_builder.v sbm_link_commit.v sbm_link_walk.v sbm_link_queues.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
prep -top sbm_link_mem_formal
memory_map
flatten
peepopt
opt -full

[files]
rtl/sbm_defs.vh
rtl/sbm_fifo.v
rtl/sbm_ram_sp.v
rtl/sbm_link_arbiter.v
rtl/sbm_link_builder.v
rtl/sbm_link_commit.v
rtl/sbm_link_walk.v
rtl/sbm_link_queues.v
rtl/sbm_link_mem.v
formal/link_mem/sbm_link_mem_formal.sv
