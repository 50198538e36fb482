`include "sbm_defs.vh"

module sbm_admit_track #(
    parameter int NUM_CELLS = 256,
    parameter int READ_LATENCY = 4,
    parameter int PORTS_USED = 8,
    parameter int CLASSES_USED = 8,
    parameter int CW = $clog2(NUM_CELLS),
    parameter int NW = CW + 1
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0] s_desc_valid,
    input logic [3:0] s_desc_ready,
    input logic [3:0] m_verdict_valid,
    input logic [3:0] adm_stat_valid,

    input logic [ 3:0] adm_valid,
    input logic [23:0] adm_queue,
    input logic [27:0] adm_cells,

    input logic [     3:0] tr_append_valid,
    input logic [     3:0] tr_append_last,
    input logic [    23:0] tr_append_queue,
    input logic [    55:0] tr_append_length,
    input logic [4*CW-1:0] tr_append_cell0,

    input logic [ 7:0] occ_start_valid,
    input logic [47:0] occ_start_queue,
    input logic [55:0] occ_start_cells,
    input logic [ 7:0] occ_start_window,

    input logic [7:0] m_deq_valid,
    input logic [7:0] m_deq_ready,
    input logic [7:0] m_deq_empty,

    input logic [ 3:0] po_report_valid,
    input logic [23:0] po_report_queue,
    input logic [ 3:0] po_report_beyond,
    input logic [27:0] po_report_covered,
    input logic [27:0] po_report_surplus,

    input logic [   63:0] dec_region_open,
    input logic [64*9-1:0] dec_region_cells,
    input logic [   NW-1:0] dec_free,

    input logic [   64*NW-1:0] occ_queue_len,
    input logic [   64*NW-1:0] occ_queue_elig,
    input logic [    8*NW-1:0] occ_port_len,
    input logic [ 64*16*7-1:0] occ_window_cells,
    input logic [64*16*CW-1:0] occ_window_first,
    input logic [    64*5-1:0] occ_window_count,
    input logic [        63:0] occ_beyond_open,
    input logic [      NW-1:0] adm_free_count,

    input logic [      3:0] adm_claim_valid,
    input logic [     11:0] adm_claim_port,
    input logic [    159:0] adm_claim_named,
    input logic [32*CW-1:0] adm_claim_first,

    input logic [ 7:0] dq_start_req,
    input logic [23:0] dq_start_class,
    input logic [ 7:0] occ_start_empty,

    // limits of a legal environment
    output logic [      3:0] first_beat,
    output logic [64*NW-1:0] waiting,
    output logic [64*NW-1:0] outside,
    output logic [ 64*7-1:0] bottom_cells,
    output logic [     63:0] head_in_window,
    output logic [64*NW-1:0] beyond_left,
    output logic [64*NW-1:0] below_left,
    output logic [     63:0] region_young,
    output logic [     63:0] surplus_last,
    output logic [ 64*5-1:0] named_left,
    output logic [ 8*NW-1:0] started_left,
    output logic [      7:0] start_pending,
    output logic [     23:0] start_pending_class,

    // checks
    output logic free_ok,
    output logic conserved_ok,
    output logic counts_ok,
    output logic stat_ok,
    output logic verdict_ok,
    output logic named_ok,
    output logic start_ok,
    output logic region_ok,

    // progress
    output logic [3:0] claim_count,
    output logic [3:0] named_count,
    output logic       region_count,
    output logic [3:0] report_count,
    output logic       surplus_count
);

  localparam int QUEUES = 64;
  localparam int LANES = 4;
  localparam int PORTS = 8;
  localparam int CLASSES = 8;
  localparam int ENTRIES = `SBM_WINDOW_PACKETS;
  localparam int COUNT_W = `SBM_WINDOW_COUNT_W;
  localparam int CELLS_W = `SBM_PKT_CELLS_W;
  localparam int NAMED_W = `SBM_NAMED_W;
  localparam int LEN_W = `SBM_LEN_W;
  localparam int SUM_W = NW + 8;
  localparam int CREDIT_STAGES = READ_LATENCY + 1;

  function automatic logic [NW-1:0] length_cells(input logic [LEN_W-1:0] length);
    return NW'(length[LEN_W-1:`SBM_CELL_SHIFT]) + NW'(length[`SBM_CELL_SHIFT-1:0] != '0);
  endfunction

  // first beats of a packet on each lane
  logic [LANES-1:0] in_packet_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) in_packet_reg <= '0;
    else
      for (int lane = 0; lane < LANES; lane++)
      if (tr_append_valid[lane]) in_packet_reg[lane] <= !tr_append_last[lane];
  end

  assign first_beat = tr_append_valid & ~in_packet_reg;

  // descriptors accepted in the last four cycles
  logic [3:0] accepted_reg[4];

  always_ff @(posedge clk) begin
    if (!rst_n) for (int stage = 0; stage < 4; stage++) accepted_reg[stage] <= '0;
    else begin
      accepted_reg[0] <= s_desc_valid & s_desc_ready;
      for (int stage = 1; stage < 4; stage++) accepted_reg[stage] <= accepted_reg[stage-1];
    end
  end

  assign stat_ok    = adm_stat_valid == accepted_reg[2];
  assign verdict_ok = m_verdict_valid == accepted_reg[3];

  // started cells not yet read, and reads not yet credited
  logic [NW-1:0] started_reg[PORTS];
  logic [   3:0] credit_reg [CREDIT_STAGES];
  logic [   3:0] beats;

  always_comb begin
    beats = '0;
    for (int port = 0; port < PORTS; port++)
    beats = beats + 4'(m_deq_valid[port] & m_deq_ready[port] & ~m_deq_empty[port]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) started_reg[port] <= '0;
      for (int stage = 0; stage < CREDIT_STAGES; stage++) credit_reg[stage] <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++)
      started_reg[port] <= started_reg[port]
          + (occ_start_valid[port] ? NW'(occ_start_cells[port*CELLS_W+:CELLS_W]) : '0)
          - NW'(m_deq_valid[port] & m_deq_ready[port] & ~m_deq_empty[port]);
      credit_reg[0] <= beats;
      for (int stage = 1; stage < CREDIT_STAGES; stage++) credit_reg[stage] <= credit_reg[stage-1];
    end
  end

  always_comb
    for (int port = 0; port < PORTS; port++) started_left[port*NW+:NW] = started_reg[port];

  // start requests wait for their answer
  logic [ 7:0] pending_reg;
  logic [23:0] pending_class_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) pending_reg <= '0;
    else pending_reg <= dq_start_req & ~occ_start_valid & ~occ_start_empty;
    pending_class_reg <= dq_start_class;
  end

  assign start_pending = pending_reg;
  assign start_pending_class = pending_class_reg;

  // conservation of the free budget
  logic [SUM_W-1:0] accounted;

  always_comb begin
    accounted = SUM_W'(adm_free_count);
    for (int queue = 0; queue < QUEUES; queue++)
    accounted = accounted + SUM_W'(occ_queue_len[queue*NW+:NW]);
    for (int port = 0; port < PORTS; port++) accounted = accounted + SUM_W'(started_reg[port]);
    for (int stage = 0; stage < CREDIT_STAGES; stage++)
    accounted = accounted + SUM_W'(credit_reg[stage]);
  end

  assign free_ok = adm_free_count <= NW'(NUM_CELLS) && dec_free <= NW'(NUM_CELLS);
  assign conserved_ok = accounted == SUM_W'(NUM_CELLS);

  // per-queue and per-port counts
  always_comb begin
    counts_ok = 1'b1;
    for (int port = 0; port < PORTS; port++) begin
      logic [NW+2:0] port_sum;
      port_sum = '0;
      for (int class_index = 0; class_index < CLASSES; class_index++) begin
        logic [NW-1:0] len;
        logic [NW-1:0] elig;
        len  = occ_queue_len[(port*CLASSES+class_index)*NW+:NW];
        elig = occ_queue_elig[(port*CLASSES+class_index)*NW+:NW];
        if (elig > len || len > NW'(NUM_CELLS)) counts_ok = 1'b0;
        port_sum = port_sum + (NW + 3)'(len);
      end
      if (port_sum != (NW + 3)'(occ_port_len[port*NW+:NW])) counts_ok = 1'b0;
    end
  end

  // cell numbers named by a claim since they were last committed
  logic [NUM_CELLS-1:0] named_reg;
  logic [NUM_CELLS-1:0] named_add[QUEUES];
  logic [   QUEUES-1:0] queue_named_ok;
  logic [   QUEUES-1:0] queue_start_ok;
  logic [   QUEUES-1:0] queue_region_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) named_reg <= '0;
    else begin
      logic [NUM_CELLS-1:0] value;
      value = named_reg;
      for (int lane = 0; lane < LANES; lane++)
      if (first_beat[lane]) value[tr_append_cell0[lane*CW+:CW]] = 1'b0;
      for (int queue = 0; queue < QUEUES; queue++) value = value | named_add[queue];
      named_reg <= value;
    end
  end

  genvar port_index;
  genvar class_index;
  generate
    for (port_index = 0; port_index < PORTS; port_index++) begin : g_port
      for (class_index = 0; class_index < CLASSES; class_index++) begin : g_class
        localparam int QUEUE = port_index * CLASSES + class_index;

        if (port_index < PORTS_USED && class_index < CLASSES_USED) begin : g_used
          logic [NW-1:0] elig;
          logic [NW-1:0] window_total;
          logic [CELLS_W-1:0] bottom;
          logic [COUNT_W-1:0] count;
          logic start_here;
          logic start_window;
          logic [NW-1:0] start_cells;

          assign elig = occ_queue_elig[QUEUE*NW+:NW];
          assign count = occ_window_count[QUEUE*COUNT_W+:COUNT_W];
          assign start_here = occ_start_valid[port_index] &&
              occ_start_queue[port_index*6+:6] == 6'(QUEUE);
          assign start_window = start_here && occ_start_window[port_index];
          assign start_cells = start_here ? NW'(occ_start_cells[port_index*CELLS_W+:CELLS_W]) : '0;

          always_comb begin
            window_total = '0;
            bottom = '0;
            for (int entry = 0; entry < ENTRIES; entry++) begin
              if (entry < count)
                window_total = window_total
                    + NW'(occ_window_cells[(QUEUE*ENTRIES+entry)*CELLS_W+:CELLS_W]);
              if (entry + 1 == count)
                bottom = occ_window_cells[(QUEUE*ENTRIES+entry)*CELLS_W+:CELLS_W];
            end
          end

          assign head_in_window[QUEUE] = count != '0 && elig == window_total;
          assign outside[QUEUE*NW+:NW] = elig - window_total;
          assign bottom_cells[QUEUE*CELLS_W+:CELLS_W] = bottom;

          // admitted cells waiting for their commit
          logic [NW-1:0] waiting_reg;

          always_ff @(posedge clk) begin
            if (!rst_n) waiting_reg <= '0;
            else begin
              logic [NW-1:0] value;
              value = waiting_reg;
              for (int lane = 0; lane < LANES; lane++) begin
                if (adm_valid[lane] && adm_queue[lane*6+:6] == 6'(QUEUE))
                  value = value + NW'(adm_cells[lane*CELLS_W+:CELLS_W]);
                if (tr_append_valid[lane] && tr_append_last[lane] &&
                    tr_append_queue[lane*6+:6] == 6'(QUEUE))
                  value = value - length_cells(tr_append_length[lane*LEN_W+:LEN_W]);
              end
              waiting_reg <= value;
            end
          end

          assign waiting[QUEUE*NW+:NW] = waiting_reg;

          // reports on this queue
          logic [6:0] covered;
          logic [6:0] surplus;
          logic [NAMED_W-1:0] named_reports;

          always_comb begin
            covered = '0;
            surplus = '0;
            named_reports = '0;
            for (int lane = 0; lane < LANES; lane++) begin
              if (po_report_valid[lane] && po_report_queue[lane*6+:6] == 6'(QUEUE)) begin
                if (po_report_beyond[lane]) begin
                  covered = covered + po_report_covered[lane*7+:7];
                  surplus = surplus + po_report_surplus[lane*7+:7];
                end else named_reports = named_reports + 1'b1;
              end
            end
          end

          // claimed region as the specification defines it, in the exact state: the
          // straddler's uncovered cells go first to the later claims, this cycle's included
          logic [NW-1:0] beyond_reg;
          logic [NW-1:0] below_reg;
          logic [6:0] covered_reg;
          logic [6:0] surplus_reg;
          logic [1:0] young_reg;
          logic [NW-1:0] beyond_next;
          logic [NW-1:0] below_next;
          logic [NW-1:0] later;
          logic [NW-1:0] credit;
          logic [NW-1:0] leftover;
          logic [NW-1:0] below;
          wire [8:0] region_cells = dec_region_cells[QUEUE*9+:9];
          wire  [  NW-1:0] outside_before = elig - window_total
              - ((start_here && !start_window) ? start_cells : '0);

          always_comb begin
            later = beyond_reg - NW'(covered_reg) + NW'(region_cells);
            credit = (NW'(surplus_reg) < later) ? NW'(surplus_reg) : later;
            leftover = NW'(surplus_reg) - credit;
            beyond_next = later - credit;
            below = below_reg - start_cells;
            if (dec_region_open[QUEUE] &&
                (beyond_reg == '0 || outside_before - NW'(region_cells) < below))
              below = outside_before - NW'(region_cells);
            below_next = (below > leftover) ? below - leftover : '0;
            if (beyond_next == '0) below_next = '0;
          end

          always_ff @(posedge clk) begin
            if (!rst_n) begin
              beyond_reg  <= '0;
              below_reg   <= '0;
              covered_reg <= '0;
              surplus_reg <= '0;
              young_reg   <= '0;
            end else begin
              beyond_reg  <= beyond_next;
              below_reg   <= below_next;
              covered_reg <= covered;
              surplus_reg <= surplus;
              young_reg   <= {young_reg[0], dec_region_open[QUEUE]};
            end
          end

          assign beyond_left[QUEUE*NW+:NW] = (beyond_next > NW'(region_cells)) ?
              beyond_next - NW'(region_cells) : '0;
          assign below_left[QUEUE*NW+:NW] = below_next;
          assign region_young[QUEUE] = dec_region_open[QUEUE] || young_reg != '0;
          assign surplus_last[QUEUE] = surplus_reg != '0;

          assign queue_start_ok[QUEUE] = !(start_here && beyond_reg != '0) || start_cells <= below_reg;
          assign queue_region_ok[QUEUE] = occ_beyond_open[QUEUE] == (beyond_reg != '0);

          // window of the decision cycle, kept until its claim records
          logic [ENTRIES*CW-1:0] first_reg[2];
          logic [COUNT_W-1:0] count_reg[2];
          logic [1:0] start_window_reg;

          always_ff @(posedge clk) begin
            first_reg[0] <= occ_window_first[QUEUE*ENTRIES*CW+:ENTRIES*CW];
            first_reg[1] <= first_reg[0];
            count_reg[0] <= count;
            count_reg[1] <= count_reg[0];
            start_window_reg <= {start_window_reg[0], start_window};
          end

          // named packets: from the top down, in pipe order, in the window, never twice
          logic [NAMED_W-1:0] named_sum;

          always_comb begin
            logic [COUNT_W:0] popped;
            logic [COUNT_W:0] usable;
            named_add[QUEUE] = '0;
            queue_named_ok[QUEUE] = 1'b1;
            named_sum = '0;
            popped = '0;
            usable = (COUNT_W + 1)'(count_reg[1]) - (COUNT_W + 1)'(start_window_reg[1]);
            for (int lane = 0; lane < LANES; lane++) begin
              logic [NAMED_W-1:0] named;
              logic [CW-1:0] first;
              logic found;
              logic [COUNT_W:0] position;
              named = (adm_claim_valid[lane] && adm_claim_port[lane*3+:3] == 3'(port_index)) ?
                  adm_claim_named[(lane*CLASSES+class_index)*NAMED_W+:NAMED_W] : '0;
              first = adm_claim_first[(lane*CLASSES+class_index)*CW+:CW];
              found = 1'b0;
              position = '0;
              for (int entry = 0; entry < ENTRIES; entry++) begin
                if (!found && entry < count_reg[1] && first_reg[1][entry*CW+:CW] == first) begin
                  found = 1'b1;
                  position = (COUNT_W + 1)'(entry);
                end
              end
              if (named != '0) begin
                if (!found || position != popped || position + (COUNT_W + 1)'(named) > usable)
                  queue_named_ok[QUEUE] = 1'b0;
                for (int entry = 0; entry < ENTRIES; entry++) begin
                  if (entry >= position && entry < position + (COUNT_W + 1)'(named)) begin
                    if (named_reg[first_reg[1][entry*CW+:CW]] ||
                        named_add[QUEUE][first_reg[1][entry*CW+:CW]])
                      queue_named_ok[QUEUE] = 1'b0;
                    named_add[QUEUE][first_reg[1][entry*CW+:CW]] = 1'b1;
                  end
                end
                popped = position + (COUNT_W + 1)'(named);
              end
              named_sum = named_sum + named;
            end
          end

          // named packets whose eviction is not yet reported
          logic [NAMED_W-1:0] named_left_reg;

          always_ff @(posedge clk) begin
            if (!rst_n) named_left_reg <= '0;
            else named_left_reg <= named_left_reg + named_sum - named_reports;
          end

          assign named_left[QUEUE*NAMED_W+:NAMED_W] = named_left_reg;

        end else begin : g_unused
          logic named_any;

          always_comb begin
            named_any = 1'b0;
            for (int lane = 0; lane < LANES; lane++)
            if (adm_claim_valid[lane] && adm_claim_port[lane*3+:3] == 3'(port_index) &&
                adm_claim_named[(lane*CLASSES+class_index)*NAMED_W+:NAMED_W] != '0)
              named_any = 1'b1;
          end

          assign named_add[QUEUE] = '0;
          assign queue_named_ok[QUEUE] = !named_any;
          assign queue_start_ok[QUEUE] = 1'b1;
          assign queue_region_ok[QUEUE] = !occ_beyond_open[QUEUE];
          assign head_in_window[QUEUE] = 1'b0;
          assign outside[QUEUE*NW+:NW] = '0;
          assign bottom_cells[QUEUE*CELLS_W+:CELLS_W] = '0;
          assign waiting[QUEUE*NW+:NW] = '0;
          assign beyond_left[QUEUE*NW+:NW] = '0;
          assign below_left[QUEUE*NW+:NW] = '0;
          assign region_young[QUEUE] = 1'b0;
          assign surplus_last[QUEUE] = 1'b0;
          assign named_left[QUEUE*NAMED_W+:NAMED_W] = '0;
        end
      end
    end
  endgenerate

  assign named_ok  = &queue_named_ok;
  assign start_ok  = &queue_start_ok;
  assign region_ok = &queue_region_ok;

  // what the stimulus reached this cycle
  always_comb begin
    claim_count  = '0;
    named_count  = '0;
    report_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      claim_count  = claim_count + 4'(adm_claim_valid[lane]);
      report_count = report_count + 4'(po_report_valid[lane]);
      if (adm_claim_valid[lane])
        for (int class_index = 0; class_index < CLASSES; class_index++)
        named_count = named_count + 4'(adm_claim_named[(lane*CLASSES+class_index)*NAMED_W+:NAMED_W] != '0);
    end
    region_count  = dec_region_open != '0;
    surplus_count = 1'b0;
    for (int lane = 0; lane < LANES; lane++)
    if (po_report_valid[lane] && po_report_beyond[lane] && po_report_surplus[lane*7+:7] != '0)
      surplus_count = 1'b1;
  end

endmodule
