[options]
mode prove

[engines]
abc pdr

[script]
read_slang sbm_fifo.v sbm_fifo_formal.sv --top sbm_fifo_formal
prep -top sbm_fifo_formal

[files]
rtl/sbm_fifo.v
formal/fifo/sbm_fifo_formal.sv
