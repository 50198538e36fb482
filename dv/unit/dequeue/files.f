-timescale 1ns/1ps
+incdir+rtl
rtl/sbm_fifo.v
rtl/sbm_dequeue_port.v
rtl/sbm_dequeue.v
dv/checkers/sbm_dequeue_checker.sv
dv/unit/dequeue/tb_dequeue.sv
