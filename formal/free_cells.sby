[tasks]
cells
chunks

[options]
mode bmc
cells: depth 11
chunks: depth 15

[engines]
smtbmc --nopresat bitwuzla

[script]
cells: read_slang -I. sbm_fifo.v sbm_ram_1r1w.v sbm_free_cells_bank.v sbm_free_cells_alloc.v sbm_free_cells.v sbm_free_cells_formal.sv --top sbm_free_cells_formal -G CHECK_CELLS=1
chunks: read_slang -I. sbm_fifo.v sbm_ram_1r1w.v sbm_free_cells_bank.v sbm_free_cells_alloc.v sbm_free_cells.v sbm_free_cells_formal.sv --top sbm_free_cells_formal -G CHECK_CELLS=0
prep -top sbm_free_cells_formal
memory_map
opt -fast

[files]
rtl/sbm_defs.vh
rtl/sbm_fifo.v
rtl/sbm_ram_1r1w.v
rtl/sbm_free_cells_bank.v
rtl/sbm_free_cells_alloc.v
rtl/sbm_free_cells.v
formal/free_cells/sbm_free_cells_formal.sv
