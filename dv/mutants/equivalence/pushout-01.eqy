[gold]
read_slang -I gold gold/sbm_fifo.v gold/sbm_pushout.v -G NUM_CELLS=256 --top sbm_pushout
prep -top sbm_pushout
memory_map

[gate]
read_slang -I gate gate/sbm_fifo.v gate/sbm_pushout.v -G NUM_CELLS=256 --top sbm_pushout
prep -top sbm_pushout
memory_map

# the round-robin pick is compared only through the walk state it loads
[match *]
gold-nomatch pick
gold-nomatch candidates
gold-nomatch later_mask
gate-nomatch pick
gate-nomatch candidates
gate-nomatch later_mask

[strategy pdr]
use sby
engine abc pdr
