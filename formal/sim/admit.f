+incdir+rtl
rtl/sbm_admit.v
rtl/sbm_occupancy.v
formal/admit/sbm_admit_sva.sv
formal/sim/tb_admit_sva.sv
