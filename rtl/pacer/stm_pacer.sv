// Dequeue and port pacer

module stm_pacer
  import stm_pkg::*;
#(
    parameter int PORTS = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_datapath_ready,
    output logic                          o_quiet,
    // Offers to the scheduler
    output logic                          o_offer_valid,
    output logic           [  PORT_W-1:0] o_offer_port,
    input  logic                          i_offer_done,
    input  logic                          i_offer_taken,
    input  logic           [  PORT_W-1:0] i_offer_port,
    input  logic                          i_offer_counted,
    input  logic     [OFFER_LEFT_W-1:0]   i_offer_left,
    input  logic           [   PORTS-1:0] i_port_backlog,
    input  logic                          i_pick_ready,
    // Pick outcomes from the buffer manager
    input  logic                          i_deq_valid,
    input  logic           [  PORT_W-1:0] i_deq_port,
    input  stm_desc_t                     i_deq_desc,
    input  logic                          i_deq_empty,
    // Dequeue stream
    output logic                          o_deq_valid,
    output logic           [  PORT_W-1:0] o_deq_port,
    output logic           [  DESC_W-1:0] o_deq_desc,
    // Egress credits
    input  logic                          i_crd_valid,
    input  logic           [  PORT_W-1:0] i_crd_port,
    input  logic           [CREDIT_W-1:0] i_crd_count,
    output logic                          o_sync_valid,
    output logic           [  PORT_W-1:0] o_sync_port,
    // Configuration and status
    input  stm_cfg_req_t                  i_cfg_req,
    output stm_cfg_rsp_t                  o_cfg_rsp,
    input  stm_gcfg_t                     i_gcfg,
    output stm_pacer_cnt_t                o_cnt,
    output logic                          o_resync_evt,
    // Layout switch with the scheduler
    output logic                          o_switch_busy,
    output logic                          o_switch_scan,
    input  logic                          i_switch_scan_done,
    input  logic           [   PORTS-1:0] i_switch_ports,
    output logic                          o_switch_install,
    input  logic                          i_switch_done
);

  localparam int SLOT_W = $clog2(CALENDAR_SLOTS);
  localparam int BALANCE_W = CREDIT_W + 2;
  localparam int IDLE_W = 32;

  // Sync repeat of a port held by a layout switch while the resync interval is off
  localparam logic [IDLE_W-1:0] SWITCH_RESYNC = IDLE_W'(1024);
  localparam logic [CREDIT_W-1:0] LIMIT_RESET = CREDIT_W'(32);

  typedef logic signed [BALANCE_W-1:0] balance_t;

  // Lowest set bit at or above a start index, wrapping around
  function automatic logic [SLOT_W-1:0] first_from(input logic [CALENDAR_SLOTS-1:0] request,
                                                   input logic [SLOT_W-1:0] start);
    logic [CALENDAR_SLOTS-1:0] upper;
    logic [SLOT_W-1:0] upper_index;
    logic [SLOT_W-1:0] any_index;
    upper       = request & ~((CALENDAR_SLOTS'(1) << start) - CALENDAR_SLOTS'(1));
    upper_index = '0;
    any_index   = '0;
    for (int slot = CALENDAR_SLOTS - 1; slot >= 0; slot--) begin
      if (upper[slot]) begin
        upper_index = SLOT_W'(slot);
      end
      if (request[slot]) begin
        any_index = SLOT_W'(slot);
      end
    end
    return (upper != '0) ? upper_index : any_index;
  endfunction

  // Calendar and pointer
  logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] calendar_r;
  logic         [        SLOT_W-1:0]               slot_r;

  // Per-port credit state
  logic         [         PORTS-1:0][CREDIT_W-1:0] limit_r;
  logic         [      CREDIT_W-1:0]               sent_r            [PORTS];
  logic         [      CREDIT_W-1:0]               consumed_r        [PORTS];
  logic         [      CREDIT_W-1:0]               reserved_r        [PORTS];
  balance_t                                        balance_r         [PORTS];
  logic         [        IDLE_W-1:0]               idle_r            [PORTS];

  // Offer loop
  logic         [     PORTS_MAX-1:0]               port_qualifies;
  logic         [     PORTS_MAX-1:0]               port_unclaimed;
  logic         [CALENDAR_SLOTS-1:0]               slot_qualifies;
  logic         [CALENDAR_SLOTS-1:0]               slot_unclaimed;
  logic         [        SLOT_W-1:0]               offer_slot;
  logic                                            offer_valid_nxt;
  logic         [        PORT_W-1:0]               offer_port_nxt;
  logic         [         PORTS-1:0]               offer_hit;
  logic         [         PORTS-1:0]               offer_pending_r;
  logic         [         PORTS-1:0]               balance_positive;
  logic         [  OFFER_LEFT_W-1:0]               unanswered        [PORTS];
  logic         [  OFFER_LEFT_W-1:0]               unanswered_nxt    [PORTS];
  logic         [  OFFER_LEFT_W-1:0]               left_nxt          [PORTS];
  logic         [         PORTS-1:0]               room_idle_r;
  logic         [         PORTS-1:0]               room_offered_r;
  logic         [         PORTS-1:0]               answer_hit;
  logic         [  OFFER_LEFT_W-1:0]               unanswered_r      [PORTS];
  logic         [  OFFER_LEFT_W-1:0]               left_r            [PORTS];
  logic                                            offer_valid_r;
  logic         [        PORT_W-1:0]               offer_port_r;

  // Credit return pipeline
  logic                                            crd_valid_r;
  logic         [        PORT_W-1:0]               crd_port_r;
  logic         [      CREDIT_W-1:0]               crd_count_r;
  logic                                            crd_apply_r;
  logic         [        PORT_W-1:0]               crd_apply_port_r;
  logic         [      CREDIT_W-1:0]               crd_delta_r;
  logic         [         PORTS-1:0]               crd_seen;

  // Limit write pipeline
  logic                                            limit_write;
  logic                                            limit_refused;
  logic         [         PORTS-1:0]               limit_apply_r;
  logic                                            limit_install_r;
  logic         [      CREDIT_W-1:0]               limit_new_r;
  balance_t                                        limit_delta_r     [PORTS];

  // Layout switch
  logic                                            calendar_write;
  logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] shadow_calendar;
  logic         [         PORTS-1:0][CREDIT_W-1:0] shadow_limit;
  logic         [         PORTS-1:0]               port_reserved;
  logic         [         PORTS-1:0]               switch_stop;
  logic         [         PORTS-1:0]               switch_sync;
  logic                                            switch_prepare;
  logic                                            switch_install;
  logic                                            switch_busy;
  stm_cfg_rsp_t                                    switch_cfg_rsp;

  // Releases and sends
  logic         [         PORTS-1:0]               refuse_hit;
  logic         [         PORTS-1:0]               empty_hit;
  logic         [         PORTS-1:0]               send_hit;

  // Resync
  logic         [        IDLE_W-1:0]               interval_r;
  logic                                            resync_on_r;
  logic         [         PORTS-1:0]               outstanding_nz;
  logic         [         PORTS-1:0]               idle_restart;
  logic         [         PORTS-1:0]               idle_expired_r;
  logic         [         PORTS-1:0]               sync_due;
  logic         [     PORTS_MAX-1:0]               sync_due_wide;
  logic         [        SLOT_W-1:0]               sync_pick;
  logic         [        SLOT_W-1:0]               sync_next_r;
  logic         [         PORTS-1:0]               sync_hit;
  logic                                            sync_valid_r;
  logic         [        PORT_W-1:0]               sync_port_r;

  // Dequeue stream and counters
  logic                                            deq_valid_r;
  logic         [        PORT_W-1:0]               deq_port_r;
  logic         [        DESC_W-1:0]               deq_desc_r;
  logic         [              31:0]               cnt_sent_r;
  logic         [              31:0]               cnt_resyncs_r;

  // Config bus
  logic                                            cfg_port_hit;
  logic                                            cfg_calendar_hit;
  logic                                            cfg_port_in_range;
  logic                                            cfg_slot_in_range;
  logic         [        PORT_W-1:0]               cfg_port;
  logic         [        SLOT_W-1:0]               cfg_slot;
  stm_cfg_rsp_t                                    cfg_rsp_nxt;
  stm_cfg_rsp_t                                    cfg_rsp_r;

  // Decode config requests
  assign cfg_port_hit = i_cfg_req.valid && (i_cfg_req.table_id == TBL_PORT);
  assign cfg_calendar_hit = i_cfg_req.valid && (i_cfg_req.table_id == TBL_CALENDAR);
  assign cfg_port_in_range = (int'(i_cfg_req.index) < PORTS);
  assign cfg_slot_in_range = (int'(i_cfg_req.index) < CALENDAR_SLOTS);
  assign cfg_port = PORT_W'(i_cfg_req.index);
  assign cfg_slot = SLOT_W'(i_cfg_req.index);

  // Refuse layout writes while a switch runs
  // A PORT write that keeps the limit is still taken, because only a new
  // limit would disturb the switch.
  assign limit_refused = switch_busy && (i_cfg_req.data[CREDIT_W-1:0] != limit_r[cfg_port]);
  assign limit_write = cfg_port_hit && i_cfg_req.write && cfg_port_in_range && !limit_refused;
  assign calendar_write = cfg_calendar_hit && i_cfg_req.write && cfg_slot_in_range && !switch_busy;

  // Take the offer of the last cycle out of the balance and into the counts
  // The registered offer is charged to the balance, the reservation and the
  // unanswered count one cycle late, so that the offer choice ends in a
  // register. A balance with the offer still to come off is positive above 1.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      unanswered[port] = unanswered_r[port] + OFFER_LEFT_W'(offer_pending_r[port]);
      balance_positive[port] = !balance_r[port][BALANCE_W-1] && (offer_pending_r[port] ?
          (balance_r[port][BALANCE_W-2:1] != '0) : (balance_r[port][BALANCE_W-2:0] != '0));
    end
  end

  // Qualify ports from their own credit balance
  // The backlog flag does not yet show the picks of offers still unanswered, so a port with
  // such offers counts as unclaimed only while the descriptors left after its last answered
  // pick outnumber them.
  always_comb begin
    port_qualifies = '0;
    port_unclaimed = '0;
    for (int port = 0; port < PORTS; port++) begin
      port_qualifies[port] = i_port_backlog[port] && balance_positive[port] && !switch_stop[port];
      port_unclaimed[port] = port_qualifies[port]
          && (offer_pending_r[port] ? room_offered_r[port] : room_idle_r[port]);
    end
    if (!i_datapath_ready || !i_pick_ready) begin
      port_qualifies = '0;
      port_unclaimed = '0;
    end
  end

  // Find the first unclaimed slot from the pointer, or else the first qualifying one
  always_comb begin
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      slot_qualifies[slot] = port_qualifies[calendar_r[slot]];
      slot_unclaimed[slot] = port_unclaimed[calendar_r[slot]];
    end
    offer_slot = (slot_unclaimed != '0) ? first_from(slot_unclaimed, slot_r) :
        first_from(slot_qualifies, slot_r);
    offer_valid_nxt = (slot_qualifies != '0);
    offer_port_nxt  = calendar_r[offer_slot];
  end

  // Decode per-port events
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      offer_hit[port]  = offer_valid_nxt && (int'(offer_port_nxt) == port);
      refuse_hit[port] = i_offer_done && !i_offer_taken && (int'(i_offer_port) == port);
      answer_hit[port] = i_offer_done && (int'(i_offer_port) == port);
      empty_hit[port]  = i_deq_valid && i_deq_empty && (int'(i_deq_port) == port);
      send_hit[port]   = i_deq_valid && !i_deq_empty && (int'(i_deq_port) == port);
      crd_seen[port]   = crd_valid_r && (int'(crd_port_r) == port);
    end
  end

  // Step the calendar pointer and register the offer, also as one bit per port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r          <= '0;
      offer_valid_r   <= 1'b0;
      offer_port_r    <= '0;
      offer_pending_r <= '0;
    end else begin
      slot_r          <= slot_r + 1'b1;
      offer_valid_r   <= offer_valid_nxt;
      offer_port_r    <= offer_port_nxt;
      offer_pending_r <= offer_hit;
    end
  end

  // Count unanswered offers and keep what the last answer left
  // A port without backlog has nothing left, which also clears a count that descriptors
  // leaving without a pick (a walk, a block) have made too high.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      unanswered_nxt[port] = unanswered[port] - OFFER_LEFT_W'(answer_hit[port]);
      if (!i_port_backlog[port]) begin
        left_nxt[port] = '0;
      end else if (answer_hit[port] && i_offer_counted) begin
        left_nxt[port] = i_offer_left;
      end else begin
        left_nxt[port] = left_r[port];
      end
    end
  end

  // Compare what is left with the unanswered count ahead, with and without an
  // offer made in this cycle, so that the offer choice only selects
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      room_idle_r    <= '1;
      room_offered_r <= '0;
      for (int port = 0; port < PORTS; port++) begin
        unanswered_r[port] <= '0;
        left_r[port]       <= '0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        logic [OFFER_LEFT_W-1:0] offered;
        offered = unanswered_nxt[port] + 1'b1;
        unanswered_r[port]   <= unanswered_nxt[port];
        left_r[port]         <= left_nxt[port];
        room_idle_r[port]    <= (unanswered_nxt[port] == '0) || (left_nxt[port] > unanswered_nxt[port]);
        room_offered_r[port] <= (offered == '0) || (left_nxt[port] > offered);
      end
    end
  end

  // Write calendar slots, or install the shadow calendar
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
        calendar_r[slot] <= PORT_W'(slot);
      end
    end else if (switch_install) begin
      calendar_r <= shadow_calendar;
    end else if (calendar_write) begin
      calendar_r[cfg_slot] <= i_cfg_req.data[PORT_W-1:0];
    end
  end

  // Register credit returns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_valid_r <= 1'b0;
      crd_port_r  <= '0;
      crd_count_r <= '0;
    end else begin
      crd_valid_r <= i_crd_valid && (int'(i_crd_port) < PORTS);
      crd_port_r  <= i_crd_port;
      crd_count_r <= i_crd_count;
    end
  end

  // Take the consumed count and its step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crd_apply_r      <= 1'b0;
      crd_apply_port_r <= '0;
      crd_delta_r      <= '0;
      for (int port = 0; port < PORTS; port++) begin
        consumed_r[port] <= '0;
      end
    end else begin
      crd_apply_r      <= crd_valid_r;
      crd_apply_port_r <= crd_port_r;
      crd_delta_r      <= crd_count_r - consumed_r[crd_port_r];
      if (crd_valid_r) begin
        consumed_r[crd_port_r] <= crd_count_r;
      end
    end
  end

  // Stage limit writes and the switch's new limits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_apply_r   <= '0;
      limit_install_r <= 1'b0;
      limit_new_r     <= '0;
      for (int port = 0; port < PORTS; port++) begin
        limit_delta_r[port] <= '0;
      end
    end else begin
      limit_install_r <= switch_prepare;
      limit_new_r     <= i_cfg_req.data[CREDIT_W-1:0];
      for (int port = 0; port < PORTS; port++) begin
        limit_apply_r[port] <= switch_prepare || (limit_write && (int'(cfg_port) == port));
        limit_delta_r[port] <= switch_prepare ?
            balance_t'(shadow_limit[port]) - balance_t'(limit_r[port]) :
            balance_t'(i_cfg_req.data[CREDIT_W-1:0]) - balance_t'(limit_r[port]);
      end
    end
  end

  // Update credit balances
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        limit_r[port]    <= LIMIT_RESET;
        balance_r[port]  <= balance_t'(LIMIT_RESET);
        sent_r[port]     <= '0;
        reserved_r[port] <= '0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        balance_t base;
        base = balance_r[port] + balance_t'(refuse_hit[port]) + balance_t'(empty_hit[port]);
        if (crd_apply_r && (int'(crd_apply_port_r) == port)) begin
          base = base + balance_t'(crd_delta_r);
        end
        if (limit_apply_r[port]) begin
          base = base + limit_delta_r[port];
          limit_r[port] <= limit_install_r ? shadow_limit[port] : limit_new_r;
        end
        balance_r[port] <= offer_pending_r[port] ? base - balance_t'(1) : base;
        reserved_r[port] <= reserved_r[port] + CREDIT_W'(offer_pending_r[port])
            - CREDIT_W'(refuse_hit[port]) - CREDIT_W'(empty_hit[port]) - CREDIT_W'(send_hit[port]);
        sent_r[port] <= sent_r[port] + CREDIT_W'(send_hit[port]);
      end
    end
  end

  // Every offered pick has come back
  always_comb begin
    o_quiet = !offer_valid_r;
    for (int port = 0; port < PORTS; port++) begin
      if (reserved_r[port] != '0) o_quiet = 1'b0;
    end
  end

  // Take a local copy of the interval
  // A switch must not wait forever on a lost return, so ports that it holds
  // keep a repeat interval of their own while the resync interval is 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      interval_r  <= '0;
      resync_on_r <= 1'b0;
    end else begin
      interval_r  <= (i_gcfg.resync_interval != '0) ? i_gcfg.resync_interval : SWITCH_RESYNC;
      resync_on_r <= (i_gcfg.resync_interval != '0);
    end
  end

  // Pick one due port in turn
  always_comb begin
    sync_due_wide = '0;
    for (int port = 0; port < PORTS; port++) begin
      outstanding_nz[port] = (sent_r[port] != consumed_r[port]);
      port_reserved[port] = (reserved_r[port] != '0) || offer_pending_r[port];
      sync_due[port] = i_datapath_ready && outstanding_nz[port]
          && (((resync_on_r || switch_stop[port]) && idle_expired_r[port]) || switch_sync[port]);
      sync_due_wide[port] = sync_due[port];
    end
    sync_pick = first_from(sync_due_wide, sync_next_r);
    for (int port = 0; port < PORTS; port++) begin
      sync_hit[port] = sync_due[port] && (int'(sync_pick) == port);
      idle_restart[port] = !outstanding_nz[port] || crd_seen[port] || sync_hit[port];
    end
  end

  // Time ports waiting for a return
  // The interval compare is registered to keep it off the grant path, so a
  // port is due one cycle after its idle time reaches the interval.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        idle_r[port]         <= '0;
        idle_expired_r[port] <= 1'b0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        idle_expired_r[port] <= !idle_restart[port] && (idle_r[port] >= interval_r);
        if (idle_restart[port]) begin
          idle_r[port] <= '0;
        end else if (idle_r[port] != '1) begin
          idle_r[port] <= idle_r[port] + 1'b1;
        end
      end
    end
  end

  // Issue one sync request per cycle, ports in turn
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_valid_r  <= 1'b0;
      sync_port_r   <= '0;
      sync_next_r   <= '0;
      cnt_resyncs_r <= '0;
    end else begin
      sync_valid_r <= (sync_due != '0);
      sync_port_r  <= PORT_W'(sync_pick);
      if (sync_due != '0) begin
        sync_next_r   <= sync_pick + 1'b1;
        cnt_resyncs_r <= cnt_resyncs_r + 1'b1;
      end
    end
  end

  // Forward sent descriptors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deq_valid_r <= 1'b0;
      cnt_sent_r  <= '0;
    end else begin
      deq_valid_r <= i_deq_valid && !i_deq_empty;
      if (i_deq_valid && !i_deq_empty) begin
        cnt_sent_r <= cnt_sent_r + 1'b1;
      end
    end
  end

  // Descriptor data needs no reset
  always_ff @(posedge i_clk) begin
    if (i_deq_valid && !i_deq_empty) begin
      deq_port_r <= i_deq_port;
      deq_desc_r <= i_deq_desc;
    end
  end

  // Run the layout switch
  stm_pacer_switch #(
      .PORTS(PORTS)
  ) u_switch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg_req(i_cfg_req),
      .o_cfg_rsp(switch_cfg_rsp),
      .i_calendar_write(calendar_write),
      .i_limit_write(limit_write && !switch_busy),
      .i_calendar(calendar_r),
      .i_limit(limit_r),
      .o_calendar(shadow_calendar),
      .o_limit(shadow_limit),
      .i_port_reserved(port_reserved),
      .i_port_outstanding(outstanding_nz),
      .i_sync_hit(sync_hit),
      .o_stop(switch_stop),
      .o_sync(switch_sync),
      .o_prepare(switch_prepare),
      .o_install(switch_install),
      .o_busy(switch_busy),
      .o_switch_scan(o_switch_scan),
      .i_switch_scan_done(i_switch_scan_done),
      .i_switch_ports(i_switch_ports),
      .i_switch_done(i_switch_done)
  );

  // Answer table accesses
  always_comb begin
    cfg_rsp_nxt = '0;
    if (cfg_port_hit) begin
      cfg_rsp_nxt.ack   = 1'b1;
      cfg_rsp_nxt.error = !cfg_port_in_range || (i_cfg_req.write && limit_refused);
      if (cfg_port_in_range && !i_cfg_req.write) begin
        cfg_rsp_nxt.data[15:0]  = limit_r[cfg_port];
        cfg_rsp_nxt.data[31:16] = sent_r[cfg_port];
        cfg_rsp_nxt.data[47:32] = consumed_r[cfg_port];
      end
    end else if (cfg_calendar_hit) begin
      cfg_rsp_nxt.ack   = 1'b1;
      cfg_rsp_nxt.error = !cfg_slot_in_range || (i_cfg_req.write && switch_busy);
      if (cfg_slot_in_range && !i_cfg_req.write) begin
        cfg_rsp_nxt.data[PORT_W-1:0] = calendar_r[cfg_slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rsp_r <= '0;
    end else begin
      cfg_rsp_r <= cfg_rsp_nxt;
    end
  end

  // Only the resync interval is used here
  logic unused_gcfg;
  assign unused_gcfg = ^{i_gcfg.timeout, i_gcfg.watchdog_interval, i_gcfg.shared_max,
                         i_gcfg.engine_lifetime};

  // Outputs
  assign o_offer_valid = offer_valid_r;
  assign o_offer_port = offer_port_r;
  assign o_deq_valid = deq_valid_r;
  assign o_deq_port = deq_port_r;
  assign o_deq_desc = deq_desc_r;
  assign o_sync_valid = sync_valid_r;
  assign o_sync_port = sync_port_r;
  assign o_resync_evt = sync_valid_r;
  assign o_cfg_rsp = cfg_rsp_r | switch_cfg_rsp;
  assign o_switch_busy = switch_busy;
  assign o_switch_install = switch_install;
  assign o_cnt.sent = cnt_sent_r;
  assign o_cnt.resyncs = cnt_resyncs_r;

`ifndef SYNTHESIS
  // Assertion helpers
  // A limit lowered while picks are in flight lets those picks go out over
  // the new limit, so the send check is relaxed until the port drains.
  logic [PORTS-1:0] limit_cut_r;
  logic [PORTS-1:0] balance_matches;
  logic [PORTS-1:0] send_in_limit;
  logic [PORTS-1:0] release_in_flight;
  logic [PORTS_MAX-1:0] room_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_cut_r <= '0;
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        if (limit_apply_r[port] && (limit_delta_r[port] < 0)) begin
          limit_cut_r[port] <= 1'b1;
        end else if ((reserved_r[port] == '0) && !offer_pending_r[port]) begin
          limit_cut_r[port] <= 1'b0;
        end
      end
    end
  end

  // The registered offer is in neither the balance nor the reservation, so
  // the two still add up to the limit
  always_comb begin
    room_now = '0;
    for (int port = 0; port < PORTS; port++) begin
      logic     [CREDIT_W-1:0] outstanding;
      balance_t                pending;
      room_now[port] = (unanswered[port] == '0) || (left_r[port] > unanswered[port]);
      outstanding = sent_r[port] - consumed_r[port];
      pending = (crd_apply_r && (int'(crd_apply_port_r) == port)) ?
          balance_t'(crd_delta_r) : balance_t'(0);
      balance_matches[port] = (balance_r[port] + pending) ==
          (balance_t'(limit_r[port]) - balance_t'(outstanding) - balance_t'(reserved_r[port]));
      send_in_limit[port] = !send_hit[port] || limit_cut_r[port] || (outstanding < limit_r[port]);
      release_in_flight[port] = (reserved_r[port] + CREDIT_W'(offer_pending_r[port])
          >= CREDIT_W'(refuse_hit[port])
          + CREDIT_W'(empty_hit[port]) + CREDIT_W'(send_hit[port]));
    end
  end

  // Credit accounting
  for (genvar port = 0; port < PORTS; port++) begin : gen_port_checks
    balance_consistent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) balance_matches[port]);

    send_within_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) send_in_limit[port]);

    release_has_reservation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) release_in_flight[port]);

    answer_has_offer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        answer_hit[port] |-> (unanswered[port] != '0));
  end

  // Offer rules
  offer_pending_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_pending_r == (PORTS'(offer_valid_r) << offer_port_r));

  claim_room_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_unclaimed == (port_qualifies & room_now));

  one_offer_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(offer_hit));

  offer_qualified :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      offer_valid_nxt |-> (i_datapath_ready && i_pick_ready
          && i_port_backlog[offer_port_nxt]
          && ((balance_r[offer_port_nxt] - balance_t'(offer_pending_r[offer_port_nxt])) > balance_t'(0))
          && !switch_stop[offer_port_nxt]));

  offer_port_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_offer_valid |-> (int'(o_offer_port) < PORTS));

  // Sync requests
  sync_only_when_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sync_due != '0) |-> outstanding_nz[sync_pick]);

  one_sync_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(sync_hit));
`endif

endmodule
