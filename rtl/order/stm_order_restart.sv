// Tickets open at a restart

module stm_order_restart
  import stm_pkg::*;
  import stm_order_pkg::*;
#(
    parameter int FLOWS = 4096,
    parameter int FLOW_IDX_W = 12,
    parameter int AGE_W = 5
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_restart,
    input  logic                  i_lifetime_enable,
    input  logic                  i_timeout_tick,
    input  logic                  i_lifetime_tick,
    // Restart sweep, with the record and now-serving ticket read a cycle before
    input  logic                  i_copy_valid,
    input  logic [FLOW_IDX_W-1:0] i_copy_flow,
    input  logic [  TICKET_W-1:0] i_copy_next,
    input  stm_flow_mode_t        i_copy_mode,
    input  logic [  TICKET_W-1:0] i_copy_serving,
    output logic                  o_copy_ready,
    // Request read in I0, its next ticket in I1
    input  logic                  i_issue_read,
    input  logic [FLOW_IDX_W-1:0] i_issue_flow,
    input  logic [  TICKET_W-1:0] i_ram_ticket,
    input  logic [  TICKET_W-1:0] i_fwd_ticket,
    input  logic                  i_fwd_hit,
    output logic                  o_issue_wait,
    // Completion (or the sweep) read in C0, its ticket in C1
    input  logic                  i_cpl_read,
    input  logic [FLOW_IDX_W-1:0] i_cpl_flow,
    input  logic [  TICKET_W-1:0] i_cpl_ticket,
    output logic                  o_cpl_held
);

  localparam logic [AGE_W-1:0] AGE_EXPIRED = AGE_W'(17);

  typedef struct packed {
    logic                valid;
    logic [TICKET_W-1:0] first;
    logic [TICKET_W-1:0] last;
  } open_range_t;

  typedef struct packed {
    logic                valid;
    logic [TICKET_W-1:0] first;
  } open_start_t;

  localparam int RANGE_W = $bits(open_range_t);
  localparam int START_W = $bits(open_start_t);

  logic                live_r;
  logic                lifetime_phase_r;
  logic [   AGE_W-1:0] ticks_r;
  logic                merge_r;
  logic                phase_tick;
  logic [TICKET_W-1:0] open_end;
  logic [TICKET_W-1:0] open_count;
  logic                open;
  open_range_t         range_rd;
  open_range_t         range_wr;
  open_start_t         start_rd;
  open_start_t         start_wr;
  logic                range_wr_ready;
  logic                start_wr_ready;

  // Count 17 timeout ticks from the restart, then 17 lifetime ticks. A ticket issued
  // before the restart expires within the first count, and its engine may still complete
  // it during the second. A second restart meanwhile starts the count again and keeps
  // the ranges of the first.
  assign phase_tick = lifetime_phase_r ? i_lifetime_tick : i_timeout_tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r           <= 1'b0;
      lifetime_phase_r <= 1'b0;
      ticks_r          <= '0;
      merge_r          <= 1'b0;
    end else if (i_restart) begin
      live_r           <= i_lifetime_enable;
      lifetime_phase_r <= 1'b0;
      ticks_r          <= '0;
      merge_r          <= live_r;
    end else if (live_r && phase_tick) begin
      ticks_r <= ticks_r + 1'b1;
      if (ticks_r + 1'b1 >= AGE_EXPIRED) begin
        ticks_r          <= '0;
        lifetime_phase_r <= 1'b1;
        live_r           <= !lifetime_phase_r;
      end
    end
  end

  // Find the ordered tickets still open: up to the next ticket of an ordered flow, up to
  // the boundary of a flow that left the ordered mode and still has it in force
  always_comb begin
    open_end   = (i_copy_mode.mode == MODE_ORDERED) ? i_copy_next : i_copy_mode.boundary;
    open_count = open_end - i_copy_serving;
    open = ((i_copy_mode.mode == MODE_ORDERED) || i_copy_mode.switched)
        && (open_count != '0) && (open_count < HALF_TICKETS);
  end

  // Join the range still held from the restart before, which ends where this one starts
  always_comb begin
    range_wr.valid = open;
    range_wr.first = i_copy_serving;
    range_wr.last  = open_end - 1'b1;
    if (merge_r && range_rd.valid) begin
      range_wr.valid = 1'b1;
      range_wr.first = range_rd.first;
      if (!open) begin
        range_wr.last = range_rd.last;
      end
    end
    start_wr.valid = range_wr.valid;
    start_wr.first = range_wr.first;
  end

  // Keep one copy for each pipeline. The sweep alone writes them.
  stm_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(RANGE_W)
  ) u_range_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_cpl_read),
      .i_rd_addr(i_cpl_flow),
      .o_rd_data(range_rd),
      .i_wr_en(i_copy_valid),
      .i_wr_addr(i_copy_flow),
      .i_wr_data(RANGE_W'(range_wr)),
      .o_wr_ready(range_wr_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(START_W)
  ) u_start_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_issue_read),
      .i_rd_addr(i_issue_flow),
      .o_rd_data(start_rd),
      .i_wr_en(i_copy_valid),
      .i_wr_addr(i_copy_flow),
      .i_wr_data(START_W'(start_wr)),
      .o_wr_ready(start_wr_ready)
  );

  // A write taken by one RAM while the other refuses is made again, with the same word
  assign o_copy_ready = range_wr_ready && start_wr_ready;

  // Hold a request for the first open number. The flow's tickets run on from the end of
  // the range, so they reach its first number before any other. Both sources of the next
  // ticket are compared, so the compare does not wait for the forwarding select.
  assign o_issue_wait = live_r && start_rd.valid
                     && (i_fwd_hit ? (i_fwd_ticket == start_rd.first)
                                   : (i_ram_ticket == start_rd.first));

  // A completion of an open number is late
  assign o_cpl_held = live_r && range_rd.valid
                   && ((i_cpl_ticket - range_rd.first) <= (range_rd.last - range_rd.first));

endmodule
