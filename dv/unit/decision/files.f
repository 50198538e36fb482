-Irtl
rtl/sbm_admit_step.v
rtl/sbm_admit_loop.v
rtl/sbm_admit.v
rtl/sbm_occupancy.v
dv/checkers/sbm_admit_checker.sv
dv/checkers/sbm_occupancy_checker.sv
dv/unit/decision/tb_decision.sv
dv/unit/decision/tb_decision.c
dv/model/sbm_model.c
