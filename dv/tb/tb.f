-f rtl/sbm_po.f
-f dv/checkers/checkers.f
-Idv/tb
dv/tb/tb.sv
dv/model/sbm_model.c
dv/model/sbm_ideal.c
dv/model/sbm_regs_dpi.c
