-f dv/unit/free_cells/files.f
formal/free_cells/sbm_free_cells_sva.sv
