[tasks]
walk
lists
pipes
chain
cover

[options]
walk: mode bmc
walk: depth 10
lists: mode bmc
lists: depth 11
pipes: mode bmc
pipes: depth 8
chain: mode bmc
chain: depth 9
cover: mode cover
cover: depth 11
vcd off

[engines]
smtbmc bitwuzla

[script]
walk: read_slang -G PIPES=1 -DCHECK_ORDER -DCHECK_WALK -I. sbm_fifo.v sbm_ram_sp.v sbm_link_arbiter.v sbm_link_banks.v sbm_link_records.v sbm_link_builder.v sbm_link_commit.v sbm_link_walk.v sbm_link_queues.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
lists: read_slang -G PIPES=1 -DCHECK_ENDS -DCHECK_LINKS -I. sbm_fifo.v sbm_ram_sp.v sbm_link_arbiter.v sbm_link_banks.v sbm_link_records.v sbm_link_builder.v sbm_link_commit.v sbm_link_walk.v sbm_link_queues.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
pipes: read_slang -G PIPES=2 -DCHECK_ORDER -I. sbm_fifo.v sbm_ram_sp.v sbm_link_arbiter.v sbm_link_banks.v sbm_link_records.v sbm_link_builder.v sbm_link_commit.v sbm_link_walk.v sbm_link_queues.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
chain: read_slang -G PIPES=2 -DCHECK_CHAIN -I. sbm_fifo.v sbm_ram_sp.v sbm_link_arbiter.v sbm_link_banks.v sbm_link_records.v sbm_link_builder.v sbm_link_commit.v sbm_link_walk.v sbm_link_queues.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
cover: read_slang -G PIPES=2 -DCHECK_COVER -I. sbm_fifo.v sbm_ram_sp.v sbm_link_arbiter.v sbm_link_banks.v sbm_link_records.v sbm_link_builder.v sbm_link_commit.v sbm_link_walk.v sbm_link_queues.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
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
rtl/sbm_link_banks.v
rtl/sbm_link_records.v
rtl/sbm_link_builder.v
rtl/sbm_link_commit.v
rtl/sbm_link_walk.v
rtl/sbm_link_queues.v
rtl/sbm_link_mem.v
formal/link_mem/sbm_link_mem_formal.sv
