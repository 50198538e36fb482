`ifndef SBM_DEFS_VH
`define SBM_DEFS_VH

// geometry
`define SBM_PIPES          4
`define SBM_PORTS          8
`define SBM_CLASSES        8
`define SBM_QUEUES         64
`define SBM_PORT_W         3
`define SBM_CLASS_W        3
`define SBM_QUEUE_W        6
`define SBM_PIPE_W         2

// cells and packets
`define SBM_CELL_BYTES     128
`define SBM_CELL_SHIFT     7
`define SBM_CHUNK_CELLS    4
`define SBM_CHUNK_SHIFT    2
`define SBM_LEN_W          14
`define SBM_MAX_LEN        9216
`define SBM_MAX_CELLS      72
`define SBM_PKT_CELLS_W    7

// requests a dequeue port holds from handshake to last beat
`define SBM_DEQ_REQUESTS   4

// cells of a byte length held in a variable of SBM_LEN_W bits
`define SBM_LENGTH_CELLS(length) \
  (length[`SBM_LEN_W-1:`SBM_CELL_SHIFT] + {{(`SBM_PKT_CELLS_W - 1){1'b0}}, |length[`SBM_CELL_SHIFT-1:0]})

// largest overshoot of a whole-packet eviction past its claim
`define SBM_EVICT_OVERSHOOT 71

// verdict codes
`define SBM_VERDICT_W              3
`define SBM_VERDICT_ADMIT          3'd0
`define SBM_VERDICT_ADMIT_PUSHOUT  3'd1
`define SBM_VERDICT_DROP_POLICY    3'd2
`define SBM_VERDICT_DROP_THRESHOLD 3'd3
`define SBM_VERDICT_DROP_MALFORMED 3'd4

// run link entry: {prev2, prev, next, eop_mask, count_minus_one}
`define SBM_RUN_COUNT_W    2
`define SBM_RUN_EOP_W      4
`define SBM_RUN_W(cw)      (`SBM_RUN_COUNT_W + `SBM_RUN_EOP_W + 3 * (cw))
`define SBM_RUN_COUNT_LSB  0
`define SBM_RUN_EOP_LSB    2
`define SBM_RUN_NEXT_LSB   6
`define SBM_RUN_PREV_LSB(cw)  (6 + (cw))
`define SBM_RUN_PREV2_LSB(cw) (6 + 2 * (cw))

// link memory banks, chosen by the low chunk bits of a run's first cell
`define SBM_LINK_BANK_W(cw) ((((cw) - 3) < 4) ? ((cw) - 3) : 4)

// row of an address inside its bank: the bits above the bank field, then the cell in its chunk
`define SBM_LINK_ROW(addr, cw, bw) {addr[(cw)-1:`SBM_CHUNK_SHIFT+(bw)], addr[`SBM_CHUNK_SHIFT-1:0]}

// Packet records are banked by the low cell bits instead, so the one-cell
// packets that a queue stores in one chunk fall on different banks.
`define SBM_RECORD_BANK_LSB 0
`define SBM_RECORD_ROW(addr, cw, bw) addr[(cw)-1:(bw)]

// packet record, stored under the packet's first cell: {last_run, length}
`define SBM_PKT_W(cw)      (`SBM_LEN_W + (cw))

// free-run request: {count_minus_one, first_cell}, cells contiguous in one chunk
`define SBM_FREE_W(cw)     ((cw) + `SBM_RUN_COUNT_W)

// dt alpha exponent, two's complement, -4 to 4
`define SBM_ALPHA_W        4
`define SBM_ALPHA_MIN      (-4)
`define SBM_ALPHA_MAX      4

// apb register map, byte addresses
`define SBM_APB_ADDR_W     12
`define SBM_REG_ID             12'h000
`define SBM_REG_BUILD          12'h004
`define SBM_REG_STATUS         12'h008
`define SBM_REG_FREE_CELLS     12'h00C
`define SBM_REG_ERR_STATUS     12'h010
`define SBM_REG_IRQ_ENABLE     12'h014
`define SBM_REG_MALFORMED      12'h018
`define SBM_REG_RESV_BASE      12'h020
`define SBM_REG_ALPHA_BASE     12'h040
`define SBM_REG_PORT_LEN_BASE  12'h080
`define SBM_REG_QUEUE_LEN_BASE 12'h100
`define SBM_REG_ADMIT_BASE     12'h200
`define SBM_REG_DROP_BASE      12'h300
`define SBM_REG_PUSHOUT_BASE   12'h400

`define SBM_ID_VALUE       32'h5342_4D31

// error status bits
`define SBM_ERR_MALFORMED  0
`define SBM_ERR_RESV       1
`define SBM_ERR_APB        2
`define SBM_ERR_BITS       3

// decision path timing, in cycles
`define SBM_VERDICT_LATENCY 4
`define SBM_COMMIT_DELAY    2
`define SBM_FREE_DELAY      2
`define SBM_REPORT_DELAY    2
`define SBM_REG_DELAY       2
`define SBM_RESV_LAG        4
`define SBM_START_BEAT      2

// link memory terms of the start bound, in cycles: a head advance after a
// start and the splice of a committed packet; the start bound adds the walks
`define SBM_START_HEAD_BOUND   264
`define SBM_START_SPLICE_BOUND 1875
`define SBM_START_LINK_BOUND   1877

// eviction deadline in cycles, from a push-out verdict to the unlink of the
// last walk of its claim, which follows the event of the claim's last packet
`define SBM_EVICT_WINDOW(cells) (608856 + 15080 * ((cells) - 1))

// per-queue windows and commit sequence
`define SBM_WINDOW_PACKETS  16
`define SBM_WINDOW_COUNT_W  5
`define SBM_WINDOW_SUM_W    11
`define SBM_WINDOW_TRACK    32
`define SBM_TRACK_COUNT_W   6
`define SBM_TRACK_SUM_W     12
`define SBM_SEQ_W           16
`define SBM_RESV_W          17

// claim record fifo, and the window of its oldest records that the dispatcher reads
`define SBM_CLAIM_DEPTH       32
`define SBM_CLAIM_PTR_W       5
`define SBM_CLAIM_COUNT_W     6
`define SBM_CLAIM_AFULL_FREE  24
`define SBM_CLAIM_WINDOW      4
`define SBM_CLAIM_WINDOW_W    2

// claim record, per class: {seq, first_cell, beyond, named}
`define SBM_NAMED_W         5
`define SBM_BEYOND_W        7
`define SBM_TAKEN_W         8
`define SBM_CLAIM_CLASS_W(cw) (`SBM_NAMED_W + `SBM_BEYOND_W + (cw) + `SBM_SEQ_W)
`define SBM_CLAIM_NAMED_LSB   0
`define SBM_CLAIM_BEYOND_LSB  5
`define SBM_CLAIM_FIRST_LSB   12
`define SBM_CLAIM_SEQ_LSB(cw) (12 + (cw))

// eviction report covered and surplus cells
`define SBM_COVERED_W       7
`define SBM_SURPLUS_W       7

// beyond cells that the four arrivals of a cycle claim from one queue
`define SBM_REGION_CELLS_W  9

// cycles a queue stays held after a walk's unlink, so that the straddler
// credit reaches the push-out engine before the next walk of the queue
`define SBM_WALK_HOLD       2

// narrow signed changes within one decision cycle, and the bound that saturated counts keep
`define SBM_DELTA_W         12
`define SBM_DELTA_LIMIT     1023

`endif
