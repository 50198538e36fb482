+incdir+rtl
rtl/sbm_admit_step.v
rtl/sbm_admit_loop.v
syn/sbm_admit_loop_timed.v
