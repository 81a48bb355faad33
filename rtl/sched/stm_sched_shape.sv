// Shaping of one scheduler level

module stm_sched_shape
  import stm_pkg::*;
  import stm_sched_pkg::GRANT_RESTART;
#(
    parameter int         NODES       = 4096,
    parameter logic [7:0] TABLE_ID    = TBL_QUEUE_SHAPE,
    // Keep grants, picks and wheel stays, and offer only pickable nodes
    parameter bit         GATE        = 1'b0,
    // Stages from a look to its take
    parameter int         LOOK_STAGES = 4,
    parameter int         INDEX_W     = (NODES > 1) ? $clog2(NODES) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_restart,
    output logic                        o_init_done,
    input  logic         [  TIME_W-1:0] i_now,
    // Color of a node at its pick
    input  logic         [ INDEX_W-1:0] i_color_node,
    output logic                        o_color_green,
    // Look of a pick at a node, and the take that ends it LOOK_STAGES cycles later
    input  logic                        i_look_valid,
    input  logic         [ INDEX_W-1:0] i_look_node,
    input  logic                        i_take_valid,
    output logic         [   NODES-1:0] o_pickable,
    // Result of a pick of the node
    input  logic                        i_charge_valid,
    input  logic         [ INDEX_W-1:0] i_charge_node,
    input  logic         [   LEN_W-1:0] i_charge_len,
    input  logic                        i_charge_green,
    // Shaper answers for a hold unit outside, and the colors of every node
    output logic                        o_land_valid,
    output logic         [ INDEX_W-1:0] o_land_node,
    output logic         [BUDGET_W-1:0] o_land_budget,
    output logic         [  TIME_W-1:0] o_land_due,
    output logic                        o_eval_valid,
    output logic         [ INDEX_W-1:0] o_eval_node,
    output logic         [BUDGET_W-1:0] o_eval_budget,
    output logic         [  TIME_W-1:0] o_eval_due,
    input  logic                        i_eval_ready,
    output logic         [   NODES-1:0] o_green,
    // Config bus
    input  stm_cfg_req_t                i_cfg_req,
    output stm_cfg_rsp_t                o_cfg_rsp
);

  // Wheel time, modulo its own width
  localparam int WHEEL_TIME_W = 32;

  // Grants and picks modulo 2^GRANT_W, enough for the budget, the gain and the picks in flight
  localparam int GRANT_W = BUDGET_W + 2;
  // Charges from the shaper input to the landing, with room for the push of the landing cycle
  localparam int CHARGE_DEPTH = 2 ** $clog2(SHAPER_LATENCY + 2);
  localparam int GAIN_W = $clog2(CHARGE_DEPTH + 1);

  logic                shaper_init_done;
  logic                land_valid;
  logic [ INDEX_W-1:0] land_node;
  logic [BUDGET_W-1:0] land_budget;
  logic                land_green;
  // The wheel takes the low bits of a due time
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  TIME_W-1:0] land_due;
  logic                eval_valid;
  logic [ INDEX_W-1:0] eval_node;
  logic [BUDGET_W-1:0] eval_budget;
  logic                eval_green;
  logic [  TIME_W-1:0] eval_due;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   NODES-1:0] green_r;

  stm_shaper #(
      .NODES   (NODES),
      .TABLE_ID(TABLE_ID),
      .NODE_W  (INDEX_W)
  ) u_shaper (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_restart     (i_restart),
      .o_init_done   (shaper_init_done),
      .i_now         (i_now),
      .i_charge_valid(i_charge_valid),
      .i_charge_node (i_charge_node),
      .i_charge_len  (i_charge_len),
      .i_charge_green(i_charge_green),
      .o_land_valid  (land_valid),
      .o_land_node   (land_node),
      .o_land_budget (land_budget),
      .o_land_green  (land_green),
      .o_land_due    (land_due),
      .o_eval_valid  (eval_valid),
      .o_eval_node   (eval_node),
      .o_eval_budget (eval_budget),
      .o_eval_green  (eval_green),
      .o_eval_due    (eval_due),
      .i_eval_ready  (GATE || i_eval_ready),
      .i_cfg_req     (i_cfg_req),
      .o_cfg_rsp     (o_cfg_rsp)
  );

  // Keep the color of the last landing or evaluation. A bucket that is off is never green,
  // so every node starts red. A restart keeps the colors, which the first landing of each
  // node corrects.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      green_r <= '0;
    end else begin
      if (land_valid) green_r[land_node] <= land_green;
      if (eval_valid) green_r[eval_node] <= eval_green;
    end
  end

  assign o_color_green = green_r[i_color_node];
  assign o_green       = green_r;
  assign o_land_valid  = land_valid;
  assign o_land_node   = land_node;
  assign o_land_budget = land_budget;
  assign o_land_due    = land_due;
  assign o_eval_valid  = eval_valid && !GATE;
  assign o_eval_node   = eval_node;
  assign o_eval_budget = eval_budget;
  assign o_eval_due    = eval_due;

  if (GATE) begin : g_gate
    typedef logic [GRANT_W-1:0] grant_t;

    logic                                     clear_n;
    logic                                     wheel_init_done;
    logic                                     park_valid;
    logic   [  INDEX_W-1:0]                   park_node;
    logic                                     park_ready;
    logic                                     unlink_valid;
    logic   [  INDEX_W-1:0]                   unlink_node;
    logic                                     unlink_ready;
    logic                                     unlink_done;
    logic                                     unlink_found;
    logic                                     return_valid;
    logic   [  INDEX_W-1:0]                   return_node;
    logic   [    NODES-1:0]                   need_park;
    logic   [    NODES-1:0]                   quiet;
    logic   [LOOK_STAGES:1]                   look_valid_r;
    logic   [LOOK_STAGES:1][     INDEX_W-1:0] look_node_r;
    grant_t [    NODES-1:0]                   grant_r;
    grant_t [    NODES-1:0]                   picks_r;
    grant_t [    NODES-1:0]                   landed_r;
    grant_t [    NODES-1:0]                   looks;
    grant_t [    NODES-1:0]                   grant_nxt;
    grant_t [    NODES-1:0]                   picks_nxt;
    grant_t [    NODES-1:0]                   landed_nxt;
    grant_t [    NODES-1:0]                   room;
    logic   [    NODES-1:0]                   parked_nxt;
    logic   [    NODES-1:0]                   unlinking_nxt;
    logic   [    NODES-1:0]                   unlink_want_nxt;
    logic   [    NODES-1:0]                   held_nxt;
    logic   [    NODES-1:0]                   pickable_nxt;
    logic   [    NODES-1:0]                   pickable_r;
    logic   [    NODES-1:0]                   pickable_now;
    logic   [    NODES-1:0][WHEEL_TIME_W-1:0] due_r;
    logic   [    NODES-1:0]                   parked_r;
    logic   [    NODES-1:0]                   unlinking_r;
    logic   [    NODES-1:0]                   unlink_want_r;
    logic   [    NODES-1:0]                   held_r;
    logic   [  INDEX_W-1:0]                   unlink_node_r;
    logic   [   GAIN_W-1:0]                   land_gain;

    // Clear grants, picks and the wheel on a restart
    assign clear_n = i_rst_n && !i_restart;

    // Count the picks charged after each landing by their lengths, which its budget leaves out
    stm_sched_charges #(
        .NODES  (NODES),
        .DEPTH  (CHARGE_DEPTH),
        .INDEX_W(INDEX_W)
    ) u_charges (
        .i_clk         (i_clk),
        .i_rst_n       (clear_n),
        .i_charge_valid(i_charge_valid),
        .i_charge_node (i_charge_node),
        .i_charge_len  (i_charge_len),
        .i_land_valid  (land_valid),
        .i_land_node   (land_node),
        .o_land_gain   (land_gain)
    );

    // Follow each look until its take
    always_ff @(posedge i_clk) begin
      if (!clear_n) begin
        look_valid_r <= '0;
      end else begin
        look_valid_r <= {look_valid_r[LOOK_STAGES-1:1], i_look_valid};
      end
    end

    always_ff @(posedge i_clk) begin
      look_node_r <= {look_node_r[LOOK_STAGES-1:1], i_look_node};
    end

    // Count the looks of each node still in the pipeline
    always_comb begin
      for (int node = 0; node < NODES; node++) begin
        looks[node] = '0;
        for (int stage = 1; stage <= LOOK_STAGES; stage++) begin
          if (look_valid_r[stage] && look_node_r[stage] == INDEX_W'(node)) begin
            looks[node] = looks[node] + 1'b1;
          end
        end
      end
    end

    // A node may be looked at while its grant covers its picks and looks plus one, and it is
    // not on the wheel
    always_comb begin
      for (int node = 0; node < NODES; node++) begin
        pickable_now[node] = !parked_r[node] && !unlinking_r[node] &&
            $signed(grant_r[node] - picks_r[node] - looks[node]) >= 1;
        quiet[node] = (picks_r[node] == landed_r[node]) && (looks[node] == '0);
        need_park[node] = !parked_r[node] && !unlinking_r[node] && quiet[node] &&
            $signed(grant_r[node] - picks_r[node]) < 1;
      end
    end

    // Send an unlink first, else park the lowest node that needs it
    always_comb begin
      unlink_valid = 1'b0;
      unlink_node  = '0;
      park_valid   = 1'b0;
      park_node    = '0;
      for (int node = NODES - 1; node >= 0; node--) begin
        if (unlink_want_r[node] && unlinking_r == '0) begin
          unlink_valid = 1'b1;
          unlink_node  = INDEX_W'(node);
        end
      end
      for (int node = NODES - 1; node >= 0; node--) begin
        if (need_park[node] && !unlink_valid) begin
          park_valid = 1'b1;
          park_node  = INDEX_W'(node);
        end
      end
    end

    // Keep grants and picks. A landing grants the node's landed picks plus its budget and
    // gain, and a wheel return grants one pick beyond them, which its due time guarantees.
    // A restart grants only what a full bucket allows, because the buckets are on and full then.
    always_comb begin
      grant_nxt       = grant_r;
      picks_nxt       = picks_r;
      parked_nxt      = parked_r;
      unlinking_nxt   = unlinking_r;
      unlink_want_nxt = unlink_want_r;
      held_nxt        = held_r;
      for (int node = 0; node < NODES; node++) begin
        logic parked;
        logic landing;
        logic evaluation;
        logic returning;
        landing = land_valid && land_node == INDEX_W'(node);
        evaluation = eval_valid && eval_node == INDEX_W'(node);
        returning = return_valid && return_node == INDEX_W'(node);
        landed_nxt[node] = landed_r[node] + grant_t'(landing);
        parked = parked_r[node] || (park_valid && park_ready && park_node == INDEX_W'(node));

        if (i_take_valid && look_node_r[LOOK_STAGES] == INDEX_W'(node)) begin
          picks_nxt[node] = picks_r[node] + 1'b1;
        end

        // Take the newest budget. A return that an evaluation overtook grants nothing.
        if (evaluation) begin
          grant_nxt[node] = landed_nxt[node] + grant_t'(eval_budget);
        end else if (landing) begin
          grant_nxt[node] = landed_nxt[node] + grant_t'(land_budget) + grant_t'(land_gain);
        end else if (returning && !held_r[node]) begin
          grant_nxt[node] = landed_nxt[node] + 1'b1;
        end

        // Park the node, and take it off the wheel when an evaluation arrives meanwhile
        if (park_valid && park_ready && park_node == INDEX_W'(node)) parked_nxt[node] = 1'b1;
        if (returning || (unlink_done && unlink_found && unlink_node_r == INDEX_W'(node))) begin
          parked_nxt[node]      = 1'b0;
          held_nxt[node]        = 1'b0;
          unlink_want_nxt[node] = 1'b0;
        end
        if (evaluation && parked && !returning) begin
          held_nxt[node] = 1'b1;
          if (!unlinking_r[node]) unlink_want_nxt[node] = 1'b1;
        end
        if (unlink_valid && unlink_ready && unlink_node == INDEX_W'(node)) begin
          unlink_want_nxt[node] = 1'b0;
          unlinking_nxt[node]   = 1'b1;
        end
        if (unlink_done && unlink_node_r == INDEX_W'(node)) unlinking_nxt[node] = 1'b0;
      end
    end

    // Register whether each node is pickable next cycle, so the level's look reads a flip-flop.
    // The pick and the look of this cycle come late, so both outcomes are compared first.
    always_comb begin
      for (int node = 0; node < NODES; node++) begin
        logic taken;
        logic looked;
        room[node] = grant_nxt[node] - picks_r[node];
        for (int stage = 1; stage < LOOK_STAGES; stage++) begin
          if (look_valid_r[stage] && look_node_r[stage] == INDEX_W'(node)) begin
            room[node] = room[node] - 1'b1;
          end
        end
        taken = i_take_valid && look_node_r[LOOK_STAGES] == INDEX_W'(node);
        looked = i_look_valid && i_look_node == INDEX_W'(node);
        pickable_nxt[node] = !parked_nxt[node] && !unlinking_nxt[node] &&
            ((taken && looked) ? $signed(room[node]) >= 3 :
             (taken || looked) ? $signed(room[node]) >= 2 : $signed(room[node]) >= 1);
      end
    end

    always_ff @(posedge i_clk) begin
      if (!clear_n) begin
        for (int node = 0; node < NODES; node++) begin
          grant_r[node] <= i_rst_n ? grant_t'(GRANT_RESTART) : grant_t'(BUDGET_MAX);
        end
        picks_r       <= '0;
        landed_r      <= '0;
        parked_r      <= '0;
        unlinking_r   <= '0;
        unlink_want_r <= '0;
        held_r        <= '0;
        // A cleared node holds a grant and is not parked
        pickable_r    <= '1;
      end else begin
        grant_r       <= grant_nxt;
        picks_r       <= picks_nxt;
        landed_r      <= landed_nxt;
        parked_r      <= parked_nxt;
        unlinking_r   <= unlinking_nxt;
        unlink_want_r <= unlink_want_nxt;
        held_r        <= held_nxt;
        pickable_r    <= pickable_nxt;
      end
    end

    assign o_pickable = pickable_r;

    always_ff @(posedge i_clk) begin
      for (int node = 0; node < NODES; node++) begin
        if (eval_valid && eval_node == INDEX_W'(node)) begin
          due_r[node] <= eval_due[WHEEL_TIME_W-1:0];
        end else if (land_valid && land_node == INDEX_W'(node)) begin
          due_r[node] <= land_due[WHEEL_TIME_W-1:0];
        end
      end
      if (unlink_valid && unlink_ready) unlink_node_r <= unlink_node;
    end

    stm_wheel #(
        .NODES (NODES),
        .TIME_W(WHEEL_TIME_W)
    ) u_wheel (
        .i_clk         (i_clk),
        .i_rst_n       (clear_n),
        .i_now         (i_now[WHEEL_TIME_W-1:0]),
        .i_park_valid  (park_valid),
        .i_park_node   (park_node),
        .i_park_due    (due_r[park_node]),
        .o_park_ready  (park_ready),
        .i_unlink_valid(unlink_valid),
        .i_unlink_node (unlink_node),
        .o_unlink_ready(unlink_ready),
        .o_unlink_done (unlink_done),
        .o_unlink_found(unlink_found),
        .o_return_valid(return_valid),
        .o_return_node (return_node),
        .i_return_ready(1'b1),
        .o_init_done   (wheel_init_done)
    );

    assign o_init_done = shaper_init_done && wheel_init_done;

    // Assertions
    take_after_look :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_take_valid |-> look_valid_r[LOOK_STAGES]);

    look_of_pickable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_look_valid |-> o_pickable[i_look_node]);

    park_of_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        park_valid |-> !o_pickable[park_node] && !parked_r[park_node]);

    return_of_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        return_valid |-> parked_r[return_node]);

    one_unlink_at_a_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        unlink_valid && unlink_ready |-> !unlinking_r[unlink_node] && parked_r[unlink_node]);

    pickable_current :
    assert property (@(posedge i_clk) disable iff (!clear_n) pickable_r == pickable_now);

    landing_in_flight :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        land_valid |-> picks_r[land_node] != landed_r[land_node]);
  end else begin : g_open
    assign o_pickable  = '1;
    assign o_init_done = shaper_init_done;

    // Looks, takes, budgets and due times are not used at this level in this release
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    assign unused = i_look_valid ^ (^i_look_node) ^ i_take_valid ^ (^land_budget) ^
        (^land_due) ^ (^eval_budget) ^ (^eval_due);
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Assertions
  land_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) land_valid |-> int'(land_node) < NODES);

  eval_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eval_valid |-> int'(eval_node) < NODES);

endmodule
