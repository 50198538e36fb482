+incdir+rtl
rtl/sbm_addr_tree.v
rtl/sbm_admit.v
rtl/sbm_admit_loop.v
rtl/sbm_admit_step.v
rtl/sbm_csr.v
rtl/sbm_dequeue.v
rtl/sbm_dequeue_port.v
rtl/sbm_fifo.v
rtl/sbm_free_cells.v
rtl/sbm_free_cells_alloc.v
rtl/sbm_free_cells_bank.v
rtl/sbm_link_arbiter.v
rtl/sbm_link_banks.v
rtl/sbm_link_builder.v
rtl/sbm_link_commit.v
rtl/sbm_link_mem.v
rtl/sbm_link_queues.v
rtl/sbm_link_records.v
rtl/sbm_link_walk.v
rtl/sbm_occupancy.v
rtl/sbm_pushout.v
rtl/sbm_ram_1r1w.v
rtl/sbm_ram_sp.v
rtl/sbm_stats.v
rtl/sbm_top.v
rtl/sbm_tree_pipe.v
rtl/models/fakeram7_2048x39.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeregfile_128x64.v
