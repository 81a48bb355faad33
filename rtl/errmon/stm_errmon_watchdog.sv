// Stuck-queue watchdog

module stm_errmon_watchdog
  import stm_pkg::*;
#(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS  = 16
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_init_done,
    input  logic      [       31:0] i_interval,
    // Notices and dequeues of the buffer manager
    input  logic                    i_notice_valid,
    input  logic      [QUEUE_W-1:0] i_notice_queue,
    input  logic      [GROUP_W-1:0] i_notice_group,
    // Group changes taken by the scheduler
    input  logic                    i_regroup_valid,
    input  logic      [QUEUE_W-1:0] i_regroup_queue,
    input  logic      [GROUP_W-1:0] i_regroup_group,
    input  logic                    i_deq_valid,
    input  logic      [QUEUE_W-1:0] i_deq_queue,
    input  logic                    i_deq_last,
    input  logic      [ QUEUES-1:0] i_quarantined,
    // Queues held back by their own shaper or by their group's or port's are
    // not flagged, nor are queues whose port takes part in a layout switch
    input  logic      [ QUEUES-1:0] i_held,
    input  logic      [ GROUPS-1:0] i_group_held,
    input  logic      [  PORTS-1:0] i_port_held,
    input  stm_port_t [ GROUPS-1:0] i_group_port,
    input  logic                    i_switch_busy,
    input  logic      [  PORTS-1:0] i_switch_ports,
    // A flush empties its queue when it takes its state, and its queue is not
    // flagged while it runs
    input  logic                    i_flush_active,
    input  logic      [QUEUE_W-1:0] i_flush_queue,
    input  logic                    i_flush_taken,
    // Flagged queue, one pulse each
    output logic                    o_stuck_valid,
    output logic      [QUEUE_W-1:0] o_stuck_queue
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int EVENTS = 2;
  localparam int EVENT_RISE = 0;
  localparam int EVENT_PICK = 1;
  localparam int SPILL_DEPTH = 4;
  localparam int SPILL_W = QUEUE_AW + TIME_W;
  localparam int FLAG_W = TIME_W + 1;
  localparam int MAPS = 2;
  localparam int MAP_NOTICE = 0;
  localparam int MAP_REGROUP = 1;
  localparam int MAP_SPILL_W = QUEUE_AW + GROUP_W;
  localparam int GINDEX_W = $clog2(GROUPS);
  localparam int PINDEX_W = $clog2(PORTS);

  typedef logic [QUEUE_AW-1:0] queue_addr_t;
  typedef logic [TIME_W-1:0] stamp_t;

  function automatic queue_addr_t queue_addr(input logic [QUEUE_W-1:0] queue);
    return queue[QUEUE_AW-1:0];
  endfunction

  // Queue and time of the previous flag
  typedef struct packed {
    logic   valid;
    stamp_t start;
  } flag_t;

  // ---------------------------------------------------------------------------
  // Time and initialization sweep
  // ---------------------------------------------------------------------------

  stamp_t      now_r;
  logic        flag_ready;
  logic        init_done_r;
  queue_addr_t init_r;
  logic        init_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r       <= '0;
      init_done_r <= 1'b0;
      init_r      <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (!init_done_r && init_ready) begin
        init_r <= init_r + 1'b1;
        if (int'(init_r) == QUEUES - 1) begin
          init_done_r <= 1'b1;
        end
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Backlog of every queue
  // ---------------------------------------------------------------------------

  // A notice ordered after a dequeue of the same cycle leaves backlog
  logic [QUEUES-1:0] backlog_r;
  logic              rise;

  assign rise = i_notice_valid && !backlog_r[queue_addr(i_notice_queue)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      backlog_r <= '0;
    end else begin
      if (i_deq_valid && i_deq_last) begin
        backlog_r[queue_addr(i_deq_queue)] <= 1'b0;
      end
      if (i_flush_taken) begin
        backlog_r[queue_addr(i_flush_queue)] <= 1'b0;
      end
      if (i_notice_valid) begin
        backlog_r[queue_addr(i_notice_queue)] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Time of the last backlog start and of the last pick of each queue
  // ---------------------------------------------------------------------------

  logic        [ EVENTS-1:0] event_valid;
  queue_addr_t               event_addr  [EVENTS];
  logic        [ EVENTS-1:0] stamp_we;
  queue_addr_t               stamp_waddr [EVENTS];
  stamp_t                    stamp_wdata [EVENTS];
  logic        [ EVENTS-1:0] stamp_ready;
  stamp_t                    stamp_rd    [EVENTS];
  logic        [ EVENTS-1:0] spill_push;
  logic        [ EVENTS-1:0] spill_pop;
  logic        [ EVENTS-1:0] spill_empty;
  logic        [ EVENTS-1:0] spill_full;
  logic        [SPILL_W-1:0] spill_head  [EVENTS];
  logic                      sweep_read;
  queue_addr_t               visit_r;

  assign event_valid[EVENT_RISE] = rise;
  assign event_addr[EVENT_RISE]  = queue_addr(i_notice_queue);
  assign event_valid[EVENT_PICK] = i_deq_valid;
  assign event_addr[EVENT_PICK]  = queue_addr(i_deq_queue);

  // Write an event at once, or keep it in a small spill FIFO while the RAM
  // refuses. The sweep reads nothing while a spill FIFO holds an event, so
  // the RAM drains it and no read can miss it.
  for (genvar index = 0; index < EVENTS; index++) begin : g_stamp
    logic [$clog2(SPILL_DEPTH):0] spill_count;

    always_comb begin
      if (!init_done_r) begin
        stamp_we[index]    = 1'b1;
        stamp_waddr[index] = init_r;
        stamp_wdata[index] = '0;
      end else if (!spill_empty[index]) begin
        stamp_we[index]    = 1'b1;
        stamp_waddr[index] = spill_head[index][SPILL_W-1-:QUEUE_AW];
        stamp_wdata[index] = spill_head[index][TIME_W-1:0];
      end else begin
        stamp_we[index]    = event_valid[index];
        stamp_waddr[index] = event_addr[index];
        stamp_wdata[index] = now_r;
      end
      spill_pop[index] = init_done_r && !spill_empty[index] && stamp_ready[index];
      spill_push[index] = init_done_r && event_valid[index]
                        && !(spill_empty[index] && stamp_ready[index]);
    end

    stm_fifo #(
        .WIDTH(SPILL_W),
        .DEPTH(SPILL_DEPTH)
    ) u_spill (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (spill_push[index]),
        .i_data ({event_addr[index], now_r}),
        .i_pop  (spill_pop[index]),
        .o_data (spill_head[index]),
        .o_empty(spill_empty[index]),
        .o_full (spill_full[index]),
        .o_count(spill_count)
    );

    stm_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH(TIME_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(sweep_read),
        .i_rd_addr(visit_r),
        .o_rd_data(stamp_rd[index]),
        .i_wr_en(stamp_we[index]),
        .i_wr_addr(stamp_waddr[index]),
        .i_wr_data(stamp_wdata[index]),
        .o_wr_ready(stamp_ready[index])
    );

    spill_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        spill_push[index] |-> (!spill_full[index] || spill_pop[index]));

    spill_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(spill_count) <= SPILL_DEPTH);
  end

  // ---------------------------------------------------------------------------
  // Queue-to-group map
  // ---------------------------------------------------------------------------

  // Notices and group changes write two RAMs, one writer each, as in the
  // scheduler's own map. A bit per queue tells which one holds its latest group.
  logic        [       MAPS-1:0] map_valid;
  queue_addr_t                   map_addr        [MAPS];
  logic        [    GROUP_W-1:0] map_group       [MAPS];
  logic        [       MAPS-1:0] map_we;
  queue_addr_t                   map_waddr       [MAPS];
  logic        [    GROUP_W-1:0] map_wdata       [MAPS];
  logic        [       MAPS-1:0] map_ready;
  logic        [    GROUP_W-1:0] map_rd          [MAPS];
  logic        [       MAPS-1:0] map_spill_push;
  logic        [       MAPS-1:0] map_spill_pop;
  logic        [       MAPS-1:0] map_spill_empty;
  logic        [       MAPS-1:0] map_spill_full;
  logic        [MAP_SPILL_W-1:0] map_spill_head  [MAPS];
  logic        [     QUEUES-1:0] live_r;

  assign map_valid[MAP_NOTICE]  = i_notice_valid;
  assign map_addr[MAP_NOTICE]   = queue_addr(i_notice_queue);
  assign map_group[MAP_NOTICE]  = i_notice_group;
  assign map_valid[MAP_REGROUP] = i_regroup_valid;
  assign map_addr[MAP_REGROUP]  = queue_addr(i_regroup_queue);
  assign map_group[MAP_REGROUP] = i_regroup_group;

  // A group change after a notice in one cycle is the newer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      if (i_notice_valid) begin
        live_r[map_addr[MAP_NOTICE]] <= 1'b0;
      end
      if (i_regroup_valid) begin
        live_r[map_addr[MAP_REGROUP]] <= 1'b1;
      end
    end
  end

  for (genvar index = 0; index < MAPS; index++) begin : g_map
    logic [$clog2(SPILL_DEPTH):0] spill_count;

    always_comb begin
      if (!init_done_r) begin
        map_we[index]    = 1'b1;
        map_waddr[index] = init_r;
        map_wdata[index] = '0;
      end else if (!map_spill_empty[index]) begin
        map_we[index]    = 1'b1;
        map_waddr[index] = map_spill_head[index][MAP_SPILL_W-1-:QUEUE_AW];
        map_wdata[index] = map_spill_head[index][GROUP_W-1:0];
      end else begin
        map_we[index]    = map_valid[index];
        map_waddr[index] = map_addr[index];
        map_wdata[index] = map_group[index];
      end
      map_spill_pop[index] = init_done_r && !map_spill_empty[index] && map_ready[index];
      map_spill_push[index] = init_done_r && map_valid[index]
                            && !(map_spill_empty[index] && map_ready[index]);
    end

    stm_fifo #(
        .WIDTH(MAP_SPILL_W),
        .DEPTH(SPILL_DEPTH)
    ) u_spill (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (map_spill_push[index]),
        .i_data ({map_addr[index], map_group[index]}),
        .i_pop  (map_spill_pop[index]),
        .o_data (map_spill_head[index]),
        .o_empty(map_spill_empty[index]),
        .o_full (map_spill_full[index]),
        .o_count(spill_count)
    );

    stm_ram_1r1w #(
        .DEPTH(QUEUES),
        .WIDTH(GROUP_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(sweep_read),
        .i_rd_addr(visit_r),
        .o_rd_data(map_rd[index]),
        .i_wr_en(map_we[index]),
        .i_wr_addr(map_waddr[index]),
        .i_wr_data(map_wdata[index]),
        .o_wr_ready(map_ready[index])
    );

    map_spill_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        map_spill_push[index] |-> (!map_spill_full[index] || map_spill_pop[index]));

    map_spill_count_bounded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(spill_count) <= SPILL_DEPTH);
  end

  assign init_ready = &stamp_ready && &map_ready && flag_ready;

  // ---------------------------------------------------------------------------
  // Sweep: read at S0, take the later start at S1, decide and flag at S2
  // ---------------------------------------------------------------------------

  logic                       advance;
  logic                       flag_we;
  queue_addr_t                flag_waddr;
  flag_t                      flag_wdata;
  flag_t                      flag_rd;
  logic                       s1_valid_r;
  queue_addr_t                s1_queue_r;
  logic                       s1_recent_r;
  logic                       s1_recent;
  stamp_t                     s1_start;
  logic                       s2_valid_r;
  queue_addr_t                s2_queue_r;
  logic                       s2_recent_r;
  logic                       s2_recent;
  stamp_t                     s2_start_r;
  flag_t                      s2_flag_r;
  logic                       s2_backlog_r;
  logic                       s2_stuck;
  stamp_t                     bound_r;
  logic                       bound_ok_r;
  logic                       interval_on_r;
  logic                       s2_interval_on_r;
  logic                       s2_old_r;
  logic                       s1_fwd_r;
  logic        [ GROUP_W-1:0] s1_fwd_group_r;
  logic        [ GROUP_W-1:0] s1_group;
  logic        [ GROUP_W-1:0] s1_group_now;
  logic        [ GROUP_W-1:0] s2_group_r;
  logic        [PINDEX_W-1:0] s2_port_r;
  logic                       s2_parent_held;

  // The newest group of a queue from the map writes of one cycle
  function automatic logic map_hit(input queue_addr_t queue, input logic [MAPS-1:0] valid,
                                   input queue_addr_t addr[MAPS]);
    return (valid[MAP_NOTICE] && (addr[MAP_NOTICE] == queue))
        || (valid[MAP_REGROUP] && (addr[MAP_REGROUP] == queue));
  endfunction

  function automatic logic [GROUP_W-1:0] map_newest(
      input queue_addr_t queue, input logic [MAPS-1:0] valid, input queue_addr_t addr[MAPS],
      input logic [GROUP_W-1:0] group[MAPS]);
    return (valid[MAP_REGROUP] && (addr[MAP_REGROUP] == queue)) ? group[MAP_REGROUP]
                                                                 : group[MAP_NOTICE];
  endfunction

  // An event of the visited queue in a cycle between its read and its
  // decision is not in the words read, so it cancels the decision
  function automatic logic touched(input queue_addr_t queue, input logic [EVENTS-1:0] valid,
                                   input queue_addr_t addr[EVENTS]);
    logic result;
    result = 1'b0;
    for (int index = 0; index < EVENTS; index++) begin
      result |= valid[index] && (addr[index] == queue);
    end
    return result;
  endfunction

  // Hold the sweep while the flag RAM refuses writes, whether or not S2 flags.
  // A stall on the decision itself would put the age compare in front of
  // every RAM's read enable.
  assign advance = flag_ready;
  assign sweep_read = init_done_r && advance && (&spill_empty) && (&map_spill_empty);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r <= '0;
    end else if (sweep_read) begin
      visit_r <= visit_r + 1'b1;
    end
  end

  assign s1_recent = s1_recent_r || touched(s1_queue_r, event_valid, event_addr);
  assign s1_start  = (stamp_rd[EVENT_RISE] > stamp_rd[EVENT_PICK]) ? stamp_rd[EVENT_RISE]
                                                                  : stamp_rd[EVENT_PICK];
  assign s2_recent = s2_recent_r || touched(s2_queue_r, event_valid, event_addr);

  // Take the group that a map write of the read's cycle or of this one brings,
  // because the RAM read misses it
  assign s1_group = s1_fwd_r ? s1_fwd_group_r
                  : (live_r[s1_queue_r] ? map_rd[MAP_REGROUP] : map_rd[MAP_NOTICE]);
  assign s1_group_now = map_hit(
      s1_queue_r, map_valid, map_addr
  ) ? map_newest(
      s1_queue_r, map_valid, map_addr, map_group
  ) : s1_group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_fwd_r <= 1'b0;
    end else if (advance) begin
      s1_fwd_r <= map_hit(visit_r, map_valid, map_addr);
    end else begin
      s1_fwd_r <= s1_fwd_r || map_hit(s1_queue_r, map_valid, map_addr);
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_fwd_group_r <= map_newest(visit_r, map_valid, map_addr, map_group);
      s2_group_r <= s1_group_now;
      s2_port_r <= PINDEX_W'(i_group_port[GINDEX_W'(s1_group_now)]);
    end else if (map_hit(s1_queue_r, map_valid, map_addr)) begin
      s1_fwd_group_r <= map_newest(s1_queue_r, map_valid, map_addr, map_group);
    end
  end

  // A parked group or port, or a port in a layout switch, holds the queue back
  assign s2_parent_held = i_group_held[GINDEX_W'(s2_group_r)] || i_port_held[s2_port_r]
                       || (i_switch_busy && i_switch_ports[s2_port_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= 1'b0;
      s1_recent_r <= 1'b0;
      s2_valid_r  <= 1'b0;
      s2_recent_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r  <= sweep_read;
      s1_recent_r <= touched(visit_r, event_valid, event_addr);
      s2_valid_r  <= s1_valid_r;
      s2_recent_r <= s1_recent;
    end else begin
      s1_recent_r <= s1_recent;
      s2_recent_r <= s2_recent;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_queue_r   <= visit_r;
      s2_queue_r   <= s1_queue_r;
      s2_start_r   <= s1_start;
      s2_flag_r    <= flag_rd;
      s2_backlog_r <= backlog_r[s1_queue_r];
    end
  end

  // Decide a cycle ahead whether the start at S2 is old enough
  // The latest start that has waited the interval in the next cycle is kept
  // in a register, so S2 compares its start with it at S1 and the decision
  // takes a register. The interval is used two cycles late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r          <= '0;
      bound_ok_r       <= 1'b0;
      interval_on_r    <= 1'b0;
      s2_interval_on_r <= 1'b0;
      s2_old_r         <= 1'b0;
    end else begin
      bound_r          <= now_r + stamp_t'(2) - stamp_t'(i_interval);
      bound_ok_r       <= ({1'b0, now_r} + (TIME_W + 1)'(2)) >= (TIME_W + 1)'(i_interval);
      interval_on_r    <= (i_interval != '0);
      s2_interval_on_r <= interval_on_r;
      if (advance) begin
        s2_old_r <= bound_ok_r && (stamp_rd[EVENT_RISE] <= bound_r)
                 && (stamp_rd[EVENT_PICK] <= bound_r);
      end else begin
        s2_old_r <= bound_ok_r && (s2_start_r <= bound_r);
      end
    end
  end

  // Flag a backlogged queue that waited the interval, once per start
  assign s2_stuck = s2_valid_r && s2_backlog_r && !i_quarantined[s2_queue_r] && !i_held[s2_queue_r]
                  && !s2_parent_held
                  && !s2_recent
                  && !(i_flush_active && (queue_addr(
      i_flush_queue
  ) == s2_queue_r)) && s2_interval_on_r && s2_old_r &&
      !(s2_flag_r.valid && (s2_flag_r.start == s2_start_r));

  always_comb begin
    if (!init_done_r) begin
      flag_we    = 1'b1;
      flag_waddr = init_r;
      flag_wdata = '0;
    end else begin
      flag_we          = s2_stuck;
      flag_waddr       = s2_queue_r;
      flag_wdata.valid = 1'b1;
      flag_wdata.start = s2_start_r;
    end
  end

  stm_ram_1r1w #(
      .DEPTH(QUEUES),
      .WIDTH(FLAG_W)
  ) u_flag (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(sweep_read),
      .i_rd_addr(visit_r),
      .o_rd_data(flag_rd),
      .i_wr_en(flag_we),
      .i_wr_addr(flag_waddr),
      .i_wr_data(flag_wdata),
      .o_wr_ready(flag_ready)
  );

  assign o_stuck_valid = s2_stuck && flag_ready;
  assign o_stuck_queue = QUEUE_W'(s2_queue_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A flagged queue has waited at least the interval, as the sweep takes it
  logic [31:0] interval_d1_r;
  logic [31:0] interval_d2_r;

  always_ff @(posedge i_clk) begin
    interval_d1_r <= i_interval;
    interval_d2_r <= interval_d1_r;
  end

  flag_after_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stuck_valid |-> (now_r - s2_start_r) >= stamp_t'(interval_d2_r));

  age_decided_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && $past(i_rst_n, 2)) |-> (s2_old_r == ((now_r - s2_start_r) >= stamp_t'(interval_d2_r)))
      && (s2_interval_on_r == (interval_d2_r != '0)));
`endif

  no_flag_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stuck_valid |-> init_done_r);

  no_quarantined_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stuck_valid |-> !i_quarantined[s2_queue_r]);

endmodule
