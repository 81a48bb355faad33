// Stettler-TM shared types

package stm_pkg;

  // Full-size figures
  localparam int QUEUES_MAX = 4096;
  localparam int GROUPS_MAX = 256;
  localparam int PORTS_MAX = 16;
  localparam int FLOWS_MAX = 4096;
  localparam int ROB_MAX = 1024;
  localparam int DESCRIPTORS_MAX = 65536;
  localparam int CALENDAR_SLOTS = 16;

  // Identifier widths, fixed at the full size
  localparam int QUEUE_W = 12;
  localparam int GROUP_W = 8;
  localparam int PORT_W = 4;
  localparam int FLOW_W = 12;
  localparam int TICKET_W = 12;
  localparam int ROB_W = 10;
  localparam int DESC_IDX_W = 16;
  localparam int COUNT_W = 17;
  localparam int LEN_W = 14;
  localparam int FLAGS_W = 6;
  localparam int PTR_W = 32;
  localparam int CREDIT_W = 16;
  localparam int PRIO_W = 3;
  localparam int CLASSES = 8;
  localparam int QUANTUM_W = 20;

  // Frame lengths in bytes
  localparam int LEN_MIN = 64;
  localparam int LEN_MAX = 9216;

  // Port timing
  localparam int TICKET_LATENCY = 3;
  localparam int PICK_SKID = 8;
  localparam int NOTICE_SKID = 8;
  localparam int CFG_ACK_TIMEOUT = 64;
  localparam int OFFER_LEFT_W = 4;

  // Time and shaping
  localparam int TIME_W = 48;
  localparam int RATE_W = 33;
  localparam int RATE_FRAC = 26;
  localparam int BURST_W = 24;
  localparam int SHAPER_LATENCY = 10;
  localparam int BUDGET_W = 6;
  localparam int BUDGET_MAX = 63;

  // Lowest non-zero rate, 1 Mb/s at 450 MHz in bytes per cycle
  localparam logic [RATE_W-1:0] RATE_MIN = RATE_W'(18641);

  typedef logic [PORT_W-1:0] stm_port_t;

  // Descriptor as carried on the completion and dequeue ports
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [LEN_W-1:0]   len;
    logic [FLAGS_W-1:0] flags;
    logic [PTR_W-1:0]   ptr;
  } stm_desc_t;

  localparam int DESC_W = $bits(stm_desc_t);

  // Arbitration modes of a group or port
  typedef enum logic [1:0] {
    ARB_SP     = 2'd0,
    ARB_DWRR   = 2'd1,
    ARB_SHAPED = 2'd2
  } stm_arb_e;

  // Release mode of a ticket
  typedef enum logic {
    MODE_ORDERED   = 1'b0,
    MODE_UNORDERED = 1'b1
  } stm_mode_e;

  // Drop reasons, also the per-reason counter index
  typedef enum logic [2:0] {
    DROP_QUEUE      = 3'd0,
    DROP_GROUP      = 3'd1,
    DROP_SHARED     = 3'd2,
    DROP_POOL       = 3'd3,
    DROP_ERROR      = 3'd4,
    DROP_FLUSH      = 3'd5,
    DROP_QUARANTINE = 3'd6
  } stm_drop_e;

  localparam int DROP_REASONS = 7;

  // Table identifiers of the indirect window
  typedef enum logic [7:0] {
    TBL_FLOW        = 8'h01,
    TBL_QUEUE       = 8'h02,
    TBL_QUEUE_STAT  = 8'h03,
    TBL_QUEUE_DROP  = 8'h04,
    TBL_GROUP_ADM   = 8'h05,
    TBL_QUEUE_SCHED = 8'h06,
    TBL_GROUP_SCHED = 8'h07,
    TBL_PORT        = 8'h08,
    TBL_CALENDAR    = 8'h09,
    TBL_PORT_SCHED  = 8'h0A,
    TBL_QUEUE_SHAPE = 8'h0B,
    TBL_GROUP_SHAPE = 8'h0C,
    TBL_PORT_SHAPE  = 8'h0D,
    TBL_LAYOUT_CAL  = 8'h0E,
    TBL_LAYOUT_PORT = 8'h0F,
    TBL_LAYOUT_GRP  = 8'h10,
    TBL_LAYOUT      = 8'h11
  } stm_table_e;

  // Config bus request, a one-cycle pulse
  typedef struct packed {
    logic        valid;
    logic        write;
    logic [7:0]  table_id;
    logic [15:0] index;
    logic [63:0] data;
  } stm_cfg_req_t;

  // Config bus response, a one-cycle pulse from the table owner
  typedef struct packed {
    logic        ack;
    logic        error;
    logic [63:0] data;
  } stm_cfg_rsp_t;

  // Global configuration from direct registers
  typedef struct packed {
    logic [31:0]        timeout;
    logic [31:0]        resync_interval;
    logic [31:0]        watchdog_interval;
    logic [COUNT_W-1:0] shared_max;
    logic [31:0]        engine_lifetime;
  } stm_gcfg_t;

  // Ordered release counters
  typedef struct packed {
    logic [31:0] tickets;
    logic [31:0] completions;
    logic [31:0] duplicates;
    logic [31:0] late;
    logic [31:0] out_of_window;
    logic [31:0] skips;
    logic [31:0] released;
    logic [31:0] unordered;
    logic [31:0] timeouts;
    logic [31:0] ecc_single;
    logic [31:0] ecc_double;
  } stm_order_cnt_t;

  // Buffer manager counters
  typedef struct packed {
    logic [31:0]                   accepted;
    logic [31:0]                   dequeued;
    logic [DROP_REASONS-1:0][31:0] drops;
    logic [COUNT_W-1:0]            free_count;
    logic [31:0]                   ecc_single;
    logic [31:0]                   ecc_double;
    logic [31:0]                   ecc_dropped;
    logic [COUNT_W-1:0]            queued;
    logic [COUNT_W-1:0]            in_flight;
  } stm_buf_cnt_t;

  // Port pacer counters
  typedef struct packed {
    logic [31:0] sent;
    logic [31:0] resyncs;
  } stm_pacer_cnt_t;

  // SECDED event of one decoder
  typedef struct packed {
    logic                  single;
    logic                  double;
    logic [DESC_IDX_W-1:0] addr;
  } stm_ecc_evt_t;

  // Helpers
  function automatic logic len_ok(input logic [LEN_W-1:0] len);
    return (len >= LEN_W'(LEN_MIN)) && (len <= LEN_W'(LEN_MAX));
  endfunction

endpackage
