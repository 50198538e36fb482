# Every branch of the slot chain assigns slot_fill, so the value cleared
# ahead of the chain is never read.

[gold]
read_slang -I gold gold/sbm_free_cells_alloc.v -G NUM_CELLS=256 --top sbm_free_cells_alloc
prep -top sbm_free_cells_alloc
memory_map

[gate]
read_slang -I gate gate/sbm_free_cells_alloc.v -G NUM_CELLS=256 --top sbm_free_cells_alloc
prep -top sbm_free_cells_alloc
memory_map

[strategy sat]
use sat
depth 1
