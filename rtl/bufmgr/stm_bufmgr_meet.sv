// Buffer manager meeting stage

module stm_bufmgr_meet
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int DESCRIPTORS = 65536
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_restart,
    input  logic                                     i_advance,
    // Operations at M and the words their pipelines read. The table index
    // of an operation is used only at stage A.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stm_bm_enq_op_t                           i_enq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stm_bm_deq_op_t                           i_deq,
    input  stm_bm_qcfg_t                             i_qcfg_raw,
    input  stm_bm_qcfg_t                             i_dqcfg_raw,
    input  stm_bm_tail_t                             i_tail_raw,
    input  stm_bm_first_t                            i_first_raw,
    input  stm_bm_first_t                            i_dfirst_raw,
    input  stm_bm_deq_t                              i_deq_raw,
    input  stm_bm_deq_t                              i_dstate_raw,
    input  logic            [            31:0]       i_drop_raw,
    input  stm_bm_genq_t                             i_genq_raw,
    input  logic            [     COUNT_W-1:0]       i_gdeq_raw,
    input  logic            [     COUNT_W-1:0]       i_dgdeq_raw,
    input  stm_entry_t      [       LANES-1:0]       i_head_raw,
    // Lane head writes of R2
    input  logic            [       LANES-1:0]       i_head_we,
    input  logic            [     QUEUE_W-1:0]       i_head_queue,
    input  stm_entry_t                               i_head_data,
    // Free list and shared maximum
    input  logic            [     COUNT_W-1:0]       i_free_count,
    input  logic                                     i_free_avail,
    input  stm_entry_t                               i_free_entry,
    input  logic            [     COUNT_W-1:0]       i_shared_max,
    // Queues under quarantine, and the queue being flushed
    input  logic                                     i_enq_quarantined,
    input  logic                                     i_deq_quarantined,
    input  logic                                     i_flush_active,
    input  logic            [     QUEUE_W-1:0]       i_flush_queue,
    input  logic            [     COUNT_W-1:0]       i_flush_kept,
    // Writes of the queue and group words
    output logic                                     o_qcfg_we,
    output stm_bm_qcfg_t                             o_qcfg_wdata,
    output logic                                     o_enq_we,
    output stm_bm_tail_t                             o_tail_wdata,
    output stm_bm_first_t                            o_first_wdata,
    output logic                                     o_deq_we,
    output stm_bm_deq_t                              o_deq_wdata,
    output logic                                     o_drop_we,
    output logic            [            31:0]       o_drop_wdata,
    output logic                                     o_genq_we,
    output stm_bm_genq_t                             o_genq_wdata,
    output logic                                     o_gdeq_we,
    output logic            [     COUNT_W-1:0]       o_gdeq_wdata,
    // Admission, link write and dequeue read
    output logic                                     o_accept,
    output logic                                     o_link_we,
    output stm_entry_t                               o_link_addr,
    output stm_bm_read_op_t                          o_read,
    output logic                                     o_pool_wait,
    output logic                                     o_hold,
    // Notices, drops, regroup events and table responses
    output logic                                     o_notice_valid,
    output logic            [     QUEUE_W-1:0]       o_notice_queue,
    output logic            [     GROUP_W-1:0]       o_notice_group,
    output logic                                     o_regroup_valid,
    output logic            [     QUEUE_W-1:0]       o_regroup_queue,
    output logic            [     GROUP_W-1:0]       o_regroup_group,
    input  logic                                     i_regroup_ready,
    input  logic                                     i_walk_running,
    output logic                                     o_drop_evt,
    output stm_cfg_rsp_t                             o_cfg_rsp,
    // Counters
    output logic            [            31:0]       o_accepted,
    output logic            [DROP_REASONS-1:0][31:0] o_drops,
    output logic            [     COUNT_W-1:0]       o_queued,
    // Dequeue of a queue's last descriptor, for the watchdog
    output logic                                     o_deq_last,
    // Queue state taken by a flush
    output logic                                     o_flush_take,
    output stm_bm_snap_t                             o_flush_snap,
    output logic                                     o_restore_take
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int GROUP_AW = $clog2(GROUPS);
  localparam int QCFG_W = $bits(stm_bm_qcfg_t);
  localparam int TAIL_W = $bits(stm_bm_tail_t);
  localparam int FIRST_W = $bits(stm_bm_first_t);
  localparam int DEQ_W = $bits(stm_bm_deq_t);
  localparam int GENQ_W = $bits(stm_bm_genq_t);
  localparam int DROP_W = 32;
  // Longest wait of a group change for the scheduler, well inside CFG_ACK_TIMEOUT
  localparam int REGROUP_WAIT = 32;

  typedef logic [QUEUE_AW-1:0] queue_addr_t;
  typedef logic [GROUP_AW-1:0] group_addr_t;

  function automatic queue_addr_t queue_addr(input logic [QUEUE_W-1:0] queue);
    return queue[QUEUE_AW-1:0];
  endfunction

  function automatic group_addr_t group_addr(input logic [GROUP_W-1:0] group);
    return group[GROUP_AW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Forwarding of the writes not yet seen by the reads
  // ---------------------------------------------------------------------------

  // Each pipeline uses part of its copy of a word
  /* verilator lint_off UNUSEDSIGNAL */
  stm_bm_qcfg_t                qcfg;
  stm_bm_qcfg_t                dqcfg;
  stm_bm_tail_t                tail;
  stm_bm_first_t               first;
  stm_bm_first_t               dfirst;
  stm_bm_deq_t                 dseen;
  /* verilator lint_on UNUSEDSIGNAL */
  stm_bm_deq_t                 dstate;
  logic          [ DROP_W-1:0] drop;
  stm_bm_genq_t                genq;
  logic          [COUNT_W-1:0] gdeq;
  logic          [COUNT_W-1:0] dgdeq;
  stm_entry_t                  head   [LANES];

  // The configuration is read one stage earlier and needs one more write
  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(QCFG_W),
      .DEPTH (3)
  ) u_fwd_qcfg_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_qcfg_we),
      .i_wr_addr(queue_addr(i_enq.queue_id)),
      .i_wr_data(o_qcfg_wdata),
      .i_addr(queue_addr(i_enq.queue_id)),
      .i_data(i_qcfg_raw),
      .o_data(qcfg)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(QCFG_W),
      .DEPTH (3)
  ) u_fwd_qcfg_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_qcfg_we),
      .i_wr_addr(queue_addr(i_enq.queue_id)),
      .i_wr_data(o_qcfg_wdata),
      .i_addr(queue_addr(i_deq.queue_id)),
      .i_data(i_dqcfg_raw),
      .o_data(dqcfg)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(TAIL_W)
  ) u_fwd_tail (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_enq_we),
      .i_wr_addr(queue_addr(i_enq.queue_id)),
      .i_wr_data(o_tail_wdata),
      .i_addr(queue_addr(i_enq.queue_id)),
      .i_data(i_tail_raw),
      .o_data(tail)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(FIRST_W)
  ) u_fwd_first_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_enq_we),
      .i_wr_addr(queue_addr(i_enq.queue_id)),
      .i_wr_data(o_first_wdata),
      .i_addr(queue_addr(i_enq.queue_id)),
      .i_data(i_first_raw),
      .o_data(first)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(FIRST_W)
  ) u_fwd_first_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_enq_we),
      .i_wr_addr(queue_addr(i_enq.queue_id)),
      .i_wr_data(o_first_wdata),
      .i_addr(queue_addr(i_deq.queue_id)),
      .i_data(i_dfirst_raw),
      .o_data(dfirst)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(DEQ_W)
  ) u_fwd_deq_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_deq_we),
      .i_wr_addr(queue_addr(i_deq.queue_id)),
      .i_wr_data(o_deq_wdata),
      .i_addr(queue_addr(i_enq.queue_id)),
      .i_data(i_deq_raw),
      .o_data(dseen)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(DEQ_W)
  ) u_fwd_deq_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_deq_we),
      .i_wr_addr(queue_addr(i_deq.queue_id)),
      .i_wr_data(o_deq_wdata),
      .i_addr(queue_addr(i_deq.queue_id)),
      .i_data(i_dstate_raw),
      .o_data(dstate)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(DROP_W)
  ) u_fwd_drop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_drop_we),
      .i_wr_addr(queue_addr(i_enq.queue_id)),
      .i_wr_data(o_drop_wdata),
      .i_addr(queue_addr(i_enq.queue_id)),
      .i_data(i_drop_raw),
      .o_data(drop)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(GROUP_AW),
      .DATA_W(GENQ_W)
  ) u_fwd_genq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_genq_we),
      .i_wr_addr(group_addr(i_enq.group)),
      .i_wr_data(o_genq_wdata),
      .i_addr(group_addr(i_enq.group)),
      .i_data(i_genq_raw),
      .o_data(genq)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(GROUP_AW),
      .DATA_W(COUNT_W)
  ) u_fwd_gdeq_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_gdeq_we),
      .i_wr_addr(group_addr(i_deq.group)),
      .i_wr_data(o_gdeq_wdata),
      .i_addr(group_addr(i_enq.group)),
      .i_data(i_gdeq_raw),
      .o_data(gdeq)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(GROUP_AW),
      .DATA_W(COUNT_W)
  ) u_fwd_gdeq_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(i_advance),
      .i_wr_en(o_gdeq_we),
      .i_wr_addr(group_addr(i_deq.group)),
      .i_wr_data(o_gdeq_wdata),
      .i_addr(group_addr(i_deq.group)),
      .i_data(i_dgdeq_raw),
      .o_data(dgdeq)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fwd_head
    stm_bufmgr_fwd #(
        .ADDR_W(QUEUE_AW),
        .DATA_W(DESC_IDX_W)
    ) u_fwd (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_advance(i_advance),
        .i_wr_en(i_head_we[lane]),
        .i_wr_addr(queue_addr(i_head_queue)),
        .i_wr_data(i_head_data),
        .i_addr(queue_addr(i_deq.queue_id)),
        .i_data(i_head_raw[lane]),
        .o_data(head[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Dequeue
  // ---------------------------------------------------------------------------

  logic       [COUNT_W-1:0] deq_len;
  logic                     deq_found;
  logic                     flush_take;
  logic                     restore_take;
  logic       [ LANE_W-1:0] deq_lane;
  stm_entry_t               deq_entry;
  logic                     deq_chase;
  logic                     deq_above;

  always_comb begin
    deq_len = dfirst.count - dstate.count;
    deq_found = i_deq.valid && !i_deq.move && !i_deq.flush && !i_deq.restore && i_deq.in_range
        && (deq_len != '0) && !i_deq_quarantined;
    deq_lane = dstate.count[LANE_W-1:0];
    deq_entry = dstate.linked[deq_lane] ? head[deq_lane] : dfirst.first[deq_lane];

    // The next element of this lane is element count + LANES of the queue
    deq_chase = deq_found && (deq_len > COUNT_W'(LANES));
    deq_above = deq_found && (deq_len > dqcfg.reserved);

    o_deq_we = deq_found;
    o_deq_wdata = dstate;
    o_deq_wdata.count = dstate.count + 1'b1;
    o_deq_wdata.linked[deq_lane] = deq_chase;

    // A flush takes the whole queue: the dequeue count jumps to the enqueue
    // count and every lane starts afresh
    if (flush_take) begin
      o_deq_we = 1'b1;
      o_deq_wdata.count = dfirst.count;
      o_deq_wdata.linked = '0;
    end

    // Entries the flush could not free count in the queue's length again,
    // which only a quarantined queue has
    if (restore_take) begin
      o_deq_we = 1'b1;
      o_deq_wdata.count = dstate.count - i_flush_kept;
    end
  end

  // Hand the flush the lane heads as the dequeue would find them
  always_comb begin
    flush_take = i_deq.valid && i_deq.flush && i_deq.in_range;
    restore_take = i_deq.valid && i_deq.restore && i_deq.in_range;
    o_flush_take = flush_take;
    o_restore_take = restore_take;
    o_flush_snap.count = dstate.count;
    o_flush_snap.len = deq_len;
    for (int lane = 0; lane < LANES; lane++) begin
      o_flush_snap.head[lane] = dstate.linked[lane] ? head[lane] : dfirst.first[lane];
    end
  end

  always_comb begin
    o_read = '0;
    o_read.valid = i_deq.valid && !i_deq.move && !i_deq.flush && !i_deq.restore;
    o_read.found = deq_found;
    o_read.chase = deq_chase;
    o_read.queue_id = i_deq.queue_id;
    o_read.port = i_deq.port;
    o_read.lane = deq_lane;
    o_read.entry = deq_entry;
  end

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  logic      [COUNT_W-1:0] shared_r;
  logic                    deq_above_r;
  logic                    deq_above_nxt;
  logic                    shared_full;
  logic      [COUNT_W-1:0] enq_len;
  logic      [COUNT_W-1:0] occupancy;
  logic      [ LANE_W-1:0] enq_lane;
  logic                    deq_same;
  logic                    lane_linked;
  logic                    admit;
  logic                    accept;
  logic                    drop_evt;
  stm_drop_e               drop_reason;
  logic                    shared_inc;

  always_comb begin
    enq_len = first.count - dseen.count;
    occupancy = genq.count - gdeq;
    enq_lane = first.count[LANE_W-1:0];
    deq_same = deq_found && i_enq.valid && i_enq.in_range &&
        (queue_addr(i_deq.queue_id) == queue_addr(i_enq.queue_id));

    // The dequeue of a cycle is ordered before its enqueue, so the lane's
    // last element may leave in the cycle that the new one arrives
    lane_linked = (enq_len >= COUNT_W'(LANES)) && !(deq_same && (enq_len == COUNT_W'(LANES)));

    // Take out the shared element of the last cycle's dequeue
    shared_full = deq_above_r ? (shared_r > i_shared_max) : (shared_r >= i_shared_max);

    // Check admission in the order of the rules
    admit = i_enq.valid && !i_enq.cfg;
    drop_reason = DROP_ERROR;
    accept = 1'b0;
    if (!i_enq.in_range || !len_ok(i_enq.desc.len) || !qcfg.enable) begin
      drop_reason = DROP_ERROR;
    end else if (i_enq_quarantined) begin
      drop_reason = DROP_QUARANTINE;
    end else if (i_flush_active && (i_enq.queue_id == i_flush_queue)) begin
      drop_reason = DROP_FLUSH;
    end else if (i_free_count == '0) begin
      drop_reason = DROP_POOL;
    end else if (enq_len >= qcfg.max) begin
      drop_reason = DROP_QUEUE;
    end else if (occupancy >= genq.max) begin
      drop_reason = DROP_GROUP;
    end else if ((enq_len >= qcfg.reserved) && shared_full) begin
      drop_reason = DROP_SHARED;
    end else begin
      accept = admit;
    end
    drop_evt = admit && !accept;

    // Count the new element as shared from the length before this cycle's
    // dequeue. A dequeue of the same queue makes up for it a cycle later.
    shared_inc = accept && (enq_len >= qcfg.reserved);

    // The free count includes entries still moving into the prefetch buffer
    o_pool_wait = admit && !i_free_avail && (i_free_count != '0);
  end

  assign o_accept = accept;

  // Link behind the lane tail, or start the lane
  always_comb begin
    o_enq_we = accept;
    o_tail_wdata = tail;
    o_tail_wdata.tail[enq_lane] = i_free_entry;
    o_first_wdata = first;
    o_first_wdata.count = first.count + 1'b1;
    if (!lane_linked) begin
      o_first_wdata.first[enq_lane] = i_free_entry;
    end
    o_link_we   = accept && lane_linked;
    o_link_addr = tail.tail[enq_lane];
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------

  logic                       cfg_op;
  logic                       cfg_error;
  logic         [       63:0] cfg_rdata;
  logic         [COUNT_W-1:0] len_after;
  stm_bm_qcfg_t               cfg_new;
  logic                       queue_request;
  logic                       queue_write;
  logic                       regroup_refused;
  logic                       regroup;
  logic                       reserve_write;
  logic         [COUNT_W-1:0] shared_gain;
  logic         [COUNT_W-1:0] shared_loss;

  always_comb begin
    cfg_op = i_enq.valid && i_enq.cfg;
    len_after = enq_len - COUNT_W'(deq_same);

    cfg_new.enable = i_enq.data[0];
    cfg_new.group = i_enq.data[15:8];
    cfg_new.max = i_enq.data[32:16];
    cfg_new.reserved = i_enq.data[56:40];

    // A QUEUE write brings its old group along in the dequeue slot, so no
    // dequeue meets it, and it reads the counts of its new group
    queue_request = cfg_op && i_enq.in_range && (i_enq.table_id == TBL_QUEUE) && i_enq.write
        && (int'(cfg_new.group) < GROUPS);

    // Refuse a group change while the scheduler walks, which would hold its event past the
    // table access time-out
    regroup_refused = queue_request && (cfg_new.group != qcfg.group) && i_walk_running;
    queue_write = queue_request && !regroup_refused;
    regroup = queue_write && (cfg_new.group != qcfg.group);

    cfg_error = !i_enq.in_range;
    cfg_rdata = '0;
    o_qcfg_we = 1'b0;
    o_qcfg_wdata = cfg_new;
    o_drop_we = drop_evt && i_enq.in_range;
    o_drop_wdata = drop + 1'b1;
    o_genq_we = accept;
    o_genq_wdata = genq;
    o_genq_wdata.count = genq.count + 1'b1;

    if (cfg_op && i_enq.in_range) begin
      unique case (i_enq.table_id)
        TBL_QUEUE: begin
          if (i_enq.write) begin
            if (int'(cfg_new.group) >= GROUPS || regroup_refused) begin
              cfg_error = 1'b1;
            end else begin
              o_qcfg_we = 1'b1;
            end
          end else begin
            cfg_rdata[0] = qcfg.enable;
            cfg_rdata[15:8] = qcfg.group;
            cfg_rdata[32:16] = qcfg.max;
            cfg_rdata[56:40] = qcfg.reserved;
          end
        end
        TBL_QUEUE_STAT: begin
          cfg_error = i_enq.write;
          cfg_rdata[COUNT_W-1:0] = len_after;
          cfg_rdata[COUNT_W] = i_enq_quarantined;
          cfg_rdata[COUNT_W+1] = i_flush_active && (i_enq.queue_id == i_flush_queue);
        end
        TBL_QUEUE_DROP: begin
          if (i_enq.write) begin
            o_drop_we = 1'b1;
            o_drop_wdata = i_enq.data[DROP_W-1:0];
          end else begin
            cfg_rdata[DROP_W-1:0] = drop;
          end
        end
        default: begin
          if (i_enq.write) begin
            o_genq_we = 1'b1;
            o_genq_wdata.max = i_enq.data[COUNT_W-1:0];
            o_genq_wdata.count = genq.count;
          end else begin
            cfg_rdata[COUNT_W-1:0] = genq.max;
            cfg_rdata[32+:COUNT_W] = occupancy - COUNT_W'(deq_found && (i_deq.group == i_enq.group));
          end
        end
      endcase
    end

    // Move the queue's length from the old group to the new one in the cycle
    // that switches the map. The old group counts it as dequeued.
    if (regroup) begin
      o_genq_we = 1'b1;
      o_genq_wdata.count = genq.count + enq_len;
    end
    o_gdeq_we = deq_found || regroup || flush_take || restore_take;
    if (regroup) begin
      o_gdeq_wdata = dgdeq + enq_len;
    end else if (flush_take) begin
      o_gdeq_wdata = dgdeq + deq_len;
    end else if (restore_take) begin
      o_gdeq_wdata = dgdeq - i_flush_kept;
    end else begin
      o_gdeq_wdata = dgdeq + COUNT_W'(1);
    end
  end

  // Move the shared count by a change of the reserved share, or take out a
  // flushed queue's part of it
  always_comb begin
    reserve_write = queue_write || flush_take || restore_take;
    if (flush_take) begin
      shared_gain = '0;
      shared_loss = above(deq_len, dqcfg.reserved);
    end else if (restore_take) begin
      shared_gain = above(deq_len + i_flush_kept, dqcfg.reserved);
      shared_loss = above(deq_len, dqcfg.reserved);
    end else begin
      shared_gain = queue_write ? above(enq_len, cfg_new.reserved) : '0;
      shared_loss = queue_write ? above(enq_len, qcfg.reserved) : '0;
    end
  end

  // Find the dequeue's shared element. With an enqueue of the same queue it
  // also takes back what the enqueue counted from the longer length.
  always_comb begin
    if (deq_same && accept) begin
      deq_above_nxt = enq_len >= qcfg.reserved;
    end else begin
      deq_above_nxt = deq_above;
    end
  end

  // ---------------------------------------------------------------------------
  // Shared occupancy, counters and outputs
  // ---------------------------------------------------------------------------

  logic                          reserve_pending_r;
  logic [     COUNT_W-1:0]       shared_gain_r;
  logic [     COUNT_W-1:0]       shared_loss_r;
  logic [     COUNT_W-1:0]       queued_r;
  logic [            31:0]       accepted_r;
  logic [DROP_REASONS-1:0][31:0] drops_r;
  logic                          count_accept_r;
  logic [DROP_REASONS-1:0]       count_drop_r;
  logic                          regroup_valid_r;
  logic [$clog2(REGROUP_WAIT):0] regroup_wait_r;
  logic [     COUNT_W-1:0]       shared_kept;
  logic [     COUNT_W-1:0]       shared_if_inc;
  logic [     COUNT_W-1:0]       queued;
  logic [     COUNT_W-1:0]       queued_nxt;

  // Add the registered changes of the shared count ahead of the admission's
  // element, which only selects
  assign shared_kept = shared_r - COUNT_W'(deq_above_r) + shared_gain_r - shared_loss_r;
  assign shared_if_inc = shared_kept + COUNT_W'(1);

  // Keep the queued count without the last cycle's accept, which is added
  // back at the output, so the admission's decision ends at one register
  assign queued = queued_r + COUNT_W'(count_accept_r);

  always_comb begin
    queued_nxt = queued;
    if (i_advance) begin
      queued_nxt = queued - COUNT_W'(deq_found) - (flush_take ? deq_len : '0)
                 + (restore_take ? i_flush_kept : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shared_r <= '0;
      deq_above_r <= 1'b0;
      reserve_pending_r <= 1'b0;
      shared_gain_r <= '0;
      shared_loss_r <= '0;
      queued_r <= '0;
      accepted_r <= '0;
      drops_r <= '0;
      count_accept_r <= 1'b0;
      count_drop_r <= '0;
    end else begin
      // Apply the dequeue's shared element and a reserve write's change one
      // cycle late, because both come at the end of long subtractions.
      // Admission forwards the dequeue's element and waits out the change.
      deq_above_r <= i_advance && deq_above_nxt;
      reserve_pending_r <= i_advance && reserve_write;
      shared_gain_r <= (i_advance && reserve_write) ? shared_gain : '0;
      shared_loss_r <= (i_advance && reserve_write) ? shared_loss : '0;
      shared_r <= (i_advance && shared_inc) ? shared_if_inc : shared_kept;

      queued_r <= queued_nxt;

      // Count a cycle after M, to keep the adders off the admission's path
      count_accept_r <= i_advance && accept;
      for (int reason = 0; reason < DROP_REASONS; reason++) begin
        count_drop_r[reason] <= i_advance && drop_evt && (int'(drop_reason) == reason);
      end
      accepted_r <= accepted_r + 32'(count_accept_r);
      for (int reason = 0; reason < DROP_REASONS; reason++) begin
        drops_r[reason] <= drops_r[reason] + 32'(count_drop_r[reason]);
      end

      // Empty the occupancy on a restart and keep counting
      if (i_restart) begin
        shared_r <= '0;
        deq_above_r <= 1'b0;
        reserve_pending_r <= 1'b0;
        shared_gain_r <= '0;
        shared_loss_r <= '0;
        queued_r <= '0;
      end
    end
  end

  assign o_accepted = accepted_r;
  assign o_deq_last = deq_found && (deq_len == COUNT_W'(1));
  assign o_drops = drops_r;
  assign o_queued = queued;

  // Hold the unit in the cycle after a reserve write, so that no admission sees
  // the shared count before the change is added, and while a regroup event
  // waits, so that no notice overtakes it
  assign o_hold = reserve_pending_r || regroup_valid_r;

  // Registered outputs, one pulse per operation. The ack of a QUEUE write that
  // changes the group waits until the scheduler takes the regroup event.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      o_notice_valid <= 1'b0;
      o_drop_evt <= 1'b0;
      o_cfg_rsp <= '0;
      regroup_valid_r <= 1'b0;
    end else begin
      o_notice_valid <= i_advance && accept;
      o_drop_evt <= i_advance && drop_evt;
      o_cfg_rsp.ack <= (i_advance && cfg_op && !regroup) || (regroup_valid_r && i_regroup_ready);
      o_cfg_rsp.error <= i_advance && cfg_op && cfg_error;
      o_cfg_rsp.data <= (i_advance && cfg_op && !cfg_error) ? cfg_rdata : '0;
      if (i_advance && regroup) begin
        regroup_valid_r <= 1'b1;
      end else if (i_regroup_ready) begin
        regroup_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_notice_queue <= i_enq.queue_id;
    o_notice_group <= i_enq.group;
    if (i_advance && regroup) begin
      o_regroup_queue <= i_enq.queue_id;
      o_regroup_group <= cfg_new.group;
    end
  end

  assign o_regroup_valid = regroup_valid_r;

  // Count the cycles that a group change waits for the scheduler
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      regroup_wait_r <= '0;
    end else if (regroup_valid_r && !i_regroup_ready) begin
      regroup_wait_r <= regroup_wait_r + 1'b1;
    end else begin
      regroup_wait_r <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // A linked lane head implies that the lane holds an element
  function automatic logic [COUNT_W-1:0] lane_offset(input logic [LANE_W-1:0] lane,
                                                     input logic [LANE_W-1:0] first_lane);
    logic [LANE_W-1:0] offset;
    offset = lane - first_lane;
    return COUNT_W'(offset);
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    linked_lane_not_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_deq.valid && i_deq.in_range && dstate.linked[lane]) |-> (deq_len > lane_offset(
        lane, dstate.count[LANE_W-1:0]
    )));
  end

  // Both pipelines see the same counts of a queue they meet on
  counts_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_same |-> ((first.count == dfirst.count) && (dseen.count == dstate.count)));

  // An entry is never handed out while it is queued
  no_pick_of_new_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (deq_found && accept) |-> (deq_entry != i_free_entry));

  // The group used for the reads is still the queue's group
  enq_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_enq.valid && !i_enq.cfg && i_enq.in_range) |-> (qcfg.group == i_enq.group));

  deq_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_deq.valid && i_deq.in_range) |-> (dqcfg.group == i_deq.group));

  // A QUEUE write meets its own old-group operation and reads its new group
  queue_write_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_write |-> (i_deq.valid && i_deq.move
                       && (queue_addr(
      i_deq.queue_id
  ) == queue_addr(
      i_enq.queue_id
  )) && (i_enq.group == cfg_new.group)));

  // Both copies of the configuration agree on a queue the pipelines meet on
  reserved_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_same |-> (qcfg.reserved == dqcfg.reserved));

  // The dequeue's shared element stays counted until it is applied
  shared_holds_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (deq_above_r && !reserve_pending_r) |-> (shared_r != '0));

  reserve_change_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_pending_r |-> !i_advance);

  // No notice is sent while a regroup event waits
  regroup_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) regroup_valid_r |-> !o_notice_valid);

  regroup_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_regroup_valid && !i_regroup_ready) |=> (o_regroup_valid && $stable(
      o_regroup_queue
  ) && $stable(
      o_regroup_group
  )));

  // The scheduler takes a group change within a few cycles once no walk runs, so the
  // acknowledge comes well inside the table access time-out
  regroup_taken_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(regroup_wait_r) < REGROUP_WAIT);

  queue_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queued) <= DESCRIPTORS);

  initial begin
    assert ((QUEUES & (QUEUES - 1)) == 0 && (GROUPS & (GROUPS - 1)) == 0
            && (DESCRIPTORS & (DESCRIPTORS - 1)) == 0 && GROUPS >= 2 && QUEUES >= GROUPS)
    else $fatal(1, "stm_bufmgr_meet needs power-of-two sizes with QUEUES >= GROUPS >= 2");
  end

endmodule
