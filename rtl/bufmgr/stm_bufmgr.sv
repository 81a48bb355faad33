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
    output logic                       o_init_done,
    // Enqueue
    input  logic                       i_enq_valid,
    input  stm_desc_t                  i_enq_desc,
    output logic                       o_enq_ready,
    output logic                       o_notice_valid,
    output logic         [QUEUE_W-1:0] o_notice_queue,
    output logic         [GROUP_W-1:0] o_notice_group,
    // Picks and their outcome
    input  logic                       i_pick_valid,
    input  logic         [QUEUE_W-1:0] i_pick_queue,
    input  logic         [ PORT_W-1:0] i_pick_port,
    output logic                       o_pick_ready,
    output logic                       o_result_valid,
    output logic         [QUEUE_W-1:0] o_result_queue,
    output logic         [  LEN_W-1:0] o_result_len,
    output logic                       o_result_empty,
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
    output stm_ecc_evt_t               o_ecc_link1
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int GROUP_AW = $clog2(GROUPS);
  localparam int ENTRY_AW = $clog2(DESCRIPTORS);
  localparam int GROUP_SHIFT = $clog2(QUEUES / GROUPS);
  localparam int ENQ_FIFO_DEPTH = 2;
  localparam int PICK_FIFO_DEPTH = 2 * PICK_SKID;
  localparam int PICK_W = QUEUE_W + PORT_W;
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

  assign sweep_group = int'(sweep_r) < GROUPS;
  assign sweep_write = !init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      sweep_r <= '0;
    end else if (!init_done_r && sweep_ready) begin
      sweep_r <= sweep_r + 1'b1;
      if (int'(sweep_r) == QUEUES - 1) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Input buffers
  // ---------------------------------------------------------------------------

  logic                                     stall;
  logic                                     advance;
  stm_desc_t                                enq_head;
  logic                                     enq_empty;
  logic                                     enq_full;
  logic                                     enq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ $clog2(ENQ_FIFO_DEPTH):0] enq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [               PICK_W-1:0] pick_head;
  logic                                     pick_empty;
  logic                                     pick_full;
  logic                                     pick_pop;
  logic         [$clog2(PICK_FIFO_DEPTH):0] pick_count;
  stm_cfg_req_t                             cfg_pending_r;
  logic                                     cfg_ours;
  logic                                     cfg_take;

  assign advance = !stall;
  assign o_enq_ready = init_done_r && !enq_full;
  assign o_pick_ready = init_done_r && (int'(pick_count) < PICK_FIFO_DEPTH - PICK_SKID);

  stm_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(ENQ_FIFO_DEPTH)
  ) u_enq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_enq_valid && o_enq_ready),
      .i_data (i_enq_desc),
      .i_pop  (enq_pop),
      .o_data (enq_head),
      .o_empty(enq_empty),
      .o_full (enq_full),
      .o_count(enq_count)
  );

  // Picks are always taken, PICK_SKID of them after ready falls
  stm_fifo #(
      .WIDTH(PICK_W),
      .DEPTH(PICK_FIFO_DEPTH)
  ) u_pick_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pick_valid),
      .i_data ({i_pick_queue, i_pick_port}),
      .i_pop  (pick_pop),
      .o_data (pick_head),
      .o_empty(pick_empty),
      .o_full (pick_full),
      .o_count(pick_count)
  );

  // Hold one table request of our own until the enqueue pipeline takes it
  always_comb begin
    unique case (i_cfg_req.table_id)
      TBL_QUEUE, TBL_QUEUE_STAT, TBL_QUEUE_DROP, TBL_GROUP_ADM: cfg_ours = i_cfg_req.valid;
      default: cfg_ours = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_pending_r <= '0;
    end else if (cfg_ours) begin
      cfg_pending_r <= i_cfg_req;
    end else if (cfg_take) begin
      cfg_pending_r.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage A: select the operations, read the queue configuration
  // ---------------------------------------------------------------------------

  stm_bm_enq_op_t a_enq;
  stm_bm_deq_op_t a_deq;

  always_comb begin
    a_enq = '0;
    a_enq.valid = init_done_r && (cfg_pending_r.valid || !enq_empty);
    if (cfg_pending_r.valid) begin
      a_enq.cfg = 1'b1;
      a_enq.write = cfg_pending_r.write;
      a_enq.table_id = cfg_pending_r.table_id;
      a_enq.index = cfg_pending_r.index;
      a_enq.data = cfg_pending_r.data;
      a_enq.queue_id = cfg_pending_r.index[QUEUE_W-1:0];
      if (cfg_pending_r.table_id == TBL_GROUP_ADM) begin
        a_enq.in_range = int'(cfg_pending_r.index) < GROUPS;
      end else begin
        a_enq.in_range = int'(cfg_pending_r.index) < QUEUES;
      end
    end else begin
      a_enq.desc = enq_head;
      a_enq.queue_id = enq_head.queue;
      a_enq.in_range = int'(enq_head.queue) < QUEUES;
    end
  end

  always_comb begin
    a_deq = '0;
    a_deq.valid = init_done_r && !pick_empty;
    {a_deq.queue_id, a_deq.port} = pick_head;
    a_deq.in_range = int'(a_deq.queue_id) < QUEUES;
  end

  assign enq_pop  = advance && a_enq.valid && !a_enq.cfg;
  assign cfg_take = advance && a_enq.valid && a_enq.cfg;
  assign pick_pop = advance && a_deq.valid;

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
  stm_bm_read_op_t r1_r;
  stm_bm_read_op_t r1_nxt;
  stm_bm_read_op_t r2_r;
  stm_entry_t r2_next_r;
  stm_desc_t r2_desc_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // RAM words on their way to the meeting stage
  stm_bm_qcfg_t b_qcfg;
  stm_bm_qcfg_t b_dqcfg;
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
  stm_entry_t m_head_raw_r[LANES];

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
  logic [DESC_CODE_W-1:0] desc_rd;
  logic [LINK_CODE_W-1:0] link0_rd;
  // Copy 1 is read by the later flush and scrub
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LINK_CODE_W-1:0] link1_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_qcfg = qcfg_e_rd;
  assign b_dqcfg = qcfg_d_rd;
  assign b_enq_group = (b_enq_r.cfg && (b_enq_r.table_id == TBL_GROUP_ADM))
                     ? b_enq_r.index[GROUP_W-1:0] : b_qcfg.group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_enq_r <= '0;
      c_enq_r <= '0;
      m_enq_r <= '0;
      b_deq_r <= '0;
      c_deq_r <= '0;
      m_deq_r <= '0;
      r1_r <= '0;
      r2_r <= '0;
    end else if (advance) begin
      b_enq_r <= a_enq;
      c_enq_r <= b_enq_r;
      c_enq_r.group <= b_enq_group;
      m_enq_r <= c_enq_r;
      b_deq_r <= a_deq;
      c_deq_r <= b_deq_r;
      c_deq_r.group <= b_dqcfg.group;
      m_deq_r <= c_deq_r;
      r1_r <= r1_nxt;
      r2_r <= r1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      c_qcfg_r <= b_qcfg;
      c_dqcfg_r <= b_dqcfg;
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
    deq_group_rd_addr = group_addr(b_dqcfg.group);
  end

  // ---------------------------------------------------------------------------
  // Stage M: forwarding of the writes not yet seen by the reads
  // ---------------------------------------------------------------------------

  // Committed writes of the datapath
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
  logic [COUNT_W-1:0] gdeq_wdata;
  logic [LANES-1:0] head_we;

  // Each pipeline uses part of its copy of a word
  /* verilator lint_off UNUSEDSIGNAL */
  stm_bm_qcfg_t qcfg;
  stm_bm_qcfg_t dqcfg;
  stm_bm_tail_t tail;
  stm_bm_first_t first;
  stm_bm_first_t dfirst;
  stm_bm_deq_t dseen;
  /* verilator lint_on UNUSEDSIGNAL */
  stm_bm_deq_t dstate;
  logic [DROP_W-1:0] drop;
  stm_bm_genq_t genq;
  logic [COUNT_W-1:0] gdeq;
  logic [COUNT_W-1:0] dgdeq;
  stm_entry_t head[LANES];

  // The configuration is read one stage earlier and needs one more write
  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(QCFG_W),
      .DEPTH (3)
  ) u_fwd_qcfg_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(qcfg_we),
      .i_wr_addr(queue_addr(m_enq_r.queue_id)),
      .i_wr_data(qcfg_wdata),
      .i_addr(queue_addr(m_enq_r.queue_id)),
      .i_data(m_qcfg_raw_r),
      .o_data(qcfg)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(QCFG_W),
      .DEPTH (3)
  ) u_fwd_qcfg_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(qcfg_we),
      .i_wr_addr(queue_addr(m_enq_r.queue_id)),
      .i_wr_data(qcfg_wdata),
      .i_addr(queue_addr(m_deq_r.queue_id)),
      .i_data(m_dqcfg_raw_r),
      .o_data(dqcfg)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(TAIL_W)
  ) u_fwd_tail (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(enq_we),
      .i_wr_addr(queue_addr(m_enq_r.queue_id)),
      .i_wr_data(tail_wdata),
      .i_addr(queue_addr(m_enq_r.queue_id)),
      .i_data(m_tail_raw_r),
      .o_data(tail)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(FIRST_W)
  ) u_fwd_first_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(enq_we),
      .i_wr_addr(queue_addr(m_enq_r.queue_id)),
      .i_wr_data(first_wdata),
      .i_addr(queue_addr(m_enq_r.queue_id)),
      .i_data(m_first_raw_r),
      .o_data(first)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(FIRST_W)
  ) u_fwd_first_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(enq_we),
      .i_wr_addr(queue_addr(m_enq_r.queue_id)),
      .i_wr_data(first_wdata),
      .i_addr(queue_addr(m_deq_r.queue_id)),
      .i_data(m_dfirst_raw_r),
      .o_data(dfirst)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(DEQ_W)
  ) u_fwd_deq_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(deq_we),
      .i_wr_addr(queue_addr(m_deq_r.queue_id)),
      .i_wr_data(deq_wdata),
      .i_addr(queue_addr(m_enq_r.queue_id)),
      .i_data(m_deq_raw_r),
      .o_data(dseen)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(DEQ_W)
  ) u_fwd_deq_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(deq_we),
      .i_wr_addr(queue_addr(m_deq_r.queue_id)),
      .i_wr_data(deq_wdata),
      .i_addr(queue_addr(m_deq_r.queue_id)),
      .i_data(m_dstate_raw_r),
      .o_data(dstate)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(QUEUE_AW),
      .DATA_W(DROP_W)
  ) u_fwd_drop (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(drop_we),
      .i_wr_addr(queue_addr(m_enq_r.queue_id)),
      .i_wr_data(drop_wdata),
      .i_addr(queue_addr(m_enq_r.queue_id)),
      .i_data(m_drop_raw_r),
      .o_data(drop)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(GROUP_AW),
      .DATA_W(GENQ_W)
  ) u_fwd_genq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(genq_we),
      .i_wr_addr(group_addr(m_enq_r.group)),
      .i_wr_data(genq_wdata),
      .i_addr(group_addr(m_enq_r.group)),
      .i_data(m_genq_raw_r),
      .o_data(genq)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(GROUP_AW),
      .DATA_W(COUNT_W)
  ) u_fwd_gdeq_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(deq_we),
      .i_wr_addr(group_addr(m_deq_r.group)),
      .i_wr_data(gdeq_wdata),
      .i_addr(group_addr(m_enq_r.group)),
      .i_data(m_gdeq_raw_r),
      .o_data(gdeq)
  );

  stm_bufmgr_fwd #(
      .ADDR_W(GROUP_AW),
      .DATA_W(COUNT_W)
  ) u_fwd_gdeq_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_advance(advance),
      .i_wr_en(deq_we),
      .i_wr_addr(group_addr(m_deq_r.group)),
      .i_wr_data(gdeq_wdata),
      .i_addr(group_addr(m_deq_r.group)),
      .i_data(m_dgdeq_raw_r),
      .o_data(dgdeq)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fwd_head
    stm_bufmgr_fwd #(
        .ADDR_W(QUEUE_AW),
        .DATA_W(DESC_IDX_W)
    ) u_fwd (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_advance(advance),
        .i_wr_en(head_we[lane]),
        .i_wr_addr(queue_addr(r2_r.queue_id)),
        .i_wr_data(r2_next_r),
        .i_addr(queue_addr(m_deq_r.queue_id)),
        .i_data(m_head_raw_r[lane]),
        .o_data(head[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage M: dequeue
  // ---------------------------------------------------------------------------

  logic       [COUNT_W-1:0] deq_len;
  logic                     deq_found;
  logic       [ LANE_W-1:0] deq_lane;
  stm_entry_t               deq_entry;
  logic                     deq_chase;
  logic                     deq_above;

  always_comb begin
    deq_len = dfirst.count - dstate.count;
    deq_found = m_deq_r.valid && m_deq_r.in_range && (deq_len != '0);
    deq_lane = dstate.count[LANE_W-1:0];
    deq_entry = dstate.linked[deq_lane] ? head[deq_lane] : dfirst.first[deq_lane];

    // The next element of this lane is element count + LANES of the queue
    deq_chase = deq_found && (deq_len > COUNT_W'(LANES));
    deq_above = deq_found && (deq_len > dqcfg.reserved);

    deq_we = deq_found;
    deq_wdata = dstate;
    deq_wdata.count = dstate.count + 1'b1;
    deq_wdata.linked[deq_lane] = deq_chase;
    gdeq_wdata = dgdeq + 1'b1;
  end

  always_comb begin
    r1_nxt = '0;
    r1_nxt.valid = m_deq_r.valid;
    r1_nxt.found = deq_found;
    r1_nxt.chase = deq_chase;
    r1_nxt.queue_id = m_deq_r.queue_id;
    r1_nxt.port = m_deq_r.port;
    r1_nxt.lane = deq_lane;
    r1_nxt.entry = deq_entry;
  end

  // ---------------------------------------------------------------------------
  // Stage M: admission and table access
  // ---------------------------------------------------------------------------

  logic                       free_avail;
  stm_entry_t                 free_entry;
  logic         [COUNT_W-1:0] free_count;
  logic                       free_pop;
  logic                       free_push_ready;
  logic         [COUNT_W-1:0] shared_r;
  logic                       deq_above_r;
  logic                       deq_above_nxt;
  logic                       shared_full;
  logic                       reserve_write;
  logic                       reserve_pending_r;
  logic         [COUNT_W-1:0] shared_gain_r;
  logic         [COUNT_W-1:0] shared_loss_r;
  logic         [COUNT_W-1:0] queued_r;

  logic         [COUNT_W-1:0] enq_len;
  logic         [COUNT_W-1:0] occupancy;
  logic         [ LANE_W-1:0] enq_lane;
  logic                       deq_same;
  logic                       lane_linked;
  logic                       admit;
  logic                       accept;
  logic                       drop_evt;
  stm_drop_e                  drop_reason;
  logic                       shared_inc;
  logic                       link_we;
  stm_entry_t                 link_waddr;
  logic                       desc_we;

  logic                       cfg_op;
  logic                       cfg_error;
  logic         [       63:0] cfg_rdata;
  logic                       younger_same;
  logic         [COUNT_W-1:0] len_after;
  stm_bm_qcfg_t               cfg_new;
  logic         [COUNT_W-1:0] shared_gain;
  logic         [COUNT_W-1:0] shared_loss;

  always_comb begin
    enq_len = first.count - dseen.count;
    occupancy = genq.count - gdeq;
    enq_lane = first.count[LANE_W-1:0];
    deq_same = deq_found && m_enq_r.valid && m_enq_r.in_range &&
        (queue_addr(m_deq_r.queue_id) == queue_addr(m_enq_r.queue_id));

    // The dequeue of a cycle is ordered before its enqueue, so the lane's
    // last element may leave in the cycle that the new one arrives
    lane_linked = (enq_len >= COUNT_W'(LANES)) && !(deq_same && (enq_len == COUNT_W'(LANES)));

    // Take out the shared element of the last cycle's dequeue
    shared_full = deq_above_r ? (shared_r > i_gcfg.shared_max) : (shared_r >= i_gcfg.shared_max);

    // Check admission in the order of the rules
    admit = m_enq_r.valid && !m_enq_r.cfg;
    drop_reason = DROP_ERROR;
    accept = 1'b0;
    if (!m_enq_r.in_range || !len_ok(m_enq_r.desc.len) || !qcfg.enable) begin
      drop_reason = DROP_ERROR;
    end else if (free_count == '0) begin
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
    drop_evt   = admit && !accept;

    // Count the new element as shared from the length before this cycle's
    // dequeue. A dequeue of the same queue makes up for it a cycle later.
    shared_inc = accept && (enq_len >= qcfg.reserved);
  end

  assign free_pop = advance && accept;

  // Link behind the lane tail, or start the lane
  always_comb begin
    enq_we = accept;
    tail_wdata = tail;
    tail_wdata.tail[enq_lane] = free_entry;
    first_wdata = first;
    first_wdata.count = first.count + 1'b1;
    if (!lane_linked) begin
      first_wdata.first[enq_lane] = free_entry;
    end
    link_we = accept && lane_linked;
    link_waddr = tail.tail[enq_lane];
    desc_we = accept;
  end

  // Table access
  always_comb begin
    cfg_op = m_enq_r.valid && m_enq_r.cfg;
    len_after = enq_len - COUNT_W'(deq_same);
    younger_same = 1'b0;
    for (int stage = 0; stage < 3; stage++) begin
      logic               enq_valid;
      logic               deq_valid;
      logic [QUEUE_W-1:0] enq_queue;
      logic [QUEUE_W-1:0] deq_queue;
      unique case (stage)
        0: begin
          enq_valid = a_enq.valid;
          enq_queue = a_enq.queue_id;
          deq_valid = a_deq.valid;
          deq_queue = a_deq.queue_id;
        end
        1: begin
          enq_valid = b_enq_r.valid;
          enq_queue = b_enq_r.queue_id;
          deq_valid = b_deq_r.valid;
          deq_queue = b_deq_r.queue_id;
        end
        default: begin
          enq_valid = c_enq_r.valid;
          enq_queue = c_enq_r.queue_id;
          deq_valid = c_deq_r.valid;
          deq_queue = c_deq_r.queue_id;
        end
      endcase
      if ((enq_valid && (queue_addr(
              enq_queue
          ) == queue_addr(
              m_enq_r.queue_id
          ))) || (deq_valid && (queue_addr(
              deq_queue
          ) == queue_addr(
              m_enq_r.queue_id
          )))) begin
        younger_same = 1'b1;
      end
    end

    cfg_new.enable = m_enq_r.data[0];
    cfg_new.group = m_enq_r.data[15:8];
    cfg_new.max = m_enq_r.data[32:16];
    cfg_new.reserved = m_enq_r.data[56:40];

    cfg_error = !m_enq_r.in_range;
    cfg_rdata = '0;
    qcfg_we = 1'b0;
    qcfg_wdata = cfg_new;
    drop_we = drop_evt && m_enq_r.in_range;
    drop_wdata = drop + 1'b1;
    genq_we = accept;
    genq_wdata = genq;
    genq_wdata.count = genq.count + 1'b1;

    if (cfg_op && m_enq_r.in_range) begin
      unique case (m_enq_r.table_id)
        TBL_QUEUE: begin
          if (m_enq_r.write) begin
            // A new group needs an empty queue with nothing of it in flight
            if ((int'(cfg_new.group) >= GROUPS)
                || ((cfg_new.group != qcfg.group) && ((len_after != '0) || younger_same))) begin
              cfg_error = 1'b1;
            end else begin
              qcfg_we = 1'b1;
            end
          end else begin
            cfg_rdata[0] = qcfg.enable;
            cfg_rdata[15:8] = qcfg.group;
            cfg_rdata[32:16] = qcfg.max;
            cfg_rdata[56:40] = qcfg.reserved;
          end
        end
        TBL_QUEUE_STAT: begin
          cfg_error = m_enq_r.write;
          cfg_rdata[COUNT_W-1:0] = len_after;
        end
        TBL_QUEUE_DROP: begin
          if (m_enq_r.write) begin
            drop_we = 1'b1;
            drop_wdata = m_enq_r.data[DROP_W-1:0];
          end else begin
            cfg_rdata[DROP_W-1:0] = drop;
          end
        end
        default: begin
          if (m_enq_r.write) begin
            genq_we = 1'b1;
            genq_wdata.max = m_enq_r.data[COUNT_W-1:0];
            genq_wdata.count = genq.count;
          end else begin
            cfg_rdata[COUNT_W-1:0] = genq.max;
            cfg_rdata[32+:COUNT_W] = occupancy - COUNT_W'(deq_found && (m_deq_r.group == m_enq_r.group));
          end
        end
      endcase
    end
  end

  // Move the shared count by a change of the reserved share, taken from the
  // length before this cycle's dequeue. A group change needs an empty queue, so
  // it moves nothing.
  always_comb begin
    reserve_write = cfg_op && m_enq_r.in_range && (m_enq_r.table_id == TBL_QUEUE) && m_enq_r.write
        && (int'(cfg_new.group) < GROUPS) && (cfg_new.group == qcfg.group);
    shared_gain = reserve_write ? above(enq_len, cfg_new.reserved) : '0;
    shared_loss = reserve_write ? above(enq_len, qcfg.reserved) : '0;
  end

  // Find the dequeue's shared element. With an enqueue or a reserve write of the
  // same queue it also takes back what they counted from the longer length.
  always_comb begin
    if (deq_same && reserve_write) begin
      deq_above_nxt = enq_len > cfg_new.reserved;
    end else if (deq_same && accept) begin
      deq_above_nxt = enq_len >= qcfg.reserved;
    end else begin
      deq_above_nxt = deq_above;
    end
  end

  // ---------------------------------------------------------------------------
  // Stall: a write that the memory refuses, or a pool entry still on its way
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
  logic [LANES-1:0] head_ready;
  logic desc_ready;
  logic link0_ready;
  logic link1_ready;
  logic enq_blocked;
  logic cfg_blocked;
  logic deq_blocked;
  logic pool_wait;

  always_comb begin
    enq_blocked = m_enq_r.valid && !m_enq_r.cfg
                && !(tail_ready && first_e_ready && first_d_ready && genq_ready && drop_ready
                     && desc_ready && link0_ready && link1_ready);
    cfg_blocked = m_enq_r.valid && m_enq_r.cfg
                && !(qcfg_e_ready && qcfg_d_ready && drop_ready && genq_ready);
    deq_blocked = m_deq_r.valid && !(deq_e_ready && deq_d_ready && gdeq_e_ready && gdeq_d_ready);

    // The free count includes entries still moving into the prefetch buffer
    pool_wait = m_enq_r.valid && !m_enq_r.cfg && !free_avail && (free_count != '0);

    // The cycle after a reserve write waits, so that no admission sees the
    // shared count before the write's change has been added
    stall = enq_blocked || cfg_blocked || deq_blocked || pool_wait || !free_push_ready
          || reserve_pending_r
          || (r2_r.valid && r2_r.chase && !head_ready[r2_r.lane]);
  end

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  stm_bufmgr_free #(
      .DESCRIPTORS(DESCRIPTORS)
  ) u_free (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pop(free_pop),
      .o_pop_avail(free_avail),
      .o_pop_entry(free_entry),
      .i_push_req({1'b0, r1_r.valid && r1_r.found}),
      .i_push_entry({stm_entry_t'(0), r1_r.entry}),
      .i_push_commit(advance),
      .o_push_ready(free_push_ready),
      .o_free_count(free_count)
  );

  // ---------------------------------------------------------------------------
  // Memories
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

  assign sweep_ready = qcfg_e_ready && qcfg_d_ready && tail_ready && first_e_ready
                     && first_d_ready && deq_e_ready && deq_d_ready && drop_ready
                     && (!sweep_group || (genq_ready && gdeq_e_ready && gdeq_d_ready));

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(QCFG_W)
  ) u_qcfg_e (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(qcfg_e_rd_en),
      .i_rd_addr(qcfg_e_rd_addr),
      .o_rd_data(qcfg_e_rd),
      .i_wr_en(sweep_write || (advance && qcfg_we)),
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
      .i_wr_en(sweep_write || (advance && qcfg_we)),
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
      .i_wr_en(sweep_write || (advance && drop_we)),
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
      .i_rd_en(enq_rd_en),
      .i_rd_addr(enq_group_rd_addr),
      .o_rd_data(genq_rd),
      .i_wr_en((sweep_write && sweep_group) || (advance && genq_we)),
      .i_wr_addr(sweep_write ? group_addr_t'(sweep_r) : group_addr(m_enq_r.group)),
      .i_wr_data(sweep_write ? sweep_genq : genq_wdata),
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
      .i_wr_en((sweep_write && sweep_group) || (advance && deq_we)),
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
      .i_wr_en((sweep_write && sweep_group) || (advance && deq_we)),
      .i_wr_addr(sweep_write ? group_addr_t'(sweep_r) : group_addr(m_deq_r.group)),
      .i_wr_data(sweep_write ? '0 : gdeq_wdata),
      .o_wr_ready(gdeq_d_ready)
  );

  // Lane heads need no sweep, because a lane starts from its first entry
  for (genvar lane = 0; lane < LANES; lane++) begin : g_head
    assign head_we[lane] = advance && r2_r.valid && r2_r.chase && (r2_r.lane == LANE_W'(lane));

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
        .i_wr_addr(queue_addr(r2_r.queue_id)),
        .i_wr_data(r2_next_r),
        .o_wr_ready(head_ready[lane])
    );
  end

  // Descriptor and link memories
  logic       [DESC_CODE_W-1:0] desc_code;
  logic       [LINK_CODE_W-1:0] link_code;
  logic                         desc_rd_en;
  stm_entry_t                   desc_rd_addr;
  logic                         link_rd_en;

  stm_secded_enc #(
      .DATA_W(DESC_W)
  ) u_desc_enc (
      .i_data(m_enq_r.desc),
      .o_code(desc_code)
  );

  stm_secded_enc #(
      .DATA_W(DESC_IDX_W)
  ) u_link_enc (
      .i_data(free_entry),
      .o_code(link_code)
  );

  always_comb begin
    desc_rd_en   = advance && deq_found;
    desc_rd_addr = deq_entry;
    link_rd_en   = advance && deq_chase;
  end

  stm_ram_1r1w #(
      .DEPTH(DESCRIPTORS),
      .WIDTH(DESC_CODE_W)
  ) u_desc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(desc_rd_en),
      .i_rd_addr(ENTRY_AW'(desc_rd_addr)),
      .o_rd_data(desc_rd),
      .i_wr_en(advance && desc_we),
      .i_wr_addr(ENTRY_AW'(free_entry)),
      .i_wr_data(desc_code),
      .o_wr_ready(desc_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(DESCRIPTORS),
      .WIDTH(LINK_CODE_W)
  ) u_link0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(link_rd_en),
      .i_rd_addr(ENTRY_AW'(desc_rd_addr)),
      .o_rd_data(link0_rd),
      .i_wr_en(advance && link_we),
      .i_wr_addr(ENTRY_AW'(link_waddr)),
      .i_wr_data(link_code),
      .o_wr_ready(link0_ready)
  );

  // Copy 1 is written with copy 0 and read by the later flush and scrub
  stm_ram_1r1w #(
      .DEPTH(DESCRIPTORS),
      .WIDTH(LINK_CODE_W)
  ) u_link1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(1'b0),
      .i_rd_addr('0),
      .o_rd_data(link1_rd),
      .i_wr_en(advance && link_we),
      .i_wr_addr(ENTRY_AW'(link_waddr)),
      .i_wr_data(link_code),
      .o_wr_ready(link1_ready)
  );

  // ---------------------------------------------------------------------------
  // Stage R1: correct the words read at the meeting stage
  // ---------------------------------------------------------------------------

  stm_desc_t  desc_data;
  logic       desc_single;
  logic       desc_double;
  stm_entry_t link_data;
  logic       link_single;
  logic       link_double;
  logic       r1_read_desc;
  logic       r1_read_link;

  stm_secded_dec #(
      .DATA_W(DESC_W)
  ) u_desc_dec (
      .i_code  (desc_rd),
      .o_data  (desc_data),
      .o_single(desc_single),
      .o_double(desc_double)
  );

  stm_secded_dec #(
      .DATA_W(DESC_IDX_W)
  ) u_link_dec (
      .i_code  (link0_rd),
      .o_data  (link_data),
      .o_single(link_single),
      .o_double(link_double)
  );

  assign r1_read_desc = advance && r1_r.valid && r1_r.found;
  assign r1_read_link = advance && r1_r.valid && r1_r.chase;

  always_ff @(posedge i_clk) begin
    if (advance) begin
      r2_next_r <= link_data;
      r2_desc_r <= r1_r.found ? desc_data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters, occupancy and outputs
  // ---------------------------------------------------------------------------

  logic [31:0] accepted_r;
  logic [31:0] dequeued_r;
  logic [DROP_REASONS-1:0][31:0] drops_r;
  logic [31:0] ecc_single_r;
  logic [31:0] ecc_double_r;
  logic [1:0] single_count;
  logic [1:0] double_count;
  logic [1:0] single_count_r;
  logic [1:0] double_count_r;

  assign single_count = 2'(r1_read_desc && desc_single) + 2'(r1_read_link && link_single);
  assign double_count = 2'(r1_read_desc && desc_double) + 2'(r1_read_link && link_double);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r <= '0;
      dequeued_r <= '0;
      drops_r <= '0;
      ecc_single_r <= '0;
      ecc_double_r <= '0;
      single_count_r <= '0;
      double_count_r <= '0;
      shared_r <= '0;
      deq_above_r <= 1'b0;
      reserve_pending_r <= 1'b0;
      shared_gain_r <= '0;
      shared_loss_r <= '0;
      queued_r <= '0;
    end else begin
      // Apply the dequeue's shared element and a reserve write's change one
      // cycle late, because both come at the end of long subtractions.
      // Admission forwards the dequeue's element and waits out the change.
      deq_above_r <= advance && deq_above_nxt;
      reserve_pending_r <= advance && reserve_write;
      shared_gain_r <= (advance && reserve_write) ? shared_gain : '0;
      shared_loss_r <= (advance && reserve_write) ? shared_loss : '0;
      shared_r <= shared_r - COUNT_W'(deq_above_r) + shared_gain_r - shared_loss_r
                + COUNT_W'(advance && shared_inc);

      if (advance) begin
        accepted_r <= accepted_r + 32'(accept);
        dequeued_r <= dequeued_r + 32'(deq_found);
        for (int reason = 0; reason < DROP_REASONS; reason++) begin
          if (drop_evt && (int'(drop_reason) == reason)) begin
            drops_r[reason] <= drops_r[reason] + 1'b1;
          end
        end
        queued_r <= queued_r + COUNT_W'(accept) - COUNT_W'(deq_found);
      end

      // Count ECC events a cycle after the decoder, to keep the add off its path
      single_count_r <= single_count;
      double_count_r <= double_count;
      ecc_single_r   <= ecc_single_r + 32'(single_count_r);
      ecc_double_r   <= ecc_double_r + 32'(double_count_r);
    end
  end

  always_comb begin
    o_cnt = '0;
    o_cnt.accepted = accepted_r;
    o_cnt.dequeued = dequeued_r;
    o_cnt.drops = drops_r;
    o_cnt.free_count = free_count;
    o_cnt.ecc_single = ecc_single_r;
    o_cnt.ecc_double = ecc_double_r;
  end

  // Registered outputs, one pulse per operation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_notice_valid <= 1'b0;
      o_drop_evt <= 1'b0;
      o_result_valid <= 1'b0;
      o_deq_valid <= 1'b0;
      o_cfg_rsp <= '0;
      o_ecc_desc <= '0;
      o_ecc_link0 <= '0;
    end else begin
      o_notice_valid <= advance && accept;
      o_drop_evt <= advance && drop_evt;
      o_result_valid <= advance && r2_r.valid;
      o_deq_valid <= advance && r2_r.valid;
      o_cfg_rsp.ack <= advance && cfg_op;
      o_cfg_rsp.error <= advance && cfg_op && cfg_error;
      o_cfg_rsp.data <= (advance && cfg_op && !cfg_error) ? cfg_rdata : '0;
      o_ecc_desc.single <= r1_read_desc && desc_single;
      o_ecc_desc.double <= r1_read_desc && desc_double;
      o_ecc_desc.addr <= r1_read_desc ? r1_r.entry : '0;
      o_ecc_link0.single <= r1_read_link && link_single;
      o_ecc_link0.double <= r1_read_link && link_double;
      o_ecc_link0.addr <= r1_read_link ? r1_r.entry : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_notice_queue <= m_enq_r.queue_id;
    o_notice_group <= m_enq_r.group;
    o_result_queue <= r2_r.queue_id;
    o_result_len <= r2_desc_r.len;
    o_result_empty <= !r2_r.found;
    o_deq_port <= r2_r.port;
    o_deq_desc <= r2_desc_r;
    o_deq_empty <= !r2_r.found;
  end

  assign o_ecc_link1 = '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  logic [COUNT_W:0] in_flight;
  assign in_flight = (COUNT_W + 1)'(r1_r.valid && r1_r.found);

  // Every entry is free, queued or on its way back to the free list
  conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_count) + int'(queued_r) + int'(in_flight) == DESCRIPTORS);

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
        (m_deq_r.valid && m_deq_r.in_range && dstate.linked[lane])
        |-> (deq_len > lane_offset(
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
      (deq_found && free_pop) |-> (deq_entry != free_entry));

  // The group used for the reads is still the queue's group
  enq_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_enq_r.valid && !m_enq_r.cfg && m_enq_r.in_range) |-> (qcfg.group == m_enq_r.group));

  deq_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (m_deq_r.valid && m_deq_r.in_range) |-> (dqcfg.group == m_deq_r.group));

  // Both copies of the configuration agree on a queue the pipelines meet on
  reserved_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_same |-> (qcfg.reserved == dqcfg.reserved));

  // The dequeue's shared element stays counted until it is applied
  shared_holds_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (deq_above_r && !reserve_pending_r) |-> (shared_r != '0));

  reserve_change_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_pending_r |-> !advance);

  queue_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queued_r) <= DESCRIPTORS);

  // Handshakes
  enq_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_enq_valid && !o_enq_ready) |=> (i_enq_valid && $stable(
      i_enq_desc
  )));

  enq_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_ready |-> init_done_r);

  pick_within_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> !pick_full);

  one_table_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_ours |-> !cfg_pending_r.valid);

  outputs_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid == o_deq_valid);

  no_write_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |-> !free_pop);

  initial begin
    assert ((QUEUES & (QUEUES - 1)) == 0 && (GROUPS & (GROUPS - 1)) == 0
            && (DESCRIPTORS & (DESCRIPTORS - 1)) == 0 && GROUPS >= 2 && QUEUES >= GROUPS)
    else $fatal(1, "stm_bufmgr needs power-of-two sizes with QUEUES >= GROUPS >= 2");
  end

endmodule
