[options]
mode bmc
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I. sbm_admit.v sbm_occupancy.v sbm_admit_formal.sv --top sbm_admit_formal
prep -top sbm_admit_formal

[files]
rtl/sbm_defs.vh
rtl/sbm_admit.v
rtl/sbm_occupancy.v
formal/admit/sbm_admit_formal.sv
