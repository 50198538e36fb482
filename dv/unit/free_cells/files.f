+incdir+rtl
rtl/sbm_fifo.v
rtl/sbm_ram_1r1w.v
rtl/sbm_free_cells_bank.v
rtl/sbm_free_cells_alloc.v
rtl/sbm_free_cells.v
dv/checkers/sbm_free_cells_checker.sv
dv/unit/free_cells/tb_free_cells_bench.sv
dv/unit/free_cells/tb_free_cells.sv
