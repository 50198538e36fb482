+incdir+rtl
dv/gate/sbm_top_gate.sv
dv/gate/tb_gate_reset.sv
