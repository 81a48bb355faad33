// Buffer manager proof harness

module stm_bufmgr_fv
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int QUEUES = 4,
    parameter int GROUPS = 2,
    parameter int DESCRIPTORS = 8
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enq_valid,
    input  logic [QUEUE_W-1:0] i_enq_queue,
    input  logic               i_enq_mark,
    input  logic               i_pick_valid,
    input  logic [QUEUE_W-1:0] i_pick_queue,
    output logic               o_env_ok,
    output logic               o_pool_ok,
    output logic               o_found_ok,
    output logic               o_once_ok,
    output logic               o_dequeue,
    output logic               o_mark_sent
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int BACKLOG_W = 8;

  logic                    enq_ready;
  logic                    notice_valid;
  logic      [QUEUE_W-1:0] notice_queue;
  logic                    pick_ready;
  logic                    result_valid;
  logic      [QUEUE_W-1:0] result_queue;
  logic                    result_empty;
  logic                    deq_valid;
  stm_desc_t               deq_desc;
  stm_desc_t               enq_desc;
  stm_gcfg_t               gcfg;

  // Carry the mark in the buffer pointer
  always_comb begin
    enq_desc        = '0;
    enq_desc.queue  = i_enq_queue;
    enq_desc.len    = LEN_W'(64);
    enq_desc.ptr[0] = i_enq_mark;
  end

  always_comb begin
    gcfg            = '0;
    gcfg.shared_max = COUNT_W'(DESCRIPTORS);
  end

  stm_bufmgr #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .DESCRIPTORS(DESCRIPTORS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(1'b0),
      .o_init_done(),
      .o_quiet(),
      .i_enq_valid(i_enq_valid),
      .i_enq_desc(enq_desc),
      .o_enq_ready(enq_ready),
      .o_notice_valid(notice_valid),
      .o_notice_queue(notice_queue),
      .o_notice_group(),
      .i_notice_ready(1'b1),
      .o_regroup_valid(),
      .o_regroup_queue(),
      .o_regroup_group(),
      .i_regroup_ready(1'b1),
      .i_walk_running(1'b0),
      .i_pick_valid(i_pick_valid),
      .i_pick_queue(i_pick_queue),
      .i_pick_port('0),
      .o_pick_ready(pick_ready),
      .o_result_valid(result_valid),
      .o_result_queue(result_queue),
      .o_result_len(),
      .o_result_empty(result_empty),
      .o_result_dropped(),
      .o_scrub_bad_link0(),
      .o_scrub_bad_link1(),
      .o_deq_valid(deq_valid),
      .o_deq_port(),
      .o_deq_desc(deq_desc),
      .o_deq_empty(),
      .i_cfg_req('0),
      .o_cfg_rsp(),
      .i_gcfg(gcfg),
      .o_cnt(),
      .o_drop_evt(),
      .o_ecc_desc(),
      .o_ecc_link0(),
      .o_ecc_link1(),
      .i_quarantined('0),
      .i_quarantine_set(1'b0),
      .i_quarantine_set_queue('0),
      .o_quarantine_valid(),
      .o_quarantine_queue(),
      .o_desc_drop(),
      .o_deq_evt_valid(),
      .o_deq_evt_queue(),
      .o_deq_evt_last(),
      .i_flush_start(1'b0),
      .i_restore_start(1'b0),
      .i_flush_active(1'b0),
      .i_flush_queue('0),
      .i_flush_kept('0),
      .o_restore_taken(),
      .o_flush_snap_valid(),
      .o_flush_snap(),
      .o_advance(),
      .i_link1_rd_en(1'b0),
      .i_link1_rd_addr('0),
      .o_link1_data(),
      .o_link1_double(),
      .i_flush_push_valid(1'b0),
      .i_flush_push_entry('0),
      .i_flush_held('0),
      .o_scrub_fixed(),
      .o_scrub_bad(),
      .o_head_we(),
      .o_head_queue(),
      .o_head_data()
  );

  // Hold an offered enqueue until it is taken
  logic               enq_wait_r;
  logic [QUEUE_W-1:0] enq_queue_r;
  logic               enq_mark_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_wait_r <= 1'b0;
    end else begin
      enq_wait_r <= i_enq_valid && !enq_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    enq_queue_r <= i_enq_queue;
    enq_mark_r  <= i_enq_mark;
  end

  // Backlog per queue as the scheduler sees it, from notices less picks
  logic [BACKLOG_W-1:0] backlog_r    [QUEUES];
  logic                 pick_fire;
  logic                 enq_fire;
  logic                 mark_taken_r;

  assign pick_fire = i_pick_valid && pick_ready;
  assign enq_fire  = i_enq_valid && enq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        backlog_r[q] <= '0;
      end
      mark_taken_r <= 1'b0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        backlog_r[q] <= backlog_r[q]
                      + BACKLOG_W'(notice_valid && (int'(notice_queue) == q))
                      - BACKLOG_W'(pick_fire && (int'(i_pick_queue) == q));
      end
      mark_taken_r <= mark_taken_r || (enq_fire && i_enq_mark);
    end
  end

  // Pick only a queue with backlog, and mark one descriptor at most
  assign o_env_ok = (int'(i_enq_queue) < QUEUES) && (int'(i_pick_queue) < QUEUES)
                 && (!enq_wait_r || (i_enq_valid && (i_enq_queue == enq_queue_r)
                     && (i_enq_mark == enq_mark_r)))
                 && (!i_pick_valid || (pick_ready && (backlog_r[i_pick_queue[QUEUE_AW-1:0]] != '0)))
                 && !(i_enq_valid && i_enq_mark && mark_taken_r);

  // Free, queued and in-flight entries make up the pool
  assign o_pool_ok = int'(u_dut.free_count) + int'(u_dut.queued) + int'(u_dut.in_flight)
                  == DESCRIPTORS;

  // A pick of a queue with backlog returns one of its descriptors
  assign o_found_ok = !result_valid
                   || (!result_empty && deq_valid && (deq_desc.queue == result_queue));

  // The marked descriptor leaves at most once, and only after it was taken
  logic mark_sent_r;
  logic mark_send;

  assign mark_send = deq_valid && deq_desc.ptr[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_sent_r <= 1'b0;
    end else begin
      mark_sent_r <= mark_sent_r || mark_send;
    end
  end

  assign o_once_ok   = !(mark_send && (mark_sent_r || !mark_taken_r));

  // Show that the checked events are reached
  assign o_dequeue   = result_valid && !result_empty;
  assign o_mark_sent = mark_send;

endmodule
