-Irtl
rtl/sbm_admit.v
rtl/sbm_occupancy.v
dv/checkers/sbm_admit_checker.sv
dv/checkers/sbm_occupancy_checker.sv
dv/unit/admit/tb_admit.sv
