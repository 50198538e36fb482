`include "sbm_defs.vh"

module sbm_free_cells_bank #(
    parameter LOCAL_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire               sweep_write,
    input wire [LOCAL_W-1:0] sweep_local,
    input wire               sweep_last,

    input wire                        op_valid,
    input wire                        op_pop,
    input wire [         LOCAL_W-1:0] op_local,
    input wire [`SBM_CHUNK_CELLS-1:0] op_mask,

    input  wire               pop_read,
    output wire               list_nonempty,
    output wire [LOCAL_W-1:0] list_read_local,

    output wire                        take_valid,
    output wire [         LOCAL_W-1:0] take_local,
    output wire [`SBM_CHUNK_CELLS-1:0] take_mask
);

  localparam CHUNK_CELLS = `SBM_CHUNK_CELLS;
  localparam DEPTH = 1 << LOCAL_W;
  localparam COUNT_W = LOCAL_W + 1;

  // entry {listed, free mask}
  localparam ENTRY_W = CHUNK_CELLS + 1;
  localparam LISTED_BIT = CHUNK_CELLS;

  // read stage
  reg                    issue_valid_reg;
  reg                    issue_pop_reg;
  reg  [    LOCAL_W-1:0] issue_local_reg;
  reg  [CHUNK_CELLS-1:0] issue_mask_reg;

  // modify stage
  reg                    modify_valid_reg;
  reg                    modify_pop_reg;
  reg  [    LOCAL_W-1:0] modify_local_reg;
  reg  [CHUNK_CELLS-1:0] modify_mask_reg;

  // last write, forwarded because the RAM returns old data on a same-cycle read
  reg                    forward_valid_reg;
  reg  [    LOCAL_W-1:0] forward_local_reg;
  reg  [    ENTRY_W-1:0] forward_entry_reg;

  wire [    ENTRY_W-1:0] mask_read_entry;
  wire                   forward_hit = forward_valid_reg && (forward_local_reg == modify_local_reg);
  wire [    ENTRY_W-1:0] modify_old = forward_hit ? forward_entry_reg : mask_read_entry;
  wire                   modify_old_listed = modify_old[LISTED_BIT];
  wire [CHUNK_CELLS-1:0] modify_old_mask = modify_old[CHUNK_CELLS-1:0];
  wire [CHUNK_CELLS-1:0] merged_mask = modify_old_mask | modify_mask_reg;
  wire [    ENTRY_W-1:0] modify_entry = modify_pop_reg ? {ENTRY_W{1'b0}} : {1'b1, merged_mask};
  wire                   list_push = modify_valid_reg && !modify_pop_reg && !modify_old_listed;

  assign take_valid = modify_valid_reg && modify_pop_reg;
  assign take_local = modify_local_reg;
  assign take_mask  = merged_mask;

  // mask storage, shared with the sweep
  wire               mask_write = sweep_write || modify_valid_reg;
  wire [LOCAL_W-1:0] mask_write_local = sweep_write ? sweep_local : modify_local_reg;
  wire [ENTRY_W-1:0] mask_write_entry = sweep_write ? {1'b1, {CHUNK_CELLS{1'b1}}} : modify_entry;

  sbm_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_mask_ram (
      .clk         (clk),
      .read_enable (issue_valid_reg),
      .read_addr   (issue_local_reg),
      .read_data   (mask_read_entry),
      .write_enable(mask_write),
      .write_addr  (mask_write_local),
      .write_data  (mask_write_entry)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg   <= 1'b0;
      issue_pop_reg     <= 1'b0;
      issue_local_reg   <= {LOCAL_W{1'b0}};
      issue_mask_reg    <= {CHUNK_CELLS{1'b0}};
      modify_valid_reg  <= 1'b0;
      modify_pop_reg    <= 1'b0;
      modify_local_reg  <= {LOCAL_W{1'b0}};
      modify_mask_reg   <= {CHUNK_CELLS{1'b0}};
      forward_valid_reg <= 1'b0;
      forward_local_reg <= {LOCAL_W{1'b0}};
      forward_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      issue_valid_reg   <= op_valid;
      issue_pop_reg     <= op_pop;
      issue_local_reg   <= op_local;
      issue_mask_reg    <= op_mask;
      modify_valid_reg  <= issue_valid_reg;
      modify_pop_reg    <= issue_pop_reg;
      modify_local_reg  <= issue_local_reg;
      modify_mask_reg   <= issue_mask_reg;
      forward_valid_reg <= modify_valid_reg;
      forward_local_reg <= modify_local_reg;
      forward_entry_reg <= modify_entry;
    end
  end

  // chunk list of this bank, which never holds more than its own chunks
  reg  [LOCAL_W-1:0] list_head_reg;
  reg  [LOCAL_W-1:0] list_tail_reg;
  reg  [COUNT_W-1:0] list_count_reg;
  reg  [COUNT_W-1:0] list_count_next;

  // The late pop read selects among precomputed counts, written as an AND-OR because synthesis
  // folded a priority select back into an adder behind the pop read.
  wire [COUNT_W-1:0] list_count_up = list_count_reg + 1'b1;
  wire [COUNT_W-1:0] list_count_down = list_count_reg - 1'b1;

  wire               count_up = list_push && !pop_read;
  wire               count_down = pop_read && !list_push;

  always @(*) begin
    list_count_next = ({COUNT_W{count_up}} & list_count_up) |
        ({COUNT_W{count_down}} & list_count_down) |
        ({COUNT_W{!count_up && !count_down}} & list_count_reg);
  end

  wire               list_write = sweep_write || list_push;
  wire [LOCAL_W-1:0] list_write_addr = sweep_write ? sweep_local : list_tail_reg;
  wire [LOCAL_W-1:0] list_write_local = sweep_write ? sweep_local : modify_local_reg;

  assign list_nonempty = (list_count_reg != {COUNT_W{1'b0}});

  sbm_ram_1r1w #(
      .WIDTH(LOCAL_W),
      .DEPTH(DEPTH)
  ) u_list_ram (
      .clk         (clk),
      .read_enable (pop_read),
      .read_addr   (list_head_reg),
      .read_data   (list_read_local),
      .write_enable(list_write),
      .write_addr  (list_write_addr),
      .write_data  (list_write_local)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      list_head_reg  <= {LOCAL_W{1'b0}};
      list_tail_reg  <= {LOCAL_W{1'b0}};
      list_count_reg <= {COUNT_W{1'b0}};
    end else if (sweep_write) begin
      if (sweep_last) list_count_reg <= DEPTH[COUNT_W-1:0];
    end else begin
      if (pop_read) list_head_reg <= list_head_reg + 1'b1;
      if (list_push) list_tail_reg <= list_tail_reg + 1'b1;
      list_count_reg <= list_count_next;
    end
  end

endmodule
