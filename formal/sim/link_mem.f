-f dv/unit/link_mem/files.f
formal/link_mem/sbm_link_mem_sva.sv
