// Buffer manager types

package stm_bufmgr_pkg;

  import stm_pkg::*;

  // Lanes per queue list
  localparam int LANES = 4;
  localparam int LANE_W = 2;

  // Code widths of the descriptor and link words
  localparam int DESC_CODE_W = DESC_W + stm_secded_pkg::check_bits(DESC_W);
  localparam int LINK_CODE_W = DESC_IDX_W + stm_secded_pkg::check_bits(DESC_IDX_W);

  // Copies of the link memory: the dequeue reads copy 0 and the flush copy 1
  localparam int LINK_COPIES = 2;

  // Reset values of the admission tables
  localparam logic [COUNT_W-1:0] QUEUE_MAX_RESET = COUNT_W'(65536);
  localparam logic [COUNT_W-1:0] GROUP_MAX_RESET = COUNT_W'(65536);

  typedef logic [DESC_IDX_W-1:0] stm_entry_t;

  // Queue configuration, one copy per pipeline
  typedef struct packed {
    logic               enable;
    logic [GROUP_W-1:0] group;
    logic [COUNT_W-1:0] max;
    logic [COUNT_W-1:0] reserved;
  } stm_bm_qcfg_t;

  // Enqueue-side lane tails
  typedef struct packed {stm_entry_t [LANES-1:0] tail;} stm_bm_tail_t;

  // Enqueue-side count and lane starts, one copy per pipeline
  typedef struct packed {
    logic [COUNT_W-1:0]    count;
    stm_entry_t [LANES-1:0] first;
  } stm_bm_first_t;

  // Dequeue-side count and head source per lane, one copy per pipeline
  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [LANES-1:0]   linked;
  } stm_bm_deq_t;

  // Group maximum and enqueue-side occupancy count
  typedef struct packed {
    logic [COUNT_W-1:0] max;
    logic [COUNT_W-1:0] count;
  } stm_bm_genq_t;

  // Operation of the enqueue pipeline: an admission or a table access
  typedef struct packed {
    logic               valid;
    logic               cfg;
    logic               in_range;
    stm_desc_t          desc;
    logic [QUEUE_W-1:0] queue_id;
    logic [GROUP_W-1:0] group;
    logic               write;
    logic [7:0]         table_id;
    logic [15:0]        index;
    logic [63:0]        data;
  } stm_bm_enq_op_t;

  // Operation of the dequeue pipeline: one pick, or the old group's side of a
  // QUEUE write
  typedef struct packed {
    logic               valid;
    logic               move;
    logic               flush;
    logic               restore;
    logic               in_range;
    logic [QUEUE_W-1:0] queue_id;
    logic [PORT_W-1:0]  port;
    logic [GROUP_W-1:0] group;
  } stm_bm_deq_op_t;

  // Dequeue after the meeting stage
  typedef struct packed {
    logic               valid;
    logic               found;
    logic               chase;
    logic [QUEUE_W-1:0] queue_id;
    logic [PORT_W-1:0]  port;
    logic [LANE_W-1:0]  lane;
    stm_entry_t         entry;
  } stm_bm_read_op_t;

  // Queue state taken by a flush at M: the dequeue count, the length and the
  // entry at the head of each lane
  typedef struct packed {
    logic [COUNT_W-1:0]     count;
    logic [COUNT_W-1:0]     len;
    stm_entry_t [LANES-1:0] head;
  } stm_bm_snap_t;

  // Advancing cycles after a QUEUE write in which A holds back its queue
  localparam int FENCE_CYCLES = 3;

  // Queue length above a share, zero below it
  function automatic logic [COUNT_W-1:0] above(input logic [COUNT_W-1:0] len,
                                               input logic [COUNT_W-1:0] share);
    return (len > share) ? len - share : '0;
  endfunction

endpackage
