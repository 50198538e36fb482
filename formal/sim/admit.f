+incdir+rtl
rtl/sbm_admit_step.v
rtl/sbm_admit_loop.v
rtl/sbm_admit.v
rtl/sbm_occupancy.v
formal/admit/sbm_admit_track.sv
formal/admit/sbm_admit_sva.sv
formal/admit/tb_admit_sva.sv
