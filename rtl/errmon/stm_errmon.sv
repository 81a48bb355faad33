// Error monitor and recovery

module stm_errmon
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
  import stm_errmon_pkg::*;
#(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS = 16,
    parameter int DESCRIPTORS = 65536
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_restart,
    output logic                             o_init_done,
    input  logic               [       31:0] i_watchdog_interval,
    // Decoder events of every SECDED memory
    input  stm_ecc_evt_t                     i_ecc_desc,
    input  stm_ecc_evt_t                     i_ecc_link0,
    input  stm_ecc_evt_t                     i_ecc_link1,
    input  stm_ecc_evt_t                     i_ecc_rob,
    input  logic                             i_desc_drop,
    input  logic                             i_scrub_fixed,
    input  stm_ecc_evt_t                     i_scrub_bad,
    input  stm_ecc_evt_t                     i_scrub_bad_link0,
    input  stm_ecc_evt_t                     i_scrub_bad_link1,
    // Quarantine
    input  logic                             i_quarantine_valid,
    input  logic               [QUEUE_W-1:0] i_quarantine_queue,
    output logic               [ QUEUES-1:0] o_quarantined,
    output logic                             o_quarantine_set,
    output logic               [QUEUE_W-1:0] o_quarantine_set_queue,
    // Queue activity for the watchdog
    input  logic                             i_notice_valid,
    input  logic               [QUEUE_W-1:0] i_notice_queue,
    input  logic               [GROUP_W-1:0] i_notice_group,
    input  logic                             i_regroup_valid,
    input  logic               [QUEUE_W-1:0] i_regroup_queue,
    input  logic               [GROUP_W-1:0] i_regroup_group,
    input  logic               [ GROUPS-1:0] i_group_held,
    input  logic               [  PORTS-1:0] i_port_held,
    input  stm_port_t          [ GROUPS-1:0] i_group_port,
    input  logic                             i_switch_busy,
    input  logic               [  PORTS-1:0] i_switch_ports,
    input  logic                             i_deq_valid,
    input  logic               [QUEUE_W-1:0] i_deq_queue,
    input  logic                             i_deq_last,
    // Buffer manager counts for the audit. The drop counters are not audited.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stm_buf_cnt_t                     i_buf_cnt,
    /* verilator lint_on UNUSEDSIGNAL */
    // Flush, through the buffer manager
    output logic                             o_flush_start,
    output logic                             o_flush_active,
    output logic               [COUNT_W-1:0] o_flush_kept,
    output logic                             o_restore_start,
    input  logic                             i_restore_taken,
    output logic               [QUEUE_W-1:0] o_flush_queue,
    input  logic                             i_snap_valid,
    input  stm_bm_snap_t                     i_snap,
    input  logic                             i_advance,
    input  logic               [  LANES-1:0] i_head_we,
    input  logic               [QUEUE_W-1:0] i_head_queue,
    input  stm_entry_t                       i_head_data,
    output logic                             o_link1_rd_en,
    output stm_entry_t                       o_link1_rd_addr,
    input  stm_entry_t                       i_link1_data,
    input  logic                             i_link1_double,
    output logic                             o_push_valid,
    output stm_entry_t                       o_push_entry,
    output logic               [COUNT_W+1:0] o_flush_held,
    // Scheduler: picks and results, blocks and unpicks
    input  logic                             i_pick_valid,
    input  logic               [QUEUE_W-1:0] i_pick_queue,
    input  logic                             i_result_valid,
    input  logic               [QUEUE_W-1:0] i_result_queue,
    input  logic                             i_result_empty,
    input  logic                             i_result_dropped,
    input  logic                             i_sched_busy,
    input  logic                             i_sched_ready,
    input  logic               [ QUEUES-1:0] i_queue_held,
    output logic                             o_block_valid,
    output logic               [QUEUE_W-1:0] o_block_queue,
    output logic                             o_block_set,
    output logic                             o_unpick_valid,
    output logic               [QUEUE_W-1:0] o_unpick_queue,
    // Register block
    input  logic                             i_quarantine_log_pop,
    input  logic                             i_stuck_log_pop,
    input  logic                             i_flush_start,
    input  logic               [QUEUE_W-1:0] i_flush_queue,
    output logic                             o_flush_refused,
    output stm_errmon_status_t               o_status,
    output stm_errmon_irq_t                  o_irq
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int LOG_COUNT_W = $clog2(ERR_LOG_DEPTH) + 1;

  typedef logic [QUEUE_AW-1:0] queue_addr_t;

  function automatic queue_addr_t queue_addr(input logic [QUEUE_W-1:0] queue);
    return queue[QUEUE_AW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------

  stm_ecc_evt_t         ecc_desc_r;
  stm_ecc_evt_t         ecc_link0_r;
  stm_ecc_evt_t         ecc_link1_r;
  stm_ecc_evt_t         ecc_rob_r;
  stm_ecc_evt_t         scrub_bad_r;
  stm_ecc_evt_t         scrub_bad_link0_r;
  stm_ecc_evt_t         scrub_bad_link1_r;
  logic                 drop_r;
  logic          [ 2:0] single_count;
  logic          [ 2:0] double_count;
  logic          [31:0] ecc_single_r;
  logic          [31:0] ecc_double_r;
  logic          [31:0] desc_single_r;
  logic          [31:0] desc_double_r;
  logic          [31:0] link_single_r;
  logic          [31:0] link_double_r;
  logic          [31:0] rob_single_r;
  logic          [31:0] rob_double_r;
  logic          [31:0] ecc_dropped_r;
  logic          [31:0] scrub_fixed_r;
  stm_ecc_last_t        last_desc_r;
  stm_ecc_last_t        last_link0_r;
  stm_ecc_last_t        last_link1_r;
  stm_ecc_last_t        last_rob_r;

  // Register the events first, to keep the counters off the decoders' paths
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_desc_r        <= '0;
      ecc_link0_r       <= '0;
      ecc_link1_r       <= '0;
      ecc_rob_r         <= '0;
      scrub_bad_r       <= '0;
      scrub_bad_link0_r <= '0;
      scrub_bad_link1_r <= '0;
      drop_r            <= 1'b0;
    end else begin
      ecc_desc_r        <= i_ecc_desc;
      ecc_link0_r       <= i_ecc_link0;
      ecc_link1_r       <= i_ecc_link1;
      ecc_rob_r         <= i_ecc_rob;
      scrub_bad_r       <= i_scrub_bad;
      scrub_bad_link0_r <= i_scrub_bad_link0;
      scrub_bad_link1_r <= i_scrub_bad_link1;
      drop_r            <= i_desc_drop || i_ecc_rob.double;
    end
  end

  assign single_count = 3'(ecc_desc_r.single) + 3'(ecc_link0_r.single) + 3'(ecc_link1_r.single)
                      + 3'(ecc_rob_r.single);
  assign double_count = 3'(ecc_desc_r.double) + 3'(ecc_link0_r.double) + 3'(ecc_link1_r.double)
                      + 3'(ecc_rob_r.double);

  // Keep the last error of one memory
  function automatic stm_ecc_last_t last_error(input stm_ecc_last_t last,
                                               input stm_ecc_evt_t event_now);
    stm_ecc_last_t result;
    result = last;
    if (event_now.single || event_now.double) begin
      result.double_bit = event_now.double;
      result.valid = 1'b1;
      result.addr = event_now.addr;
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_single_r  <= '0;
      ecc_double_r  <= '0;
      desc_single_r <= '0;
      desc_double_r <= '0;
      link_single_r <= '0;
      link_double_r <= '0;
      rob_single_r  <= '0;
      rob_double_r  <= '0;
      ecc_dropped_r <= '0;
      scrub_fixed_r <= '0;
      last_desc_r   <= '0;
      last_link0_r  <= '0;
      last_link1_r  <= '0;
      last_rob_r    <= '0;
    end else begin
      ecc_single_r  <= ecc_single_r + 32'(single_count);
      ecc_double_r  <= ecc_double_r + 32'(double_count);
      desc_single_r <= desc_single_r + 32'(ecc_desc_r.single);
      desc_double_r <= desc_double_r + 32'(ecc_desc_r.double);
      link_single_r <= link_single_r + 32'(ecc_link0_r.single) + 32'(ecc_link1_r.single);
      link_double_r <= link_double_r + 32'(ecc_link0_r.double) + 32'(ecc_link1_r.double);
      rob_single_r  <= rob_single_r + 32'(ecc_rob_r.single);
      rob_double_r  <= rob_double_r + 32'(ecc_rob_r.double);
      ecc_dropped_r <= ecc_dropped_r + 32'(drop_r);
      scrub_fixed_r <= scrub_fixed_r + 32'(i_scrub_fixed);
      last_desc_r   <= last_error(last_desc_r, ecc_desc_r | scrub_bad_r);
      last_link0_r  <= last_error(last_link0_r, ecc_link0_r | scrub_bad_link0_r);
      last_link1_r  <= last_error(last_link1_r, ecc_link1_r | scrub_bad_link1_r);
      last_rob_r    <= last_error(last_rob_r, ecc_rob_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Quarantine
  // ---------------------------------------------------------------------------

  logic [     QUEUES-1:0] quarantined_r;
  logic                   quarantine_valid;
  logic [    QUEUE_W-1:0] quarantine_queue;
  logic                   walk_quarantine_valid;
  logic [    QUEUE_W-1:0] walk_quarantine_queue;
  logic                   walk_pending_r;
  logic [    QUEUE_W-1:0] walk_pending_queue_r;
  logic                   quarantine_new;
  logic                   quarantine_push;
  logic                   quarantine_full;
  logic                   quarantine_empty;
  logic [    QUEUE_W-1:0] quarantine_head;
  logic [LOG_COUNT_W-1:0] quarantine_count;

  // Take the dequeue pipeline's quarantine first and hold the flush's for a
  // cycle when both come together
  always_comb begin
    if (i_quarantine_valid) begin
      quarantine_valid = 1'b1;
      quarantine_queue = i_quarantine_queue;
    end else if (walk_pending_r) begin
      quarantine_valid = 1'b1;
      quarantine_queue = walk_pending_queue_r;
    end else begin
      quarantine_valid = walk_quarantine_valid;
      quarantine_queue = walk_quarantine_queue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      walk_pending_r <= 1'b0;
    end else if (walk_quarantine_valid && (i_quarantine_valid || walk_pending_r)) begin
      walk_pending_r <= 1'b1;
    end else if (!i_quarantine_valid) begin
      walk_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_quarantine_valid) begin
      walk_pending_queue_r <= walk_quarantine_queue;
    end
  end

  assign quarantine_new = quarantine_valid && !quarantined_r[queue_addr(quarantine_queue)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      quarantined_r <= '0;
    end else if (quarantine_valid) begin
      quarantined_r[queue_addr(quarantine_queue)] <= 1'b1;
    end
  end

  assign o_quarantined = quarantined_r;
  assign o_quarantine_set = quarantine_valid;
  assign o_quarantine_set_queue = quarantine_queue;

  // Log each queue once; an entry that finds the log full is lost
  assign quarantine_push = quarantine_new && (!quarantine_full || i_quarantine_log_pop);

  stm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(ERR_LOG_DEPTH)
  ) u_quarantine_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (quarantine_push),
      .i_data (quarantine_queue),
      .i_pop  (i_quarantine_log_pop && !quarantine_empty),
      .o_data (quarantine_head),
      .o_empty(quarantine_empty),
      .o_full (quarantine_full),
      .o_count(quarantine_count)
  );

  // ---------------------------------------------------------------------------
  // Conservation audit
  // ---------------------------------------------------------------------------

  logic [COUNT_W+1:0] flush_held;
  logic [       31:0] flushed;
  logic [COUNT_W+1:0] pool_sum_r;
  logic [       31:0] accepted_r;
  logic [       31:0] noticed_r;
  logic [       31:0] left_sum_r;
  logic [       31:0] held_sum_r;
  logic               pool_bad;
  logic               count_bad;
  logic [        1:0] audit_r;
  logic [        1:0] audit_new;
  logic               audit_on;
  logic [       31:0] discarded_r;

  // Count admissions from the notices, which leave M with the queued count,
  // so the sum does not follow the timing of the admission counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      noticed_r <= '0;
    end else begin
      noticed_r <= noticed_r + 32'(i_notice_valid);
    end
  end

  // Add the terms of both sums from the registered counts in one stage and
  // compare in the next
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_sum_r <= (COUNT_W + 2)'(DESCRIPTORS);
      accepted_r <= '0;
      left_sum_r <= '0;
      held_sum_r <= '0;
    end else begin
      pool_sum_r <= (COUNT_W + 2)'(i_buf_cnt.free_count) + (COUNT_W + 2)'(i_buf_cnt.queued)
                  + (COUNT_W + 2)'(i_buf_cnt.in_flight) + flush_held;
      accepted_r <= noticed_r + 32'(i_notice_valid);
      left_sum_r <= i_buf_cnt.dequeued + i_buf_cnt.ecc_dropped + flushed;
      held_sum_r <= 32'(i_buf_cnt.queued) + 32'(i_buf_cnt.in_flight) + 32'(flush_held);
    end
  end

  // Rest the audit during a sweep. Every restart sweep takes the count of the
  // descriptors it discarded, while all terms stand still.
  assign audit_on  = o_init_done;
  assign pool_bad  = audit_on && (pool_sum_r != (COUNT_W + 2)'(DESCRIPTORS));
  assign count_bad = audit_on && (accepted_r != left_sum_r + held_sum_r + discarded_r);
  assign audit_new = {count_bad, pool_bad} & ~audit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      audit_r <= '0;
      discarded_r <= '0;
    end else if (i_restart) begin
      audit_r <= '0;
    end else begin
      audit_r <= audit_r | {count_bad, pool_bad};
      if (!audit_on) begin
        discarded_r <= accepted_r - left_sum_r - held_sum_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue flush
  // ---------------------------------------------------------------------------

  logic               flush_busy;
  logic [QUEUE_W-1:0] flush_last_queue;
  logic [COUNT_W-1:0] flush_count;
  logic               flush_walk_done;
  logic               flush_freed;
  logic               hook_pending;
  logic               hook_pending_r;
  logic               flush_running;
  logic               flush_done;

  // A flush runs until the scheduler has its queue back
  assign flush_running = flush_busy || hook_pending;
  assign flush_done = hook_pending_r && !hook_pending;
  assign flush_freed = o_push_valid && i_advance;

  // A flush that a restart ends is not reported done
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      hook_pending_r <= 1'b0;
    end else begin
      hook_pending_r <= hook_pending;
    end
  end

  // Refuse a start while a flush runs or the queue is quarantined
  assign o_flush_refused = flush_running || quarantined_r[queue_addr(
      i_flush_queue
  )] || (int'(i_flush_queue) >= QUEUES);

  stm_errmon_flush #(
      .QUEUES(QUEUES)
  ) u_flush (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_start(i_flush_start),
      .i_start_queue(i_flush_queue),
      .o_busy(flush_busy),
      .o_queue(flush_last_queue),
      .o_count(flush_count),
      .o_flushed(flushed),
      .o_done(flush_walk_done),
      .o_flush_start(o_flush_start),
      .o_flush_active(o_flush_active),
      .o_restore_start(o_restore_start),
      .o_kept(o_flush_kept),
      .i_restore_taken(i_restore_taken),
      .i_snap_valid(i_snap_valid),
      .i_snap(i_snap),
      .i_advance(i_advance),
      .i_head_we(i_head_we),
      .i_head_queue(i_head_queue),
      .i_head_data(i_head_data),
      .o_link1_rd_en(o_link1_rd_en),
      .o_link1_rd_addr(o_link1_rd_addr),
      .i_link1_data(i_link1_data),
      .i_link1_double(i_link1_double),
      .o_push_valid(o_push_valid),
      .o_push_entry(o_push_entry),
      .i_quarantined(quarantined_r),
      .i_quarantine_valid(i_quarantine_valid),
      .i_quarantine_queue(i_quarantine_queue),
      .o_quarantine_valid(walk_quarantine_valid),
      .o_quarantine_queue(walk_quarantine_queue),
      .o_held(flush_held)
  );

  assign o_flush_queue = flush_last_queue;
  assign o_flush_held  = flush_held;

  // ---------------------------------------------------------------------------
  // Scheduler blocks
  // ---------------------------------------------------------------------------

  // Restart the hooks with the scheduler, which forgets its blocks
  stm_errmon_block #(
      .QUEUES(QUEUES)
  ) u_block (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n && !i_restart),
      .i_flush_start(o_flush_start),
      .i_flush_queue(flush_last_queue),
      .i_flush_busy(flush_busy),
      .i_flush_free(flush_freed),
      .i_quarantine_new(quarantine_new),
      .i_quarantine_queue(quarantine_queue),
      .i_quarantined(quarantined_r),
      .i_pick_valid(i_pick_valid),
      .i_pick_queue(i_pick_queue),
      .i_result_valid(i_result_valid),
      .i_result_queue(i_result_queue),
      .i_result_empty(i_result_empty),
      .i_result_dropped(i_result_dropped),
      .i_sched_busy(i_sched_busy),
      .i_sched_ready(i_sched_ready),
      .o_block_valid(o_block_valid),
      .o_block_queue(o_block_queue),
      .o_block_set(o_block_set),
      .o_unpick_valid(o_unpick_valid),
      .o_unpick_queue(o_unpick_queue),
      .o_release_pending(hook_pending)
  );

  // ---------------------------------------------------------------------------
  // Stuck-queue watchdog
  // ---------------------------------------------------------------------------

  logic                   stuck_valid;
  logic [    QUEUE_W-1:0] stuck_queue;
  logic                   stuck_push;
  logic                   stuck_full;
  logic                   stuck_empty;
  logic [    QUEUE_W-1:0] stuck_head;
  logic [LOG_COUNT_W-1:0] stuck_count;

  stm_errmon_watchdog #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .PORTS (PORTS)
  ) u_watchdog (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n && !i_restart),
      .o_init_done(o_init_done),
      .i_interval(i_watchdog_interval),
      .i_held(i_queue_held),
      .i_group_held(i_group_held),
      .i_port_held(i_port_held),
      .i_group_port(i_group_port),
      .i_switch_busy(i_switch_busy),
      .i_switch_ports(i_switch_ports),
      .i_notice_valid(i_notice_valid),
      .i_notice_queue(i_notice_queue),
      .i_notice_group(i_notice_group),
      .i_regroup_valid(i_regroup_valid),
      .i_regroup_queue(i_regroup_queue),
      .i_regroup_group(i_regroup_group),
      .i_deq_valid(i_deq_valid),
      .i_deq_queue(i_deq_queue),
      .i_deq_last(i_deq_last),
      .i_quarantined(quarantined_r),
      .i_flush_active(flush_running),
      .i_flush_queue(flush_last_queue),
      .i_flush_taken(i_snap_valid && flush_busy),
      .o_stuck_valid(stuck_valid),
      .o_stuck_queue(stuck_queue)
  );

  assign stuck_push = stuck_valid && (!stuck_full || i_stuck_log_pop);

  stm_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(ERR_LOG_DEPTH)
  ) u_stuck_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (stuck_push),
      .i_data (stuck_queue),
      .i_pop  (i_stuck_log_pop && !stuck_empty),
      .o_data (stuck_head),
      .o_empty(stuck_empty),
      .o_full (stuck_full),
      .o_count(stuck_count)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    o_status.last_desc = last_desc_r;
    o_status.last_link0 = last_link0_r;
    o_status.last_link1 = last_link1_r;
    o_status.last_rob = last_rob_r;
    o_status.ecc_single = ecc_single_r;
    o_status.ecc_double = ecc_double_r;
    o_status.desc_single = desc_single_r;
    o_status.desc_double = desc_double_r;
    o_status.link_single = link_single_r;
    o_status.link_double = link_double_r;
    o_status.rob_single = rob_single_r;
    o_status.rob_double = rob_double_r;
    o_status.ecc_dropped = ecc_dropped_r;
    o_status.audit = audit_r;
    o_status.quarantine_log_valid = !quarantine_empty;
    o_status.quarantine_log_queue = quarantine_empty ? '0 : quarantine_head;
    o_status.stuck_log_valid = !stuck_empty;
    o_status.stuck_log_queue = stuck_empty ? '0 : stuck_head;
    o_status.flush_busy = flush_running;
    o_status.flush_queue = flush_last_queue;
    o_status.flush_count = flush_count;
    o_status.flushed = flushed;
    o_status.scrub_fixed = scrub_fixed_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_irq <= '0;
    end else begin
      o_irq.ecc_single <= single_count != '0;
      o_irq.ecc_double <= double_count != '0;
      o_irq.quarantine <= quarantine_new;
      o_irq.audit      <= audit_new != '0;
      o_irq.stuck      <= stuck_valid;
      o_irq.flush_done <= flush_done;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  log_counts_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(quarantine_count) <= ERR_LOG_DEPTH) && (int'(stuck_count) <= ERR_LOG_DEPTH));

  // Once set, an audit bit and a quarantine stay until reset or a restart
  audit_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && !i_restart
  ) |-> (($past(
      audit_r
  ) & ~audit_r) == '0));

  quarantine_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n && !i_restart
  ) |-> (($past(
      quarantined_r
  ) & ~quarantined_r) == '0));

  // The walk ends before the scheduler gets the queue back
  walk_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_walk_done |-> hook_pending);

  initial begin
    assert ((QUEUES & (QUEUES - 1)) == 0 && QUEUES >= 4)
    else $fatal(1, "stm_errmon needs a power-of-two QUEUES of 4 or more");
  end

endmodule
