-I rtl
rtl/sbm_fifo.v
rtl/sbm_ram_sp.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_2048x39.v
rtl/sbm_link_arbiter.v
rtl/sbm_link_banks.v
rtl/sbm_link_records.v
rtl/sbm_link_builder.v
rtl/sbm_link_commit.v
rtl/sbm_link_walk.v
rtl/sbm_link_queues.v
rtl/sbm_link_mem.v
rtl/sbm_pushout.v
dv/checkers/sbm_link_mem_checker.sv
dv/checkers/sbm_pushout_checker.sv
dv/unit/link_mem/tb_link_mem.sv
