-Irtl
rtl/sbm_csr.v
rtl/sbm_stats.v
dv/checkers/sbm_csr_checker.sv
dv/unit/csr/tb_csr.sv
dv/model/sbm_regs_dpi.c
