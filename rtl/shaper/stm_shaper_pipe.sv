// Shaper charge pipeline

module stm_shaper_pipe
  import stm_pkg::*;
  import stm_shaper_pkg::*;
#(
    parameter int NODES  = 4096,
    parameter int NODE_W = (NODES > 1) ? $clog2(NODES) : 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic        [  TIME_W-1:0] i_now,
    input  logic                       i_charge_valid,
    input  logic        [  NODE_W-1:0] i_charge_node,
    input  logic        [   LEN_W-1:0] i_charge_len,
    input  logic                       i_charge_green,
    // Node words, read a cycle after the charge arrives
    output logic                       o_read_valid,
    output logic        [  NODE_W-1:0] o_read_node,
    input  node_state_t                i_state,
    input  node_cfg_t                  i_cfg,
    // Settings write in this cycle
    input  logic                       i_commit_valid,
    input  logic        [  NODE_W-1:0] i_commit_node,
    input  node_cfg_t                  i_commit_cfg,
    // State write
    output logic                       o_state_wr_en,
    output logic        [  NODE_W-1:0] o_state_wr_node,
    output node_state_t                o_state_wr_data,
    // Landing
    output logic                       o_land_valid,
    output logic        [  NODE_W-1:0] o_land_node,
    output logic        [BUDGET_W-1:0] o_land_budget,
    output logic                       o_land_green,
    output logic        [  TIME_W-1:0] o_land_due
);

  localparam int PEND_LEN_W = LEN_W + $clog2(FLIGHT);

  // Charge carried along every stage
  typedef struct packed {
    logic              valid;
    logic              fresh;
    logic              green;
    logic [NODE_W-1:0] node;
    logic [LEN_W-1:0]  len;
    logic [TIME_W-1:0] now;
  } tag_t;

  // Stage 2: words of the node and the pending sums
  typedef struct packed {
    bucket_cfg_t        committed;
    bucket_cfg_t        peak;
    logic [RECIP_W-1:0] recip;
    logic [SHIFT_W-1:0] shift;
    token_t             state_committed;
    token_t             state_peak;
    logic [TIME_W-1:0]  state_last;
    token_t             base_committed;
    token_t             base_peak;
    logic [TIME_W-1:0]  base_time;
    logic               use_base;
    logic [TIME_W-1:0]  elapsed_state;
    logic [TIME_W-1:0]  elapsed_base;
    logic [PEND_W-1:0]  pend_committed;
    logic [PEND_W-1:0]  pend_peak;
    token_t             allow;
    debt_sum_t          debt_start;
  } stage2_t;

  // Stage 3 to 6: candidates waiting for the products
  typedef struct packed {
    logic               committed_on;
    logic               peak_on;
    logic [BURST_W-1:0] committed_burst;
    logic [BURST_W-1:0] peak_burst;
    logic [SHIFT_W-1:0] shift;
    logic [TIME_W-1:0]  base_time;
    token_t             headroom_committed;
    token_t             headroom_peak;
    token_t             spent_committed;
    token_t             spent_peak;
    token_t             full_committed;
    token_t             full_peak;
    token_t             level_spent;
    token_t             level_full;
  } wait_t;

  // Stage 7: tokens after the charge
  typedef struct packed {
    logic               committed_on;
    logic               peak_on;
    logic [BURST_W-1:0] committed_burst;
    logic [BURST_W-1:0] peak_burst;
    token_t             committed;
    token_t             peak;
    token_t             level;
    logic [TIME_W-1:0]  due_base;
    logic [TIME_W-1:0]  due_delta;
    logic               due_round;
  } stage7_t;

  tag_t                          tag_r             [1:FLIGHT];
  tag_t                          tag_in;
  logic                          commit_hit;
  logic                          bypass_valid_r;
  logic                          bypass_late_r;
  logic      [       NODE_W-1:0] bypass_node_r;
  node_cfg_t                     bypass_cfg_r;
  node_cfg_t                     cfg1;
  logic      [   PEND_LEN_W-1:0] pend1_committed;
  logic      [         FLIGHT:2] match_in;
  logic      [         FLIGHT:2] match1_r;
  logic      [   PEND_LEN_W-1:0] pend1_peak;
  stage2_t                       s2_r;
  stage2_t                       s2_in;
  token_t                        base2_committed;
  token_t                        base2_peak;
  logic      [       TIME_W-1:0] time2;
  logic      [       TIME_W-1:0] elapsed2;
  logic      [    ELAPSED_W-1:0] elapsed_cap;
  token_t                        burst2_committed;
  token_t                        burst2_peak;
  logic      [       DEBT_W-1:0] debt2_spent;
  logic      [       DEBT_W-1:0] debt2_full;
  wait_t                         wait_r            [     3:6];
  wait_t                         wait_in;
  logic      [     REFILL_W-1:0] refill_committed;
  logic      [     REFILL_W-1:0] refill_peak;
  logic      [DUE_PRODUCT_W-1:0] due_spent;
  logic      [DUE_PRODUCT_W-1:0] due_full;
  logic                          capped_committed;
  logic                          capped_peak;
  stage7_t                       s7_r;
  stage7_t                       s7_in;
  token_t                        written_committed;
  token_t                        written_peak;
  logic      [     BUDGET_W-1:0] budget7;

  // Register the charge, which then reads the node words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_in.valid <= 1'b0;
    end else begin
      tag_in.valid <= i_charge_valid;
    end
    tag_in.fresh <= 1'b1;
    tag_in.green <= i_charge_green;
    tag_in.node  <= i_charge_node;
    tag_in.len   <= i_charge_len;
    tag_in.now   <= i_now;
  end

  assign o_read_valid = tag_in.valid;
  assign o_read_node  = tag_in.node;

  // A settings write stales the charges of its node already in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= FLIGHT; k++) tag_r[k].valid <= 1'b0;
    end else begin
      tag_r[1].valid <= tag_in.valid;
      for (int k = 2; k <= FLIGHT; k++) tag_r[k].valid <= tag_r[k-1].valid;
    end

    // Only the valid bits are reset
    tag_r[1].fresh <= tag_in.fresh;
    tag_r[1].green <= tag_in.green;
    tag_r[1].node  <= tag_in.node;
    tag_r[1].len   <= tag_in.len;
    tag_r[1].now   <= tag_in.now;
    for (int k = 2; k <= FLIGHT; k++) begin
      tag_r[k].fresh <= tag_r[k-1].fresh && !(i_commit_valid && tag_r[k-1].node == i_commit_node);
      tag_r[k].green <= tag_r[k-1].green;
      tag_r[k].node  <= tag_r[k-1].node;
      tag_r[k].len   <= tag_r[k-1].len;
      tag_r[k].now   <= tag_r[k-1].now;
    end
  end

  // Stage 1: the settings RAMs take a write one cycle after its commit, so the
  // two charges read from the commit on take the word from here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_valid_r <= 1'b0;
      bypass_late_r  <= 1'b0;
    end else begin
      bypass_valid_r <= i_commit_valid;
      bypass_late_r  <= bypass_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_commit_valid) begin
      bypass_node_r <= i_commit_node;
      bypass_cfg_r  <= i_commit_cfg;
    end
  end

  assign commit_hit = (bypass_valid_r || bypass_late_r) && bypass_node_r == tag_r[1].node;
  assign cfg1 = commit_hit ? bypass_cfg_r : i_cfg;

  // Match the charge against those in flight as it arrives, leaving out those a
  // settings write of this cycle stales
  always_comb begin
    match_in = '0;
    for (int k = 1; k < FLIGHT; k++) begin
      match_in[k+1] = tag_r[k].valid && tag_r[k].fresh && tag_r[k].node == tag_in.node &&
          !(i_commit_valid && tag_r[k].node == i_commit_node);
    end
  end

  always_ff @(posedge i_clk) begin
    match1_r <= match_in;
  end

  // Sum the lengths of this node's charges not yet written back
  always_comb begin
    pend1_peak      = PEND_LEN_W'(tag_r[1].len);
    pend1_committed = tag_r[1].green ? PEND_LEN_W'(tag_r[1].len) : '0;
    for (int k = 2; k <= FLIGHT; k++) begin
      if (match1_r[k]) begin
        pend1_peak = pend1_peak + PEND_LEN_W'(tag_r[k].len);
        if (tag_r[k].green) pend1_committed = pend1_committed + PEND_LEN_W'(tag_r[k].len);
      end
    end
  end

  always_comb begin
    s2_in.committed       = cfg1.committed;
    s2_in.peak            = cfg1.peak;
    s2_in.recip           = cfg1.recip;
    s2_in.shift           = cfg1.shift;
    s2_in.state_committed = i_state.committed;
    s2_in.state_peak      = i_state.peak;
    s2_in.state_last      = i_state.last;
    s2_in.base_committed  = cfg1.base_committed;
    s2_in.base_peak       = cfg1.base_peak;
    s2_in.base_time       = cfg1.base_time;
    s2_in.use_base        = i_state.last < cfg1.base_time;
    s2_in.elapsed_state   = tag_r[1].now - i_state.last;
    s2_in.elapsed_base    = tag_r[1].now - cfg1.base_time;
    s2_in.pend_committed  = PEND_W'(pend1_committed);
    s2_in.pend_peak       = PEND_W'(pend1_peak);
    s2_in.allow           = allowance(cfg1.peak.rate);
    s2_in.debt_start      = debt_start(cfg1.peak.rate);
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s2_in;
  end

  // Stage 2: take the base and prepare both outcomes of the refill cap
  assign base2_committed = s2_r.use_base ? s2_r.base_committed : s2_r.state_committed;
  assign base2_peak = s2_r.use_base ? s2_r.base_peak : s2_r.state_peak;
  assign time2 = s2_r.use_base ? s2_r.base_time : s2_r.state_last;
  assign elapsed2 = s2_r.use_base ? s2_r.elapsed_base : s2_r.elapsed_state;
  assign elapsed_cap = (elapsed2[TIME_W-1:ELAPSED_W] != '0) ? '1 : elapsed2[ELAPSED_W-1:0];
  assign burst2_committed = burst_tokens(s2_r.committed.burst);
  assign burst2_peak = burst_tokens(s2_r.peak.burst);

  always_comb begin
    wait_in.committed_on       = s2_r.committed.rate != '0;
    wait_in.peak_on            = s2_r.peak.rate != '0;
    wait_in.committed_burst    = s2_r.committed.burst;
    wait_in.peak_burst         = s2_r.peak.burst;
    wait_in.shift              = s2_r.shift;
    wait_in.base_time          = time2;
    wait_in.headroom_committed = burst2_committed - base2_committed;
    wait_in.headroom_peak      = burst2_peak - base2_peak;
    wait_in.spent_committed    = base2_committed - pend_tokens(s2_r.pend_committed);
    wait_in.spent_peak         = base2_peak - pend_tokens(s2_r.pend_peak);
    wait_in.full_committed     = burst2_committed - pend_tokens(s2_r.pend_committed);
    wait_in.full_peak          = burst2_peak - pend_tokens(s2_r.pend_peak);
    wait_in.level_spent        = base2_peak - pend_tokens(s2_r.pend_peak) + s2_r.allow;
    wait_in.level_full         = burst2_peak - pend_tokens(s2_r.pend_peak) + s2_r.allow;
  end

  assign debt2_spent = debt_clip(
      s2_r.debt_start - debt_of(base2_peak) + (debt_sum_t'({1'b0, s2_r.pend_peak}) <<< DEBT_FRAC)
  );
  assign debt2_full = debt_clip(
      s2_r.debt_start - debt_of(burst2_peak) + (debt_sum_t'({1'b0, s2_r.pend_peak}) <<< DEBT_FRAC)
  );

  always_ff @(posedge i_clk) begin
    wait_r[3] <= wait_in;
    for (int k = 4; k <= 6; k++) wait_r[k] <= wait_r[k-1];
  end

  // Stages 2 to 5: refill products and debt times reciprocal, from the operands of stage 2
  stm_shaper_mul #(
      .A_W(RATE_W),
      .B_W(ELAPSED_W)
  ) u_refill_committed (
      .i_clk    (i_clk),
      .i_a      (s2_r.committed.rate),
      .i_b      (elapsed_cap),
      .o_product(refill_committed)
  );

  stm_shaper_mul #(
      .A_W(RATE_W),
      .B_W(ELAPSED_W)
  ) u_refill_peak (
      .i_clk    (i_clk),
      .i_a      (s2_r.peak.rate),
      .i_b      (elapsed_cap),
      .o_product(refill_peak)
  );

  stm_shaper_mul #(
      .A_W(DEBT_W),
      .B_W(RECIP_W)
  ) u_due_spent (
      .i_clk    (i_clk),
      .i_a      (debt2_spent),
      .i_b      (s2_r.recip),
      .o_product(due_spent)
  );

  stm_shaper_mul #(
      .A_W(DEBT_W),
      .B_W(RECIP_W)
  ) u_due_full (
      .i_clk    (i_clk),
      .i_a      (debt2_full),
      .i_b      (s2_r.recip),
      .o_product(due_full)
  );

  // Stage 6: cap the refill at the burst and pick the due time that goes with it
  assign capped_committed = refill_committed >= REFILL_W'(wait_r[6].headroom_committed);
  assign capped_peak = refill_peak >= REFILL_W'(wait_r[6].headroom_peak);

  always_comb begin
    s7_in.committed_on = wait_r[6].committed_on;
    s7_in.peak_on = wait_r[6].peak_on;
    s7_in.committed_burst = wait_r[6].committed_burst;
    s7_in.peak_burst = wait_r[6].peak_burst;
    s7_in.committed       = capped_committed ? wait_r[6].full_committed :
        wait_r[6].spent_committed + token_t'(refill_committed);
    s7_in.peak = capped_peak ? wait_r[6].full_peak : wait_r[6].spent_peak + token_t'(refill_peak);
    s7_in.level = capped_peak ? wait_r[6].level_full : wait_r[6].level_spent + token_t'(refill_peak);
    s7_in.due_base = capped_peak ? tag_r[6].now : wait_r[6].base_time;
    s7_in.due_delta = capped_peak ? TIME_W'(due_full >> wait_r[6].shift) :
        TIME_W'(due_spent >> wait_r[6].shift);
    s7_in.due_round = capped_peak ? (due_full & below_mask(wait_r[6].shift)) !=
        '0 : (due_spent & below_mask(wait_r[6].shift)) != '0;
  end

  always_ff @(posedge i_clk) begin
    s7_r <= s7_in;
  end

  // Stage 7: floor the debt, write back and form the landing
  assign written_committed = !s7_r.committed_on ? '0 :
      (s7_r.committed < TOKEN_FLOOR) ? TOKEN_FLOOR : s7_r.committed;
  assign written_peak = !s7_r.peak_on ? '0 : (s7_r.peak < TOKEN_FLOOR) ? TOKEN_FLOOR : s7_r.peak;
  assign budget7 = s7_r.peak_on ? budget_of(s7_r.level) : BUDGET_W'(BUDGET_MAX);

  assign o_state_wr_en = tag_r[7].valid;
  assign o_state_wr_node = tag_r[7].node;
  assign o_state_wr_data = '{
          committed: written_committed,
          peak: written_peak,
          last: tag_r[7].now
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_land_valid <= 1'b0;
    end else begin
      o_land_valid <= tag_r[7].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_land_node   <= tag_r[7].node;
    o_land_budget <= budget7;
    o_land_green  <= s7_r.committed_on && !s7_r.committed[TOKEN_W-1];
    o_land_due    <= s7_r.due_base + s7_r.due_delta + TIME_W'(s7_r.due_round);
  end

  // Assertions
  committed_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[7].valid |-> written_committed <= burst_tokens(
      s7_r.committed_burst
  ));

  peak_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[7].valid |-> written_peak <= burst_tokens(
      s7_r.peak_burst
  ));

  base_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[6].valid |-> !wait_r[6].headroom_committed[TOKEN_W-1] &&
      !wait_r[6].headroom_peak[TOKEN_W-1]);

  time_moves_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[2].valid |-> !(time2 > tag_r[2].now));

endmodule
