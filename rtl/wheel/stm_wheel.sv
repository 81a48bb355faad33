// Calendar wheel

module stm_wheel #(
    parameter int NODES         = 4096,
    parameter int FINE_SLOTS    = 1024,
    parameter int COARSE_SLOTS  = 1024,
    parameter int FINE_CYCLES   = 64,
    parameter int COARSE_CYCLES = 65536,
    parameter int NODE_W        = (NODES > 1) ? $clog2(NODES) : 1,
    parameter int TIME_W        = 32
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_now,
    input  logic              i_park_valid,
    input  logic [NODE_W-1:0] i_park_node,
    input  logic [TIME_W-1:0] i_park_due,
    output logic              o_park_ready,
    input  logic              i_unlink_valid,
    input  logic [NODE_W-1:0] i_unlink_node,
    output logic              o_unlink_ready,
    output logic              o_unlink_done,
    output logic              o_unlink_found,
    output logic              o_return_valid,
    output logic [NODE_W-1:0] o_return_node,
    input  logic              i_return_ready,
    output logic              o_init_done
);

  localparam int FINE_SHIFT = $clog2(FINE_CYCLES);
  localparam int SLOT_W = $clog2(FINE_SLOTS);
  localparam int COARSE_W = $clog2(COARSE_SLOTS);
  localparam int TICK_W = TIME_W - FINE_SHIFT;
  localparam int SPAN_W = TICK_W - SLOT_W;
  localparam int SEQ_W = TIME_W;
  localparam int RAM_LISTS = FINE_SLOTS + COARSE_SLOTS;
  localparam int RAM_LIST_W = $clog2(RAM_LISTS);
  localparam int LIST_W = RAM_LIST_W + 1;
  localparam int STAGING = 1 << RAM_LIST_W;
  localparam int ENTRY_W = NODE_W + SEQ_W + SLOT_W;
  localparam int INFO_W = LIST_W + 1;
  localparam int OPS_DEPTH = 4;
  localparam int OPS_W = $clog2(OPS_DEPTH);

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [SEQ_W-1:0]  seq;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  typedef struct packed {
    entry_t [1:0]           head;
    logic [1:0][NODE_W-1:0] tail;
  } lists_t;

  typedef struct packed {
    logic [LIST_W-1:0] list;
    logic              lane;
  } info_t;

  localparam int WORD_W = $bits(lists_t);

  typedef enum logic [1:0] {
    OP_PARK   = 2'd0,
    OP_MOVE   = 2'd1,
    OP_UNLINK = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e          kind;
    logic [NODE_W-1:0] node;
    logic [TICK_W-1:0] due;
    logic [SEQ_W-1:0]  seq;
    logic              fresh;
  } op_t;

  // Elaboration checks
  if (COARSE_CYCLES != FINE_SLOTS * FINE_CYCLES) begin : g_bad_spans
    $error("A coarse slot must span the fine wheel exactly");
  end
  if ((1 << FINE_SHIFT) != FINE_CYCLES || (1 << SLOT_W) != FINE_SLOTS ||
      (1 << COARSE_W) != COARSE_SLOTS) begin : g_bad_powers
    $error("Slot counts and lengths must be powers of two");
  end

  // Init
  logic init_done_r;
  logic mem_init_done;
  logic ram_hold;

  // Node state
  logic [NODES-1:0] parked_r;
  logic [RAM_LISTS-1:0] listed0_r;
  logic [RAM_LISTS-1:0] listed1_r;
  logic [RAM_LISTS-1:0] toggle_r;
  logic [1:0] staging_listed_r;
  logic staging_toggle_r;

  // Op queue
  op_t ops_r[OPS_DEPTH];
  logic [OPS_W-1:0] ops_head_r;
  logic [OPS_W-1:0] ops_tail_r;
  logic [OPS_W:0] ops_count_r;
  logic park_take;
  logic unlink_take;
  logic [OPS_W-1:0] unlink_slot;
  op_t ops_head;
  // Only the slot of a rounded due time matters, so its low bits go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TIME_W-1:0] park_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TICK_W-1:0] park_tick;
  logic [TIME_W-1:0] park_ahead;
  logic park_fresh;
  logic [OPS_DEPTH-1:0] ops_used;
  logic [OPS_DEPTH-1:0] ops_hold;
  logic drain_hold;

  // Issue
  logic move_valid_r;
  entry_t move_entry_r;
  logic issue_ops;
  logic issue_move;
  logic issue;
  logic hazard;
  op_t issue_op;
  logic [SLOT_W-1:0] issue_slot;

  // Pipeline
  logic b1_valid_r;
  op_t b1_op_r;
  logic [SLOT_W-1:0] b1_slot_r;
  info_t info_rd;
  logic [INFO_W-1:0] info_rd_raw;
  logic [LIST_W-1:0] b1_list;
  logic b1_lane;
  logic b1_drain;
  logic b2_valid_r;
  op_t b2_op_r;
  logic [SLOT_W-1:0] b2_slot_r;
  logic [LIST_W-1:0] b2_list_r;
  logic b2_lane_r;
  logic b2_drain_r;
  logic c_valid_r;
  op_t c_op_r;
  logic [SLOT_W-1:0] c_slot_r;
  logic [LIST_W-1:0] c_list_r;
  logic c_lane_r;
  logic c_drain_r;

  // Park classification
  logic [TICK_W-1:0] due_delta;
  logic [SPAN_W-1:0] span_delta;
  logic [SPAN_W-1:0] drain_span;
  logic [SLOT_W-1:0] drain_slot;
  logic drain_half;
  logic park_to_drain;
  logic [LIST_W-1:0] park_list;
  logic [LIST_W-1:0] move_list;

  // Slot upkeep
  logic [TICK_W-1:0] drain_tick_r;
  logic [TIME_W-1:0] now_r;
  logic [TIME_W-1:0] now_next;
  logic [TICK_W-1:0] now_tick_r;
  logic [SLOT_W-1:0] next_slot_r;
  logic [SPAN_W-1:0] next_span_r;
  logic due_same_span;
  logic due_next_span;
  logic [TICK_W-1:0] lag;
  logic slot_ending_r;
  logic b2_next_slot;
  logic b2_source;
  logic time_ready;
  logic half_ready;
  logic cascade_done_r;
  logic cascade_open_r;
  logic [LIST_W-1:0] cascade_list_r;
  logic [LIST_W-1:0] cascade_source;
  logic cascade_bound;
  logic moves_in_flight;
  logic drain_clear;
  logic advance_want;
  logic open_want;
  logic pick_advance;
  logic pick_open;
  logic pick_close;
  logic keep_rd_en;
  logic [LIST_W-1:0] keep_rd_addr;
  logic drain_load_r;
  logic cascade_load_r;
  logic [LIST_W-1:0] load_list_r;
  logic [1:0] load_valid;
  lists_t keep_rd;

  // RAM ports
  logic info_rd_en;
  logic info_wr_en;
  logic [NODE_W-1:0] info_wr_addr;
  info_t info_wr_data;
  lists_t lists_rd;
  logic lists_wr_en;
  logic [LIST_W-1:0] lists_wr_addr;
  lists_t lists_wr_data;
  logic prev_wr_en;
  logic [NODE_W-1:0] prev_wr_addr;
  logic [NODE_W-1:0] prev_wr_data;
  logic [NODE_W-1:0] prev_rd;
  logic next_wr_en;
  logic [NODE_W-1:0] next_wr_addr;
  entry_t next_wr_data;
  entry_t next_rd;
  logic drain_rd_en;
  logic [NODE_W-1:0] drain_rd_addr;
  logic [ENTRY_W-1:0] drain_rd_data;
  logic cascade_rd_en;
  logic [NODE_W-1:0] cascade_rd_addr;
  logic [ENTRY_W-1:0] cascade_rd_data;

  // Cursors
  logic drain_pop;
  logic drain_pop_ready;
  // A return needs only the node of a popped entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] drain_pop_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic drain_empty;
  logic [1:0] drain_valid;
  logic [1:0][NODE_W-1:0] drain_head;
  logic [1:0][NODE_W-1:0] drain_tail;
  logic cascade_pop;
  logic cascade_pop_ready;
  logic [ENTRY_W-1:0] cascade_pop_entry;
  logic cascade_empty;
  logic [1:0] cascade_valid;
  logic [1:0][NODE_W-1:0] cascade_head;
  logic [1:0][NODE_W-1:0] cascade_tail;
  logic [1:0][ENTRY_W-1:0] load_head;

  // Final stage
  logic c_parked_r;
  logic b2_parked;
  logic c_park;
  logic c_move;
  logic c_unlink;
  logic c_append;
  logic [LIST_W-1:0] c_target;
  logic c_in_drain;
  logic c_in_cascade;
  logic c_in_drain_r;
  logic c_in_cascade_r;
  logic c_open;
  logic [1:0] b2_listed;
  logic b2_toggle;
  logic [1:0] c_listed_r;
  logic c_toggle_r;
  logic [1:0] c_valid;
  logic [1:0][NODE_W-1:0] c_head;
  logic [1:0][NODE_W-1:0] c_tail;
  logic c_park_lane;
  entry_t c_entry;
  logic c_found;
  logic c_hit_return;
  logic c_hit_move;
  logic c_in_transit;
  logic c_is_head;
  logic c_is_tail;
  logic c_lane;
  logic c_set_listed;
  logic c_clear_listed;
  logic append_drain;
  logic append_cascade;
  logic unlink_drain;
  logic unlink_cascade;

  // Return stage
  logic out_valid_r;
  logic [NODE_W-1:0] out_node_r;
  logic held_valid_r;
  logic [NODE_W-1:0] held_node_r;
  logic [NODE_W-1:0] shown_node;
  logic out_take;
  logic taken_r;
  logic [NODE_W-1:0] taken_node_r;
  logic unlink_done_r;
  logic unlink_found_r;

  // Init
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= mem_init_done;
    end
  end

  assign o_init_done    = init_done_r;

  // Accept parks and unlinks into the op queue
  assign o_park_ready   = init_done_r && (int'(ops_count_r) <= OPS_DEPTH - 2);
  assign o_unlink_ready = o_park_ready;
  assign park_take      = i_park_valid && o_park_ready;
  assign unlink_take    = i_unlink_valid && o_unlink_ready;
  assign unlink_slot    = park_take ? ops_tail_r + 1'b1 : ops_tail_r;
  assign ops_head       = ops_r[ops_head_r];
  // File a park in the first slot that starts at or after its due time
  assign park_round     = i_park_due + TIME_W'(FINE_CYCLES - 1);
  assign park_tick      = park_round[TIME_W-1:FINE_SHIFT];
  assign park_ahead     = i_park_due - i_now;
  assign park_fresh     = !park_ahead[TIME_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ops_head_r  <= '0;
      ops_tail_r  <= '0;
      ops_count_r <= '0;
    end else begin
      ops_head_r <= ops_head_r + OPS_W'(issue_ops);
      ops_tail_r <= ops_tail_r + OPS_W'(park_take) + OPS_W'(unlink_take);
      ops_count_r <= ops_count_r + (OPS_W + 1)'(park_take) + (OPS_W + 1)'(unlink_take) -
          (OPS_W + 1)'(issue_ops);
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_take) begin
      ops_r[ops_tail_r] <= '{
          kind: OP_PARK,
          node: i_park_node,
          due: park_tick,
          seq: i_now,
          fresh: park_fresh
      };
    end
    if (unlink_take) begin
      ops_r[unlink_slot] <= '{
          kind: OP_UNLINK,
          node: i_unlink_node,
          due: '0,
          seq: i_now,
          fresh: 1'b0
      };
    end
  end

  // Hold the drain on its slot while a park made before its due time, and due
  // in that slot, is on its way. Such a park's slot is never behind the drain,
  // because the drain waits for it, so an equal slot is the only case. A park
  // being accepted needs no check, because a drain slot that it can be due in
  // starts in the cycle of the park, so the drain cannot leave it then.
  always_comb begin
    for (int index = 0; index < OPS_DEPTH; index++) begin
      ops_used[index] = (OPS_W + 1)'(OPS_W'(index) - ops_head_r) < ops_count_r;
      ops_hold[index] = ops_used[index] && ops_r[index].kind == OP_PARK && ops_r[index].fresh &&
          ops_r[index].due == drain_tick_r;
    end

    drain_hold = (|ops_hold) ||
        (b1_valid_r && b1_op_r.kind == OP_PARK && b1_op_r.fresh && b1_op_r.due == drain_tick_r) ||
        (b2_valid_r && b2_op_r.kind == OP_PARK && b2_op_r.fresh && b2_op_r.due == drain_tick_r) ||
        (c_valid_r && c_op_r.kind == OP_PARK && c_op_r.fresh && c_op_r.due == drain_tick_r);
  end

  // Issue parks and unlinks first, moves in the cycles they leave free
  always_comb begin
    hazard = (ops_head.kind == OP_UNLINK) &&
        ((b1_valid_r && b1_op_r.kind != OP_UNLINK && b1_op_r.node == ops_head.node) ||
         (b2_valid_r && b2_op_r.kind != OP_UNLINK && b2_op_r.node == ops_head.node));

    issue_ops = init_done_r && !ram_hold && (ops_count_r != '0) && !hazard;
    issue_move = init_done_r && !ram_hold && move_valid_r && !issue_ops;
    issue = issue_move || issue_ops;
    if (issue_move) begin
      issue_op = '{
          kind: OP_MOVE,
          node: move_entry_r.node,
          due: '0,
          seq: move_entry_r.seq,
          fresh: 1'b0
      };
      issue_slot = move_entry_r.slot;
    end else begin
      issue_op   = ops_head;
      issue_slot = ops_head.due[SLOT_W-1:0];
    end
  end

  // Read the node's list and lane for an unlink
  assign info_rd_en = issue_ops && ops_head.kind == OP_UNLINK;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b1_valid_r <= 1'b0;
      b2_valid_r <= 1'b0;
      c_valid_r  <= 1'b0;
    end else begin
      b1_valid_r <= issue;
      b2_valid_r <= b1_valid_r;
      c_valid_r  <= b2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b1_op_r    <= issue_op;
    b1_slot_r  <= issue_slot;
    b2_op_r    <= b1_op_r;
    b2_slot_r  <= b1_slot_r;
    b2_list_r  <= b1_list;
    b2_lane_r  <= b1_lane;
    b2_drain_r <= b1_drain;
    c_op_r     <= b2_op_r;
    c_slot_r   <= b2_slot_r;
    c_list_r   <= b2_list_r;
    c_lane_r   <= b2_lane_r;
    c_drain_r  <= b2_drain_r;
  end

  // Look up the node's parked bit a stage early, with this cycle's changes
  always_comb begin
    b2_parked = parked_r[b2_op_r.node];
    if (taken_r && taken_node_r == b2_op_r.node) b2_parked = 1'b0;
    if (out_take && shown_node == b2_op_r.node) b2_parked = 1'b0;
    if (c_found && c_op_r.node == b2_op_r.node) b2_parked = 1'b0;
    if (park_take && i_park_node == b2_op_r.node) b2_parked = 1'b1;
  end

  // Look up the target's listed and lane bits a stage early, with this cycle's
  // changes. An open list takes its lane from the same bits, which can belong to
  // the slot drained before, because either lane keeps the order.
  always_comb begin
    if (b2_list_r[LIST_W-1]) begin
      b2_listed = staging_listed_r;
      b2_toggle = staging_toggle_r;
    end else begin
      b2_listed = {listed1_r[b2_list_r[RAM_LIST_W-1:0]], listed0_r[b2_list_r[RAM_LIST_W-1:0]]};
      b2_toggle = toggle_r[b2_list_r[RAM_LIST_W-1:0]];
    end
    if (c_target == b2_list_r) begin
      if (c_append) b2_toggle = !c_park_lane;
      if (c_set_listed || c_clear_listed) b2_listed[c_lane] = c_set_listed;
    end
    if ((drain_load_r || cascade_load_r) && load_list_r == b2_list_r) b2_listed = '0;
  end

  // Match the target against the open lists a stage early. An advance in
  // this cycle moves the drain off a slot that the operation may aim at, and
  // no load happens while the operation aims at the list loaded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_in_drain_r   <= 1'b0;
      c_in_cascade_r <= 1'b0;
    end else begin
      c_in_drain_r <= b2_drain_r || (b2_list_r == LIST_W'(drain_slot) && !pick_advance);
      c_in_cascade_r <= !b2_drain_r && !(b2_list_r == LIST_W'(drain_slot) && !pick_advance) &&
          cascade_open_r && b2_list_r == cascade_list_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_parked_r <= b2_parked;
    c_listed_r <= b2_listed;
    c_toggle_r <= b2_toggle;
  end

  // Classify a park against the drain position
  always_comb begin
    drain_span = drain_tick_r[TICK_W-1:SLOT_W];
    drain_slot = drain_tick_r[SLOT_W-1:0];
    drain_half = drain_slot[SLOT_W-1];
    due_delta = b1_op_r.due - drain_tick_r;
    span_delta = b1_op_r.due[TICK_W-1:SLOT_W] - drain_span;

    // A park already due, or due in the drain slot, joins the drain wherever
    // it is when the park reaches the last stage. The slot of a park made
    // before its due time is never behind the drain, so equal compares do.
    park_to_drain = !b1_op_r.fresh || b1_op_r.due == drain_tick_r;
    due_same_span = b1_op_r.due[TICK_W-1:SLOT_W] == drain_span;
    due_next_span = b1_op_r.due[TICK_W-1:SLOT_W] == next_span_r;
    if (park_to_drain) begin
      park_list = LIST_W'(drain_slot);
    end else if (due_same_span) begin
      if (b1_slot_r[SLOT_W-1] && !drain_half && !cascade_done_r) park_list = LIST_W'(STAGING);
      else park_list = LIST_W'(b1_slot_r);
    end else if (due_next_span && drain_half && cascade_done_r) begin
      park_list = b1_slot_r[SLOT_W-1] ? LIST_W'(STAGING) : LIST_W'(b1_slot_r);
    end else begin
      park_list = LIST_W'(FINE_SLOTS) + LIST_W'(b1_op_r.due[SLOT_W+COARSE_W-1:SLOT_W]);
    end

    // A move in the second half goes to the staging list while its slot is
    // still taken by the current span
    if (drain_half && b1_slot_r[SLOT_W-1]) move_list = LIST_W'(STAGING);
    else move_list = LIST_W'(b1_slot_r);

    info_rd  = '0;
    b1_drain = 1'b0;
    case (b1_op_r.kind)
      OP_PARK: begin
        b1_list  = park_list;
        b1_lane  = 1'b0;
        b1_drain = park_to_drain;
      end
      OP_MOVE: begin
        b1_list = move_list;
        b1_lane = 1'b0;
      end
      default: begin
        info_rd = info_t'(info_rd_raw);
        b1_list = info_rd.list;
        b1_lane = info_rd.lane;
      end
    endcase
  end

  // Final stage decode
  always_comb begin
    c_park       = c_valid_r && c_op_r.kind == OP_PARK;
    c_move       = c_valid_r && c_op_r.kind == OP_MOVE;
    c_unlink     = c_valid_r && c_op_r.kind == OP_UNLINK;
    c_append     = c_park || (c_move && c_parked_r);

    // Resolve the drain target to the slot being drained now
    c_target     = c_drain_r ? LIST_W'(drain_slot) : c_list_r;
    c_in_drain   = c_in_drain_r;
    c_in_cascade = c_in_cascade_r;
    c_open       = c_in_drain || c_in_cascade;

    if (c_in_drain) begin
      c_valid = drain_valid;
      c_head  = drain_head;
      c_tail  = drain_tail;
    end else if (c_in_cascade) begin
      c_valid = cascade_valid;
      c_head  = cascade_head;
      c_tail  = cascade_tail;
    end else begin
      c_valid = c_listed_r;
      for (int lane = 0; lane < 2; lane++) begin
        c_head[lane] = lists_rd.head[lane].node;
      end
      c_tail = lists_rd.tail;
    end

    c_park_lane = c_toggle_r;
    c_lane = c_append ? c_park_lane : c_lane_r;
    c_entry = '{node: c_op_r.node, seq: c_op_r.seq, slot: c_slot_r};

    // An unlink that meets its node in the return register leaves it there
    c_hit_return = (out_valid_r && out_node_r == c_op_r.node) ||
        (held_valid_r && held_node_r == c_op_r.node);
    c_found = c_unlink && c_parked_r && !c_hit_return;
    c_hit_move = move_valid_r && move_entry_r.node == c_op_r.node;
    c_in_transit = c_hit_return || c_hit_move ||
        (b1_valid_r && b1_op_r.kind == OP_MOVE && b1_op_r.node == c_op_r.node) ||
        (b2_valid_r && b2_op_r.kind == OP_MOVE && b2_op_r.node == c_op_r.node);
    c_is_head = c_head[c_lane] == c_op_r.node;
    c_is_tail = c_tail[c_lane] == c_op_r.node;

    append_drain = c_append && c_in_drain;
    append_cascade = c_append && c_in_cascade;
    unlink_drain = c_found && !c_in_transit && c_in_drain;
    unlink_cascade = c_found && !c_in_transit && c_in_cascade;
    c_set_listed = c_append && !c_open;
    c_clear_listed = c_found && !c_in_transit && !c_open && c_is_head && c_is_tail;
  end

  // Write the links of the final stage
  always_comb begin
    info_wr_en    = c_append;
    info_wr_addr  = c_op_r.node;
    info_wr_data  = '{list: c_target, lane: c_park_lane};

    next_wr_en    = 1'b0;
    next_wr_addr  = c_tail[c_lane];
    next_wr_data  = c_entry;
    prev_wr_en    = 1'b0;
    prev_wr_addr  = c_op_r.node;
    prev_wr_data  = c_tail[c_lane];

    lists_wr_en   = 1'b0;
    lists_wr_addr = c_target;
    lists_wr_data = lists_rd;

    if (c_append) begin
      if (c_valid[c_lane]) begin
        next_wr_en = 1'b1;
        prev_wr_en = 1'b1;
      end
      if (!c_open) begin
        lists_wr_en = 1'b1;
        lists_wr_data.tail[c_lane] = c_op_r.node;
        if (!c_valid[c_lane]) lists_wr_data.head[c_lane] = c_entry;
      end
    end else if (c_found && !c_in_transit) begin
      if (!c_is_head && !c_is_tail) begin
        next_wr_en   = 1'b1;
        next_wr_addr = prev_rd;
        next_wr_data = next_rd;
        prev_wr_en   = 1'b1;
        prev_wr_addr = next_rd.node;
        prev_wr_data = prev_rd;
      end
      if (!c_open && !(c_is_head && c_is_tail)) begin
        lists_wr_en = c_is_head || c_is_tail;
        if (c_is_head) lists_wr_data.head[c_lane] = next_rd;
        if (c_is_tail) lists_wr_data.tail[c_lane] = prev_rd;
      end
    end
  end

  // Keep the listed and lane bits of closed lists
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed0_r <= '0;
      listed1_r <= '0;
      toggle_r  <= '0;
    end else begin
      if (c_append && !c_target[LIST_W-1]) toggle_r[c_target[RAM_LIST_W-1:0]] <= !c_park_lane;
      if ((c_set_listed || c_clear_listed) && !c_target[LIST_W-1]) begin
        if (c_lane) listed1_r[c_target[RAM_LIST_W-1:0]] <= c_set_listed;
        else listed0_r[c_target[RAM_LIST_W-1:0]] <= c_set_listed;
      end
      if ((drain_load_r || cascade_load_r) && !load_list_r[LIST_W-1]) begin
        listed0_r[load_list_r[RAM_LIST_W-1:0]] <= 1'b0;
        listed1_r[load_list_r[RAM_LIST_W-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_listed_r <= '0;
      staging_toggle_r <= 1'b0;
    end else begin
      if (c_append && c_target[LIST_W-1]) staging_toggle_r <= !c_park_lane;
      if ((c_set_listed || c_clear_listed) && c_target[LIST_W-1]) begin
        staging_listed_r[c_lane] <= c_set_listed;
      end
      if ((drain_load_r || cascade_load_r) && load_list_r[LIST_W-1]) staging_listed_r <= '0;
    end
  end

  // Track which nodes the wheel holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parked_r <= '0;
    end else begin
      if (taken_r) parked_r[taken_node_r] <= 1'b0;
      if (c_found) parked_r[c_op_r.node] <= 1'b0;
      if (park_take) parked_r[i_park_node] <= 1'b1;
    end
  end

  // Report unlinks in order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unlink_done_r  <= 1'b0;
      unlink_found_r <= 1'b0;
    end else begin
      unlink_done_r  <= c_unlink;
      unlink_found_r <= c_found;
    end
  end

  assign o_unlink_done  = unlink_done_r;
  assign o_unlink_found = unlink_found_r;

  // Present returns, and clear the parked bit of a taken return a cycle later
  assign o_return_valid = out_valid_r || held_valid_r;
  assign shown_node     = held_valid_r ? held_node_r : out_node_r;
  assign o_return_node  = shown_node;
  assign out_take       = o_return_valid && i_return_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= 1'b0;
    end else begin
      taken_r <= out_take;
    end
  end

  always_ff @(posedge i_clk) begin
    taken_node_r <= shown_node;
  end

  // Pop only while no older node is held, so a pop never waits for the ready.
  // A node still shown at a pop moves to the held register and stays in front.
  assign drain_pop_ready = !held_valid_r && !c_unlink;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      held_valid_r <= 1'b0;
    end else if (drain_pop) begin
      out_valid_r  <= 1'b1;
      held_valid_r <= out_valid_r && !out_take;
    end else if (out_take) begin
      if (held_valid_r) held_valid_r <= 1'b0;
      else out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_pop) out_node_r <= drain_pop_entry[ENTRY_W-1-:NODE_W];
    if (drain_pop) held_node_r <= out_node_r;
  end

  // Hold a moved node until it issues, and pop the next one only into an empty
  // register, which keeps the issue decision off the cascade's link reads
  assign cascade_pop_ready = !move_valid_r && !c_unlink;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r <= 1'b0;
    end else if (cascade_pop) begin
      move_valid_r <= 1'b1;
    end else if (issue_move || (c_found && c_hit_move)) begin
      move_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cascade_pop) move_entry_r <= entry_t'(cascade_pop_entry);
  end

  // Keep the fine slot of the time and its last cycle from the time of two
  // cycles before, which relies on i_now stepping by one every cycle
  assign now_next = now_r + TIME_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r         <= '0;
      now_tick_r    <= '0;
      slot_ending_r <= 1'b0;
    end else begin
      now_r         <= i_now;
      now_tick_r    <= now_next[TIME_W-1:FINE_SHIFT];
      slot_ending_r <= &now_next[FINE_SHIFT-1:0];
    end
  end

  // Choose the slot upkeep of this cycle
  always_comb begin
    lag = now_tick_r - drain_tick_r;
    moves_in_flight = move_valid_r ||
        (b1_valid_r && b1_op_r.kind == OP_MOVE) ||
        (b2_valid_r && b2_op_r.kind == OP_MOVE) ||
        (c_valid_r && c_op_r.kind == OP_MOVE);
    cascade_bound =
        (b1_valid_r && b1_op_r.kind != OP_UNLINK && !b1_drain && b1_list == cascade_list_r) ||
        (b2_valid_r && b2_op_r.kind != OP_UNLINK && !b2_drain_r && b2_list_r == cascade_list_r) ||
        (c_valid_r && c_op_r.kind != OP_UNLINK && !c_drain_r && c_list_r == cascade_list_r);
    cascade_source = drain_half ?
        LIST_W'(FINE_SLOTS) + LIST_W'(COARSE_W'(drain_span + 1'b1)) : LIST_W'(STAGING);

    if (load_list_r[LIST_W-1]) begin
      load_valid = staging_listed_r;
    end else begin
      load_valid = {listed1_r[load_list_r[RAM_LIST_W-1:0]], listed0_r[load_list_r[RAM_LIST_W-1:0]]};
    end

    // Ask for the advance in the last cycle of a slot, so the next slot is
    // loaded as it starts. The drain leaves the last slot of a half only once
    // that half's cascade is done.
    drain_clear = !drain_load_r && drain_empty;
    // The drain never passes the time, so an unequal slot means it is behind
    time_ready = now_tick_r != drain_tick_r || slot_ending_r;
    half_ready = cascade_done_r || drain_slot[SLOT_W-2:0] != '1;
    advance_want = init_done_r && drain_clear && !append_drain && !drain_hold && time_ready &&
        half_ready;
    open_want = init_done_r && !cascade_open_r && !cascade_done_r;

    // Load no list that the operation in stage B2 aims at, so that no operation
    // reaches the last stage in the cycle its list is loaded
    b2_next_slot = b2_valid_r && (b2_drain_r || b2_list_r == LIST_W'(next_slot_r));
    b2_source = b2_valid_r && !b2_drain_r && b2_list_r == cascade_source;
    pick_advance = advance_want && !b2_next_slot;
    pick_open = open_want && !pick_advance && !b2_source;
    pick_close = cascade_open_r && !cascade_load_r && cascade_empty && !append_cascade &&
        !moves_in_flight && !cascade_bound;

    keep_rd_en = pick_advance || pick_open;
    keep_rd_addr = pick_advance ? LIST_W'(next_slot_r) : cascade_source;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_load_r   <= 1'b0;
      cascade_load_r <= 1'b0;
      load_list_r    <= '0;
    end else begin
      drain_load_r   <= pick_advance;
      cascade_load_r <= pick_open;
      if (keep_rd_en) load_list_r <= keep_rd_addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_tick_r   <= '0;
      next_slot_r    <= SLOT_W'(1);
      next_span_r    <= SPAN_W'(1);
      cascade_done_r <= 1'b1;
      cascade_open_r <= 1'b0;
      cascade_list_r <= '0;
    end else if (!init_done_r) begin
      drain_tick_r <= now_tick_r;
      next_slot_r  <= SLOT_W'(now_tick_r + 1'b1);
      next_span_r  <= now_tick_r[TICK_W-1:SLOT_W] + 1'b1;
    end else begin
      if (pick_advance) begin
        drain_tick_r <= drain_tick_r + 1'b1;
        next_slot_r  <= next_slot_r + 1'b1;
        if (drain_slot == '1) next_span_r <= next_span_r + 1'b1;
        // Entering a new half starts its cascade
        if (drain_slot[SLOT_W-2:0] == '1) cascade_done_r <= 1'b0;
      end
      if (pick_open) begin
        cascade_open_r <= 1'b1;
        cascade_list_r <= cascade_source;
      end
      if (pick_close) begin
        cascade_open_r <= 1'b0;
        cascade_done_r <= 1'b1;
      end
    end
  end

  // Load a cursor from the list word read in the cycle before
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      load_head[lane] = keep_rd.head[lane];
    end
  end

  stm_wheel_cursor #(
      .NODE_W(NODE_W),
      .SEQ_W (SEQ_W),
      .SLOT_W(SLOT_W)
  ) u_drain (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (!init_done_r),
      .i_load        (drain_load_r),
      .i_load_head   (load_head),
      .i_load_tail   (keep_rd.tail),
      .i_load_valid  (load_valid),
      .i_append      (append_drain),
      .i_append_lane (c_park_lane),
      .i_append_entry(c_entry),
      .i_unlink      (unlink_drain),
      .i_unlink_lane (c_lane_r),
      .i_unlink_node (c_op_r.node),
      .i_unlink_prev (prev_rd),
      .i_unlink_next (next_rd),
      .i_pop_ready   (drain_pop_ready),
      .o_pop         (drain_pop),
      .o_pop_entry   (drain_pop_entry),
      .o_empty       (drain_empty),
      .o_valid       (drain_valid),
      .o_head_node   (drain_head),
      .o_tail        (drain_tail),
      .o_rd_en       (drain_rd_en),
      .o_rd_addr     (drain_rd_addr),
      .i_rd_data     (drain_rd_data)
  );

  stm_wheel_cursor #(
      .NODE_W(NODE_W),
      .SEQ_W (SEQ_W),
      .SLOT_W(SLOT_W)
  ) u_cascade (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (!init_done_r),
      .i_load        (cascade_load_r),
      .i_load_head   (load_head),
      .i_load_tail   (keep_rd.tail),
      .i_load_valid  (load_valid),
      .i_append      (append_cascade),
      .i_append_lane (c_park_lane),
      .i_append_entry(c_entry),
      .i_unlink      (unlink_cascade),
      .i_unlink_lane (c_lane_r),
      .i_unlink_node (c_op_r.node),
      .i_unlink_prev (prev_rd),
      .i_unlink_next (next_rd),
      .i_pop_ready   (cascade_pop_ready),
      .o_pop         (cascade_pop),
      .o_pop_entry   (cascade_pop_entry),
      .o_empty       (cascade_empty),
      .o_valid       (cascade_valid),
      .o_head_node   (cascade_head),
      .o_tail        (cascade_tail),
      .o_rd_en       (cascade_rd_en),
      .o_rd_addr     (cascade_rd_addr),
      .i_rd_data     (cascade_rd_data)
  );

  stm_wheel_mem #(
      .NODES    (NODES),
      .NODE_W   (NODE_W),
      .INFO_W   (INFO_W),
      .ENTRY_W  (ENTRY_W),
      .WORD_W   (WORD_W),
      .RAM_LISTS(RAM_LISTS),
      .LIST_W   (LIST_W)
  ) u_mem (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (mem_init_done),
      .o_hold           (ram_hold),
      .i_info_rd_en     (info_rd_en),
      .i_info_rd_addr   (ops_head.node),
      .o_info_rd_data   (info_rd_raw),
      .i_info_wr_en     (info_wr_en),
      .i_info_wr_addr   (info_wr_addr),
      .i_info_wr_data   (info_wr_data),
      .i_link_rd_en     (b2_valid_r),
      .i_link_rd_addr   (b2_op_r.node),
      .o_prev_rd_data   (prev_rd),
      .o_next_rd_data   (next_rd),
      .i_prev_wr_en     (prev_wr_en),
      .i_prev_wr_addr   (prev_wr_addr),
      .i_prev_wr_data   (prev_wr_data),
      .i_next_wr_en     (next_wr_en),
      .i_next_wr_addr   (next_wr_addr),
      .i_next_wr_data   (next_wr_data),
      .i_drain_rd_en    (drain_rd_en),
      .i_drain_rd_addr  (drain_rd_addr),
      .o_drain_rd_data  (drain_rd_data),
      .i_cascade_rd_en  (cascade_rd_en),
      .i_cascade_rd_addr(cascade_rd_addr),
      .o_cascade_rd_data(cascade_rd_data),
      .i_lists_rd_en    (b2_valid_r),
      .i_lists_rd_addr  (b2_list_r),
      .o_lists_rd_data  (lists_rd),
      .i_keep_rd_en     (keep_rd_en),
      .i_keep_rd_addr   (keep_rd_addr),
      .o_keep_rd_data   (keep_rd),
      .i_lists_wr_en    (lists_wr_en),
      .i_lists_wr_addr  (lists_wr_addr),
      .i_lists_wr_data  (lists_wr_data)
  );

  // Assertions
  listed_bits_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r && !c_open && !c_target[LIST_W-1] |->
      c_listed_r == {listed1_r[c_target[RAM_LIST_W-1:0]], listed0_r[c_target[RAM_LIST_W-1:0]]});

  parked_bit_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r |-> c_parked_r == (parked_r[c_op_r.node] && !(taken_r && taken_node_r == c_op_r.node)));

  park_of_free_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      park_take |-> !parked_r[i_park_node] || (taken_r && taken_node_r == i_park_node));

  unlink_of_parked_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unlink_take |-> parked_r[i_unlink_node] && !(taken_r && taken_node_r == i_unlink_node));

  return_of_parked_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_return_valid |-> parked_r[o_return_node]);

  return_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_return_valid && !i_return_ready |=>
      o_return_valid && $stable(
      o_return_node
  ));

  ops_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(ops_count_r) + int'(park_take) + int'(unlink_take) <= OPS_DEPTH);

  unlink_of_listed_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c_found && !c_in_transit) |-> c_valid[c_lane]);

  append_to_own_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (c_append && c_valid[c_lane]) |-> c_tail[c_lane] != c_op_r.node);

  nothing_aimed_at_loaded_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r |-> !(drain_load_r && c_in_drain) && !(cascade_load_r && c_in_cascade));

  coarse_within_horizon :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (b1_valid_r && b1_op_r.kind == OP_PARK && !park_to_drain && int'(b1_list) >= FINE_SLOTS &&
       int'(b1_list) < STAGING) |-> (span_delta != '0 && int'(span_delta) <= COARSE_SLOTS));

  for (genvar index = 0; index < OPS_DEPTH; index++) begin : g_fresh
    fresh_park_not_behind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !init_done_r)
        ops_used[index] && ops_r[index].kind == OP_PARK && ops_r[index].fresh |->
        $signed(
        TICK_W'(ops_r[index].due - drain_tick_r)
    ) >= 0);
  end

  drain_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !init_done_r) !lag[TICK_W-1]);

  open_match_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_valid_r |-> c_in_drain_r == (c_drain_r || c_list_r == LIST_W'(drain_slot)) &&
      c_in_cascade_r == (!c_in_drain_r && cascade_open_r && c_list_r == cascade_list_r));

  next_span_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_span_r == drain_span + 1'b1);

  b1_fresh_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !init_done_r)
      b1_valid_r && b1_op_r.kind == OP_PARK && b1_op_r.fresh |-> !due_delta[TICK_W-1]);

  next_slot_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) next_slot_r == SLOT_W'(drain_slot + 1'b1));

  return_buffer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_valid_r |-> out_valid_r);

  move_into_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (b1_valid_r && b1_op_r.kind == OP_MOVE && b1_list != LIST_W'(STAGING)) |->
      b1_list != LIST_W'(drain_slot));

endmodule
