// register contents the testbench expects
int unsigned resv_shadow[8];
int alpha_shadow[8];
int unsigned irq_enable_shadow = 0;
int unsigned err_shadow = 0;

localparam int ERR_MALFORMED = 1;
localparam int ERR_RESV = 2;
localparam int ERR_APB = 4;

function automatic void clear_shadows();
  for (int c = 0; c < 8; c++) begin
    resv_shadow[c]  = 0;
    alpha_shadow[c] = 0;
  end
  irq_enable_shadow = 0;
  err_shadow = 0;
endfunction

function automatic int unsigned merge_bytes(int unsigned old_value, int unsigned wdata,
                                            bit [3:0] strobe);
  int unsigned value = old_value;
  for (int b = 0; b < 4; b++) if (strobe[b]) value[b*8+:8] = wdata[b*8+:8];
  return value;
endfunction

function automatic bit mapped(int address);
  if (address[1:0] != 0) return 0;
  if (address <= REG_MALFORMED) return 1;
  if (address >= REG_RESV && address < REG_ALPHA + 32) return 1;
  if (address >= REG_PORT_LEN && address < REG_PORT_LEN + 32) return 1;
  return address >= REG_QUEUE_LEN && address < REG_PUSHOUTS + 256;
endfunction

function automatic bit read_only(int address);
  return mapped(address) && address != REG_ERR_STATUS && address != REG_IRQ_ENABLE &&
      !(address >= REG_RESV && address < REG_ALPHA + 32);
endfunction

// apb access with explicit strobes
task automatic csr_access(input bit write, input int address, input int unsigned wdata,
                          input bit [3:0] strobe, output int unsigned rdata, output bit error);
  bit [2:0] protection = 3'($urandom_range(7));
  apb_release = 0;
  @(negedge clk);
  s_apb_psel = 1'b1;
  s_apb_penable = 1'b0;
  s_apb_pwrite = write;
  s_apb_paddr = address;
  s_apb_pwdata = wdata;
  s_apb_pstrb = write ? strobe : 4'h0;
  s_apb_pprot = protection;
  @(negedge clk);
  s_apb_penable = 1'b1;
  @(posedge clk);
  check(s_apb_pready, "apb pready low");
  rdata = s_apb_prdata;
  error = s_apb_pslverr;
  apb_release_strobes = 1;
  apb_release = 1;
endtask

task automatic csr_expect_read(int address, int unsigned expected, int unsigned mask, string what);
  int unsigned value;
  bit error;
  csr_access(0, address, 0, 0, value, error);
  check(!error, $sformatf("%s: read of 0x%03x raised pslverr", what, address));
  check((value & mask) == (expected & mask), $sformatf(
        "%s: 0x%03x reads 0x%08x, expected 0x%08x under mask 0x%08x",
        what,
        address,
        value,
        expected,
        mask
        ));
endtask

