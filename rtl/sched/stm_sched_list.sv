// Striped node lists

module stm_sched_list
  import stm_pkg::*;
  import stm_sched_pkg::*;
#(
    parameter int LISTS   = 2048,
    parameter int NODES   = 4096,
    // Keep the list states in twin RAMs, which take a write in every cycle on the macro mapping
    parameter bit TWIN    = 1'b0,
    parameter int LIST_W  = (LISTS > 1) ? $clog2(LISTS) : 1,
    parameter int INDEX_W = (NODES > 1) ? $clog2(NODES) : 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic                         o_init_done,
    output logic                         o_hold,
    // Lookup for the pick pipeline, answered in the next cycle
    input  logic                         i_look_en,
    input  logic            [LIST_W-1:0] i_look_list,
    output stm_list_state_t              o_look_state,
    // Second lookup of the same slot, for another list of the parent
    input  logic                         i_second_en,
    input  logic            [LIST_W-1:0] i_second_list,
    output stm_list_state_t              o_second_state,
    // Pick operation on the head of a list
    input  logic                         i_pick_look,
    input  logic                         i_pick_valid,
    input  logic            [LIST_W-1:0] i_pick_list,
    input  stm_list_state_t              i_pick_state,
    input  logic                         i_pick_pop,
    input  logic                         i_pick_push,
    input  logic            [NODE_W-1:0] i_pick_node,
    // The pick's node goes to another list, which is empty, and its own list is left empty
    input  logic                         i_pick_shift,
    input  logic            [LIST_W-1:0] i_pick_shift_list,
    // Activation push, looked up one cycle ahead
    input  logic                         i_act_look,
    input  logic            [LIST_W-1:0] i_act_look_list,
    input  logic                         i_act_valid,
    input  logic            [LIST_W-1:0] i_act_list,
    input  logic            [NODE_W-1:0] i_act_node,
    // States written in this cycle
    output logic                         o_new_pick_valid,
    output logic            [LIST_W-1:0] o_new_pick_list,
    output stm_list_state_t              o_new_pick_state,
    output logic                         o_new_act_valid,
    output logic            [LIST_W-1:0] o_new_act_list,
    output stm_list_state_t              o_new_act_state
);

  localparam int PICK = 0;
  localparam int ACT = 1;
  localparam int WRITERS = 2;
  localparam int SECOND = 2;
  localparam int READERS = 3;
  // Write queues hold at 4 but keep room for the writes of picks, walks and relists already
  // in the pipeline, which a run of refused writes can push well past 8
  localparam int QUEUE_DEPTH = 16;
  localparam int HOLD_LEVEL = 4;

  // Delayed state write of one writer
  typedef struct packed {
    logic              valid;
    logic [LIST_W-1:0] list;
    stm_list_state_t   state;
  } pending_t;

  // Write queue levels
  logic            [     READERS-1:0]      bank_hold            [WRITERS];
  logic            [     WRITERS-1:0]      link_hold;
  logic            [     READERS-1:0]      bank_ready           [WRITERS];
  logic            [     READERS-1:0][4:0] bank_level           [WRITERS];
  logic            [     WRITERS-1:0]      link_ready;
  logic                                    queues_taken;
  logic                                    queues_room;
  logic            [     WRITERS-1:0][4:0] link_level;
  logic            [     WRITERS-1:0]      link_init_done;
  logic                                    hold_r;

  // Initialization sweep
  logic            [     READERS-1:0]      bank_init_done       [WRITERS];
  logic                                    init_done_r;

  // Banks and live-value table
  logic            [LIST_STATE_W-1:0]      bank_rd_data         [WRITERS] [READERS];
  logic                                    bank_wr_en           [WRITERS];
  logic            [      LIST_W-1:0]      bank_wr_addr         [WRITERS];
  stm_list_state_t                         bank_wr_data         [WRITERS];
  logic            [       LISTS-1:0]      live_r;
  logic                                    look_live_r;
  logic                                    act_live_r;
  logic                                    second_live_r;
  logic            [      LIST_W-1:0]      look_list_r;
  logic            [      LIST_W-1:0]      second_list_r;

  // Links
  logic            [      NODE_W-1:0]      link_rd_data         [WRITERS];
  logic                                    link_push_en         [WRITERS];
  logic            [      NODE_W-1:0]      link_push_addr       [WRITERS];
  logic            [      NODE_W-1:0]      link_push_data       [WRITERS];
  logic                                    link_wr_en_r         [WRITERS];
  logic            [      NODE_W-1:0]      link_wr_addr_r       [WRITERS];
  logic            [      NODE_W-1:0]      link_wr_data_r       [WRITERS];
  logic                                    link_bypass_r;
  logic            [      NODE_W-1:0]      link_bypass_data_r;
  logic                                    link_rd_en;
  logic            [     INDEX_W-1:0]      link_rd_addr;
  logic            [       NODES-1:0]      link_owner_r;
  logic                                    link_owner_sel_r;
  logic            [      NODE_W-1:0]      link_value;

  // Operations of this cycle
  pending_t                                pick_d1_r;
  logic                                    pick_d1_patch_r;
  logic            [      LANE_W-1:0]      pick_d1_patch_lane_r;
  pending_t                                pick_d1_view;
  pending_t                                pick_d2_r;
  pending_t                                act_d1_r;
  pending_t                                act_d2_r;
  stm_list_state_t                         pick_d1_patched;
  stm_list_state_t                         pick_in;
  stm_list_state_t                         pick_new;
  stm_list_state_t                         pick_left;
  logic            [      LIST_W-1:0]      pick_list;
  logic                                    shift;
  stm_list_state_t                         act_in;
  stm_list_state_t                         act_new;
  stm_list_state_t                         look_ram;
  stm_list_state_t                         act_ram;
  stm_list_state_t                         second_ram;
  logic                                    merged;
  logic                                    act_alone;
  logic                                    pick_patch;
  logic            [      LANE_W-1:0]      pick_patch_lane;

  // Push one node behind the list tail
  function automatic void push_node(inout stm_list_state_t state, input logic [NODE_W-1:0] node,
                                    output logic link_en, output logic [NODE_W-1:0] link_addr);
    logic [LANE_W-1:0] lane;
    lane      = state.pop_lane + LANE_W'(state.count);
    link_en   = (state.count >= LIST_COUNT_W'(LANES));
    link_addr = state.tail[lane];
    if (!link_en) begin
      state.head[lane] = node;
    end
    state.tail[lane] = node;
    state.count      = state.count + 1'b1;
  endfunction

  // Take a later state over an older one
  function automatic stm_list_state_t forward(
      input stm_list_state_t ram_state, input logic [LIST_W-1:0] list, input pending_t d1,
      input pending_t d1_act, input pending_t d2, input pending_t d2_act);
    stm_list_state_t state;
    state = ram_state;
    if (d2_act.valid && d2_act.list == list) state = d2_act.state;
    if (d2.valid && d2.list == list) state = d2.state;
    if (d1_act.valid && d1_act.list == list) state = d1_act.state;
    if (d1.valid && d1.list == list) state = d1.state;
    return state;
  endfunction

  // Wait for the sweep of the pick banks, which start live
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= (&bank_init_done[PICK]) && (&bank_init_done[ACT]) && (&link_init_done);
    end
  end

  assign o_init_done = init_done_r;

  // Fill the popped lane head from the link read
  always_comb begin
    link_value = link_owner_sel_r ? link_rd_data[ACT] : link_rd_data[PICK];
    if (link_bypass_r) link_value = link_bypass_data_r;
  end

  always_comb begin
    pick_d1_patched = pick_d1_r.state;
    if (pick_d1_patch_r) begin
      pick_d1_patched.head[pick_d1_patch_lane_r] = link_value;
    end
  end

  assign pick_d1_view = '{valid: pick_d1_r.valid, list: pick_d1_r.list, state: pick_d1_patched};

  // Select the live bank of each reader
  assign look_ram = stm_list_state_t'(look_live_r ? bank_rd_data[ACT][0] : bank_rd_data[PICK][0]);
  assign act_ram = stm_list_state_t'(act_live_r ? bank_rd_data[ACT][1] : bank_rd_data[PICK][1]);
  assign second_ram = stm_list_state_t'(second_live_r ? bank_rd_data[ACT][SECOND] :
                                                         bank_rd_data[PICK][SECOND]);

  assign o_look_state = forward(look_ram, look_list_r, pick_d1_view, act_d1_r, pick_d2_r, act_d2_r);
  assign o_second_state = forward(second_ram, second_list_r, pick_d1_view, act_d1_r, pick_d2_r,
                                  act_d2_r);

  assign act_in = forward(act_ram, i_act_list, pick_d1_view, act_d1_r, pick_d2_r, act_d2_r);

  // Apply the pick, then a push of the same list
  assign merged = i_pick_valid && i_act_valid && (i_act_list == i_pick_list);
  assign act_alone = i_act_valid && !merged;

  always_comb begin
    pick_in = i_pick_state;
    if (pick_d1_r.valid && pick_d1_r.list == i_pick_list && pick_d1_patch_r) begin
      pick_in.head[pick_d1_patch_lane_r] = link_value;
    end
    pick_new             = pick_in;
    pick_patch           = 1'b0;
    pick_patch_lane      = pick_in.pop_lane;
    link_rd_en           = 1'b0;
    link_rd_addr         = INDEX_W'(pick_in.head[pick_in.pop_lane]);
    link_push_en[PICK]   = 1'b0;
    link_push_addr[PICK] = '0;
    link_push_data[PICK] = i_pick_node;
    link_push_en[ACT]    = 1'b0;
    link_push_addr[ACT]  = '0;
    link_push_data[ACT]  = i_act_node;

    // Read the next link before the pop is known, to keep the decision off the RAM controls
    link_rd_en           = i_pick_look && (pick_in.count > LIST_COUNT_W'(LANES));

    if (i_pick_valid && i_pick_pop) begin
      pick_patch        = (pick_new.count > LIST_COUNT_W'(LANES));
      pick_new.count    = pick_new.count - 1'b1;
      pick_new.pop_lane = pick_new.pop_lane + 1'b1;
    end
    pick_left = pick_new;

    if (i_pick_valid && i_pick_push) begin
      push_node(pick_new, i_pick_node, link_push_en[PICK], link_push_addr[PICK]);
    end

    act_new = act_in;
    if (merged) begin
      push_node(pick_new, i_act_node, link_push_en[ACT], link_push_addr[ACT]);
    end else if (act_alone) begin
      push_node(act_new, i_act_node, link_push_en[ACT], link_push_addr[ACT]);
    end
  end

  // Write a shifted node's new list with the pick's writer and the emptied list with the
  // activation writer, which the activation port leaves free in that cycle
  assign shift     = i_pick_valid && i_pick_shift;
  assign pick_list = shift ? i_pick_shift_list : i_pick_list;

  assign o_new_pick_valid = i_pick_valid;
  assign o_new_pick_list  = pick_list;
  assign o_new_pick_state = pick_new;
  assign o_new_act_valid  = act_alone;
  assign o_new_act_list   = i_act_list;
  assign o_new_act_state  = act_new;

  // Hold each state for one cycle until its popped head is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_d1_r.valid <= 1'b0;
      pick_d2_r.valid <= 1'b0;
      act_d1_r.valid  <= 1'b0;
      act_d2_r.valid  <= 1'b0;
    end else begin
      pick_d1_r.valid <= i_pick_valid;
      act_d1_r.valid  <= act_alone || shift;
      pick_d2_r.valid <= pick_d1_r.valid;
      act_d2_r.valid  <= act_d1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_d1_r.list       <= pick_list;
    pick_d1_r.state      <= pick_new;
    pick_d1_patch_r      <= pick_patch;
    pick_d1_patch_lane_r <= pick_patch_lane;
    act_d1_r.list        <= shift ? i_pick_list : i_act_list;
    act_d1_r.state       <= shift ? pick_left : act_new;
    pick_d2_r.list       <= pick_d1_r.list;
    pick_d2_r.state      <= pick_d1_patched;
    act_d2_r.list        <= act_d1_r.list;
    act_d2_r.state       <= act_d1_r.state;
  end

  // Write the banks
  always_comb begin
    bank_wr_en[PICK]   = pick_d1_r.valid;
    bank_wr_addr[PICK] = pick_d1_r.list;
    bank_wr_data[PICK] = pick_d1_patched;
    bank_wr_en[ACT]    = act_d1_r.valid;
    bank_wr_addr[ACT]  = act_d1_r.list;
    bank_wr_data[ACT]  = act_d1_r.state;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (bank_wr_en[PICK]) live_r[bank_wr_addr[PICK]] <= 1'b0;
      if (bank_wr_en[ACT]) live_r[bank_wr_addr[ACT]] <= 1'b1;
    end
  end

  // Sample the live bank with the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_live_r   <= 1'b0;
      act_live_r    <= 1'b0;
      second_live_r <= 1'b0;
      look_list_r   <= '0;
      second_list_r <= '0;
    end else begin
      if (i_look_en) begin
        look_live_r <= live_r[i_look_list];
        look_list_r <= i_look_list;
      end
      if (i_second_en) begin
        second_live_r <= live_r[i_second_list];
        second_list_r <= i_second_list;
      end
      if (i_act_look) begin
        act_live_r <= live_r[i_act_look_list];
      end
    end
  end

  // Sweep every bank when twin, because a twin RAM's live copies are set by writes alone
  for (genvar writer = 0; writer < WRITERS; writer++) begin : g_writer
    for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
      stm_ram_queued #(
          .DEPTH(LISTS),
          .WIDTH(LIST_STATE_W),
          .QUEUE_DEPTH(QUEUE_DEPTH),
          .HOLD_LEVEL(HOLD_LEVEL),
          .SWEEP((writer == PICK) || TWIN),
          .TWIN(TWIN)
      ) u_bank (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .o_init_done(bank_init_done[writer][reader]),
          .i_rd_en((reader == 0) ? i_look_en : (reader == SECOND) ? i_second_en : i_act_look),
          .i_rd_addr((reader == 0) ? i_look_list :
                     (reader == SECOND) ? i_second_list : i_act_look_list),
          .o_rd_data(bank_rd_data[writer][reader]),
          .i_wr_en(bank_wr_en[writer]),
          .i_wr_addr(bank_wr_addr[writer]),
          .i_wr_data(bank_wr_data[writer]),
          .o_wr_ready(bank_ready[writer][reader]),
          .o_level(bank_level[writer][reader]),
          .o_hold(bank_hold[writer][reader])
      );
    end

    stm_ram_queued #(
        .DEPTH(NODES),
        .WIDTH(NODE_W),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .HOLD_LEVEL(HOLD_LEVEL),
        .SWEEP(1'b0)
    ) u_link (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .o_init_done(link_init_done[writer]),
        .i_rd_en(link_rd_en),
        .i_rd_addr(link_rd_addr),
        .o_rd_data(link_rd_data[writer]),
        .i_wr_en(link_wr_en_r[writer]),
        .i_wr_addr(link_wr_addr_r[writer][INDEX_W-1:0]),
        .i_wr_data(link_wr_data_r[writer]),
        .o_wr_ready(link_ready[writer]),
        .o_level(link_level[writer]),
        .o_hold(link_hold[writer])
    );
  end

  // Pause picks and activations while a write queue fills
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
    end else begin
      hold_r <= (|bank_hold[PICK]) || (|bank_hold[ACT]) || (|link_hold);
    end
  end

  assign o_hold = hold_r;

  // Write the links one cycle after their push, because the push address comes late from the
  // forwarded list state. A read in that cycle takes the registered write instead.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_wr_en_r[PICK] <= 1'b0;
      link_wr_en_r[ACT]  <= 1'b0;
    end else begin
      link_wr_en_r[PICK] <= link_push_en[PICK];
      link_wr_en_r[ACT]  <= link_push_en[ACT];
    end
  end

  always_ff @(posedge i_clk) begin
    link_wr_addr_r[PICK] <= link_push_addr[PICK];
    link_wr_data_r[PICK] <= link_push_data[PICK];
    link_wr_addr_r[ACT]  <= link_push_addr[ACT];
    link_wr_data_r[ACT]  <= link_push_data[ACT];
  end

  // Record which bank holds each link
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_owner_r     <= '0;
      link_owner_sel_r <= 1'b0;
      link_bypass_r    <= 1'b0;
    end else begin
      if (link_wr_en_r[PICK]) link_owner_r[link_wr_addr_r[PICK][INDEX_W-1:0]] <= 1'b0;
      if (link_wr_en_r[ACT]) link_owner_r[link_wr_addr_r[ACT][INDEX_W-1:0]] <= 1'b1;
      if (link_rd_en) begin
        link_owner_sel_r <= link_owner_r[link_rd_addr];
        link_bypass_r <=
            (link_wr_en_r[PICK] && link_wr_addr_r[PICK][INDEX_W-1:0] == link_rd_addr) ||
            (link_wr_en_r[ACT] && link_wr_addr_r[ACT][INDEX_W-1:0] == link_rd_addr);
      end
    end
  end

  // Bypass a link that is still on its way to the RAM
  always_ff @(posedge i_clk) begin
    if (link_rd_en) begin
      link_bypass_data_r <=
          (link_wr_en_r[ACT] && link_wr_addr_r[ACT][INDEX_W-1:0] == link_rd_addr) ?
          link_wr_data_r[ACT] : link_wr_data_r[PICK];
    end
  end

  // List invariants
  pick_was_looked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> i_pick_look);

  pop_needs_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_valid && i_pick_pop |-> pick_in.count != '0);

  push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_valid && i_pick_push |-> int'(pick_in.count) - int'(i_pick_pop) < NODES);

  shift_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shift |-> !i_act_valid && i_pick_pop && i_pick_push && pick_in.count == LIST_COUNT_W'(1));

  act_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act_alone |-> int'(act_in.count) < NODES);

  ops_after_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pick_valid || i_act_valid || i_look_en || i_second_en || i_act_look) |-> init_done_r);

  links_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_push_en[PICK] && link_push_en[ACT] |-> link_push_addr[PICK] != link_push_addr[ACT]);

  pushed_node_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_act_valid |-> int'(i_act_node) < NODES) and
      (i_pick_valid && i_pick_push |-> int'(i_pick_node) < NODES));

  // Write queues
  always_comb begin
    queues_taken = 1'b1;
    queues_room  = 1'b1;
    for (int writer = 0; writer < WRITERS; writer++) begin
      if (bank_wr_en[writer] && !(&bank_ready[writer])) queues_taken = 1'b0;
      if (link_wr_en_r[writer] && !link_ready[writer]) queues_taken = 1'b0;
      if (int'(link_level[writer]) >= QUEUE_DEPTH) queues_room = 1'b0;
      for (int reader = 0; reader < READERS; reader++) begin
        if (int'(bank_level[writer][reader]) >= QUEUE_DEPTH) queues_room = 1'b0;
      end
    end
  end

  writes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queues_taken);

  queues_keep_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queues_room);

endmodule
