[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang -I. sbm_fifo.v sbm_ram_sp.v sbm_ram_1r1w.v sbm_link_arbiter.v sbm_link_builder.v sbm_link_commit.v sbm_link_queues.v sbm_link_walk.v sbm_link_mem.v sbm_link_mem_formal.sv --top sbm_link_mem_formal
prep -top sbm_link_mem_formal
memory_map

[files]
rtl/sbm_defs.vh
rtl/sbm_fifo.v
rtl/sbm_ram_sp.v
rtl/sbm_ram_1r1w.v
rtl/sbm_link_arbiter.v
rtl/sbm_link_builder.v
rtl/sbm_link_commit.v
rtl/sbm_link_queues.v
rtl/sbm_link_walk.v
rtl/sbm_link_mem.v
formal/link_mem/sbm_link_mem_formal.sv
