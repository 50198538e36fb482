`include "sbm_defs.vh"

module sbm_csr_checker #(
    parameter NUM_CELLS = 65536
) (
    input logic            clk,
    input logic            rst_n,
    input logic            s_apb_psel,
    input logic            s_apb_penable,
    input logic            s_apb_pwrite,
    input logic [    11:0] s_apb_paddr,
    input logic [    31:0] s_apb_pwdata,
    input logic [     3:0] s_apb_pstrb,
    input logic [     2:0] s_apb_pprot,
    input logic            s_apb_pready,
    input logic [    31:0] s_apb_prdata,
    input logic            s_apb_pslverr,
    input logic            irq,
    input logic [8*17-1:0] csr_resv,
    input logic [ 8*4-1:0] csr_alpha,
    input logic [8*20-1:0] resv_room_reg
);

  localparam int CLASSES = `SBM_CLASSES;
  localparam int RESV_W = 17;
  localparam int ALPHA_W = `SBM_ALPHA_W;

  // register map as plain integers
  localparam int ID = int'(`SBM_REG_ID);
  localparam int BUILD = int'(`SBM_REG_BUILD);
  localparam int STATUS = int'(`SBM_REG_STATUS);
  localparam int FREE_CELLS = int'(`SBM_REG_FREE_CELLS);
  localparam int ERR_STATUS = int'(`SBM_REG_ERR_STATUS);
  localparam int IRQ_ENABLE = int'(`SBM_REG_IRQ_ENABLE);
  localparam int MALFORMED = int'(`SBM_REG_MALFORMED);
  localparam int RESV_BASE = int'(`SBM_REG_RESV_BASE);
  localparam int ALPHA_BASE = int'(`SBM_REG_ALPHA_BASE);
  localparam int PORT_LEN_BASE = int'(`SBM_REG_PORT_LEN_BASE);
  localparam int QUEUE_LEN_BASE = int'(`SBM_REG_QUEUE_LEN_BASE);
  localparam int ADMIT_BASE = int'(`SBM_REG_ADMIT_BASE);
  localparam int PUSHOUT_BASE = int'(`SBM_REG_PUSHOUT_BASE);
  localparam int ALPHA_MIN = `SBM_ALPHA_MIN;
  localparam int ALPHA_MAX = `SBM_ALPHA_MAX;

  logic setup;
  logic access;
  logic done;
  int address;
  int index;
  logic [RESV_W-1:0] mask;
  logic [RESV_W-1:0] resv_new;
  logic [ALPHA_W-1:0] alpha_new;
  logic hit_resv;
  logic hit_alpha;
  logic mapped;
  logic read_only;
  logic resv_over;
  logic alpha_bad;
  logic expect_error;
  logic resv_written;
  logic alpha_written;
  int written_index;
  logic [RESV_W-1:0] written_resv;
  logic [ALPHA_W-1:0] written_alpha;
  int resv_total;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign done = access && s_apb_pready;
  assign address = int'(s_apb_paddr);
  assign index = int'(s_apb_paddr[4:2]);
  assign mask = {s_apb_pstrb[2], {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};

  // register map, decoded independently of the rtl
  always_comb begin
    hit_resv = address >= RESV_BASE && address < RESV_BASE + 4 * CLASSES && address % 4 == 0;
    hit_alpha = address >= ALPHA_BASE && address < ALPHA_BASE + 4 * CLASSES && address % 4 == 0;
    read_only = address inside {ID, BUILD, STATUS, FREE_CELLS, MALFORMED} ||
        (address >= PORT_LEN_BASE && address < PORT_LEN_BASE + 4 * `SBM_PORTS) ||
        (address >= QUEUE_LEN_BASE && address < QUEUE_LEN_BASE + 4 * `SBM_QUEUES) ||
        (address >= ADMIT_BASE && address < PUSHOUT_BASE + 4 * `SBM_QUEUES);
    mapped = address % 4 == 0 &&
        (read_only || address inside {ERR_STATUS, IRQ_ENABLE} || hit_resv || hit_alpha);

    resv_new = (csr_resv[index*RESV_W+:RESV_W] & ~mask[RESV_W-1:0]) |
        (s_apb_pwdata[RESV_W-1:0] & mask[RESV_W-1:0]);
    resv_total = 0;
    for (int c = 0; c < CLASSES; c++)
    resv_total += (c == index) ? int'(resv_new) : int'(csr_resv[c*RESV_W+:RESV_W]);
    resv_over = 8 * resv_total > NUM_CELLS;

    alpha_new = (csr_alpha[index*ALPHA_W+:ALPHA_W] & ~mask[ALPHA_W-1:0]) |
        (s_apb_pwdata[ALPHA_W-1:0] & mask[ALPHA_W-1:0]);
    alpha_bad = int'($signed(alpha_new)) < ALPHA_MIN || int'($signed(alpha_new)) > ALPHA_MAX;

    if (!mapped) expect_error = 1'b1;
    else if (!s_apb_pwrite) expect_error = 1'b0;
    else if (read_only) expect_error = 1'b1;
    else if (hit_resv) expect_error = resv_over;
    else if (hit_alpha) expect_error = alpha_bad;
    else expect_error = 1'b0;
  end

  // accepted configuration writes, checked a cycle later
  always_ff @(posedge clk) begin
    resv_written  <= rst_n && done && s_apb_pwrite && !s_apb_pslverr && hit_resv;
    alpha_written <= rst_n && done && s_apb_pwrite && !s_apb_pslverr && hit_alpha;
    written_index <= index;
    written_resv  <= resv_new;
    written_alpha <= alpha_new;
  end

  // apb protocol
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_penable |-> s_apb_psel)
  else $error("penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup || access && !s_apb_pready |=> $stable(
      {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot}
  ))
  else $error("transfer changed before its access phase ended");

  a_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) access && !s_apb_pready |=> access)
  else $error("access phase ended with pready low");

  a_single_access_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !s_apb_penable)
  else $error("access phase went on after pready");

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == 4'd0)
  else $error("pstrb set on a read");

  // A transfer is sampled in a cycle with psel and rst_n high and pready low, and completes in
  // the next cycle unless that cycle is in reset. A transfer that the master holds through a
  // reset is therefore sampled again in the first cycle out of reset.
  a_ready_timing :
  assert property (@(posedge clk)
      s_apb_pready == (rst_n && $past(rst_n) && $past(s_apb_psel) && !$past(s_apb_pready)))
  else $error("pready %0b, expected %0b", s_apb_pready, !s_apb_pready);

  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !$isunknown(
      {s_apb_prdata, s_apb_pslverr}
  ))
  else $error("unknown read data or pslverr in the access phase");

  a_known_irq :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("unknown irq");

  // pslverr rules
  a_error_only_in_access :
  assert property (@(posedge clk) s_apb_pslverr |-> done && rst_n)
  else $error("pslverr outside the last cycle of an access phase");

  a_error_expected :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> s_apb_pslverr == expect_error)
  else
    $error(
        "pslverr %0b for %s of 0x%03h, expected %0b",
        s_apb_pslverr,
        s_apb_pwrite ? "write" : "read",
        s_apb_paddr,
        expect_error
    );

  a_refused_write_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done && s_apb_pwrite && s_apb_pslverr |=> $stable(
      csr_resv
  ) && $stable(
      csr_alpha
  ))
  else $error("refused write changed a reservation or alpha");

  a_resv_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    resv_written |-> csr_resv[written_index*RESV_W+:RESV_W] == written_resv)
  else $error("accepted reservation write not applied");

  a_alpha_write_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    alpha_written |-> csr_alpha[written_index*ALPHA_W+:ALPHA_W] == written_alpha)
  else $error("accepted alpha write not applied");

  // the sampled rst_n keeps an attempt at a reset edge from comparing with the reset values
  a_config_only_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !(done && s_apb_pwrite) |=> $stable(
      csr_resv
  ) && $stable(
      csr_alpha
  ))
  else $error("reservation or alpha changed without a write");

  // register invariants
  always @(posedge clk) begin
    int total;
    total = 0;
    for (int c = 0; c < CLASSES; c++) total += int'(csr_resv[c*RESV_W+:RESV_W]);
    if (rst_n) begin
      a_resv_capacity :
      assert (8 * total <= NUM_CELLS)
      else $error("reservations %0d exceed the buffer", total);
      for (int c = 0; c < CLASSES; c++) begin
        int exponent;
        a_resv_room :
        assert (int'(resv_room_reg[c*20+:20]) ==
            NUM_CELLS / CLASSES - total + int'(csr_resv[c*RESV_W+:RESV_W]))
        else $error("room of class %0d is %0d", c, resv_room_reg[c*20+:20]);
        exponent = int'($signed(csr_alpha[c*ALPHA_W+:ALPHA_W]));
        a_alpha_range :
        assert (exponent >= ALPHA_MIN && exponent <= ALPHA_MAX)
        else $error("alpha of class %0d out of range", c);
      end
    end
  end

  a_reset_values :
  assert property (@(posedge clk) !rst_n |=> csr_resv == '0 && csr_alpha == '0 && !irq)
  else $error("reservations, alphas or irq not cleared by reset");

endmodule

bind sbm_csr sbm_csr_checker #(.NUM_CELLS(NUM_CELLS)) csr_checker (.*);
