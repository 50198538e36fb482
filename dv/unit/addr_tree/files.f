+incdir+rtl
rtl/sbm_fifo.v
rtl/sbm_ram_1r1w.v
rtl/sbm_free_cells_bank.v
rtl/sbm_free_cells_alloc.v
rtl/sbm_free_cells.v
rtl/sbm_tree_pipe.v
rtl/sbm_addr_tree.v
dv/checkers/sbm_free_cells_checker.sv
dv/checkers/sbm_addr_tree_checker.sv
dv/unit/addr_tree/tb_addr_tree.sv
