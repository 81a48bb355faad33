// Token-bucket shaper

module stm_shaper
  import stm_pkg::*;
  import stm_shaper_pkg::*;
#(
    parameter int         NODES    = 4096,
    parameter logic [7:0] TABLE_ID = TBL_QUEUE_SHAPE,
    parameter int         NODE_W   = (NODES > 1) ? $clog2(NODES) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_restart,
    output logic                        o_init_done,
    input  logic         [  TIME_W-1:0] i_now,
    // Charges, one per cycle, no backpressure
    input  logic                        i_charge_valid,
    input  logic         [  NODE_W-1:0] i_charge_node,
    input  logic         [   LEN_W-1:0] i_charge_len,
    input  logic                        i_charge_green,
    // Landing of each charge, exactly SHAPER_LATENCY cycles later
    output logic                        o_land_valid,
    output logic         [  NODE_W-1:0] o_land_node,
    output logic         [BUDGET_W-1:0] o_land_budget,
    output logic                        o_land_green,
    output logic         [  TIME_W-1:0] o_land_due,
    // Evaluation of a node after a write of its settings
    output logic                        o_eval_valid,
    output logic         [  NODE_W-1:0] o_eval_node,
    output logic         [BUDGET_W-1:0] o_eval_budget,
    output logic                        o_eval_green,
    output logic         [  TIME_W-1:0] o_eval_due,
    input  logic                        i_eval_ready,
    // Config bus
    input  stm_cfg_req_t                i_cfg_req,
    output stm_cfg_rsp_t                o_cfg_rsp
);

  // Init sweep
  logic        [NODE_W-1:0] sweep_node_r;
  logic                     sweep_done_r;
  logic                     sweep_write;
  logic                     clear_n;
  logic                     resweep_r;
  logic                     resweep_read_r;
  logic                     sweep_rd_en_r;
  logic        [NODE_W-1:0] sweep_rd_node_r;
  logic        [NODE_W-1:0] sweep_node_next;
  logic                     sweep_ahead;
  logic        [NODE_W-1:0] resweep_node_r;
  node_state_t              full_state;
  logic        [       4:0] wr_ready;

  // State words: copy A for charges, copy B for settings writes
  logic                     state_wr_en;
  logic        [NODE_W-1:0] state_wr_node;
  node_state_t              state_wr_data;
  logic                     pipe_wr_en;
  logic        [NODE_W-1:0] pipe_wr_node;
  node_state_t              pipe_wr_data;
  node_state_t              state_a;
  node_state_t              state_a0;
  node_state_t              state_a1;
  logic        [ NODES-1:0] live_r;
  logic                     read_valid;
  logic        [NODE_W-1:0] read_node;
  logic                     read_copy;
  logic                     read_copy_r;
  logic                     copy_nxt;
  logic                     copy_r;
  logic                     write_copy;
  node_state_t              state_b;

  // Settings words, the same two copies
  logic                     cfg_wr_en;
  logic        [NODE_W-1:0] cfg_wr_node;
  node_cfg_t                cfg_wr_data;
  logic                     commit_valid;
  logic        [NODE_W-1:0] commit_node;
  node_cfg_t                commit_cfg;
  logic                     commit_wr_valid_r;
  logic        [NODE_W-1:0] commit_wr_node_r;
  node_cfg_t                commit_wr_cfg_r;
  node_cfg_t                cfg_a;
  node_cfg_t                cfg_b;
  logic                     table_rd_en;
  logic        [NODE_W-1:0] table_rd_node;

  // Clear every word after reset
  assign clear_n = i_rst_n && !i_restart;
  assign sweep_write = !sweep_done_r && (&wr_ready) &&
      (!resweep_r || (resweep_read_r && resweep_node_r == sweep_node_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_node_r <= '0;
      sweep_done_r <= 1'b0;
      resweep_r    <= 1'b0;
    end else if (i_restart) begin
      sweep_node_r <= '0;
      sweep_done_r <= 1'b0;
      resweep_r    <= 1'b1;
    end else if (sweep_write) begin
      sweep_node_r <= sweep_node_r + 1'b1;
      sweep_done_r <= int'(sweep_node_r) == NODES - 1;
      if (int'(sweep_node_r) == NODES - 1) resweep_r <= 1'b0;
    end
  end

  // Fill each bucket that is on after a restart. The sweep reads the settings of the node
  // it writes next from a registered address, so each state write takes the word read in
  // the cycle before. The address runs one node ahead of the writes, and a write that
  // the RAMs refuse makes the sweep read its node again.
  assign sweep_node_next = sweep_write ? sweep_node_r + 1'b1 : sweep_node_r;
  assign sweep_ahead = sweep_rd_en_r && sweep_rd_node_r == sweep_node_next &&
      int'(sweep_node_next) != NODES - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_rd_en_r <= 1'b0;
    end else if (i_restart) begin
      sweep_rd_en_r <= 1'b1;
    end else if (sweep_write && int'(sweep_node_r) == NODES - 1) begin
      sweep_rd_en_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      sweep_rd_node_r <= '0;
    end else begin
      sweep_rd_node_r <= sweep_ahead ? sweep_node_next + 1'b1 : sweep_node_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      resweep_read_r <= 1'b0;
    end else begin
      resweep_read_r <= sweep_rd_en_r;
    end
  end

  always_ff @(posedge i_clk) begin
    resweep_node_r <= sweep_rd_node_r;
  end

  assign full_state = '{
          committed: (cfg_b.committed.rate != '0) ? burst_tokens(cfg_b.committed.burst) : '0,
          peak: (cfg_b.peak.rate != '0) ? burst_tokens(cfg_b.peak.burst) : '0,
          last: i_now
      };

  assign o_init_done = sweep_done_r;

  assign state_wr_en = sweep_done_r ? pipe_wr_en : sweep_write;
  assign state_wr_node = sweep_done_r ? pipe_wr_node : sweep_node_r;
  assign state_wr_data = sweep_done_r ? pipe_wr_data : resweep_r ? full_state : '0;
  assign cfg_wr_en = sweep_done_r ? commit_wr_valid_r : sweep_write && !resweep_r;
  assign cfg_wr_node = sweep_done_r ? commit_wr_node_r : sweep_node_r;
  assign cfg_wr_data = sweep_done_r ? commit_wr_cfg_r : '0;

  // Write a settings commit a cycle late, and let the pipeline forward it meanwhile
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_wr_valid_r <= 1'b0;
    end else begin
      commit_wr_valid_r <= commit_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_valid) begin
      commit_wr_node_r <= commit_node;
      commit_wr_cfg_r  <= commit_cfg;
    end
  end

  // Copy A is two RAMs. A cycle's write goes to the one its read does not use,
  // and a flag per node names the RAM with its newest word, so that no RAM
  // sees a read and a write in one cycle and the banked macros never refuse
  assign read_copy = copy_r;
  assign write_copy = read_valid && !read_copy;

  // Look the flag up as the charge arrives, a cycle before its read, so the
  // macro enables come from a register. The state write of this cycle is
  // forwarded, because the flag array takes it only at the next edge.
  assign copy_nxt = (sweep_done_r && pipe_wr_en && pipe_wr_node == i_charge_node) ? write_copy :
      live_r[i_charge_node];

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      copy_r <= 1'b0;
    end else begin
      copy_r <= copy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      live_r <= '0;
    end else if (sweep_done_r && pipe_wr_en) begin
      live_r[pipe_wr_node] <= write_copy;
    end
  end

  always_ff @(posedge i_clk) begin
    read_copy_r <= read_copy;
  end

  assign state_a = read_copy_r ? state_a1 : state_a0;

  stm_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(NODE_STATE_W)
  ) u_state_a0 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (read_valid && !read_copy),
      .i_rd_addr (read_node),
      .o_rd_data (state_a0),
      .i_wr_en   (state_wr_en && (!sweep_done_r || !write_copy)),
      .i_wr_addr (state_wr_node),
      .i_wr_data (state_wr_data),
      .o_wr_ready(wr_ready[0])
  );

  stm_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(NODE_STATE_W)
  ) u_state_a1 (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (read_valid && read_copy),
      .i_rd_addr (read_node),
      .o_rd_data (state_a1),
      .i_wr_en   (state_wr_en && (!sweep_done_r || write_copy)),
      .i_wr_addr (state_wr_node),
      .i_wr_data (state_wr_data),
      .o_wr_ready(wr_ready[4])
  );

  stm_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(NODE_STATE_W)
  ) u_state_b (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (table_rd_en),
      .i_rd_addr (table_rd_node),
      .o_rd_data (state_b),
      .i_wr_en   (state_wr_en),
      .i_wr_addr (state_wr_node),
      .i_wr_data (state_wr_data),
      .o_wr_ready(wr_ready[1])
  );

  stm_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(NODE_CFG_W)
  ) u_cfg_a (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (read_valid),
      .i_rd_addr (read_node),
      .o_rd_data (cfg_a),
      .i_wr_en   (cfg_wr_en),
      .i_wr_addr (cfg_wr_node),
      .i_wr_data (cfg_wr_data),
      .o_wr_ready(wr_ready[2])
  );

  stm_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(NODE_CFG_W)
  ) u_cfg_b (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_en   (table_rd_en || sweep_rd_en_r),
      .i_rd_addr (sweep_rd_en_r ? sweep_rd_node_r : table_rd_node),
      .o_rd_data (cfg_b),
      .i_wr_en   (cfg_wr_en),
      .i_wr_addr (cfg_wr_node),
      .i_wr_data (cfg_wr_data),
      .o_wr_ready(wr_ready[3])
  );

  // Charge pipeline
  stm_shaper_pipe #(
      .NODES (NODES),
      .NODE_W(NODE_W)
  ) u_pipe (
      .i_clk          (i_clk),
      .i_rst_n        (clear_n),
      .i_now          (i_now),
      .i_charge_valid (i_charge_valid),
      .i_charge_node  (i_charge_node),
      .i_charge_len   (i_charge_len),
      .i_charge_green (i_charge_green),
      .o_read_valid   (read_valid),
      .o_read_node    (read_node),
      .i_state        (state_a),
      .i_cfg          (cfg_a),
      .i_commit_valid (commit_valid),
      .i_commit_node  (commit_node),
      .i_commit_cfg   (commit_cfg),
      .o_state_wr_en  (pipe_wr_en),
      .o_state_wr_node(pipe_wr_node),
      .o_state_wr_data(pipe_wr_data),
      .o_land_valid   (o_land_valid),
      .o_land_node    (o_land_node),
      .o_land_budget  (o_land_budget),
      .o_land_green   (o_land_green),
      .o_land_due     (o_land_due)
  );

  // Table port and settings writes
  stm_shaper_table #(
      .NODES   (NODES),
      .TABLE_ID(TABLE_ID),
      .NODE_W  (NODE_W)
  ) u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (sweep_done_r),
      .i_now         (i_now),
      .i_charge_valid(i_charge_valid),
      .i_charge_node (i_charge_node),
      .i_charge_len  (i_charge_len),
      .i_charge_green(i_charge_green),
      .i_cfg_req     (i_cfg_req),
      .o_cfg_rsp     (o_cfg_rsp),
      .o_rd_en       (table_rd_en),
      .o_rd_node     (table_rd_node),
      .i_state       (state_b),
      .i_cfg         (cfg_b),
      .o_commit_valid(commit_valid),
      .o_commit_node (commit_node),
      .o_commit_cfg  (commit_cfg),
      .o_eval_valid  (o_eval_valid),
      .o_eval_node   (o_eval_node),
      .o_eval_budget (o_eval_budget),
      .o_eval_green  (o_eval_green),
      .o_eval_due    (o_eval_due),
      .i_eval_ready  (i_eval_ready)
  );

  // Assertions
  charge_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_charge_valid |-> sweep_done_r);

  charge_node_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> int'(i_charge_node) < NODES);

  writes_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_done_r |-> &wr_ready);

  sweep_reads_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_rd_en_r |-> !table_rd_en);

  live_flag_forwarded :
  assert property (@(posedge i_clk) disable iff (!clear_n) read_valid |-> read_copy == live_r[read_node]);

  time_steps_by_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_now == $past(
      i_now
  ) + 1'b1);

endmodule
