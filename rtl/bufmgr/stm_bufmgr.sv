// Enqueue and buffer manager

module stm_bufmgr
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int DESCRIPTORS = 65536
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_restart,
    output logic                       o_init_done,
    output logic                       o_quiet,
    // Enqueue
    input  logic                       i_enq_valid,
    input  stm_desc_t                  i_enq_desc,
    output logic                       o_enq_ready,
    output logic                       o_notice_valid,
    output logic         [QUEUE_W-1:0] o_notice_queue,
    output logic         [GROUP_W-1:0] o_notice_group,
    input  logic                       i_notice_ready,
    output logic                       o_regroup_valid,
    output logic         [QUEUE_W-1:0] o_regroup_queue,
    output logic         [GROUP_W-1:0] o_regroup_group,
    input  logic                       i_regroup_ready,
    input  logic                       i_walk_running,
    // Picks and their outcome
    input  logic                       i_pick_valid,
    input  logic         [QUEUE_W-1:0] i_pick_queue,
    input  logic         [ PORT_W-1:0] i_pick_port,
    output logic                       o_pick_ready,
    output logic                       o_result_valid,
    output logic         [QUEUE_W-1:0] o_result_queue,
    output logic         [  LEN_W-1:0] o_result_len,
    output logic                       o_result_empty,
    output logic                       o_result_dropped,
    output logic                       o_deq_valid,
    output logic         [ PORT_W-1:0] o_deq_port,
    output stm_desc_t                  o_deq_desc,
    output logic                       o_deq_empty,
    // Tables, settings, counters and events
    input  stm_cfg_req_t               i_cfg_req,
    output stm_cfg_rsp_t               o_cfg_rsp,
    // Only the shared maximum is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  stm_gcfg_t                  i_gcfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output stm_buf_cnt_t               o_cnt,
    output logic                       o_drop_evt,
    output stm_ecc_evt_t               o_ecc_desc,
    output stm_ecc_evt_t               o_ecc_link0,
    output stm_ecc_evt_t               o_ecc_link1,
    // Error monitor hooks
    input  logic         [ QUEUES-1:0] i_quarantined,
    input  logic                       i_quarantine_set,
    input  logic         [QUEUE_W-1:0] i_quarantine_set_queue,
    output logic                       o_quarantine_valid,
    output logic         [QUEUE_W-1:0] o_quarantine_queue,
    output logic                       o_desc_drop,
    output logic                       o_deq_evt_valid,
    output logic         [QUEUE_W-1:0] o_deq_evt_queue,
    output logic                       o_deq_evt_last,
    // Flush: start, the queue state it takes, link copy 1, the second push
    // port and the lane head writes that the state taken may miss
    input  logic                       i_flush_start,
    input  logic                       i_restore_start,
    input  logic                       i_flush_active,
    input  logic         [QUEUE_W-1:0] i_flush_queue,
    input  logic         [COUNT_W-1:0] i_flush_kept,
    output logic                       o_restore_taken,
    output logic                       o_flush_snap_valid,
    output stm_bm_snap_t               o_flush_snap,
    output logic                       o_advance,
    input  logic                       i_link1_rd_en,
    input  stm_entry_t                 i_link1_rd_addr,
    output stm_entry_t                 o_link1_data,
    output logic                       o_link1_double,
    input  logic                       i_flush_push_valid,
    input  stm_entry_t                 i_flush_push_entry,
    input  logic         [COUNT_W+1:0] i_flush_held,
    output logic                       o_scrub_fixed,
    output stm_ecc_evt_t               o_scrub_bad,
    output stm_ecc_evt_t               o_scrub_bad_link0,
    output stm_ecc_evt_t               o_scrub_bad_link1,
    output logic         [  LANES-1:0] o_head_we,
    output logic         [QUEUE_W-1:0] o_head_queue,
    output stm_entry_t                 o_head_data
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int GROUP_AW = $clog2(GROUPS);
  localparam int GROUP_SHIFT = $clog2(QUEUES / GROUPS);
  localparam int QCFG_W = $bits(stm_bm_qcfg_t);
  localparam int TAIL_W = $bits(stm_bm_tail_t);
  localparam int FIRST_W = $bits(stm_bm_first_t);
  localparam int DEQ_W = $bits(stm_bm_deq_t);
  localparam int GENQ_W = $bits(stm_bm_genq_t);
  localparam int DROP_W = 32;

  typedef logic [QUEUE_AW-1:0] queue_addr_t;
  typedef logic [GROUP_AW-1:0] group_addr_t;

  function automatic queue_addr_t queue_addr(input logic [QUEUE_W-1:0] queue);
    return queue[QUEUE_AW-1:0];
  endfunction

  function automatic group_addr_t group_addr(input logic [GROUP_W-1:0] group);
    return group[GROUP_AW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic        init_done_r;
  queue_addr_t sweep_r;
  logic        sweep_group;
  logic        sweep_ready;
  logic        sweep_write;
  logic        clear_n;
  logic        resweep_r;
  logic        cold_write;
  logic        limit_read;
  logic        limit_copy_r;
  group_addr_t limit_addr_r;

  // Clear the datapath on a restart
  assign clear_n = i_rst_n && !i_restart;

  // A restart sweep keeps the configuration and the drop counters
  assign sweep_group = int'(sweep_r) < GROUPS;
  assign sweep_write = !init_done_r;
  assign cold_write = sweep_write && !resweep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_r <= '0;
      resweep_r <= 1'b0;
    end else if (i_restart) begin
      init_done_r <= 1'b0;
      sweep_r <= '0;
      resweep_r <= 1'b1;
    end else if (!init_done_r && sweep_ready) begin
      sweep_r <= sweep_r + 1'b1;
      if (int'(sweep_r) == QUEUES - 1) begin
        init_done_r <= 1'b1;
        resweep_r   <= 1'b0;
      end
    end
  end

  // Rewrite each group's limit with a zero count after a restart. The write
  // lands one step after its read and is repeated while the sweep waits.
  assign limit_read = resweep_r && !init_done_r && sweep_ready && sweep_group;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      limit_copy_r <= 1'b0;
    end else if (!init_done_r && sweep_ready) begin
      limit_copy_r <= limit_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (limit_read) begin
      limit_addr_r <= group_addr_t'(sweep_r);
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Stage A: buffers, notice flow control and the selection of the operations
  // ---------------------------------------------------------------------------

  logic           stall;
  logic           advance;
  logic           enq_empty;
  stm_bm_enq_op_t a_enq;
  stm_bm_deq_op_t a_deq;

  assign advance = !stall;

  stm_bufmgr_input #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS)
  ) u_input (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .i_init_done(init_done_r),
      .i_advance(advance),
      .i_enq_valid(i_enq_valid),
      .i_enq_desc(i_enq_desc),
      .o_enq_ready(o_enq_ready),
      .o_enq_empty(enq_empty),
      .i_notice_ready(i_notice_ready),
      .i_pick_valid(i_pick_valid),
      .i_pick_queue(i_pick_queue),
      .i_pick_port(i_pick_port),
      .o_pick_ready(o_pick_ready),
      .i_cfg_req(i_cfg_req),
      .i_flush_start(i_flush_start),
      .i_restore_start(i_restore_start),
      .i_flush_queue(i_flush_queue),
      .o_enq_op(a_enq),
      .o_deq_op(a_deq)
  );

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  // Stage registers carry the whole operation, and each stage uses its part
  /* verilator lint_off UNUSEDSIGNAL */
  stm_bm_enq_op_t b_enq_r;
  stm_bm_enq_op_t c_enq_r;
  stm_bm_enq_op_t m_enq_r;
  stm_bm_deq_op_t b_deq_r;
  stm_bm_deq_op_t c_deq_r;
  stm_bm_deq_op_t m_deq_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM words on their way to the meeting stage
  stm_bm_qcfg_t c_qcfg_r;
  stm_bm_qcfg_t c_dqcfg_r;
  logic [GROUP_W-1:0] b_enq_group;
  stm_bm_qcfg_t m_qcfg_raw_r;
  stm_bm_qcfg_t m_dqcfg_raw_r;
  stm_bm_tail_t m_tail_raw_r;
  stm_bm_first_t m_first_raw_r;
  stm_bm_first_t m_dfirst_raw_r;
  stm_bm_deq_t m_deq_raw_r;
  stm_bm_deq_t m_dstate_raw_r;
  logic [DROP_W-1:0] m_drop_raw_r;
  stm_bm_genq_t m_genq_raw_r;
  logic [COUNT_W-1:0] m_gdeq_raw_r;
  logic [COUNT_W-1:0] m_dgdeq_raw_r;
  stm_entry_t [LANES-1:0] m_head_raw_r;

  // RAM read data
  stm_bm_qcfg_t qcfg_e_rd;
  stm_bm_qcfg_t qcfg_d_rd;
  stm_bm_tail_t tail_rd;
  stm_bm_first_t first_e_rd;
  stm_bm_first_t first_d_rd;
  stm_bm_deq_t deq_e_rd;
  stm_bm_deq_t deq_d_rd;
  logic [DROP_W-1:0] drop_rd;
  stm_bm_genq_t genq_rd;
  logic [COUNT_W-1:0] gdeq_e_rd;
  logic [COUNT_W-1:0] gdeq_d_rd;
  stm_entry_t head_rd[LANES];

  // The enqueue side reads the counts of the group it changes: the queue's
  // group, the GROUP_ADM index, or the new group of a QUEUE write
  always_comb begin
    b_enq_group = qcfg_e_rd.group;
    if (b_enq_r.cfg && (b_enq_r.table_id == TBL_GROUP_ADM)) begin
      b_enq_group = b_enq_r.index[GROUP_W-1:0];
    end else if (b_enq_r.cfg && (b_enq_r.table_id == TBL_QUEUE) && b_enq_r.write) begin
      b_enq_group = b_enq_r.data[15:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      b_enq_r <= '0;
      c_enq_r <= '0;
      m_enq_r <= '0;
      b_deq_r <= '0;
      c_deq_r <= '0;
      m_deq_r <= '0;
    end else if (advance) begin
      b_enq_r <= a_enq;
      c_enq_r <= b_enq_r;
      c_enq_r.group <= b_enq_group;
      m_enq_r <= c_enq_r;
      b_deq_r <= a_deq;
      c_deq_r <= b_deq_r;
      c_deq_r.group <= qcfg_d_rd.group;
      m_deq_r <= c_deq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      c_qcfg_r <= qcfg_e_rd;
      c_dqcfg_r <= qcfg_d_rd;
      m_qcfg_raw_r <= c_qcfg_r;
      m_dqcfg_raw_r <= c_dqcfg_r;
      m_tail_raw_r <= tail_rd;
      m_first_raw_r <= first_e_rd;
      m_dfirst_raw_r <= first_d_rd;
      m_deq_raw_r <= deq_e_rd;
      m_dstate_raw_r <= deq_d_rd;
      m_drop_raw_r <= drop_rd;
      m_genq_raw_r <= genq_rd;
      m_gdeq_raw_r <= gdeq_e_rd;
      m_dgdeq_raw_r <= gdeq_d_rd;
      for (int lane = 0; lane < LANES; lane++) begin
        m_head_raw_r[lane] <= head_rd[lane];
      end
    end
  end

  // Every descriptor taken in has been admitted or dropped
  assign o_quiet = enq_empty && !b_enq_r.valid && !c_enq_r.valid && !m_enq_r.valid;

  // Look up the quarantine of both operations at C, so that M reads a
  // register, and add a quarantine set while they wait
  logic m_enq_quarantined_r;
  logic m_deq_quarantined_r;

  function automatic logic set_hits(input logic [QUEUE_W-1:0] queue);
    return i_quarantine_set && (queue_addr(i_quarantine_set_queue) == queue_addr(queue));
  endfunction

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      m_enq_quarantined_r <= 1'b0;
      m_deq_quarantined_r <= 1'b0;
    end else if (advance) begin
      m_enq_quarantined_r <= i_quarantined[queue_addr(
          c_enq_r.queue_id
      )] || set_hits(
          c_enq_r.queue_id
      );
      m_deq_quarantined_r <= i_quarantined[queue_addr(
          c_deq_r.queue_id
      )] || set_hits(
          c_deq_r.queue_id
      );
    end else begin
      m_enq_quarantined_r <= m_enq_quarantined_r || set_hits(m_enq_r.queue_id);
      m_deq_quarantined_r <= m_deq_quarantined_r || set_hits(m_deq_r.queue_id);
    end
  end

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------

  // Read only in advancing cycles. A stalled stage keeps the word it read,
  // because a RAM's read data holds until its next read. A read repeated while
  // stalled could hold a write off its bank for good.
  logic        qcfg_e_rd_en;
  queue_addr_t qcfg_e_rd_addr;
  logic        qcfg_d_rd_en;
  queue_addr_t qcfg_d_rd_addr;
  logic        enq_rd_en;
  queue_addr_t enq_rd_addr;
  group_addr_t enq_group_rd_addr;
  logic        deq_rd_en;
  queue_addr_t deq_rd_addr;
  group_addr_t deq_group_rd_addr;

  always_comb begin
    qcfg_e_rd_en = advance && a_enq.valid;
    qcfg_e_rd_addr = queue_addr(a_enq.queue_id);
    qcfg_d_rd_en = advance && a_deq.valid;
    qcfg_d_rd_addr = queue_addr(a_deq.queue_id);
    enq_rd_en = advance && b_enq_r.valid;
    enq_rd_addr = queue_addr(b_enq_r.queue_id);
    enq_group_rd_addr = group_addr(b_enq_group);
    deq_rd_en = advance && b_deq_r.valid;
    deq_rd_addr = queue_addr(b_deq_r.queue_id);
    deq_group_rd_addr = group_addr(qcfg_d_rd.group);
  end

  // ---------------------------------------------------------------------------
  // Stage M: dequeue, admission and table access
  // ---------------------------------------------------------------------------

  logic qcfg_we;
  stm_bm_qcfg_t qcfg_wdata;
  logic enq_we;
  stm_bm_tail_t tail_wdata;
  stm_bm_first_t first_wdata;
  logic deq_we;
  stm_bm_deq_t deq_wdata;
  logic drop_we;
  logic [DROP_W-1:0] drop_wdata;
  logic genq_we;
  stm_bm_genq_t genq_wdata;
  logic gdeq_we;
  logic [COUNT_W-1:0] gdeq_wdata;
  logic accept;
  logic link_we;
  stm_entry_t link_waddr;
  stm_bm_read_op_t read_op;
  logic pool_wait;
  logic meet_hold;
  logic [LANES-1:0] head_req;
  logic [LANES-1:0] head_we;
  logic [QUEUE_W-1:0] head_queue;
  stm_entry_t head_data;
  logic [LANES-1:0] head_ready;
  logic free_avail;
  stm_entry_t free_entry;
  logic [COUNT_W-1:0] free_count;
  logic free_push_ready;
  logic [COUNT_W-1:0] queued;
  logic in_flight;
  logic deq_last;
  logic flush_take;
  logic restore_take;
  stm_bm_snap_t flush_snap;

  stm_bufmgr_meet #(
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .DESCRIPTORS(DESCRIPTORS)
  ) u_meet (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_advance(advance),
      .i_enq(m_enq_r),
      .i_deq(m_deq_r),
      .i_qcfg_raw(m_qcfg_raw_r),
      .i_dqcfg_raw(m_dqcfg_raw_r),
      .i_tail_raw(m_tail_raw_r),
      .i_first_raw(m_first_raw_r),
      .i_dfirst_raw(m_dfirst_raw_r),
      .i_deq_raw(m_deq_raw_r),
      .i_dstate_raw(m_dstate_raw_r),
      .i_drop_raw(m_drop_raw_r),
      .i_genq_raw(m_genq_raw_r),
      .i_gdeq_raw(m_gdeq_raw_r),
      .i_dgdeq_raw(m_dgdeq_raw_r),
      .i_head_raw(m_head_raw_r),
      .i_head_we(head_we),
      .i_head_queue(head_queue),
      .i_head_data(head_data),
      .i_free_count(free_count),
      .i_free_avail(free_avail),
      .i_free_entry(free_entry),
      .i_shared_max(i_gcfg.shared_max),
      .i_enq_quarantined(m_enq_quarantined_r),
      .i_deq_quarantined(m_deq_quarantined_r),
      .i_flush_active(i_flush_active),
      .i_flush_queue(i_flush_queue),
      .i_flush_kept(i_flush_kept),
      .o_qcfg_we(qcfg_we),
      .o_qcfg_wdata(qcfg_wdata),
      .o_enq_we(enq_we),
      .o_tail_wdata(tail_wdata),
      .o_first_wdata(first_wdata),
      .o_deq_we(deq_we),
      .o_deq_wdata(deq_wdata),
      .o_drop_we(drop_we),
      .o_drop_wdata(drop_wdata),
      .o_genq_we(genq_we),
      .o_genq_wdata(genq_wdata),
      .o_gdeq_we(gdeq_we),
      .o_gdeq_wdata(gdeq_wdata),
      .o_accept(accept),
      .o_link_we(link_we),
      .o_link_addr(link_waddr),
      .o_read(read_op),
      .o_pool_wait(pool_wait),
      .o_hold(meet_hold),
      .o_notice_valid(o_notice_valid),
      .o_notice_queue(o_notice_queue),
      .o_notice_group(o_notice_group),
      .o_regroup_valid(o_regroup_valid),
      .o_regroup_queue(o_regroup_queue),
      .o_regroup_group(o_regroup_group),
      .i_regroup_ready(i_regroup_ready),
      .i_walk_running(i_walk_running),
      .o_drop_evt(o_drop_evt),
      .o_cfg_rsp(o_cfg_rsp),
      .o_accepted(o_cnt.accepted),
      .o_drops(o_cnt.drops),
      .o_queued(queued),
      .o_deq_last(deq_last),
      .o_flush_take(flush_take),
      .o_flush_snap(flush_snap),
      .o_restore_take(restore_take)
  );

  // Pass on the state a flush took, with a lane head written in the same cycle
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_flush_snap_valid <= 1'b0;
      o_restore_taken <= 1'b0;
    end else begin
      o_flush_snap_valid <= advance && flush_take;
      o_restore_taken <= advance && restore_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && flush_take) begin
      o_flush_snap <= flush_snap;
      for (int lane = 0; lane < LANES; lane++) begin
        if (head_we[lane] && (queue_addr(head_queue) == queue_addr(m_deq_r.queue_id))) begin
          o_flush_snap.head[lane] <= head_data;
        end
      end
    end
  end

  assign o_advance = advance;
  assign o_head_we = head_we;
  assign o_head_queue = head_queue;
  assign o_head_data = head_data;

  // Report each dequeue at M to the watchdog, with the notices
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_deq_evt_valid <= 1'b0;
    end else begin
      o_deq_evt_valid <= advance && read_op.found;
    end
  end

  always_ff @(posedge i_clk) begin
    o_deq_evt_queue <= read_op.queue_id;
    o_deq_evt_last  <= deq_last;
  end

  // ---------------------------------------------------------------------------
  // Stages R1 and R2: free list, descriptor and link memories
  // ---------------------------------------------------------------------------

  logic desc_ready;
  logic link_ready;

  stm_bufmgr_store #(
      .DESCRIPTORS(DESCRIPTORS)
  ) u_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_advance(advance),
      .i_free_pop(advance && accept),
      .o_free_avail(free_avail),
      .o_free_entry(free_entry),
      .o_free_count(free_count),
      .o_push_ready(free_push_ready),
      .i_desc_we(accept),
      .i_desc(m_enq_r.desc),
      .i_link_we(link_we),
      .i_link_addr(link_waddr),
      .o_desc_ready(desc_ready),
      .o_link_ready(link_ready),
      .i_read(read_op),
      .o_in_flight(in_flight),
      .o_head_req(head_req),
      .o_head_we(head_we),
      .o_head_queue(head_queue),
      .o_head_data(head_data),
      .i_head_ready(head_ready),
      .o_result_valid(o_result_valid),
      .o_result_queue(o_result_queue),
      .o_result_len(o_result_len),
      .o_result_empty(o_result_empty),
      .o_result_dropped(o_result_dropped),
      .o_deq_valid(o_deq_valid),
      .o_deq_port(o_deq_port),
      .o_deq_desc(o_deq_desc),
      .o_deq_empty(o_deq_empty),
      .o_ecc_desc(o_ecc_desc),
      .o_ecc_link0(o_ecc_link0),
      .o_ecc_link1(o_ecc_link1),
      .i_link1_rd_en(i_link1_rd_en),
      .i_link1_rd_addr(i_link1_rd_addr),
      .o_link1_data(o_link1_data),
      .o_link1_double(o_link1_double),
      .i_flush_push_valid(i_flush_push_valid),
      .i_flush_push_entry(i_flush_push_entry),
      .o_ecc_single(o_cnt.ecc_single),
      .o_ecc_double(o_cnt.ecc_double),
      .o_quarantine_valid(o_quarantine_valid),
      .o_quarantine_queue(o_quarantine_queue),
      .o_desc_drop(o_desc_drop),
      .o_dequeued(o_cnt.dequeued),
      .o_ecc_dropped(o_cnt.ecc_dropped),
      .o_scrub_fixed(o_scrub_fixed),
      .o_scrub_bad(o_scrub_bad),
      .o_scrub_bad_link0(o_scrub_bad_link0),
      .o_scrub_bad_link1(o_scrub_bad_link1)
  );

  assign o_cnt.free_count = free_count;
  assign o_cnt.queued = queued;
  assign o_cnt.in_flight = COUNT_W'(in_flight);

  // ---------------------------------------------------------------------------
  // Stall: a write that a memory refuses, a pool entry still on its way, or a
  // hold of the meeting stage
  // ---------------------------------------------------------------------------

  logic qcfg_e_ready;
  logic qcfg_d_ready;
  logic tail_ready;
  logic first_e_ready;
  logic first_d_ready;
  logic deq_e_ready;
  logic deq_d_ready;
  logic drop_ready;
  logic genq_ready;
  logic gdeq_e_ready;
  logic gdeq_d_ready;
  logic enq_blocked;
  logic cfg_blocked;
  logic deq_blocked;

  always_comb begin
    enq_blocked = m_enq_r.valid && !m_enq_r.cfg
                && !(tail_ready && first_e_ready && first_d_ready && genq_ready && drop_ready
                     && desc_ready && link_ready);
    cfg_blocked = m_enq_r.valid && m_enq_r.cfg
                && !(qcfg_e_ready && qcfg_d_ready && drop_ready && genq_ready);
    deq_blocked = m_deq_r.valid && !(deq_e_ready && deq_d_ready && gdeq_e_ready && gdeq_d_ready);
    stall = enq_blocked || cfg_blocked || deq_blocked || pool_wait || !free_push_ready
          || meet_hold || (|(head_req & ~head_ready));
  end

  // ---------------------------------------------------------------------------
  // Queue and group memories
  // ---------------------------------------------------------------------------

  stm_bm_qcfg_t sweep_qcfg;
  stm_bm_genq_t sweep_genq;

  always_comb begin
    sweep_qcfg.enable = 1'b1;
    sweep_qcfg.group = GROUP_W'(sweep_r >> GROUP_SHIFT);
    sweep_qcfg.max = QUEUE_MAX_RESET;
    sweep_qcfg.reserved = '0;
    sweep_genq.max = GROUP_MAX_RESET;
    sweep_genq.count = '0;
  end

  // Pick the group word to write
  group_addr_t  genq_wr_addr;
  stm_bm_genq_t genq_wr_data;

  always_comb begin
    genq_wr_addr = group_addr(m_enq_r.group);
    genq_wr_data = genq_wdata;
    if (limit_copy_r) begin
      genq_wr_addr = limit_addr_r;
      genq_wr_data.max = genq_rd.max;
      genq_wr_data.count = '0;
    end else if (sweep_write) begin
      genq_wr_addr = group_addr_t'(sweep_r);
      genq_wr_data = sweep_genq;
    end
  end

  assign sweep_ready = qcfg_e_ready && qcfg_d_ready && tail_ready && first_e_ready
                     && first_d_ready && deq_e_ready && deq_d_ready && drop_ready
                     && (!sweep_group || (genq_ready && gdeq_e_ready && gdeq_d_ready))
                     && (!limit_copy_r || genq_ready);

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(QCFG_W)
  ) u_qcfg_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(qcfg_e_rd_en),
      .i_rd_addr(qcfg_e_rd_addr),
      .o_rd_data(qcfg_e_rd),
      .i_wr_en(cold_write || (advance && qcfg_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_enq_r.queue_id)),
      .i_wr_data(sweep_write ? sweep_qcfg : qcfg_wdata),
      .o_wr_ready(qcfg_e_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(QCFG_W)
  ) u_qcfg_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(qcfg_d_rd_en),
      .i_rd_addr(qcfg_d_rd_addr),
      .o_rd_data(qcfg_d_rd),
      .i_wr_en(cold_write || (advance && qcfg_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_enq_r.queue_id)),
      .i_wr_data(sweep_write ? sweep_qcfg : qcfg_wdata),
      .o_wr_ready(qcfg_d_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(TAIL_W)
  ) u_tail (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(enq_rd_en),
      .i_rd_addr(enq_rd_addr),
      .o_rd_data(tail_rd),
      .i_wr_en(sweep_write || (advance && enq_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_enq_r.queue_id)),
      .i_wr_data(sweep_write ? '0 : tail_wdata),
      .o_wr_ready(tail_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(FIRST_W)
  ) u_first_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(enq_rd_en),
      .i_rd_addr(enq_rd_addr),
      .o_rd_data(first_e_rd),
      .i_wr_en(sweep_write || (advance && enq_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_enq_r.queue_id)),
      .i_wr_data(sweep_write ? '0 : first_wdata),
      .o_wr_ready(first_e_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(FIRST_W)
  ) u_first_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(deq_rd_en),
      .i_rd_addr(deq_rd_addr),
      .o_rd_data(first_d_rd),
      .i_wr_en(sweep_write || (advance && enq_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_enq_r.queue_id)),
      .i_wr_data(sweep_write ? '0 : first_wdata),
      .o_wr_ready(first_d_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(DEQ_W)
  ) u_deq_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(enq_rd_en),
      .i_rd_addr(enq_rd_addr),
      .o_rd_data(deq_e_rd),
      .i_wr_en(sweep_write || (advance && deq_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_deq_r.queue_id)),
      .i_wr_data(sweep_write ? '0 : deq_wdata),
      .o_wr_ready(deq_e_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(DEQ_W)
  ) u_deq_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(deq_rd_en),
      .i_rd_addr(deq_rd_addr),
      .o_rd_data(deq_d_rd),
      .i_wr_en(sweep_write || (advance && deq_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_deq_r.queue_id)),
      .i_wr_data(sweep_write ? '0 : deq_wdata),
      .o_wr_ready(deq_d_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(DROP_W)
  ) u_drop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(enq_rd_en),
      .i_rd_addr(enq_rd_addr),
      .o_rd_data(drop_rd),
      .i_wr_en(cold_write || (advance && drop_we)),
      .i_wr_addr(sweep_write ? sweep_r : queue_addr(m_enq_r.queue_id)),
      .i_wr_data(sweep_write ? '0 : drop_wdata),
      .o_wr_ready(drop_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(GENQ_W)
  ) u_genq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(enq_rd_en || limit_read),
      .i_rd_addr(resweep_r ? group_addr_t'(sweep_r) : enq_group_rd_addr),
      .o_rd_data(genq_rd),
      .i_wr_en((cold_write && sweep_group) || limit_copy_r || (advance && genq_we)),
      .i_wr_addr(genq_wr_addr),
      .i_wr_data(genq_wr_data),
      .o_wr_ready(genq_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(COUNT_W)
  ) u_gdeq_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(enq_rd_en),
      .i_rd_addr(enq_group_rd_addr),
      .o_rd_data(gdeq_e_rd),
      .i_wr_en((sweep_write && sweep_group) || (advance && gdeq_we)),
      .i_wr_addr(sweep_write ? group_addr_t'(sweep_r) : group_addr(m_deq_r.group)),
      .i_wr_data(sweep_write ? '0 : gdeq_wdata),
      .o_wr_ready(gdeq_e_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(GROUPS),
      .WIDTH(COUNT_W)
  ) u_gdeq_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(deq_rd_en),
      .i_rd_addr(deq_group_rd_addr),
      .o_rd_data(gdeq_d_rd),
      .i_wr_en((sweep_write && sweep_group) || (advance && gdeq_we)),
      .i_wr_addr(sweep_write ? group_addr_t'(sweep_r) : group_addr(m_deq_r.group)),
      .i_wr_data(sweep_write ? '0 : gdeq_wdata),
      .o_wr_ready(gdeq_d_ready)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_head
    stm_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH(DESC_IDX_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(deq_rd_en),
        .i_rd_addr(deq_rd_addr),
        .o_rd_data(head_rd[lane]),
        .i_wr_en(head_we[lane]),
        .i_wr_addr(queue_addr(head_queue)),
        .i_wr_data(head_data),
        .o_wr_ready(head_ready[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // Every entry is free, queued, held by a flush or on its way back to the
  // free list
  conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_count) + int'(queued) + int'(in_flight) + int'(i_flush_held) == DESCRIPTORS);

  no_write_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |-> !(accept && advance));

  // At most NOTICE_SKID notices follow a fall of the notice ready
  logic [$clog2(NOTICE_SKID + 2)-1:0] notices_late_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_notice_ready) begin
      notices_late_r <= '0;
    end else if (o_notice_valid) begin
      notices_late_r <= notices_late_r + 1'b1;
    end
  end

  notices_within_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(notices_late_r) <= NOTICE_SKID);

  initial begin
    assert ((QUEUES & (QUEUES - 1)) == 0 && (GROUPS & (GROUPS - 1)) == 0
            && (DESCRIPTORS & (DESCRIPTORS - 1)) == 0 && GROUPS >= 2 && QUEUES >= GROUPS)
    else $fatal(1, "stm_bufmgr needs power-of-two sizes with QUEUES >= GROUPS >= 2");
  end

endmodule
