// Scheduler blocks and unpicks

module stm_errmon_block
  import stm_pkg::*;
  import stm_errmon_pkg::*;
#(
    parameter int QUEUES = 4096
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Flush
    input  logic               i_flush_start,
    input  logic [QUEUE_W-1:0] i_flush_queue,
    input  logic               i_flush_busy,
    input  logic               i_flush_free,
    // Quarantines
    input  logic               i_quarantine_new,
    input  logic [QUEUE_W-1:0] i_quarantine_queue,
    input  logic [ QUEUES-1:0] i_quarantined,
    // Picks and their results
    input  logic               i_pick_valid,
    input  logic [QUEUE_W-1:0] i_pick_queue,
    input  logic               i_result_valid,
    input  logic [QUEUE_W-1:0] i_result_queue,
    input  logic               i_result_empty,
    input  logic               i_result_dropped,
    // Scheduler
    input  logic               i_sched_busy,
    input  logic               i_sched_ready,
    output logic               o_block_valid,
    output logic [QUEUE_W-1:0] o_block_queue,
    output logic               o_block_set,
    output logic               o_unpick_valid,
    output logic [QUEUE_W-1:0] o_unpick_queue,
    output logic               o_release_pending
);

  localparam int QUEUE_AW = $clog2(QUEUES);

  // Cycles after a block until no pick of the queue can leave the scheduler,
  // with a cycle of margin
  localparam int BLOCK_SETTLE = 2;
  localparam int SETTLE_W = $clog2(BLOCK_SETTLE + 1);

  // Picks whose results are outstanding
  localparam int OUTSTANDING_W = 8;

  // Cycles after a block or release before the scheduler's busy level covers it
  localparam int HOOK_GAP = 2;
  localparam int GAP_W = $clog2(HOOK_GAP + 1);
  localparam int WAIT_COUNT_W = $clog2(ERR_LOG_DEPTH) + 1;

  // Flush block states
  typedef enum logic [2:0] {
    HOOK_IDLE,
    HOOK_BLOCK,
    HOOK_SETTLE,
    HOOK_DRAIN,
    HOOK_UNPICK,
    HOOK_RELEASE
  } hook_state_e;

  hook_state_e                     state_r;
  logic        [      QUEUE_W-1:0] queue_r;
  logic        [     SETTLE_W-1:0] settle_r;
  logic        [OUTSTANDING_W-1:0] outstanding_r;
  logic        [OUTSTANDING_W-1:0] outstanding_next;
  logic        [OUTSTANDING_W-1:0] drain_left_r;
  logic        [        COUNT_W:0] freed_r;
  logic        [        COUNT_W:0] empties_r;
  logic        [        COUNT_W:0] unpicked_r;
  logic        [        GAP_W-1:0] gap_r;
  logic                            hook_free;
  logic                            counting;
  logic                            empty_result;
  logic                            queue_lost;
  logic                            unpick_due;
  logic        [        COUNT_W:0] unpick_bound;
  logic                            flush_block;
  logic                            flush_release;
  logic                            quarantine_block;

  // Quarantines waiting for their block
  logic                            wait_push;
  logic                            wait_pop;
  logic                            wait_empty;
  logic                            wait_full;
  logic        [      QUEUE_W-1:0] wait_queue;
  logic        [ WAIT_COUNT_W-1:0] wait_count;

  // ---------------------------------------------------------------------------
  // Picks and results in flight
  // ---------------------------------------------------------------------------

  assign outstanding_next = outstanding_r + OUTSTANDING_W'(i_pick_valid)
                          - OUTSTANDING_W'(i_result_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Block port: one block or release, then a pause until the scheduler's busy
  // level shows it, so its queue of blocks never holds more than one
  // ---------------------------------------------------------------------------

  assign hook_free = !i_sched_busy && (gap_r == '0);
  assign flush_block = hook_free && (state_r == HOOK_BLOCK);
  assign flush_release = hook_free && !flush_block && (state_r == HOOK_RELEASE) && !queue_lost;
  assign quarantine_block = hook_free && !flush_block && !flush_release && !wait_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
    end else if (o_block_valid) begin
      gap_r <= GAP_W'(HOOK_GAP);
    end else if (gap_r != '0) begin
      gap_r <= gap_r - 1'b1;
    end
  end

  always_comb begin
    o_block_valid = flush_block || flush_release || quarantine_block;
    o_block_set   = !flush_release;
    o_block_queue = (flush_block || flush_release) ? queue_r : wait_queue;
  end

  // ---------------------------------------------------------------------------
  // Flush: block at the start, wait until every pick made before the block
  // has its result, send one unpick for each freed descriptor that no empty
  // result took, and release after the flush
  // ---------------------------------------------------------------------------

  // A quarantine of the queue keeps it blocked for good
  assign queue_lost = i_quarantined[queue_r[QUEUE_AW-1:0]] || (i_quarantine_new &&
      (i_quarantine_queue[QUEUE_AW-1:0] == queue_r[QUEUE_AW-1:0]));

  // Count empty results of the queue from the start until the drain ends. An
  // ECC drop also comes back empty, but its descriptor left the queue.
  assign counting = (state_r == HOOK_BLOCK) || (state_r == HOOK_SETTLE) || (state_r == HOOK_DRAIN);
  assign empty_result = i_result_valid && i_result_empty && !i_result_dropped
                      && (i_result_queue[QUEUE_AW-1:0] == queue_r[QUEUE_AW-1:0]);
  // While the drain runs, each result still to come may be one more empty one
  always_comb begin
    unpick_bound = unpicked_r + empties_r;
    if (state_r == HOOK_DRAIN) unpick_bound = unpick_bound + (COUNT_W + 1)'(drain_left_r);
    unpick_due = ((state_r == HOOK_DRAIN) || (state_r == HOOK_UNPICK)) && (unpick_bound < freed_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= HOOK_IDLE;
      queue_r <= '0;
      settle_r <= '0;
      drain_left_r <= '0;
    end else begin
      unique case (state_r)
        HOOK_IDLE: begin
          if (i_flush_start) begin
            state_r <= HOOK_BLOCK;
            queue_r <= i_flush_queue;
          end
        end
        HOOK_BLOCK: begin
          if (flush_block) begin
            state_r  <= HOOK_SETTLE;
            settle_r <= SETTLE_W'(BLOCK_SETTLE);
          end
        end
        HOOK_SETTLE: begin
          if (settle_r != '0) begin
            settle_r <= settle_r - 1'b1;
          end else begin
            state_r <= HOOK_DRAIN;
            drain_left_r <= outstanding_next;
          end
        end
        HOOK_DRAIN: begin
          if (drain_left_r == '0) begin
            state_r <= HOOK_UNPICK;
          end else if (i_result_valid) begin
            drain_left_r <= drain_left_r - 1'b1;
          end
        end
        HOOK_UNPICK: begin
          if (queue_lost && !i_flush_busy) begin
            state_r <= HOOK_IDLE;
          end else if (!i_flush_busy && !unpick_due) begin
            state_r <= HOOK_RELEASE;
          end
        end
        default: begin
          if (queue_lost) begin
            state_r <= HOOK_IDLE;
          end else if (flush_release) begin
            state_r <= HOOK_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r    <= '0;
      empties_r  <= '0;
      unpicked_r <= '0;
    end else if (i_flush_start) begin
      freed_r    <= '0;
      empties_r  <= '0;
      unpicked_r <= '0;
    end else begin
      freed_r    <= freed_r + (COUNT_W + 1)'(i_flush_free);
      empties_r  <= empties_r + (COUNT_W + 1)'(counting && empty_result);
      unpicked_r <= unpicked_r + (COUNT_W + 1)'(o_unpick_valid);
    end
  end

  // Pace the unpicks with the scheduler's notices, which share its count
  // queues' hold
  assign o_unpick_valid = unpick_due && i_sched_ready && !queue_lost;
  assign o_unpick_queue = queue_r;

  assign o_release_pending = state_r != HOOK_IDLE;

  // ---------------------------------------------------------------------------
  // Quarantines: block each new one, unless a flush already blocks the queue
  // ---------------------------------------------------------------------------

  assign wait_push = i_quarantine_new && !wait_full && !((state_r != HOOK_IDLE) &&
      (i_quarantine_queue[QUEUE_AW-1:0] == queue_r[QUEUE_AW-1:0]));
  assign wait_pop = quarantine_block;

  stm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(ERR_LOG_DEPTH)
  ) u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wait_push),
      .i_data (i_quarantine_queue),
      .i_pop  (wait_pop),
      .o_data (wait_queue),
      .o_empty(wait_empty),
      .o_full (wait_full),
      .o_count(wait_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // No pick of the flushed queue leaves the scheduler after the settle time
  no_pick_after_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == HOOK_DRAIN) || (state_r == HOOK_UNPICK) || (state_r == HOOK_RELEASE)) |->
      !(i_pick_valid && (i_pick_queue[QUEUE_AW-1:0] == queue_r[QUEUE_AW-1:0])));

  // Every empty result of the queue took a descriptor that the flush freed
  empties_within_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == HOOK_UNPICK) && !i_flush_busy && !queue_lost |-> (empties_r <= freed_r));

  outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_result_valid && !i_pick_valid && (outstanding_r == '0)));

  // A quarantine that finds the waiting blocks full is lost
  quarantine_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_quarantine_new |-> !wait_full);

  wait_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_count) <= ERR_LOG_DEPTH);

  one_flush_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_start |-> (state_r == HOOK_IDLE));

endmodule
