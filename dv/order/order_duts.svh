// Ordered release at both sizes

  // Soft reset, driven by the timeout bench. The drain closes both ports first.
  logic restart = 1'b0;
  logic drain = 1'b0;

  // Outputs of both sizes
  logic small_init_done, full_init_done;
  logic small_quiet, full_quiet;
  logic small_tkt_ready, full_tkt_ready;
  logic small_rsp_valid, full_rsp_valid;
  logic [FLOW_W-1:0] small_rsp_flow, full_rsp_flow;
  logic [TICKET_W-1:0] small_rsp_ticket, full_rsp_ticket;
  logic small_cpl_ready, full_cpl_ready;
  logic small_enq_valid, full_enq_valid;
  stm_desc_t small_enq_desc, full_enq_desc;
  stm_cfg_rsp_t small_cfg_rsp, full_cfg_rsp;
  stm_order_cnt_t small_cnt, full_cnt;
  logic small_reject, full_reject;
  logic small_timeout_valid, full_timeout_valid;
  logic [FLOW_W-1:0] small_timeout_flow, full_timeout_flow;
  logic [TICKET_W-1:0] small_timeout_ticket, full_timeout_ticket;
  logic small_late_valid, full_late_valid;
  logic [FLOW_W-1:0] small_late_flow, full_late_flow;
  logic [TICKET_W-1:0] small_late_ticket, full_late_ticket;
  stm_ecc_evt_t small_ecc, full_ecc;

  stm_order #(
      .FLOWS(SMALL_FLOWS),
      .ROB_ENTRIES(SMALL_ROB),
      .HOLD_RANGES(SMALL_HOLD_RANGES)
  ) u_small (
      .i_clk(clk_small),
      .i_rst_n(rst_n),
      .i_datapath_ready(small_init_done && !drain),
      .i_restart(restart),
      .o_init_done(small_init_done),
      .o_quiet(small_quiet),
      .i_tkt_valid(tkt_valid),
      .i_tkt_flow(tkt_flow),
      .o_tkt_ready(small_tkt_ready),
      .o_tkt_rsp_valid(small_rsp_valid),
      .o_tkt_rsp_flow(small_rsp_flow),
      .o_tkt_rsp_ticket(small_rsp_ticket),
      .i_cpl_valid(cpl_valid),
      .o_cpl_ready(small_cpl_ready),
      .i_cpl_flow(cpl_flow),
      .i_cpl_ticket(cpl_ticket),
      .i_cpl_skip(cpl_skip),
      .i_cpl_desc(cpl_desc),
      .o_enq_valid(small_enq_valid),
      .o_enq_desc(small_enq_desc),
      .i_enq_ready(enq_ready),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(small_cfg_rsp),
      .i_gcfg(gcfg),
      .o_cnt(small_cnt),
      .o_reject_evt(small_reject),
      .o_timeout_valid(small_timeout_valid),
      .o_timeout_flow(small_timeout_flow),
      .o_timeout_ticket(small_timeout_ticket),
      .o_late_valid(small_late_valid),
      .o_late_flow(small_late_flow),
      .o_late_ticket(small_late_ticket),
      .o_ecc_rob(small_ecc)
  );

  stm_order #(
      .FLOWS(FULL_FLOWS),
      .ROB_ENTRIES(FULL_ROB)
  ) u_full (
      .i_clk(clk_full),
      .i_rst_n(rst_n),
      .i_datapath_ready(full_init_done && !drain),
      .i_restart(restart),
      .o_init_done(full_init_done),
      .o_quiet(full_quiet),
      .i_tkt_valid(tkt_valid),
      .i_tkt_flow(tkt_flow),
      .o_tkt_ready(full_tkt_ready),
      .o_tkt_rsp_valid(full_rsp_valid),
      .o_tkt_rsp_flow(full_rsp_flow),
      .o_tkt_rsp_ticket(full_rsp_ticket),
      .i_cpl_valid(cpl_valid),
      .o_cpl_ready(full_cpl_ready),
      .i_cpl_flow(cpl_flow),
      .i_cpl_ticket(cpl_ticket),
      .i_cpl_skip(cpl_skip),
      .i_cpl_desc(cpl_desc),
      .o_enq_valid(full_enq_valid),
      .o_enq_desc(full_enq_desc),
      .i_enq_ready(enq_ready),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(full_cfg_rsp),
      .i_gcfg(gcfg),
      .o_cnt(full_cnt),
      .o_reject_evt(full_reject),
      .o_timeout_valid(full_timeout_valid),
      .o_timeout_flow(full_timeout_flow),
      .o_timeout_ticket(full_timeout_ticket),
      .o_late_valid(full_late_valid),
      .o_late_flow(full_late_flow),
      .o_late_ticket(full_late_ticket),
      .o_ecc_rob(full_ecc)
  );
