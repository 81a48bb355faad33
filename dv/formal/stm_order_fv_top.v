// Ordered release proof top

module stm_order_fv_top (
    input        i_clk,
    input        i_tkt_valid,
    input [11:0] i_tkt_flow,
    input        i_cpl_valid,
    input [11:0] i_cpl_flow,
    input [11:0] i_cpl_ticket,
    input        i_cpl_skip,
    input        i_enq_ready
);

  (* anyconst *) reg [11:0] pick_flow;
  (* anyconst *) reg [11:0] pick_ticket;

  // Hold reset for the first cycle
  reg rst_n = 1'b0;
  always @(posedge i_clk) rst_n <= 1'b1;

  wire env_ok;
  wire order_ok;
  wire issued_ok;
  wire pool_ok;
  wire once_ok;
  wire leaves_ok;
  wire progress_ok;
  wire release_seen;
  wire timeout_seen;
  wire pick_sent;
  wire pick_waits;

  stm_order_fv u_fv (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_tkt_valid(i_tkt_valid),
      .i_tkt_flow(i_tkt_flow),
      .i_cpl_valid(i_cpl_valid),
      .i_cpl_flow(i_cpl_flow),
      .i_cpl_ticket(i_cpl_ticket),
      .i_cpl_skip(i_cpl_skip),
      .i_enq_ready(i_enq_ready),
      .i_pick_flow(pick_flow),
      .i_pick_ticket(pick_ticket),
      .o_env_ok(env_ok),
      .o_order_ok(order_ok),
      .o_issued_ok(issued_ok),
      .o_pool_ok(pool_ok),
      .o_once_ok(once_ok),
      .o_leaves_ok(leaves_ok),
      .o_progress_ok(progress_ok),
      .o_release(release_seen),
      .o_timeout(timeout_seen),
      .o_pick_sent(pick_sent),
      .o_pick_waits(pick_waits)
  );

  // Keep the inputs legal
  always @* assume (env_ok);

  // Check the chosen group once reset has ended
  always @(posedge i_clk) begin
    if (rst_n) begin
`ifdef CHECK_ORDER
      ticket_order : assert (order_ok);
      issued_first : assert (issued_ok);
`endif
`ifdef CHECK_CONSERVATION
      rob_pool : assert (pool_ok);
      exactly_once : assert (once_ok);
      leaves : assert (leaves_ok);
`endif
`ifdef COVER_RELEASE
      cover_release : cover (release_seen);
      cover_pick_sent : cover (pick_sent);
`endif
`ifdef COVER_TIMEOUT
      cover_timeout : cover (timeout_seen);
      cover_expired_head : cover (pick_waits);
`endif
`ifdef CHECK_PROGRESS
      timeout_progress : assert (progress_ok);
`endif
    end
  end

endmodule
