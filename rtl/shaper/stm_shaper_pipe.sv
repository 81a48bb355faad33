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

  // The due time is added in two parts, the low one in stage 7
  localparam int DUE_LOW_W = 20;
  localparam int DUE_HIGH_W = TIME_W - DUE_LOW_W;

  // Charge carried along every stage
  typedef struct packed {
    logic              valid;
    logic              fresh;
    logic              green;
    logic [NODE_W-1:0] node;
    logic [LEN_W-1:0]  len;
    logic [TIME_W-1:0] now;
  } tag_t;

  // Node words as read, and the pending sums
  typedef struct packed {
    node_state_t       state;
    node_cfg_t         cfg;
    logic [PEND_W-1:0] pend_committed;
    logic [PEND_W-1:0] pend_peak;
  } read_t;

  // Times compared and the settings' terms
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
    logic               order_low_carry;
    logic               order_mid_carry;
    logic               order_mid_plus_carry;
    logic               order_high_carry;
    logic               order_high_plus_carry;
    time_split_t        elapsed_state;
    time_split_t        elapsed_base;
    logic [PEND_W-1:0]  pend_committed;
    logic [PEND_W-1:0]  pend_peak;
    token_t             allow;
    token_split_t       debt_state;
    token_split_t       debt_base;
    token_split_t       debt_full;
  } stage2_t;

  // Terms of stage 4 that depend on the base, as split sums
  typedef struct packed {
    token_split_t headroom_committed;
    token_split_t headroom_peak;
    token_split_t spent_committed;
    token_split_t spent_peak;
    token_split_t level_spent;
  } base_terms_t;

  // Candidates of stage 4, for both bases where they depend on it
  typedef struct packed {
    logic               committed_on;
    logic               peak_on;
    logic [BURST_W-1:0] committed_burst;
    logic [BURST_W-1:0] peak_burst;
    logic [SHIFT_W-1:0] shift;
    logic [TIME_W-1:0]  base_time;
    logic               use_base;
    base_terms_t        of_state;
    base_terms_t        of_base;
    token_split_t       full_committed;
    token_split_t       full_peak;
    token_split_t       level_full;
  } split_wait_t;

  // Candidates waiting for the products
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

  // Tokens after the charge
  typedef struct packed {
    logic                  committed_on;
    logic                  peak_on;
    logic [BURST_W-1:0]    committed_burst;
    logic [BURST_W-1:0]    peak_burst;
    token_split_t          committed;
    token_split_t          peak;
    token_split_t          level;
    logic [DUE_LOW_W:0]    due_low;
    logic [DUE_HIGH_W-1:0] due_base_high;
    logic [DUE_HIGH_W-1:0] due_delta_high;
  } stage7_t;

  tag_t                             tag_r             [1:FLIGHT];
  tag_t                             tag_in;
  logic                             commit_hit;
  logic                             bypass_valid_r;
  logic                             bypass_late_r;
  logic         [       NODE_W-1:0] bypass_node_r;
  node_cfg_t                        bypass_cfg_r;
  logic         [         FLIGHT:2] match_in;
  logic         [         FLIGHT:2] match1_r;
  logic         [   PEND_LEN_W-1:0] pend_committed    [  FLIGHT];
  logic         [   PEND_LEN_W-1:0] pend_peak         [  FLIGHT];
  read_t                            read_r;
  read_t                            read_in;
  stage2_t                          s2_r;
  stage2_t                          s2_in;
  time_split_t                      elapsed_state;
  time_split_t                      elapsed_base;
  logic                             order_mid_carry;
  logic                             use_base;
  /* verilator lint_off UNUSEDSIGNAL */
  time_split_t                      base_order;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       TIME_W-1:0] time3;
  logic         [       TIME_W-1:0] elapsed3;
  logic         [    ELAPSED_W-1:0] elapsed_cap;
  token_t                           burst3_committed;
  token_t                           burst3_peak;
  logic         [       DEBT_W-1:0] debt3_spent;
  logic         [       DEBT_W-1:0] debt3_full;
  /* verilator lint_off UNUSEDSIGNAL */
  split_wait_t                      split_r;
  split_wait_t                      split_in;
  base_terms_t                      terms4;
  /* verilator lint_on UNUSEDSIGNAL */
  token_t                           pend3_committed;
  token_t                           pend3_peak;
  wait_t                            wait_r            [     5:7];
  wait_t                            wait_in;
  logic         [     REFILL_W-1:0] refill_committed;
  logic         [     REFILL_W-1:0] refill_peak;
  logic         [DUE_PRODUCT_W-1:0] due_spent;
  logic         [DUE_PRODUCT_W-1:0] due_full;
  logic                             capped_committed;
  logic                             capped_peak;
  stage7_t                          s7_r;
  stage7_t                          s7_in;
  /* verilator lint_off UNUSEDSIGNAL */
  token_split_t                     sum_committed;
  token_split_t                     sum_peak;
  token_split_t                     sum_level;
  /* verilator lint_on UNUSEDSIGNAL */
  token_t                           committed8;
  token_t                           peak8;
  token_t                           level8;
  token_t                           written_committed;
  token_t                           written_peak;
  logic         [     BUDGET_W-1:0] budget8;
  logic         [       TIME_W-1:0] delta_full;
  logic         [       TIME_W-1:0] delta_spent;
  logic                             round_full;
  logic                             round_spent;
  logic         [      DUE_LOW_W:0] due_low_full;
  logic         [      DUE_LOW_W:0] due_low_spent;
  logic         [       TIME_W-1:0] due8;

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

  // Sum the lengths of this node's charges not yet written back, as a tree
  always_comb begin
    pend_peak[0]      = PEND_LEN_W'(tag_r[1].len);
    pend_committed[0] = tag_r[1].green ? PEND_LEN_W'(tag_r[1].len) : '0;
    for (int k = 2; k <= FLIGHT; k++) begin
      pend_peak[k-1]      = match1_r[k] ? PEND_LEN_W'(tag_r[k].len) : '0;
      pend_committed[k-1] = (match1_r[k] && tag_r[k].green) ? PEND_LEN_W'(tag_r[k].len) : '0;
    end
    for (int span = 1; span < FLIGHT; span = span * 2) begin
      for (int k = 0; k + span < FLIGHT; k = k + 2 * span) begin
        pend_peak[k]      = pend_peak[k] + pend_peak[k+span];
        pend_committed[k] = pend_committed[k] + pend_committed[k+span];
      end
    end
  end

  // Register the node words before any arithmetic on them
  always_comb begin
    read_in.state          = i_state;
    read_in.cfg            = commit_hit ? bypass_cfg_r : i_cfg;
    read_in.pend_committed = PEND_W'(pend_committed[0]);
    read_in.pend_peak      = PEND_W'(pend_peak[0]);
  end

  always_ff @(posedge i_clk) begin
    read_r <= read_in;
  end

  // Stage 2: subtract the times, each in two parts
  assign elapsed_state = time_add(tag_r[2].now, ~read_r.state.last, 1'b1);

  assign elapsed_base = time_add(tag_r[2].now, ~read_r.cfg.base_time, 1'b1);

  assign base_order = time_add(read_r.state.last, ~read_r.cfg.base_time, 1'b1);

  always_comb begin
    s2_in.committed             = read_r.cfg.committed;
    s2_in.peak                  = read_r.cfg.peak;
    s2_in.recip                 = read_r.cfg.recip;
    s2_in.shift                 = read_r.cfg.shift;
    s2_in.state_committed       = read_r.state.committed;
    s2_in.state_peak            = read_r.state.peak;
    s2_in.state_last            = read_r.state.last;
    s2_in.base_committed        = read_r.cfg.base_committed;
    s2_in.base_peak             = read_r.cfg.base_peak;
    s2_in.base_time             = read_r.cfg.base_time;
    s2_in.order_low_carry       = base_order.low_carry;
    s2_in.order_mid_carry       = base_order.mid[TIME_MID_W];
    s2_in.order_mid_plus_carry  = base_order.mid_plus[TIME_MID_W];
    s2_in.order_high_carry      = base_order.high[TIME_HIGH_W];
    s2_in.order_high_plus_carry = base_order.high_plus[TIME_HIGH_W];
    s2_in.elapsed_state         = elapsed_state;
    s2_in.elapsed_base          = elapsed_base;
    s2_in.pend_committed        = read_r.pend_committed;
    s2_in.pend_peak             = read_r.pend_peak;
    s2_in.allow                 = allowance(read_r.cfg.peak.rate);
    s2_in.debt_state = debt_add(read_r.cfg.peak.rate, read_r.state.peak, read_r.pend_peak);
    s2_in.debt_base = debt_add(read_r.cfg.peak.rate, read_r.cfg.base_peak, read_r.pend_peak);
    s2_in.debt_full = debt_add(
        read_r.cfg.peak.rate, burst_tokens(read_r.cfg.peak.burst), read_r.pend_peak
    );
  end

  always_ff @(posedge i_clk) begin
    s2_r <= s2_in;
  end

  // Stage 3: the base is newer while the state time minus the base time borrows
  assign order_mid_carry = s2_r.order_low_carry ? s2_r.order_mid_plus_carry : s2_r.order_mid_carry;
  assign use_base = !(order_mid_carry ? s2_r.order_high_plus_carry : s2_r.order_high_carry);

  // Take the base time and the elapsed time
  assign time3 = use_base ? s2_r.base_time : s2_r.state_last;
  assign elapsed3 = use_base ? time_join(s2_r.elapsed_base) : time_join(s2_r.elapsed_state);
  assign elapsed_cap = (elapsed3[TIME_W-1:ELAPSED_W] != '0) ? '1 : elapsed3[ELAPSED_W-1:0];
  assign burst3_committed = burst_tokens(s2_r.committed.burst);
  assign burst3_peak = burst_tokens(s2_r.peak.burst);

  // Prepare both outcomes of the refill cap from both bases, which stage 4 chooses
  // between, because the choice is known too late to go ahead of the adders
  function automatic base_terms_t terms_of(input token_t committed, input token_t peak,
                                           input token_t burst_committed, input token_t burst_peak,
                                           input token_t spend_committed, input token_t spend_peak,
                                           input token_t allow);
    base_terms_t terms;
    terms.headroom_committed = token_add(burst_committed, ~committed, 1'b1);
    terms.headroom_peak = token_add(burst_peak, ~peak, 1'b1);
    terms.spent_committed = token_add(committed, ~spend_committed, 1'b1);
    terms.spent_peak = token_add(peak, ~spend_peak, 1'b1);
    terms.level_spent = token_add3(peak, ~spend_peak, allow, 1'b1);
    return terms;
  endfunction

  assign pend3_committed = pend_tokens(s2_r.pend_committed);
  assign pend3_peak = pend_tokens(s2_r.pend_peak);

  always_comb begin
    split_in.committed_on = s2_r.committed.rate != '0;
    split_in.peak_on = s2_r.peak.rate != '0;
    split_in.committed_burst = s2_r.committed.burst;
    split_in.peak_burst = s2_r.peak.burst;
    split_in.shift = s2_r.shift;
    split_in.base_time = time3;
    split_in.use_base = use_base;
    split_in.of_state = terms_of(
      s2_r.state_committed,
      s2_r.state_peak,
      burst3_committed,
      burst3_peak,
      pend3_committed,
      pend3_peak,
      s2_r.allow
    );
    split_in.of_base = terms_of(
      s2_r.base_committed,
      s2_r.base_peak,
      burst3_committed,
      burst3_peak,
      pend3_committed,
      pend3_peak,
      s2_r.allow
    );
    split_in.full_committed = token_add(burst3_committed, ~pend3_committed, 1'b1);
    split_in.full_peak = token_add(burst3_peak, ~pend3_peak, 1'b1);
    split_in.level_full = token_add3(burst3_peak, ~pend3_peak, s2_r.allow, 1'b1);
  end

  // Join the debts of the due time, the spent one from both bases
  assign debt3_spent = use_base ? debt_clip(token_join(s2_r.debt_base)) :
      debt_clip(token_join(s2_r.debt_state));
  assign debt3_full = debt_clip(token_join(s2_r.debt_full));

  always_ff @(posedge i_clk) begin
    split_r <= split_in;
  end

  // Stage 4: choose the base and join the candidates
  assign terms4 = split_r.use_base ? split_r.of_base : split_r.of_state;

  always_comb begin
    wait_in.committed_on       = split_r.committed_on;
    wait_in.peak_on            = split_r.peak_on;
    wait_in.committed_burst    = split_r.committed_burst;
    wait_in.peak_burst         = split_r.peak_burst;
    wait_in.shift              = split_r.shift;
    wait_in.base_time          = split_r.base_time;
    wait_in.headroom_committed = token_join(terms4.headroom_committed);
    wait_in.headroom_peak      = token_join(terms4.headroom_peak);
    wait_in.spent_committed    = token_join(terms4.spent_committed);
    wait_in.spent_peak         = token_join(terms4.spent_peak);
    wait_in.full_committed     = token_join(split_r.full_committed);
    wait_in.full_peak          = token_join(split_r.full_peak);
    wait_in.level_spent        = token_join(terms4.level_spent);
    wait_in.level_full         = token_join(split_r.level_full);
  end

  always_ff @(posedge i_clk) begin
    wait_r[5] <= wait_in;
    for (int k = 6; k <= 7; k++) wait_r[k] <= wait_r[k-1];
  end

  // Stages 3 to 6: refill products and debt times reciprocal, from the operands of stage 3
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
      .i_a      (debt3_spent),
      .i_b      (s2_r.recip),
      .o_product(due_spent)
  );

  stm_shaper_mul #(
      .A_W(DEBT_W),
      .B_W(RECIP_W)
  ) u_due_full (
      .i_clk    (i_clk),
      .i_a      (debt3_full),
      .i_b      (s2_r.recip),
      .o_product(due_full)
  );

  // Stage 7: cap the refill at the burst and pick the due time that goes with it. The room
  // is never negative, and the refill is compared with it in three parts at once.
  function automatic logic refill_capped(input logic [REFILL_W-1:0] refill, input token_t room);
    logic above;
    logic high_greater;
    logic high_equal;
    logic mid_greater;
    logic mid_equal;
    logic low_at_least;
    above = refill[REFILL_W-1:TOKEN_W] != '0;
    high_greater = refill[TOKEN_W-1-:TOKEN_HIGH_W] > room[TOKEN_W-1-:TOKEN_HIGH_W];
    high_equal = refill[TOKEN_W-1-:TOKEN_HIGH_W] == room[TOKEN_W-1-:TOKEN_HIGH_W];
    mid_greater = refill[TOKEN_LOW_W+:TOKEN_MID_W] > room[TOKEN_LOW_W+:TOKEN_MID_W];
    mid_equal = refill[TOKEN_LOW_W+:TOKEN_MID_W] == room[TOKEN_LOW_W+:TOKEN_MID_W];
    low_at_least = refill[TOKEN_LOW_W-1:0] >= room[TOKEN_LOW_W-1:0];
    return above || high_greater || (high_equal && (mid_greater || (mid_equal && low_at_least)));
  endfunction

  assign capped_committed = refill_capped(refill_committed, wait_r[7].headroom_committed);
  assign capped_peak = refill_capped(refill_peak, wait_r[7].headroom_peak);

  // Add the refills in two parts
  assign sum_committed = token_add(wait_r[7].spent_committed, token_t'(refill_committed), 1'b0);

  assign sum_peak = token_add(wait_r[7].spent_peak, token_t'(refill_peak), 1'b0);

  assign sum_level = token_add(wait_r[7].level_spent, token_t'(refill_peak), 1'b0);

  // Shift both due products and add the low part of both due times
  assign delta_full = TIME_W'(due_full >> wait_r[7].shift);
  assign delta_spent = TIME_W'(due_spent >> wait_r[7].shift);
  assign round_full = (due_full & below_mask(wait_r[7].shift)) != '0;
  assign round_spent = (due_spent & below_mask(wait_r[7].shift)) != '0;
  assign due_low_full = (DUE_LOW_W + 1)'(tag_r[7].now[DUE_LOW_W-1:0]) +
      (DUE_LOW_W + 1)'(delta_full[DUE_LOW_W-1:0]) + (DUE_LOW_W + 1)'(round_full);
  assign due_low_spent = (DUE_LOW_W + 1)'(wait_r[7].base_time[DUE_LOW_W-1:0]) +
      (DUE_LOW_W + 1)'(delta_spent[DUE_LOW_W-1:0]) + (DUE_LOW_W + 1)'(round_spent);

  always_comb begin
    s7_in.committed_on = wait_r[7].committed_on;
    s7_in.peak_on = wait_r[7].peak_on;
    s7_in.committed_burst = wait_r[7].committed_burst;
    s7_in.peak_burst = wait_r[7].peak_burst;
    s7_in.committed = capped_committed ? token_split(wait_r[7].full_committed) : sum_committed;
    s7_in.peak = capped_peak ? token_split(wait_r[7].full_peak) : sum_peak;
    s7_in.level = capped_peak ? token_split(wait_r[7].level_full) : sum_level;
    s7_in.due_low = capped_peak ? due_low_full : due_low_spent;
    s7_in.due_base_high = capped_peak ? tag_r[7].now[TIME_W-1-:DUE_HIGH_W] :
        wait_r[7].base_time[TIME_W-1-:DUE_HIGH_W];
    s7_in.due_delta_high = capped_peak ? delta_full[TIME_W-1-:DUE_HIGH_W] :
        delta_spent[TIME_W-1-:DUE_HIGH_W];
  end

  always_ff @(posedge i_clk) begin
    s7_r <= s7_in;
  end

  // Stage 8: join the sums, floor the debt, write back and form the landing
  assign committed8 = token_join(s7_r.committed);
  assign peak8 = token_join(s7_r.peak);
  assign level8 = token_join(s7_r.level);
  assign written_committed = !s7_r.committed_on ? '0 :
      (committed8 < TOKEN_FLOOR) ? TOKEN_FLOOR : committed8;
  assign written_peak = !s7_r.peak_on ? '0 : (peak8 < TOKEN_FLOOR) ? TOKEN_FLOOR : peak8;
  assign budget8 = s7_r.peak_on ? budget_of(level8) : BUDGET_W'(BUDGET_MAX);

  assign o_state_wr_en = tag_r[8].valid;
  assign o_state_wr_node = tag_r[8].node;
  assign o_state_wr_data = '{
          committed: written_committed,
          peak: written_peak,
          last: tag_r[8].now
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_land_valid <= 1'b0;
    end else begin
      o_land_valid <= tag_r[8].valid;
    end
  end

  // Add the high part of the due time with the carry of the low part
  assign due8 = {
    s7_r.due_base_high + s7_r.due_delta_high + DUE_HIGH_W'(s7_r.due_low[DUE_LOW_W]),
    s7_r.due_low[DUE_LOW_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    o_land_node   <= tag_r[8].node;
    o_land_budget <= budget8;
    o_land_green  <= s7_r.committed_on && !committed8[TOKEN_W-1];
    o_land_due    <= due8;
  end

  // Assertions
  committed_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[8].valid |-> written_committed <= burst_tokens(
      s7_r.committed_burst
  ));

  peak_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[8].valid |-> written_peak <= burst_tokens(
      s7_r.peak_burst
  ));

  base_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[7].valid |-> !wait_r[7].headroom_committed[TOKEN_W-1] &&
      !wait_r[7].headroom_peak[TOKEN_W-1]);

  time_moves_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_r[3].valid |-> !(time3 > tag_r[3].now));

endmodule
