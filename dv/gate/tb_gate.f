// the top-level testbench around sbm_top with unit netlists; the runner adds the netlists,
// the copy of the RTL top as sbm_top_units, and the cell and macro models
+incdir+rtl
+define+SBM_GATE_LEVEL
dv/gate/sbm_top_gate.sv
dv/checkers/sbm_top_checker.sv
dv/checkers/sbm_cover.sv
-Idv/tb
dv/tb/tb.sv
dv/model/sbm_model.c
dv/model/sbm_ideal.c
dv/model/sbm_regs_dpi.c
