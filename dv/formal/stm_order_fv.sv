// Ordered release proof harness

module stm_order_fv
  import stm_pkg::*;
#(
    parameter int FLOWS = 4,
    parameter int ROB_ENTRIES = 8,
    parameter int HOLD_RANGES = 4,
    parameter logic [31:0] TIMEOUT = 32'd16,
    parameter logic [31:0] ENGINE_LIFETIME = 32'd32,
    parameter bit COMPLETIONS = 1'b1,
    parameter bit ENQ_STALLS = 1'b1,
    parameter int ORDER_SLACK = 12,
    parameter int SKIP_FIRST = 8,
    parameter int SKIP_EACH = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_tkt_valid,
    input  logic [  FLOW_W-1:0] i_tkt_flow,
    input  logic                i_cpl_valid,
    input  logic [  FLOW_W-1:0] i_cpl_flow,
    input  logic [TICKET_W-1:0] i_cpl_ticket,
    input  logic                i_cpl_skip,
    input  logic                i_enq_ready,
    input  logic [  FLOW_W-1:0] i_pick_flow,
    input  logic [TICKET_W-1:0] i_pick_ticket,
    output logic                o_env_ok,
    output logic                o_order_ok,
    output logic                o_issued_ok,
    output logic                o_pool_ok,
    output logic                o_once_ok,
    output logic                o_leaves_ok,
    output logic                o_progress_ok,
    output logic                o_release,
    output logic                o_timeout,
    output logic                o_pick_sent,
    output logic                o_pick_waits
);

  localparam int FLOW_IDX_W = $clog2(FLOWS);
  localparam int ENTRY_W = $clog2(ROB_ENTRIES);
  localparam int AGE_W = 8;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int TICK = (TIMEOUT >> 4) == 0 ? 1 : int'(TIMEOUT >> 4);
  localparam logic [TICKET_W-1:0] ISSUED_SPAN = TICKET_W'(64);
  // The age counts from the cycle after the response, which follows the issue by TICKET_LATENCY
  localparam int EXPIRY = 17 * TICK - TICKET_LATENCY - 1;

  logic                     tkt_ready;
  logic                     cpl_ready;
  logic                     enq_valid;
  stm_desc_t                enq_desc;
  logic                     rsp_valid;
  logic      [  FLOW_W-1:0] rsp_flow;
  logic      [TICKET_W-1:0] rsp_ticket;
  stm_desc_t                cpl_desc;
  stm_gcfg_t                gcfg;

  // Mark the descriptor of the chosen ticket, so its copies can be counted at the output
  always_comb begin
    cpl_desc        = '0;
    cpl_desc.len    = LEN_W'(64);
    cpl_desc.ptr[0] = (i_cpl_flow == i_pick_flow) && (i_cpl_ticket == i_pick_ticket);
  end

  always_comb begin
    gcfg                 = '0;
    gcfg.timeout         = TIMEOUT;
    gcfg.engine_lifetime = ENGINE_LIFETIME;
  end

  stm_order #(
      .FLOWS(FLOWS),
      .ROB_ENTRIES(ROB_ENTRIES),
      .HOLD_RANGES(HOLD_RANGES)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_datapath_ready(1'b1),
      .i_restart(1'b0),
      .o_init_done(),
      .o_quiet(),
      .i_tkt_valid(i_tkt_valid),
      .i_tkt_flow(i_tkt_flow),
      .o_tkt_ready(tkt_ready),
      .o_tkt_rsp_valid(rsp_valid),
      .o_tkt_rsp_flow(rsp_flow),
      .o_tkt_rsp_ticket(rsp_ticket),
      .i_cpl_valid(i_cpl_valid),
      .o_cpl_ready(cpl_ready),
      .i_cpl_flow(i_cpl_flow),
      .i_cpl_ticket(i_cpl_ticket),
      .i_cpl_skip(i_cpl_skip),
      .i_cpl_desc(cpl_desc),
      .o_enq_valid(enq_valid),
      .o_enq_desc(enq_desc),
      .i_enq_ready(i_enq_ready),
      .i_cfg_req('0),
      .o_cfg_rsp(),
      .i_gcfg(gcfg),
      .o_cnt(),
      .o_reject_evt(),
      .o_timeout_valid(),
      .o_timeout_flow(),
      .o_timeout_ticket(),
      .o_late_valid(),
      .o_late_flow(),
      .o_late_ticket(),
      .o_ecc_rob()
  );

  // Observe the unit
  logic                  release_fire;
  logic [FLOW_IDX_W-1:0] release_flow;
  logic [  TICKET_W-1:0] release_ticket;
  logic                  release_skip;
  logic                  release_allow;
  logic                  alloc;
  logic [     ENTRY_W:0] free_count;
  logic                  accepted;
  logic [FLOW_IDX_W-1:0] accepted_flow;
  logic [  TICKET_W-1:0] accepted_ticket;
  logic                  accepted_skip;
  logic                  ecc_any;

  assign release_fire    = u_dut.release_fire;
  assign release_flow    = u_dut.release_flow;
  assign release_ticket  = u_dut.release_ticket;
  assign release_skip    = u_dut.release_skip;
  assign release_allow   = u_dut.release_allow;
  assign alloc           = u_dut.i2_valid_r && u_dut.i2_alloc_r;
  assign free_count      = u_dut.free_count;
  assign accepted        = u_dut.rob_accepted;
  assign accepted_flow   = u_dut.c2_flow_r;
  assign accepted_ticket = u_dut.c2_ticket_r;
  assign accepted_skip   = u_dut.c2_skip_r;
  assign ecc_any         = u_dut.ecc_rob.single || u_dut.ecc_rob.double;

  // Hold every offered request and completion until it is taken
  logic                tkt_wait_r;
  logic [  FLOW_W-1:0] tkt_flow_r;
  logic                cpl_wait_r;
  logic [  FLOW_W-1:0] cpl_flow_r;
  logic [TICKET_W-1:0] cpl_ticket_r;
  logic                cpl_skip_r;
  logic                pick_ok;
  logic [TICKET_W-1:0] issued_r         [FLOWS];
  logic [TICKET_W-1:0] expected_r       [FLOWS];
  logic [TICKET_W-1:0] outstanding_flow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tkt_wait_r <= 1'b0;
      cpl_wait_r <= 1'b0;
    end else begin
      tkt_wait_r <= i_tkt_valid && !tkt_ready;
      cpl_wait_r <= i_cpl_valid && !cpl_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    tkt_flow_r   <= i_tkt_flow;
    cpl_flow_r   <= i_cpl_flow;
    cpl_ticket_r <= i_cpl_ticket;
    cpl_skip_r   <= i_cpl_skip;
  end

  assign pick_ok = (int'(i_pick_flow) < FLOWS) && (int'(i_pick_ticket) < ROB_ENTRIES);

  assign o_env_ok = (int'(i_tkt_flow) < FLOWS) && (int'(i_cpl_flow) < FLOWS) && pick_ok
                 && (COMPLETIONS || !i_cpl_valid) && (ENQ_STALLS || i_enq_ready)
                 && (TICKET_W'(issued_r[i_cpl_flow[FLOW_IDX_W-1:0]] - i_cpl_ticket - 1'b1) < ISSUED_SPAN)
                 && (!tkt_wait_r || (i_tkt_valid && (i_tkt_flow == tkt_flow_r)))
                 && (!cpl_wait_r || (i_cpl_valid && (i_cpl_flow == cpl_flow_r)
                     && (i_cpl_ticket == cpl_ticket_r) && (i_cpl_skip == cpl_skip_r)));

  // Count tickets issued and released per flow

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FLOWS; f++) begin
        issued_r[f]   <= '0;
        expected_r[f] <= '0;
      end
    end else begin
      if (rsp_valid) begin
        issued_r[rsp_flow[FLOW_IDX_W-1:0]] <= issued_r[rsp_flow[FLOW_IDX_W-1:0]] + 1'b1;
      end
      if (release_fire) begin
        expected_r[release_flow] <= expected_r[release_flow] + 1'b1;
      end
    end
  end

  // Release in ticket order, and only tickets already issued
  assign outstanding_flow = issued_r[release_flow] - expected_r[release_flow];
  assign o_order_ok = !release_fire || (release_ticket == expected_r[release_flow]);
  assign o_issued_ok = !release_fire || ((outstanding_flow != '0)
                    && (int'(outstanding_flow) <= ROB_ENTRIES));

  logic out_fire;
  logic pick_send;

  assign out_fire  = enq_valid && i_enq_ready;
  assign pick_send = out_fire && enq_desc.ptr[0];

  // Every ROB entry is either free or held by exactly one outstanding ticket
  logic [ENTRY_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + (ENTRY_W + 1)'(alloc) - (ENTRY_W + 1)'(release_fire);
    end
  end

  assign o_pool_ok = (int'(free_count) + int'(held_r) == ROB_ENTRIES) && !ecc_any;

  // The chosen ticket: accepted, released and sent at most once, and sent
  // within a bounded number of ready cycles of its release
  logic             pick_accepted_r;
  logic             pick_released_r;
  logic             pick_sent_r;
  logic [AGE_W-1:0] pick_wait_r;
  logic             pick_accept;
  logic             pick_release;

  assign pick_accept = accepted && (FLOW_W'(accepted_flow) == i_pick_flow)
                    && (accepted_ticket == i_pick_ticket) && !accepted_skip;
  assign pick_release = release_fire && (FLOW_W'(release_flow) == i_pick_flow)
                     && (release_ticket == i_pick_ticket);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_accepted_r <= 1'b0;
      pick_released_r <= 1'b0;
      pick_sent_r     <= 1'b0;
      pick_wait_r     <= '0;
    end else begin
      pick_accepted_r <= pick_accepted_r || pick_accept;
      pick_released_r <= pick_released_r || (pick_release && !release_skip);
      pick_sent_r     <= pick_sent_r || pick_send;
      if (pick_released_r && !pick_sent_r && i_enq_ready && (pick_wait_r != AGE_MAX)) begin
        pick_wait_r <= pick_wait_r + 1'b1;
      end
    end
  end

  assign o_once_ok = !(pick_accept && pick_accepted_r)
                  && !(pick_release && pick_released_r)
                  && !(pick_send && (pick_sent_r || !pick_released_r))
                  && !(pick_release && !release_skip && !pick_accepted_r)
                  && !(pick_release && release_skip && pick_accepted_r);

  assign o_leaves_ok = pick_sent_r || (int'(pick_wait_r) <= ORDER_SLACK);

  // The chosen ticket leaves within 8 cycles once it is an expired head, plus 4 for
  // each other head skipped meanwhile. Cycles in which the release or the hold
  // table has no room do not count.
  logic             pick_issued_r;
  logic [AGE_W-1:0] pick_age_r;
  logic [AGE_W-1:0] head_wait_r;
  logic [AGE_W-1:0] others_r;
  logic             skip_wait;
  logic             pick_head;
  logic             pick_expired;

  assign pick_head = pick_issued_r && !pick_released_r
                  && (expected_r[i_pick_flow[FLOW_IDX_W-1:0]] == i_pick_ticket);
  assign pick_expired = int'(pick_age_r) >= EXPIRY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_issued_r <= 1'b0;
      pick_age_r    <= '0;
      head_wait_r   <= '0;
      others_r      <= '0;
    end else begin
      if (rsp_valid && (rsp_flow == i_pick_flow) && (rsp_ticket == i_pick_ticket)) begin
        pick_issued_r <= 1'b1;
      end
      if (pick_issued_r && (pick_age_r != AGE_MAX)) begin
        pick_age_r <= pick_age_r + 1'b1;
      end
      if (skip_wait && release_allow && u_dut.mark_allow && (head_wait_r != AGE_MAX)) begin
        head_wait_r <= head_wait_r + 1'b1;
      end
      if (skip_wait && release_fire && u_dut.release_timeout && (others_r != AGE_MAX)) begin
        others_r <= others_r + 1'b1;
      end
    end
  end

  assign skip_wait = pick_head && pick_expired && !pick_release;
  assign o_progress_ok = !pick_head || !pick_expired
                      || (int'(head_wait_r) <= SKIP_FIRST + SKIP_EACH * int'(others_r));

  // Show that the checked events are reached
  assign o_release = release_fire && !release_skip;
  assign o_timeout = release_fire && u_dut.release_timeout;
  assign o_pick_sent = pick_send;
  assign o_pick_waits = skip_wait;

endmodule
