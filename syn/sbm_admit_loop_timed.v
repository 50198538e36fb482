`include "sbm_defs.vh"

// registers on every loop input and output, so that the loop is timed flop to flop
module sbm_admit_loop_timed #(
    parameter NUM_CELLS = 65536,
    parameter NW = $clog2(NUM_CELLS) + 1,
    parameter IN_W = 7836 + 141 * NW,
    parameter OUT_W = 1548 + 137 * NW
) (
    input  wire clk,
    input  wire [IN_W-1:0] in_bits,
    output wire [OUT_W-1:0] out_bits
);

  reg [IN_W-1:0] in_reg;
  reg [OUT_W-1:0] out_reg;
  wire [OUT_W-1:0] out_next;
  always @(posedge clk) begin
    in_reg  <= in_bits;
    out_reg <= out_next;
  end
  assign out_bits = out_reg;

  sbm_admit_loop #(
      .NUM_CELLS(NUM_CELLS),
      .PUSHOUT  (1)
  ) loop (
      .arrival_valid    (in_reg[0+:4]),
      .arrival_malformed(in_reg[4+:4]),
      .arrival_port     (in_reg[8+:12]),
      .arrival_class    (in_reg[20+:12]),
      .arrival_cells    (in_reg[32+:28]),
      .arrival_hold     (in_reg[60+:4*NW]),
      .resv             (in_reg[60+4*NW+:136]),
      .alpha            (in_reg[196+4*NW+:32]),
      .free_in          (in_reg[228+4*NW+:NW]),
      .queue_len        (in_reg[228+5*NW+:64*NW]),
      .queue_elig       (in_reg[228+69*NW+:64*NW]),
      .port_len         (in_reg[228+133*NW+:8*NW]),
      .window_cells     (in_reg[228+141*NW+:7168]),
      .window_count     (in_reg[7396+141*NW+:320]),
      .start_valid      (in_reg[7716+141*NW+:8]),
      .start_queue      (in_reg[7724+141*NW+:48]),
      .start_cells      (in_reg[7772+141*NW+:56]),
      .start_window     (in_reg[7828+141*NW+:8]),
      .free_out         (out_next[0+:NW]),
      .queue_len_out    (out_next[NW+:64*NW]),
      .queue_elig_out   (out_next[65*NW+:64*NW]),
      .port_len_out     (out_next[129*NW+:8*NW]),
      .window_pops      (out_next[137*NW+:320]),
      .region_open      (out_next[137*NW+320+:64]),
      .region_cells     (out_next[137*NW+384+:576]),
      .code             (out_next[137*NW+960+:12]),
      .admitted         (out_next[137*NW+972+:4]),
      .claimed          (out_next[137*NW+976+:4]),
      .victim_port      (out_next[137*NW+980+:12]),
      .victim_class     (out_next[137*NW+992+:12]),
      .named            (out_next[137*NW+1004+:160]),
      .beyond           (out_next[137*NW+1164+:224]),
      .offset           (out_next[137*NW+1388+:160])
  );
endmodule
