// Shaper table port and settings writes

module stm_shaper_table
  import stm_pkg::*;
  import stm_shaper_pkg::*;
#(
    parameter int         NODES    = 4096,
    parameter logic [7:0] TABLE_ID = TBL_QUEUE_SHAPE,
    parameter int         NODE_W   = (NODES > 1) ? $clog2(NODES) : 1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_init_done,
    input  logic         [  TIME_W-1:0] i_now,
    // Config bus
    input  stm_cfg_req_t                i_cfg_req,
    output stm_cfg_rsp_t                o_cfg_rsp,
    // Second copies of the node words
    output logic                        o_rd_en,
    output logic         [  NODE_W-1:0] o_rd_node,
    input  node_state_t                 i_state,
    input  node_cfg_t                   i_cfg,
    // Settings write, to both copies and the pipeline
    output logic                        o_commit_valid,
    output logic         [  NODE_W-1:0] o_commit_node,
    output node_cfg_t                   o_commit_cfg,
    // Charges as they arrive
    input  logic                        i_charge_valid,
    input  logic         [  NODE_W-1:0] i_charge_node,
    input  logic         [   LEN_W-1:0] i_charge_len,
    input  logic                        i_charge_green,
    // Evaluation after a write
    output logic                        o_eval_valid,
    output logic         [  NODE_W-1:0] o_eval_node,
    output logic         [BUDGET_W-1:0] o_eval_budget,
    output logic                        o_eval_green,
    output logic         [  TIME_W-1:0] o_eval_due,
    input  logic                        i_eval_ready
);

  localparam int EVAL_DEPTH = 2;
  localparam int STEP_W = 6;
  localparam int EVAL_W = NODE_W + BUDGET_W + 1 + TIME_W;

  // Steps of a write, counted from its start; the divider is done at step 33
  localparam int STEP_READ = 21;
  localparam int STEP_GATHER = STEP_READ - (FLIGHT - 1);
  localparam int STEP_WORDS = STEP_READ + 1;
  localparam int STEP_BASE = STEP_READ + 4;
  localparam int STEP_MUL_COMMITTED = STEP_READ + 5;
  localparam int STEP_MUL_PEAK = STEP_READ + 6;
  localparam int STEP_REFILL_COMMITTED = STEP_MUL_COMMITTED + 5;
  localparam int STEP_REFILL_PEAK = STEP_MUL_PEAK + 5;
  localparam int STEP_CLAMP = STEP_READ + 12;
  localparam int STEP_COMMIT = STEP_READ + COMMIT_STEP;
  localparam int STEP_MUL_DUE = STEP_COMMIT + 3;
  localparam int STEP_SHIFT = STEP_MUL_DUE + 4;
  localparam int STEP_LOW = STEP_SHIFT + 1;
  localparam int STEP_PUSH = STEP_LOW + 1;

  // The due time is added in two parts, the low one at STEP_LOW
  localparam int DUE_LOW_W = 20;
  localparam int DUE_HIGH_W = TIME_W - DUE_LOW_W;

  localparam int MUL_A_W = DEBT_W;
  localparam int MUL_B_W = ELAPSED_W;
  localparam int MUL_W = MUL_A_W + MUL_B_W;

  typedef enum logic [1:0] {
    STATE_IDLE  = 2'd0,
    STATE_READ  = 2'd1,
    STATE_REPLY = 2'd3,
    STATE_WRITE = 2'd2
  } state_e;

  // Parts of the compare of a refill with the room in its bucket
  typedef struct packed {
    logic       above;
    logic [2:0] greater;
    logic [2:0] equal;
  } cap_t;

  typedef struct packed {
    logic [NODE_W-1:0]   node;
    logic [BUDGET_W-1:0] budget;
    logic                green;
    logic [TIME_W-1:0]   due;
  } eval_t;

  // Request
  logic                          pending_r;
  logic                          request_write_r;
  logic         [          15:0] request_index_r;
  logic         [    RATE_W-1:0] request_rate_r;
  logic         [   BURST_W-1:0] request_burst_r;
  logic                          peak_r;
  logic         [    NODE_W-1:0] node_r;
  logic         [    RATE_W-1:0] rate_r;
  logic         [   BURST_W-1:0] burst_r;
  logic                          index_ok;
  logic                          refused;
  state_e                        state_r;
  logic         [    STEP_W-1:0] step_r;
  logic         [    STEP_W-1:0] write_step;
  logic                          rd_en_r;
  logic                          start;
  logic                          divide_start;
  logic                          divide_done;
  logic         [   RECIP_W-1:0] divide_recip;
  logic         [   SHIFT_W-1:0] divide_shift;
  logic         [    TIME_W-1:0] now_r;

  // Node words and the refill
  node_cfg_t                     old_r;
  token_t                        state_committed_r;
  token_t                        state_peak_r;
  logic         [    TIME_W-1:0] state_last_r;
  logic         [    TIME_W-1:0] write_time_r;
  logic                          use_base_r;
  logic         [    TIME_W-1:0] elapsed_state_r;
  logic         [    TIME_W-1:0] elapsed_base_r;
  token_t                        room_state_committed_r;
  token_t                        room_state_peak_r;
  token_t                        room_base_committed_r;
  token_t                        room_base_peak_r;
  logic         [ ELAPSED_W-1:0] elapsed_cap_r;
  token_t                        base_committed_r;
  token_t                        base_peak_r;
  token_t                        room_committed_r;
  token_t                        room_peak_r;
  logic         [   MUL_A_W-1:0] mul_a;
  logic         [   MUL_B_W-1:0] mul_b;
  logic         [     MUL_W-1:0] product;
  /* verilator lint_off UNUSEDSIGNAL */
  time_split_t                   order_part_r;
  time_split_t                   elapsed_state_part_r;
  time_split_t                   elapsed_base_part_r;
  token_split_t                  room_state_committed_part_r;
  token_split_t                  room_state_peak_part_r;
  token_split_t                  room_base_committed_part_r;
  token_split_t                  room_base_peak_part_r;
  token_split_t                  sum_committed_r;
  token_split_t                  sum_peak_r;
  /* verilator lint_on UNUSEDSIGNAL */
  cap_t                          cap_committed_r;
  cap_t                          cap_peak_r;
  token_t                        refill_committed_r;
  token_t                        refill_peak_r;
  token_t                        clamped_committed_r;
  token_t                        clamped_peak_r;
  logic                          spend_committed_r;
  logic                          spend_peak_r;
  bucket_cfg_t                   new_bucket;
  token_t                        clamp_low_r;
  token_t                        clamp_high_r;
  node_cfg_t                     new_cfg_r;

  // Charges of the node that the state read misses, matched as they arrive
  logic                          match_r;
  logic                          match_green_r;
  logic         [     LEN_W-1:0] match_len_r;
  logic         [    PEND_W-1:0] pend_committed_r;
  logic         [    PEND_W-1:0] pend_peak_r;
  logic         [    PEND_W-1:0] last_committed;
  logic         [    PEND_W-1:0] last_peak;
  token_t                        final_committed;
  token_t                        final_peak;

  // Evaluation
  token_t                        eval_committed_r;
  token_t                        eval_peak_r;
  token_t                        eval_level_r;
  logic         [    DEBT_W-1:0] eval_debt_r;
  /* verilator lint_off UNUSEDSIGNAL */
  token_split_t                  eval_level_part_r;
  token_split_t                  eval_debt_part_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [    TIME_W-1:0] eval_delta_r;
  logic                          eval_round_r;
  logic         [  BUDGET_W-1:0] eval_budget_r;
  logic                          eval_green_r;
  logic         [    TIME_W-1:0] eval_delta;
  logic                          eval_round;
  logic         [DUE_HIGH_W-1:0] eval_delta_high_r;
  logic         [   DUE_LOW_W:0] eval_due_low_r;
  logic         [    TIME_W-1:0] eval_due;
  logic                          eval_push;
  eval_t                         eval_in;
  eval_t                         eval_out;
  logic                          eval_empty;
  logic                          eval_full;
  logic                          eval_pop;
  logic         [           1:0] eval_count;
  stm_cfg_rsp_t                  rsp_nxt;

  // Latch a request for this table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else if (i_cfg_req.valid && i_cfg_req.table_id == TABLE_ID) begin
      pending_r <= 1'b1;
    end else if (start) begin
      pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cfg_req.valid && i_cfg_req.table_id == TABLE_ID) begin
      request_write_r <= i_cfg_req.write;
      request_index_r <= i_cfg_req.index;
      request_rate_r  <= i_cfg_req.data[RATE_W-1:0];
      request_burst_r <= i_cfg_req.data[63:40];
    end
  end

  // Hold the request being served while the next one waits
  always_ff @(posedge i_clk) begin
    if (start) begin
      peak_r  <= request_index_r[0];
      node_r  <= NODE_W'(request_index_r[15:1]);
      rate_r  <= request_rate_r;
      burst_r <= request_burst_r;
    end
  end

  // Check the request
  assign index_ok = int'(request_index_r[15:1]) < NODES;
  assign refused = !index_ok || (request_write_r && request_rate_r != '0 &&
      (request_rate_r < RATE_MIN || request_burst_r < BURST_W'(LEN_MAX)));

  // Take a write only with room for its evaluation
  assign start = pending_r && i_init_done && state_r == STATE_IDLE &&
      (refused || !request_write_r || !eval_full);
  assign divide_start = start && request_write_r && !refused;

  stm_shaper_div u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(divide_start),
      .i_rate (request_rate_r),
      .o_done (divide_done),
      .o_recip(divide_recip),
      .o_shift(divide_shift)
  );

  // Sequence the request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      step_r  <= '0;
    end else begin
      case (state_r)
        STATE_IDLE: begin
          step_r <= '0;
          if (start && !refused) state_r <= request_write_r ? STATE_WRITE : STATE_READ;
        end
        STATE_READ: state_r <= STATE_REPLY;
        STATE_REPLY: state_r <= STATE_IDLE;
        STATE_WRITE: begin
          step_r <= step_r + 1'b1;
          if (int'(step_r) == STEP_PUSH) state_r <= STATE_IDLE;
        end
        default: state_r <= STATE_IDLE;
      endcase
    end
  end

  // Step of a write in progress, beyond every step otherwise
  assign write_step = (state_r == STATE_WRITE) ? step_r : '1;

  function automatic logic at_step(input logic [STEP_W-1:0] step_now, input int step);
    return int'(step_now) == step;
  endfunction

  // Read both words of the node
  // Register the read enable a cycle ahead, so the RAMs see it from a flip-flop
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r <= 1'b0;
    end else begin
      rd_en_r <= (start && !request_write_r && !refused) || at_step(write_step, STEP_READ - 1);
    end
  end

  assign o_rd_en   = rd_en_r;
  assign o_rd_node = node_r;

  // Answer reads, refusals and writes
  always_comb begin
    rsp_nxt = '0;
    if (start && refused) begin
      rsp_nxt.ack   = 1'b1;
      rsp_nxt.error = 1'b1;
    end
    if (state_r == STATE_REPLY) begin
      rsp_nxt.ack = 1'b1;
      rsp_nxt.data[RATE_W-1:0] = peak_r ? i_cfg.peak.rate : i_cfg.committed.rate;
      rsp_nxt.data[63:40] = peak_r ? i_cfg.peak.burst : i_cfg.committed.burst;
    end
    if (at_step(write_step, STEP_COMMIT)) rsp_nxt.ack = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cfg_rsp <= '0;
    end else begin
      o_cfg_rsp <= rsp_nxt;
    end
  end

  // Take the base as a charge would, and refill it to the commit
  always_ff @(posedge i_clk) begin
    now_r <= i_now;
    if (at_step(write_step, STEP_READ)) write_time_r <= now_r + TIME_W'(COMMIT_STEP);
    if (at_step(write_step, STEP_WORDS)) begin
      old_r             <= i_cfg;
      state_committed_r <= i_state.committed;
      state_peak_r      <= i_state.peak;
      state_last_r      <= i_state.last;
    end

    // These registers are loaded in every cycle and read only at STEP_BASE, which
    // keeps the step decode out of their adders. Each sum is added in two parts and
    // joined a cycle later.
    order_part_r <= time_add(state_last_r, ~old_r.base_time, 1'b1);
    elapsed_state_part_r <= time_add(write_time_r, ~state_last_r, 1'b1);
    elapsed_base_part_r <= time_add(write_time_r, ~old_r.base_time, 1'b1);
    room_state_committed_part_r <= token_add(
        burst_tokens(old_r.committed.burst), ~state_committed_r, 1'b1
    );
    room_state_peak_part_r <= token_add(burst_tokens(old_r.peak.burst), ~state_peak_r, 1'b1);
    room_base_committed_part_r <= token_add(
        burst_tokens(old_r.committed.burst), ~old_r.base_committed, 1'b1
    );
    room_base_peak_part_r <= token_add(burst_tokens(old_r.peak.burst), ~old_r.base_peak, 1'b1);

    use_base_r <= !time_carry(order_part_r);
    elapsed_state_r <= time_join(elapsed_state_part_r);
    elapsed_base_r <= time_join(elapsed_base_part_r);
    room_state_committed_r <= token_join(room_state_committed_part_r);
    room_state_peak_r <= token_join(room_state_peak_part_r);
    room_base_committed_r <= token_join(room_base_committed_part_r);
    room_base_peak_r <= token_join(room_base_peak_part_r);

    if (at_step(write_step, STEP_BASE)) begin
      if (use_base_r) begin
        elapsed_cap_r <= (elapsed_base_r[TIME_W-1:ELAPSED_W] != '0) ? '1 :
            elapsed_base_r[ELAPSED_W-1:0];
        base_committed_r <= old_r.base_committed;
        base_peak_r <= old_r.base_peak;
        room_committed_r <= room_base_committed_r;
        room_peak_r <= room_base_peak_r;
      end else begin
        elapsed_cap_r <= (elapsed_state_r[TIME_W-1:ELAPSED_W] != '0) ? '1 :
            elapsed_state_r[ELAPSED_W-1:0];
        base_committed_r <= state_committed_r;
        base_peak_r <= state_peak_r;
        room_committed_r <= room_state_committed_r;
        room_peak_r <= room_state_peak_r;
      end
    end
  end

  // One multiplier serves both refills and the due time
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    if (at_step(write_step, STEP_MUL_COMMITTED)) begin
      mul_a = MUL_A_W'(old_r.committed.rate);
      mul_b = elapsed_cap_r;
    end
    if (at_step(write_step, STEP_MUL_PEAK)) begin
      mul_a = MUL_A_W'(old_r.peak.rate);
      mul_b = elapsed_cap_r;
    end
    if (at_step(write_step, STEP_MUL_DUE)) begin
      mul_a = eval_debt_r;
      mul_b = MUL_B_W'(new_cfg_r.recip);
    end
  end

  stm_shaper_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_product(product)
  );

  // Compare and add the product of each cycle for both buckets, in parts that are
  // joined a cycle later, at the refill step of the bucket whose product it was
  function automatic cap_t cap_of(input logic [MUL_W-1:0] value, input token_t room);
    cap_t cap;
    cap.above = value[MUL_W-1:TOKEN_W] != '0;
    cap.greater[2] = value[TOKEN_W-1-:TOKEN_HIGH_W] > room[TOKEN_W-1-:TOKEN_HIGH_W];
    cap.equal[2] = value[TOKEN_W-1-:TOKEN_HIGH_W] == room[TOKEN_W-1-:TOKEN_HIGH_W];
    cap.greater[1] = value[TOKEN_LOW_W+:TOKEN_MID_W] > room[TOKEN_LOW_W+:TOKEN_MID_W];
    cap.equal[1] = value[TOKEN_LOW_W+:TOKEN_MID_W] == room[TOKEN_LOW_W+:TOKEN_MID_W];
    cap.greater[0] = value[TOKEN_LOW_W-1:0] > room[TOKEN_LOW_W-1:0];
    cap.equal[0] = value[TOKEN_LOW_W-1:0] == room[TOKEN_LOW_W-1:0];
    return cap;
  endfunction

  function automatic logic capped(input cap_t cap);
    return cap.above || cap.greater[2] || (cap.equal[2] && (cap.greater[1] ||
        (cap.equal[1] && (cap.greater[0] || cap.equal[0]))));
  endfunction

  always_ff @(posedge i_clk) begin
    cap_committed_r <= cap_of(product, room_committed_r);
    cap_peak_r      <= cap_of(product, room_peak_r);
    sum_committed_r <= token_add(base_committed_r, token_t'(product), 1'b0);
    sum_peak_r      <= token_add(base_peak_r, token_t'(product), 1'b0);
  end

  always_ff @(posedge i_clk) begin
    if (at_step(write_step, STEP_REFILL_COMMITTED)) begin
      if (old_r.committed.rate == '0) begin
        refill_committed_r <= '0;
      end else if (capped(cap_committed_r)) begin
        refill_committed_r <= burst_tokens(old_r.committed.burst);
      end else begin
        refill_committed_r <= token_join(sum_committed_r);
      end
    end
    if (at_step(write_step, STEP_REFILL_PEAK)) begin
      if (old_r.peak.rate == '0) begin
        refill_peak_r <= '0;
      end else if (capped(cap_peak_r)) begin
        refill_peak_r <= burst_tokens(old_r.peak.burst);
      end else begin
        refill_peak_r <= token_join(sum_peak_r);
      end
    end
  end

  // Clamp the written bucket, start it full when turned on, empty it when turned off
  assign new_bucket = '{rate: rate_r, burst: burst_r};

  // The bounds of the written bucket are loaded in every cycle and read at STEP_CLAMP
  always_ff @(posedge i_clk) begin
    clamp_low_r  <= -allowance(new_bucket.rate);
    clamp_high_r <= burst_tokens(new_bucket.burst);
  end

  function automatic token_t clamp_to(input token_t tokens, input token_t low,
                                      input token_t high);
    if (tokens > high) return high;
    if (tokens < low) return low;
    return tokens;
  endfunction

  always_ff @(posedge i_clk) begin
    if (at_step(write_step, STEP_CLAMP)) begin
      clamped_committed_r <= refill_committed_r;
      spend_committed_r   <= old_r.committed.rate != '0;
      clamped_peak_r      <= refill_peak_r;
      spend_peak_r        <= old_r.peak.rate != '0;
      new_cfg_r           <= old_r;
      if (peak_r) begin
        new_cfg_r.peak  <= new_bucket;
        new_cfg_r.recip <= divide_recip;
        new_cfg_r.shift <= divide_shift;
        if (rate_r == '0) begin
          clamped_peak_r <= '0;
          spend_peak_r   <= 1'b0;
        end else if (old_r.peak.rate == '0) begin
          clamped_peak_r <= burst_tokens(burst_r);
          spend_peak_r   <= 1'b0;
        end else begin
          clamped_peak_r <= clamp_to(refill_peak_r, clamp_low_r, clamp_high_r);
        end
      end else begin
        new_cfg_r.committed <= new_bucket;
        if (rate_r == '0) begin
          clamped_committed_r <= '0;
          spend_committed_r   <= 1'b0;
        end else if (old_r.committed.rate == '0) begin
          clamped_committed_r <= burst_tokens(burst_r);
          spend_committed_r   <= 1'b0;
        end else begin
          clamped_committed_r <= clamp_to(refill_committed_r, clamp_low_r, clamp_high_r);
        end
      end
    end
  end

  // Match each charge as it arrives, a cycle before its state read, and sum
  // those read from FLIGHT - 1 cycles before the state read up to the cycle
  // before the commit
  always_ff @(posedge i_clk) begin
    match_r       <= i_charge_valid && i_charge_node == node_r;
    match_green_r <= i_charge_green;
    match_len_r   <= i_charge_len;
  end

  assign last_peak = match_r ? PEND_W'(match_len_r) : '0;
  assign last_committed = (match_r && match_green_r) ? PEND_W'(match_len_r) : '0;

  always_ff @(posedge i_clk) begin
    if (state_r != STATE_WRITE || int'(step_r) < STEP_GATHER) begin
      pend_committed_r <= '0;
      pend_peak_r      <= '0;
    end else if (int'(step_r) < STEP_COMMIT) begin
      pend_committed_r <= pend_committed_r + last_committed;
      pend_peak_r      <= pend_peak_r + last_peak;
    end
  end

  // Commit: the charges that the state read missed are spent from the new base
  assign final_committed = spend_committed_r ? clamped_committed_r - pend_tokens(
      pend_committed_r
  ) : clamped_committed_r;
  assign final_peak = spend_peak_r ? clamped_peak_r - pend_tokens(pend_peak_r) : clamped_peak_r;

  assign o_commit_valid = at_step(write_step, STEP_COMMIT);
  assign o_commit_node = node_r;

  always_comb begin
    o_commit_cfg                = new_cfg_r;
    o_commit_cfg.base_committed = final_committed;
    o_commit_cfg.base_peak      = final_peak;
    o_commit_cfg.base_time      = write_time_r;
  end

  // Evaluate the node as written
  always_ff @(posedge i_clk) begin
    if (o_commit_valid) begin
      eval_committed_r <= final_committed;
      eval_peak_r      <= final_peak;
    end

    // Loaded in every cycle like the base terms, added in parts and joined a cycle later,
    // and read from STEP_MUL_DUE on
    eval_level_part_r <= token_add(eval_peak_r, allowance(new_cfg_r.peak.rate), 1'b0);
    eval_debt_part_r <= debt_add(new_cfg_r.peak.rate, eval_peak_r, '0);
    eval_level_r <= token_join(eval_level_part_r);
    eval_debt_r <= debt_clip(token_join(eval_debt_part_r));
    eval_green_r <= new_cfg_r.committed.rate != '0 && !eval_committed_r[TOKEN_W-1];

    if (at_step(write_step, STEP_MUL_DUE)) begin
      eval_budget_r <= (new_cfg_r.peak.rate == '0) ? BUDGET_W'(BUDGET_MAX) :
          budget_of(eval_level_r);
    end
    if (at_step(write_step, STEP_SHIFT)) begin
      eval_delta_r <= eval_delta;
      eval_round_r <= eval_round;
    end
    if (at_step(write_step, STEP_LOW)) begin
      eval_delta_high_r <= eval_delta_r[TIME_W-1-:DUE_HIGH_W];
      eval_due_low_r <= (DUE_LOW_W + 1)'(write_time_r[DUE_LOW_W-1:0]) +
          (DUE_LOW_W + 1)'(eval_delta_r[DUE_LOW_W-1:0]) + (DUE_LOW_W + 1)'(eval_round_r);
    end
  end

  assign eval_delta = TIME_W'(DUE_PRODUCT_W'(product) >> new_cfg_r.shift);
  assign eval_round = (DUE_PRODUCT_W'(product) & below_mask(new_cfg_r.shift)) != '0;

  // Add the high part of the due time with the carry of the low part
  assign eval_due = {
    write_time_r[TIME_W-1-:DUE_HIGH_W] + eval_delta_high_r + DUE_HIGH_W'(eval_due_low_r[DUE_LOW_W]),
    eval_due_low_r[DUE_LOW_W-1:0]
  };

  assign eval_push = at_step(write_step, STEP_PUSH);
  assign eval_in = '{node: node_r, budget: eval_budget_r, green: eval_green_r, due: eval_due};
  assign eval_pop = o_eval_valid && i_eval_ready;

  stm_fifo #(
      .WIDTH(EVAL_W),
      .DEPTH(EVAL_DEPTH)
  ) u_eval_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (eval_push),
      .i_data (eval_in),
      .i_pop  (eval_pop),
      .o_data (eval_out),
      .o_empty(eval_empty),
      .o_full (eval_full),
      .o_count(eval_count)
  );

  assign o_eval_valid  = !eval_empty;
  assign o_eval_node   = eval_out.node;
  assign o_eval_budget = eval_out.budget;
  assign o_eval_green  = eval_out.green;
  assign o_eval_due    = eval_out.due;

  // Assertions
  one_request_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cfg_req.valid && i_cfg_req.table_id == TABLE_ID |-> !pending_r);

  divider_ready_at_clamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divide_done |-> state_r == STATE_WRITE && int'(step_r) <= STEP_CLAMP);

  eval_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eval_push |-> int'(eval_count) < EVAL_DEPTH);

  eval_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eval_valid && !i_eval_ready |=> o_eval_valid && $stable(
      eval_out
  ));

  commit_within_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid |-> final_committed <= burst_tokens(
      new_cfg_r.committed.burst
  ) && final_peak <= burst_tokens(
      new_cfg_r.peak.burst
  ));

endmodule
