dv/checkers/sbm_addr_tree_checker.sv
dv/checkers/sbm_admit_checker.sv
dv/checkers/sbm_cover.sv
dv/checkers/sbm_csr_checker.sv
dv/checkers/sbm_dequeue_checker.sv
dv/checkers/sbm_free_cells_checker.sv
dv/checkers/sbm_link_mem_checker.sv
dv/checkers/sbm_occupancy_checker.sv
dv/checkers/sbm_pushout_checker.sv
dv/checkers/sbm_top_checker.sv