// write through the byte strobes, predict the result and keep the model in step
task automatic csr_write(int address, int unsigned wdata, bit [3:0] strobe, bit expect_error);
  int unsigned rdata;
  bit error;
  csr_access(1, address, wdata, strobe, rdata, error);
  check(error == expect_error, $sformatf(
        "write 0x%08x strobe %04b to 0x%03x: pslverr %0d, expected %0d",
        wdata,
        strobe,
        address,
        error,
        expect_error
        ));
  if (error) begin
    err_shadow |= ERR_APB;
    if (address >= REG_RESV && address < REG_RESV + 32) err_shadow |= ERR_RESV;
    return;
  end
  if (address >= REG_RESV && address < REG_RESV + 32) begin
    int c = (address - REG_RESV) / 4;
    resv_shadow[c] = merge_bytes(resv_shadow[c], wdata, strobe) & 32'h1FFFF;
  end else if (address >= REG_ALPHA && address < REG_ALPHA + 32) begin
    int c = (address - REG_ALPHA) / 4;
    int unsigned merged = merge_bytes(alpha_shadow[c] & 'hF, wdata, strobe);
    alpha_shadow[c] = $signed(merged[3:0]);
  end else if (address == REG_IRQ_ENABLE) begin
    irq_enable_shadow = merge_bytes(irq_enable_shadow, wdata, strobe) & 32'h7;
  end else if (address == REG_ERR_STATUS) begin
    if (strobe[0]) err_shadow &= ~(wdata & 32'h7);
  end
endtask

task automatic set_alpha(int cls, int exponent);
  csr_write(REG_ALPHA + 4 * cls, exponent & 'hF, 4'hF, 0);
endtask

task automatic set_resv(int cls, int cells);
  csr_write(REG_RESV + 4 * cls, cells, 4'hF,
            8 * (resv_total() - resv_shadow[cls] + cells) > NUM_CELLS);
endtask

function automatic int resv_total();
  int total = 0;
  for (int c = 0; c < 8; c++) total += resv_shadow[c];
  return total;
endfunction

task automatic check_config(string what);
  for (int c = 0; c < 8; c++) begin
    csr_expect_read(REG_RESV + 4 * c, resv_shadow[c], 32'h1FFFF, what);
    csr_expect_read(REG_ALPHA + 4 * c, alpha_shadow[c] & 'hF, 32'hF, what);
  end
  csr_expect_read(REG_IRQ_ENABLE, irq_enable_shadow, 32'h7, what);
endtask

task automatic check_irq(string what);
  wait_cycles(2);
  check(irq == ((err_shadow & irq_enable_shadow) != 0), $sformatf(
        "%s: irq %0b with ERR_STATUS 0x%0x and IRQ_ENABLE 0x%0x",
        what,
        irq,
        err_shadow,
        irq_enable_shadow
        ));
endtask

task automatic check_reset_values(string what);
  int unsigned build = (PUSHOUT != 0) | (CELL_W << 8) | (READ_LATENCY << 16);
  csr_expect_read(REG_ID, ID_VALUE, 32'hFFFF_FFFF, what);
  csr_expect_read(REG_BUILD, build, 32'h000F_1F01, what);
  csr_expect_read(REG_STATUS, 1, 32'h1, what);
  csr_expect_read(REG_FREE_CELLS, NUM_CELLS, 32'hFFFF_FFFF, what);
  csr_expect_read(REG_ERR_STATUS, 0, 32'h7, what);
  csr_expect_read(REG_IRQ_ENABLE, 0, 32'h7, what);
  csr_expect_read(REG_MALFORMED, 0, 32'hFFFF_FFFF, what);
  for (int c = 0; c < 8; c++) begin
    csr_expect_read(REG_RESV + 4 * c, 0, 32'h1FFFF, what);
    csr_expect_read(REG_ALPHA + 4 * c, 0, 32'hF, what);
  end
  for (int p = 0; p < NUM_PORTS; p++) csr_expect_read(REG_PORT_LEN + 4 * p, 0, 32'hFFFF_FFFF, what);
  for (int q = 0; q < NUM_QUEUES; q++) begin
    csr_expect_read(REG_QUEUE_LEN + 4 * q, 0, 32'hFFFF_FFFF, what);
    csr_expect_read(REG_ADMITS + 4 * q, 0, 32'hFFFF_FFFF, what);
    csr_expect_read(REG_DROPS + 4 * q, 0, 32'hFFFF_FFFF, what);
    csr_expect_read(REG_PUSHOUTS + 4 * q, 0, 32'hFFFF_FFFF, what);
  end
endtask

// the leak check at the end fills the buffer with two jumbo packets on some queues
task automatic restore_for_leak_check();
  for (int c = 0; c < 8; c++) if (resv_shadow[c] != 0) set_resv(c, 0);
  for (int c = 0; c < 8; c++) set_alpha(c, (PUSHOUT == 0) ? 4 : 0);
  wait_cycles(8);
endtask

task automatic test_csr_registers();
  int unsigned value;
  int unsigned previous;
  bit error;
  int id;
  int unmapped[$] = '{'h01C, 'h060, 'h07C, 'h0A0, 'h0FC, 'h500, 'h7F0, 'hFFC};
  int bad_alphas[$] = '{5, 6, 7, 8, 9, 10, 11};
  clear_shadows();

  // reset values after the power-on reset
  check_reset_values("after power-on reset");

  // read-only registers refuse writes and keep their value
  for (int address = 0; address < 'h500; address += 4) begin
    if (!read_only(address)) continue;
    csr_access(0, address, 0, 0, previous, error);
    check(!error, $sformatf("read of 0x%03x raised pslverr", address));
    csr_write(address, 32'hFFFF_FFFF, 4'hF, 1);
    csr_expect_read(address, previous, 32'hFFFF_FFFF, "read-only after a write");
  end
  csr_expect_read(REG_ERR_STATUS, ERR_APB, 32'h7, "after writes to read-only registers");
  csr_write(REG_ERR_STATUS, ERR_APB, 4'hF, 0);
  csr_expect_read(REG_ERR_STATUS, 0, 32'h7, "after clearing the apb error");

  // unmapped addresses, reads and writes
  foreach (unmapped[k]) begin
    check(!mapped(unmapped[k]), $sformatf("0x%03x listed as unmapped", unmapped[k]));
    csr_access(0, unmapped[k], 0, 0, value, error);
    check(error, $sformatf("read of unmapped 0x%03x without pslverr", unmapped[k]));
    err_shadow |= ERR_APB;
    csr_write(unmapped[k], 32'h0000_0001, 4'hF, 1);
  end
  csr_expect_read(REG_ERR_STATUS, ERR_APB, 32'h7, "after unmapped accesses");
  check_config("after unmapped writes");

  // read-write registers take every value of their field
  for (int c = 0; c < 8; c++) begin
    for (int k = -4; k <= 4; k++) begin
      set_alpha(c, k);
      csr_expect_read(REG_ALPHA + 4 * c, k & 'hF, 32'hF, "alpha write");
    end
    set_alpha(c, c % 9 - 4);
  end
  foreach (bad_alphas[k]) csr_write(REG_ALPHA + 4 * (k % 8), bad_alphas[k], 4'hF, 1);
  csr_expect_read(REG_ERR_STATUS, ERR_APB, 32'h7, "after alphas out of range");
  check_config("after alphas out of range");
  for (int c = 0; c < 8; c++) set_resv(c, (c + 1) * NUM_CELLS / 512);
  check_config("reservations");
  for (int value_bits = 0; value_bits < 8; value_bits++) begin
    csr_write(REG_IRQ_ENABLE, value_bits, 4'hF, 0);
    csr_expect_read(REG_IRQ_ENABLE, value_bits, 32'h7, "irq enable");
  end

  // reservation total limit
  for (int c = 0; c < 8; c++) set_resv(c, 0);
  set_resv(0, NUM_CELLS / 8);
  set_resv(1, 1);
  set_resv(0, NUM_CELLS / 8 + 1);
  set_resv(0, NUM_CELLS / 16);
  set_resv(5, NUM_CELLS / 16);
  set_resv(6, 1);
  set_resv(5, NUM_CELLS / 16 - 1);
  set_resv(6, 1);
  set_resv(2, 32'h1FFFF);
  check_config("after reservation limit writes");
  csr_expect_read(REG_ERR_STATUS, ERR_RESV | ERR_APB, 32'h7, "after refused reservations");
  for (int c = 0; c < 8; c++) set_resv(c, 0);

  // byte strobes
  csr_write(REG_RESV + 4 * 3, 32'hFFFF_FF07, 4'b0001, 0);
  csr_expect_read(REG_RESV + 4 * 3, 7, 32'h1FFFF, "resv byte 0 only");
  csr_write(REG_RESV + 4 * 3, 32'h0000_0109, 4'b0010, 1);
  csr_write(REG_RESV + 4 * 3, 32'h0001_0000, 4'b0100, 1);
  csr_write(REG_RESV + 4 * 3, 32'h0000_0009, 4'b1110, 0);
  csr_write(REG_RESV + 4 * 3, 32'h0000_0000, 4'b0000, 0);
  csr_expect_read(REG_RESV + 4 * 3, 7, 32'h1FFFF, "resv after disabled bytes");
  csr_write(REG_RESV + 4 * 3, 32'hFFFF_FF00, 4'b0001, 0);
  csr_write(REG_ALPHA + 4 * 2, 32'hFFFF_FF0C, 4'b0001, 0);
  csr_expect_read(REG_ALPHA + 4 * 2, 'hC, 32'hF, "alpha byte 0 only");
  csr_write(REG_ALPHA + 4 * 2, 32'h0000_0705, 4'b0010, 0);
  csr_expect_read(REG_ALPHA + 4 * 2, 'hC, 32'hF, "alpha with byte 0 disabled");
  csr_write(REG_ALPHA + 4 * 2, 32'h0000_0006, 4'b0001, 1);
  csr_write(REG_IRQ_ENABLE, 32'h0000_0002, 4'hF, 0);
  csr_write(REG_IRQ_ENABLE, 32'h0000_0007, 4'b1110, 0);
  csr_expect_read(REG_IRQ_ENABLE, 2, 32'h7, "irq enable with byte 0 disabled");
  csr_write(REG_IRQ_ENABLE, 32'hFFFF_FF05, 4'b0001, 0);
  csr_expect_read(REG_IRQ_ENABLE, 5, 32'h7, "irq enable byte 0");
  csr_write(REG_IRQ_ENABLE, 0, 4'hF, 0);
  check_config("after strobe writes");

  // sticky error bits, write one to clear, interrupt enables
  csr_write(REG_ERR_STATUS, 32'h7, 4'hF, 0);
  csr_expect_read(REG_ERR_STATUS, 0, 32'h7, "all bits cleared");
  send_and_wait(0, 2, 4, 0, id);
  check(packets[id].code == DROP_MALFORMED, "zero length not malformed");
  err_shadow |= ERR_MALFORMED;
  wait_cycles(4);
  csr_expect_read(REG_ERR_STATUS, ERR_MALFORMED, 32'h7, "after a malformed descriptor");
  check_irq("malformed bit, no enable");
  for (int bits = 1; bits < 8; bits++) begin
    csr_write(REG_IRQ_ENABLE, bits, 4'hF, 0);
    check_irq($sformatf("malformed bit, enable %0x", bits));
  end
  csr_write(REG_ALPHA + 4 * 5, 9, 4'hF, 1);
  csr_expect_read(REG_ERR_STATUS, ERR_MALFORMED | ERR_APB, 32'h7, "alpha refusal");
  set_resv(4, NUM_CELLS);
  csr_expect_read(REG_ERR_STATUS, 32'h7, 32'h7, "all three bits");
  csr_write(REG_IRQ_ENABLE, 0, 4'hF, 0);
  check_irq("all bits, no enable");
  for (int bit_index = 0; bit_index < 3; bit_index++) begin
    csr_write(REG_IRQ_ENABLE, 1 << bit_index, 4'hF, 0);
    check_irq($sformatf("enable bit %0d", bit_index));
  end
  csr_write(REG_IRQ_ENABLE, 32'h7, 4'hF, 0);
  csr_write(REG_ERR_STATUS, 0, 4'hF, 0);
  csr_expect_read(REG_ERR_STATUS, 32'h7, 32'h7, "writing zero clears nothing");
  csr_write(REG_ERR_STATUS, 32'h7, 4'b1110, 0);
  csr_expect_read(REG_ERR_STATUS, 32'h7, 32'h7, "clear with byte 0 disabled");
  csr_read_then_expect_sticky();
  csr_write(REG_ERR_STATUS, ERR_RESV, 4'hF, 0);
  csr_expect_read(REG_ERR_STATUS, ERR_MALFORMED | ERR_APB, 32'h7, "clear bit 1 only");
  check_irq("bits 0 and 2 left");
  csr_write(REG_IRQ_ENABLE, ERR_RESV, 4'hF, 0);
  check_irq("only bit 1 enabled");
  csr_write(REG_IRQ_ENABLE, 32'h7, 4'hF, 0);
  csr_write(REG_ERR_STATUS, ERR_MALFORMED, 4'hF, 0);
  check_irq("bit 2 left");
  csr_write(REG_ERR_STATUS, ERR_APB, 4'hF, 0);
  csr_expect_read(REG_ERR_STATUS, 0, 32'h7, "all cleared one by one");
  check_irq("all cleared");

  // configure, then reset and access in the first cycle after it
  set_resv(1, 8);
  set_alpha(3, -2);
  send_and_wait(1, 3, 1, 300, id);
  send_and_wait(2, 3, 1, 0, id);
  err_shadow |= ERR_MALFORMED;
  check_irq("before the reset");
  apply_reset(8);
  clear_shadows();
  csr_access(0, REG_ID, 0, 0, value, error);
  check(!error && value == ID_VALUE, $sformatf(
        "first access after reset: 0x%08x, pslverr %0b", value, error));
  check(!irq, "irq high after reset");

  // the sweep lasts about NUM_CELLS / 64 cycles, so only a write and a status read fit in it
  csr_write(REG_IRQ_ENABLE, 2, 4'hF, 0);
  csr_access(0, REG_STATUS, 0, 0, value, error);
  check(!error && value[0] == 1'b0, $sformatf(
        "STATUS 0x%0x: the sweep was too short to test an access during it", value));
  check(s_desc_ready == 0 && s_deq_ready == 0, "ready high during the sweep");
  wait_initialization();
  csr_expect_read(REG_IRQ_ENABLE, 2, 32'h7, "write during the sweep");
  csr_write(REG_IRQ_ENABLE, 0, 4'hF, 0);
  check_reset_values("after reset");
  restore_for_leak_check();
endtask

// reading ERR_STATUS does not clear it
task automatic csr_read_then_expect_sticky();
  int unsigned value;
  bit error;
  for (int k = 0; k < 3; k++) csr_access(0, REG_ERR_STATUS, 0, 0, value, error);
  csr_expect_read(REG_ERR_STATUS, err_shadow, 32'h7, "after repeated reads");
endtask

// compare the statistics and occupancy registers against the port events since the last reset
task automatic compare_counters(string what);
  int admits[NUM_QUEUES];
  int drops[NUM_QUEUES];
  int evictions[NUM_QUEUES];
  int port_cells[NUM_PORTS];
  int malformed = 0;
  int free_now;
  foreach (packets[id]) begin
    sbm_packet pkt = packets[id];
    if (pkt.state == PKT_LOST || pkt.verdict_cycle <= last_reset_cycle) continue;
    case (pkt.code)
      ADMIT, ADMIT_PUSHOUT: admits[pkt.queue]++;
      DROP_POLICY, DROP_THRESHOLD: drops[pkt.queue]++;
      DROP_MALFORMED: malformed++;
      default: ;
    endcase
    if (pkt.state == PKT_EVICTED) evictions[pkt.queue]++;
  end
  for (int q = 0; q < NUM_QUEUES; q++) begin
    int cells = queue_cells(q);
    port_cells[q/8] += cells;
    check(sbm_model_queue_len(q) == cells, $sformatf(
          "%s: model holds %0d cells in queue %0d, scoreboard %0d",
          what,
          sbm_model_queue_len(
              q
          ),
          q,
          cells
          ));
    csr_expect_read(REG_QUEUE_LEN + 4 * q, cells, 32'hFFFF_FFFF, $sformatf("%s QUEUE_LEN", what));
    csr_expect_read(REG_ADMITS + 4 * q, admits[q], 32'hFFFF_FFFF, $sformatf("%s ADMITS", what));
    csr_expect_read(REG_DROPS + 4 * q, drops[q], 32'hFFFF_FFFF, $sformatf("%s DROPS", what));
    csr_expect_read(REG_PUSHOUTS + 4 * q, evictions[q], 32'hFFFF_FFFF, $sformatf("%s PUSHOUTS", what
                    ));
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    check(sbm_model_port_len(p) == port_cells[p], $sformatf(
          "%s: model holds %0d cells on port %0d, scoreboard %0d", what, sbm_model_port_len(p), p,
          port_cells[p]));
    csr_expect_read(REG_PORT_LEN + 4 * p, port_cells[p], 32'hFFFF_FFFF, $sformatf(
                    "%s PORT_LEN", what));
  end
  csr_expect_read(REG_MALFORMED, malformed, 32'hFFFF_FFFF, $sformatf("%s MALFORMED", what));
  free_now = free_cell_count();
  csr_expect_read(REG_FREE_CELLS, free_now, 32'hFFFF_FFFF, $sformatf("%s FREE_CELLS", what));
  check(
      sbm_model_count(COUNT_FREE_CELLS) == free_now, $sformatf(
      "%s: model free count %0d, scoreboard %0d", what, sbm_model_count(COUNT_FREE_CELLS), free_now
      ));
endtask

// stop traffic and wait until every window has passed
task automatic quiesce();
  desc_random = 0;
  deq_random  = 0;
  for (int p = 0; p < NUM_PIPES; p++) wr_ready_percent[p] = 100;
  wait_ingress_idle();
  for (int j = 0; j < NUM_PORTS; j++)
    while (deq_busy[j] || s_deq_valid[j] || directed_deq[j].size() != 0) @(posedge clk);
  wait_cycles(READ_LATENCY + FREE_SETTLE + EVICT_SETTLE + SETTLE_CYCLES + 16);
endtask

task automatic test_csr_counters();
  int admitted = 0;
  int dropped = 0;
  int evicted = 0;
  clear_shadows();
  if (PUSHOUT == 0) begin
    set_alpha(0, -2);
    set_alpha(6, 2);
  end
  set_resv(7, NUM_CELLS / 128);
  wait_cycles(8);
  for (int round = 0; round < 4; round++) begin
    port_mode = round % 3;
    length_mode = (round == 2) ? 3 : 1;
    malformed_percent = 3;
    random_traffic(3000, 80, 85, 60, (round == 1) ? 0 : 25);
    quiesce();
    compare_counters($sformatf("round %0d", round));
  end
  malformed_percent = 0;
  foreach (packets[id]) begin
    if (packets[id].code == ADMIT || packets[id].code == ADMIT_PUSHOUT) admitted++;
    if (packets[id].code == DROP_POLICY || packets[id].code == DROP_THRESHOLD) dropped++;
    if (packets[id].state == PKT_EVICTED) evicted++;
  end
  $display("csr_counters: %0d admitted, %0d dropped, %0d evicted, %0d malformed", admitted,
           dropped, evicted, malformed_sent);
  check(admitted > 0 && dropped > 0 && malformed_sent > 0, "traffic too light for the counters");
  check(PUSHOUT == 0 || evicted > 0, "no eviction to count");
  drain();
  compare_counters("after drain");
  restore_for_leak_check();
endtask
