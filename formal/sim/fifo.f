rtl/sbm_fifo.v
formal/fifo/sbm_fifo_sva.sv
formal/sim/tb_fifo_sva.sv
