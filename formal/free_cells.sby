[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I. sbm_ram_1r1w.v sbm_free_cells.v sbm_free_cells_formal.sv --top sbm_free_cells_formal
prep -top sbm_free_cells_formal
memory_map

[files]
rtl/sbm_defs.vh
rtl/sbm_ram_1r1w.v
rtl/sbm_free_cells.v
formal/free_cells/sbm_free_cells_formal.sv
