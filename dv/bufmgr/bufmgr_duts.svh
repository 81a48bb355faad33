// Buffer manager at both sizes

  // Outputs of one size
  typedef struct packed {
    logic               init_done;
    logic               enq_ready;
    logic               notice_valid;
    logic [QUEUE_W-1:0] notice_queue;
    logic [GROUP_W-1:0] notice_group;
    logic               regroup_valid;
    logic [QUEUE_W-1:0] regroup_queue;
    logic [GROUP_W-1:0] regroup_group;
    logic               pick_ready;
    logic               result_valid;
    logic [QUEUE_W-1:0] result_queue;
    logic [LEN_W-1:0]   result_len;
    logic               result_empty;
    logic               deq_valid;
    logic [PORT_W-1:0]  deq_port;
    stm_desc_t          deq_desc;
    logic               deq_empty;
    stm_cfg_rsp_t       cfg_rsp;
    stm_buf_cnt_t       cnt;
    logic               drop_evt;
    stm_ecc_evt_t       ecc_desc;
    stm_ecc_evt_t       ecc_link0;
    stm_ecc_evt_t       ecc_link1;
    logic               scrub_fixed;
  } dut_out_t;

  localparam int SIZES = 2;

  dut_out_t size_out[SIZES];
  dut_out_t dut;
  logic [SIZES-1:0] size_clk;

  assign size_clk = {clk_full, clk_small};
  assign dut = size_out[int'(full)];

  // Small instance at index 0, full size at index 1, each on its own gated clock
  for (genvar size = 0; size < SIZES; size++) begin : g_size
    localparam int SIZE_QUEUES = (size == 0) ? SMALL_QUEUES : FULL_QUEUES;
    localparam int SIZE_GROUPS = (size == 0) ? SMALL_GROUPS : FULL_GROUPS;
    localparam int SIZE_DESCRIPTORS = (size == 0) ? SMALL_DESCRIPTORS : FULL_DESCRIPTORS;

    stm_bufmgr #(
        .QUEUES(SIZE_QUEUES),
        .GROUPS(SIZE_GROUPS),
        .DESCRIPTORS(SIZE_DESCRIPTORS)
    ) u_bufmgr (
        .i_clk(size_clk[size]),
        .i_rst_n(rst_n),
        .i_restart(1'b0),
        .o_init_done(size_out[size].init_done),
        .o_quiet(),
        .i_enq_valid(enq_valid),
        .i_enq_desc(enq_desc),
        .o_enq_ready(size_out[size].enq_ready),
        .o_notice_valid(size_out[size].notice_valid),
        .o_notice_queue(size_out[size].notice_queue),
        .o_notice_group(size_out[size].notice_group),
        .i_notice_ready(notice_ready),
        .o_regroup_valid(size_out[size].regroup_valid),
        .o_regroup_queue(size_out[size].regroup_queue),
        .o_regroup_group(size_out[size].regroup_group),
        .i_regroup_ready(regroup_ready),
        .i_walk_running(walk_running),
        .i_pick_valid(pick_valid),
        .i_pick_queue(pick_queue),
        .i_pick_port(pick_port),
        .o_pick_ready(size_out[size].pick_ready),
        .o_result_valid(size_out[size].result_valid),
        .o_result_queue(size_out[size].result_queue),
        .o_result_len(size_out[size].result_len),
        .o_result_empty(size_out[size].result_empty),
        .o_result_dropped(),
        .o_scrub_bad_link0(),
        .o_scrub_bad_link1(),
        .o_deq_valid(size_out[size].deq_valid),
        .o_deq_port(size_out[size].deq_port),
        .o_deq_desc(size_out[size].deq_desc),
        .o_deq_empty(size_out[size].deq_empty),
        .i_cfg_req(cfg_req),
        .o_cfg_rsp(size_out[size].cfg_rsp),
        .i_gcfg(gcfg),
        .o_cnt(size_out[size].cnt),
        .o_drop_evt(size_out[size].drop_evt),
        .o_ecc_desc(size_out[size].ecc_desc),
        .o_ecc_link0(size_out[size].ecc_link0),
        .o_ecc_link1(size_out[size].ecc_link1),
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
        .o_scrub_fixed(size_out[size].scrub_fixed),
        .o_scrub_bad(),
        .o_head_we(),
        .o_head_queue(),
        .o_head_data()
    );
  end
