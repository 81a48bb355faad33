// Buffer manager proof top

module stm_bufmgr_fv_top (
    input        i_clk,
    input        i_enq_valid,
    input [11:0] i_enq_queue,
    input        i_enq_mark,
    input        i_pick_valid,
    input [11:0] i_pick_queue
);

  // Hold reset for the first cycle
  reg rst_n = 1'b0;
  always @(posedge i_clk) rst_n <= 1'b1;

  wire env_ok;
  wire pool_ok;
  wire found_ok;
  wire once_ok;
  wire dequeue;
  wire mark_sent;

  stm_bufmgr_fv u_fv (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_enq_valid(i_enq_valid),
      .i_enq_queue(i_enq_queue),
      .i_enq_mark(i_enq_mark),
      .i_pick_valid(i_pick_valid),
      .i_pick_queue(i_pick_queue),
      .o_env_ok(env_ok),
      .o_pool_ok(pool_ok),
      .o_found_ok(found_ok),
      .o_once_ok(once_ok),
      .o_dequeue(dequeue),
      .o_mark_sent(mark_sent)
  );

  // Keep the inputs legal
  always @* assume (env_ok);

  // Check once reset has ended
  always @(posedge i_clk) begin
    if (rst_n) begin
`ifdef CHECK_CONSERVATION
      pool : assert (pool_ok);
      found : assert (found_ok);
      exactly_once : assert (once_ok);
`endif
`ifdef COVER
      cover_dequeue : cover (dequeue);
      cover_mark_sent : cover (mark_sent);
`endif
    end
  end

endmodule
