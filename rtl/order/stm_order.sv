// Ordered release

module stm_order
  import stm_pkg::*;
  import stm_order_pkg::*;
#(
    parameter int FLOWS = 4096,
    parameter int ROB_ENTRIES = 1024,
    parameter int HOLD_RANGES = 64
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_datapath_ready,
    input  logic                          i_restart,
    output logic                          o_init_done,
    output logic                          o_quiet,
    // Ticket requests
    input  logic                          i_tkt_valid,
    input  logic           [  FLOW_W-1:0] i_tkt_flow,
    output logic                          o_tkt_ready,
    output logic                          o_tkt_rsp_valid,
    output logic           [  FLOW_W-1:0] o_tkt_rsp_flow,
    output logic           [TICKET_W-1:0] o_tkt_rsp_ticket,
    // Completions
    input  logic                          i_cpl_valid,
    output logic                          o_cpl_ready,
    input  logic           [  FLOW_W-1:0] i_cpl_flow,
    input  logic           [TICKET_W-1:0] i_cpl_ticket,
    input  logic                          i_cpl_skip,
    input  logic           [  DESC_W-1:0] i_cpl_desc,
    // Enqueue
    output logic                          o_enq_valid,
    output stm_desc_t                     o_enq_desc,
    input  logic                          i_enq_ready,
    // Configuration and status
    input  stm_cfg_req_t                  i_cfg_req,
    output stm_cfg_rsp_t                  o_cfg_rsp,
    input  stm_gcfg_t                     i_gcfg,
    output stm_order_cnt_t                o_cnt,
    output logic                          o_reject_evt,
    // Timeout and late reports
    output logic                          o_timeout_valid,
    output logic           [  FLOW_W-1:0] o_timeout_flow,
    output logic           [TICKET_W-1:0] o_timeout_ticket,
    output logic                          o_late_valid,
    output logic           [  FLOW_W-1:0] o_late_flow,
    output logic           [TICKET_W-1:0] o_late_ticket,
    // ECC events of the ROB descriptor RAM
    output stm_ecc_evt_t                  o_ecc_rob
);

  localparam int FLOW_IDX_W = (FLOWS > 1) ? $clog2(FLOWS) : 1;
  localparam int ENTRY_W = (ROB_ENTRIES > 1) ? $clog2(ROB_ENTRIES) : 1;
  localparam int ISSUE_W = $bits(stm_flow_issue_t);
  localparam int MODE_W = $bits(stm_flow_mode_t);
  localparam int WQ_DEPTH = 4;
  localparam int WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int DQ_DEPTH = 4;
  localparam int DQ_COUNT_W = $clog2(DQ_DEPTH + 1);
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam int TICKET_RESERVE = 4;
  localparam int MQ_DEPTH = 6;
  localparam int MQ_COUNT_W = $clog2(MQ_DEPTH + 1);
  localparam int AGE_W = 5;
  localparam int WAIT_DEPTH = 2;
  localparam int WAIT_W = $clog2(WAIT_DEPTH + 1);
  localparam int CACHE_ENTRIES = 4;
  localparam int CACHE_W = $clog2(CACHE_ENTRIES);

  typedef enum logic [2:0] {
    CFG_IDLE,
    CFG_ISSUE,
    CFG_LOOKUP,
    CFG_SERVE,
    CFG_READ,
    CFG_REPLY
  } cfg_state_e;

  // Initialization sweep
  logic                              sweep_done_r;
  logic            [ FLOW_IDX_W-1:0] sweep_addr_r;
  logic                              sweep_step;
  logic                              running;
  logic                              clear_n;
  logic                              releasable;
  logic                              resweep_r;
  logic                              copy_read;
  logic                              copy_valid_r;
  logic            [ FLOW_IDX_W-1:0] copy_addr_r;
  logic                              reads_done_r;
  logic                              copy_ready;
  logic                              open_ready;

  // Issue pipeline
  logic                              tkt_fire;
  logic                              cfg_issue_slot;
  logic                              cfg_issue_fire;
  logic                              issue_fire;
  logic            [ FLOW_IDX_W-1:0] issue_addr;
  logic                              i1_valid_r;
  logic                              i1_cfg_r;
  logic            [     FLOW_W-1:0] i1_flow_r;
  logic            [ FLOW_IDX_W-1:0] i1_index;
  stm_flow_issue_t                   issue_ram_data;
  stm_flow_issue_t                   issue_fwd_data;
  logic                              issue_fwd_hit;
  stm_flow_issue_t                   issue_record;
  stm_flow_issue_t                   issue_update;
  logic                              issue_push;
  logic            [   TICKET_W-1:0] issue_ticket;
  logic                              issue_ordered;
  logic                              flow_pending;
  logic                              retire;
  logic            [   TICKET_W-1:0] boundary_distance;
  logic                              i2_retire_r;
  stm_flow_mode_t                    i2_mode_r;
  logic            [      AGE_W-1:0] i2_age_r;
  logic                              hold;
  logic                              open_wait;
  logic                              boundary_stall;
  logic                              i1_wait;
  logic                              i1_issue;
  logic                              i1_replay_r;
  logic                              squash_i0;
  logic                              replay_fire;
  logic            [     WAIT_W-1:0] wait_count_r;
  logic            [     WAIT_W-1:0] wait_count_nxt;
  logic            [     FLOW_W-1:0] wait_flow_r        [WAIT_DEPTH];
  logic                              wait_head_r;
  logic            [     FLOW_W-1:0] wait_oldest;
  logic                              i2_valid_r;
  logic                              i2_alloc_r;
  logic            [     FLOW_W-1:0] i2_flow_r;
  logic            [   TICKET_W-1:0] i2_ticket_r;
  logic            [    ENTRY_W-1:0] i2_entry_r;
  logic            [    ENTRY_W-1:0] i2_pred_r;
  logic                              rsp_valid_r;
  logic            [     FLOW_W-1:0] rsp_flow_r;
  logic            [   TICKET_W-1:0] rsp_ticket_r;
  logic            [ WQ_COUNT_W-1:0] wq_count;
  logic                              issue_hot;
  logic                              wq_room;
  logic                              rob_room;
  logic            [      ENTRY_W:0] rob_claims;

  // Issue RAM ports
  logic                              issue_wr_en;
  logic            [ FLOW_IDX_W-1:0] issue_wr_addr;
  logic            [    ISSUE_W-1:0] issue_wr_data;
  logic                              issue_wr_ready;
  logic            [ FLOW_IDX_W-1:0] request_flow;
  logic                              issue_queued;
  logic                              issue_read_skip;
  logic                              i1_read_skipped_r;
  logic                              wq_wr_en;
  logic            [ FLOW_IDX_W-1:0] wq_wr_addr;
  logic            [    ISSUE_W-1:0] wq_wr_data;

  // Completion pipeline
  logic                              cpl_fire;
  logic                              c1_valid_r;
  logic            [ FLOW_IDX_W-1:0] c1_flow_r;
  logic            [   TICKET_W-1:0] c1_ticket_r;
  logic            [   TICKET_W-1:0] c2_ticket_r;
  logic                              c1_skip_r;
  logic            [     DESC_W-1:0] c1_desc_r;
  stm_flow_mode_t                    c1_mode_record;
  logic                              c1_ordered;
  logic                              c1_to_rob;
  logic                              c2_valid_r;
  logic                              c2_ordered_r;
  logic                              c2_skip_r;
  logic            [ FLOW_IDX_W-1:0] c2_flow_r;
  logic            [     DESC_W-1:0] c2_desc_r;
  logic            [   TICKET_W-1:0] c2_serving;
  logic                              unordered_pass;
  logic                              unordered_skip;
  logic            [ DQ_COUNT_W-1:0] dq_count;

  // Mode and now-serving RAM ports
  logic                              flow_rd_en;
  logic            [ FLOW_IDX_W-1:0] flow_rd_addr;
  logic                              mode_wr_en;
  logic            [ FLOW_IDX_W-1:0] mode_wr_addr;
  logic            [     MODE_W-1:0] mode_wr_data;
  logic                              mode_push;
  logic            [ FLOW_IDX_W-1:0] mode_push_addr;
  stm_flow_mode_t                    mode_push_data;
  logic            [ MQ_COUNT_W-1:0] mq_count;
  logic                              mq_room;
  logic                              mq_wr_en;
  logic            [ FLOW_IDX_W-1:0] mq_wr_addr;
  logic            [     MODE_W-1:0] mq_wr_data;
  logic                              mode_fwd_hit;
  logic                              unused_mode_queued;
  logic                              unused_mode_hot;
  logic            [     MODE_W-1:0] mode_fwd_data;
  logic                              mode_wr_ready;
  logic            [     MODE_W-1:0] mode_rd_data;
  logic                              serving_wr_en;
  logic            [ FLOW_IDX_W-1:0] serving_wr_addr;
  logic            [   TICKET_W-1:0] serving_wr_data;
  logic                              serving_wr_ready;
  logic                              serving_wr_taken;
  logic                              serving_lookup;
  logic            [ FLOW_IDX_W-1:0] serving_rd_addr;
  logic            [   TICKET_W-1:0] serving_rd_data;
  logic            [   TICKET_W-1:0] serving_read;
  logic            [   TICKET_W-1:0] serving_now;

  // Now-serving cache
  logic            [CACHE_ENTRIES-1:0] cache_valid_r;
  logic            [ FLOW_IDX_W-1:0] cache_flow_r       [CACHE_ENTRIES];
  logic            [   TICKET_W-1:0] cache_serving_r    [CACHE_ENTRIES];
  logic            [    CACHE_W-1:0] cache_victim_r;
  logic            [CACHE_ENTRIES-1:0] cache_match;
  logic            [CACHE_ENTRIES-1:0] cache_present;
  logic                              cache_hit;
  logic            [   TICKET_W-1:0] cache_data;
  logic                              cache_fill;
  logic            [   TICKET_W-1:0] cache_fill_data;
  logic                              s2_valid_r;
  logic                              s2_hit_r;
  logic            [ FLOW_IDX_W-1:0] s2_flow_r;
  logic            [   TICKET_W-1:0] s2_data_r;
  logic                              hist0_valid_r;
  logic            [ FLOW_IDX_W-1:0] hist0_flow_r;
  logic            [   TICKET_W-1:0] hist0_serving_r;

  // Reorder buffer
  logic            [    ENTRY_W-1:0] free_entry;
  logic            [      ENTRY_W:0] free_count;
  logic                              probe_valid;
  logic            [ FLOW_IDX_W-1:0] probe_flow;
  logic            [   TICKET_W-1:0] probe_ticket;
  logic                              rob_accepted;
  logic                              rob_duplicate;
  logic                              rob_late;
  logic                              rob_out_of_window;
  logic                              release_allow;
  logic                              release_fire;
  logic            [ FLOW_IDX_W-1:0] release_flow;
  logic            [   TICKET_W-1:0] release_ticket;
  logic                              release_skip;
  logic                              release_timeout;
  logic                              timeout_enable;
  logic                              timeout_tick;
  logic                              lifetime_enable;
  logic                              lifetime_tick;
  logic            [            1:0] rob_marks;
  logic                              mark_allow;
  logic                              c1_remembered;
  logic                              c1_held;
  logic                              c1_open;
  logic                              c2_remembered_r;
  logic                              config_held;
  logic                              timeout_valid_r;
  logic            [ FLOW_IDX_W-1:0] timeout_flow_r;
  logic            [   TICKET_W-1:0] timeout_ticket_r;
  logic                              late_valid_r;
  logic            [ FLOW_IDX_W-1:0] late_flow_r;
  logic            [   TICKET_W-1:0] late_ticket_r;
  logic            [            1:0] desc_inflight;
  logic                              desc_valid;
  stm_desc_t                         desc;
  stm_ecc_evt_t                      ecc_rob;

  // Output
  logic                              ordered_pop;
  logic                              ordered_empty;
  logic                              ordered_full;
  logic            [OUT_COUNT_W-1:0] ordered_count;
  stm_desc_t                         ordered_head;
  logic                              unordered_pop;
  logic                              unordered_empty;
  logic                              unordered_full;
  logic            [OUT_COUNT_W-1:0] unordered_count;
  stm_desc_t                         unordered_head;
  logic                              out_load;
  logic                              out_take_unordered;
  logic                              prefer_unordered_r;
  logic                              enq_valid_r;
  stm_desc_t                         enq_desc_r;

  // Config access
  cfg_state_e                        cfg_state_r;
  cfg_state_e                        cfg_state_nxt;
  logic                              cfg_request;
  logic                              cfg_bad_index;
  logic                              cfg_write_r;
  stm_mode_e                         cfg_mode_r;
  logic            [ FLOW_IDX_W-1:0] cfg_flow_r;
  logic                              cfg_pending;
  logic                              cfg_change;
  logic                              cfg_apply_r;
  logic                              cfg_refused_r;
  logic                              cfg_pending_r;
  stm_flow_mode_t                    cfg_record_r;
  logic            [   TICKET_W-1:0] cfg_next_r;
  logic                              cfg_serve_fire;
  logic                              cfg_set_serving;
  logic            [   TICKET_W-1:0] cfg_serving;
  stm_cfg_rsp_t                      cfg_rsp_r;
  stm_cfg_rsp_t                      cfg_rsp_nxt;

  // Counters
  stm_outcome_t                      outcome_r;
  stm_order_cnt_t                    cnt_r;
  logic                              reject_r;

  // Clear the datapath on a restart
  assign clear_n = i_rst_n && !i_restart;

  // Sweep the per-flow RAMs after reset
  assign sweep_step = !sweep_done_r && !resweep_r && issue_wr_ready && mode_wr_ready
                   && serving_wr_ready;

  // Copy each next ticket into now-serving after a restart, and the open tickets into the
  // restart ranges. The issue and mode RAMs keep their contents and are not written.
  assign copy_ready = serving_wr_ready && open_ready;
  assign copy_read = resweep_r && !sweep_done_r && !reads_done_r && (!copy_valid_r || copy_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_addr_r <= '0;
      sweep_done_r <= 1'b0;
      resweep_r    <= 1'b0;
      reads_done_r <= 1'b0;
      copy_valid_r <= 1'b0;
    end else if (i_restart) begin
      sweep_addr_r <= '0;
      sweep_done_r <= 1'b0;
      resweep_r    <= 1'b1;
      reads_done_r <= 1'b0;
      copy_valid_r <= 1'b0;
    end else if (resweep_r) begin
      copy_valid_r <= copy_read || (copy_valid_r && !copy_ready);
      if (copy_read) begin
        sweep_addr_r <= sweep_addr_r + 1'b1;
        reads_done_r <= (int'(sweep_addr_r) == FLOWS - 1);
      end
      if (copy_valid_r && copy_ready && (int'(copy_addr_r) == FLOWS - 1)) begin
        sweep_done_r <= 1'b1;
        resweep_r    <= 1'b0;
      end
    end else if (sweep_step) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      if (int'(sweep_addr_r) == FLOWS - 1) begin
        sweep_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_read) begin
      copy_addr_r <= sweep_addr_r;
    end
  end

  assign o_init_done = sweep_done_r;
  assign running = i_rst_n && sweep_done_r && i_datapath_ready;

  // Gate ticket requests
  assign rob_claims = (ENTRY_W + 1)'(i1_valid_r && !i1_cfg_r) + (ENTRY_W + 1)'(i2_valid_r && i2_alloc_r);
  assign rob_room = (free_count >= rob_claims + (ENTRY_W + 1)'(TICKET_RESERVE));
  assign wq_room = (int'(wq_count) + int'(i1_valid_r) + 1 <= WQ_DEPTH);
  assign cfg_issue_slot = sweep_done_r && (cfg_state_r == CFG_ISSUE);
  assign cfg_issue_fire = cfg_issue_slot && wq_room;
  assign mq_room = (int'(mq_count) + 4 <= MQ_DEPTH);
  assign o_tkt_ready = running && !cfg_issue_slot && wq_room && rob_room && mq_room
                    && (wait_count_r == '0);
  assign tkt_fire = i_tkt_valid && o_tkt_ready;

  // Retry the oldest waiting request while no retry is in I1
  assign replay_fire = running && !cfg_issue_slot && wq_room && rob_room && mq_room
                    && (wait_count_r != '0) && !i1_replay_r;
  assign issue_fire = tkt_fire || cfg_issue_fire || replay_fire;

  // Select the I0 address from registers alone, to keep the ports off the RAM address.
  // The FLOW table slot and a waiting request each exclude the request port, so the
  // select differs from the source that fires only in cycles where none fires.
  always_comb begin
    issue_addr = i_tkt_flow[FLOW_IDX_W-1:0];
    if (cfg_issue_slot) begin
      issue_addr = cfg_flow_r;
    end else if (wait_count_r != '0) begin
      issue_addr = wait_oldest[FLOW_IDX_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      i1_valid_r  <= 1'b0;
      i1_replay_r <= 1'b0;
    end else begin
      i1_valid_r  <= issue_fire && !squash_i0;
      i1_replay_r <= replay_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_fire) begin
      i1_cfg_r <= cfg_issue_fire;
      if (cfg_issue_fire) begin
        i1_flow_r <= FLOW_W'(cfg_flow_r);
      end else if (replay_fire) begin
        i1_flow_r <= wait_oldest;
      end else begin
        i1_flow_r <= i_tkt_flow;
      end
    end
  end

  // Park a request that must wait, and the request taken behind it, in request order
  assign squash_i0 = i1_wait && !i1_replay_r && tkt_fire;

  always_comb begin
    wait_count_nxt = wait_count_r;
    if (i1_wait && !i1_replay_r) begin
      wait_count_nxt = WAIT_W'(1) + WAIT_W'(squash_i0);
    end else if (i1_issue && i1_replay_r) begin
      wait_count_nxt = wait_count_r - 1'b1;
    end
  end

  // Step the head past a retry that issued, and start again from the first entry
  // once the buffer is empty. Waiting requests stay through a restart and are
  // issued after the sweep, because each one has already been taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_count_r <= '0;
      wait_head_r  <= 1'b0;
    end else begin
      wait_count_r <= wait_count_nxt;
      if (wait_count_r == '0) begin
        wait_head_r <= 1'b0;
      end else if (i1_issue && i1_replay_r) begin
        wait_head_r <= 1'b1;
      end
    end
  end

  // Load both flows while the buffer is empty, whether or not the request waits.
  // The wait is decided late, and nothing is parked there otherwise.
  always_ff @(posedge i_clk) begin
    if (wait_count_r == '0) begin
      wait_flow_r[0] <= i1_flow_r;
      wait_flow_r[1] <= i_tkt_flow;
    end
  end

  assign wait_oldest   = wait_flow_r[wait_head_r];

  // Leave out the RAM read of a ticket request whose record I1 will take from the write
  // queue. The ticket in I1 queues the record of its flow unless it waits, and then the
  // request in I0 is parked and reads again at its retry. The compares take the request
  // port straight, and registers alone tell that the port owns the I0 slot.
  assign request_flow = i_tkt_flow[FLOW_IDX_W-1:0];
  assign issue_read_skip = !cfg_issue_slot && (wait_count_r == '0)
                        && (issue_queued || (i1_valid_r && !i1_cfg_r && (i1_index == request_flow)));

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      i1_read_skipped_r <= 1'b0;
    end else begin
      i1_read_skipped_r <= issue_fire && issue_read_skip;
    end
  end

  // Issue RAM with its write queue
  assign issue_wr_en   = sweep_done_r ? wq_wr_en : !resweep_r;
  assign issue_wr_addr = sweep_done_r ? wq_wr_addr : sweep_addr_r;
  assign issue_wr_data = sweep_done_r ? wq_wr_data : '0;

  // Map the three RAMs that take a read and a write in one cycle onto twin macro RAMs,
  // because any flows can share a bank of single-port macros
  stm_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(ISSUE_W),
      .TWIN (1'b1)
  ) u_issue_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en((issue_fire && !issue_read_skip) || copy_read),
      .i_rd_addr(copy_read ? sweep_addr_r : issue_addr),
      .o_rd_data(issue_ram_data),
      .i_wr_en(issue_wr_en),
      .i_wr_addr(issue_wr_addr),
      .i_wr_data(issue_wr_data),
      .o_wr_ready(issue_wr_ready)
  );

  assign i1_index = i1_flow_r[FLOW_IDX_W-1:0];

  stm_order_wbuf #(
      .DEPTH(WQ_DEPTH),
      .ADDR_W(FLOW_IDX_W),
      .DATA_W(ISSUE_W),
      .KEEP_LAST(1'b1),
      .KEEP_HOT(1'b1),
      .MATCH_AHEAD(1'b1)
  ) u_issue_wbuf (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .i_push(issue_push),
      .i_push_addr(i1_index),
      .i_push_data(issue_update),
      .o_count(wq_count),
      .o_hot(issue_hot),
      .o_wr_en(wq_wr_en),
      .o_wr_addr(wq_wr_addr),
      .o_wr_data(wq_wr_data),
      .i_wr_ready(issue_wr_ready && sweep_done_r),
      .i_lookup_addr(i1_index),
      .i_lookup_addr_nxt(issue_fire ? issue_addr : i1_index),
      .o_lookup_hit(issue_fwd_hit),
      .o_lookup_data(issue_fwd_data),
      .i_queued_addr(request_flow),
      .o_queued(issue_queued)
  );

  // Take the newest flow record, then issue the ticket or apply the mode write
  always_comb begin
    issue_record = issue_fwd_hit ? issue_fwd_data : issue_ram_data;
    issue_ticket = issue_record.next_ticket;

    // An ordered ticket in the half window before the boundary is still in the ROB
    flow_pending = (issue_record.mode == MODE_UNORDERED) && probe_valid && (probe_flow == i1_index)
                && TICKET_W'(probe_ticket - issue_record.boundary) >= HALF_TICKETS;

    // Retire the boundary once the ticket is half the ticket space past it. While old
    // ordered tickets are still out the request waits instead, because a ticket issued
    // in the old mode now would be judged in the new one once the boundary retires.
    boundary_distance = issue_ticket - issue_record.boundary;
    retire = !i1_cfg_r && issue_record.switched && (boundary_distance >= HALF_TICKETS)
          && !flow_pending;
    boundary_stall = !i1_cfg_r && issue_record.switched && (boundary_distance >= HALF_TICKETS)
                  && flow_pending;
    i1_wait = i1_valid_r && !i1_cfg_r && (hold || open_wait || boundary_stall);
    i1_issue = i1_valid_r && !i1_cfg_r && !i1_wait;
    issue_ordered = (ticket_mode(
      mode_view(
        issue_record.switched && !retire, issue_record.mode, issue_record.boundary
      ),
      issue_ticket
    ) == MODE_ORDERED);

    // Refuse a mode change while the last boundary or a hold of the flow lasts
    cfg_pending = issue_record.switched || config_held;
    cfg_change = cfg_write_r && (cfg_mode_r != issue_record.mode);

    issue_update = issue_record;
    if (retire) begin
      issue_update.switched = 1'b0;
    end
    if (i1_cfg_r) begin
      issue_update.mode     = cfg_mode_r;
      issue_update.boundary = issue_record.next_ticket;
      issue_update.switched = 1'b1;
    end else begin
      issue_update.next_ticket = issue_ticket + 1'b1;
      if (issue_ordered) begin
        issue_update.last_entry = ROB_W'(free_entry);
      end
    end
    issue_push = i1_issue || (i1_valid_r && i1_cfg_r && cfg_change && !cfg_pending);
  end

  // Carry the retirement to the mode copy and the ticks seen since the transfer
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      i2_retire_r <= 1'b0;
    end else begin
      i2_retire_r <= i1_issue && retire;
    end
  end

  always_ff @(posedge i_clk) begin
    i2_mode_r <= mode_view(1'b0, issue_record.mode, issue_record.boundary);
    i2_age_r  <= AGE_W'(timeout_tick);
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      i2_valid_r  <= 1'b0;
      rsp_valid_r <= 1'b0;
    end else begin
      i2_valid_r  <= i1_issue;
      rsp_valid_r <= i2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    i2_alloc_r   <= issue_ordered;
    i2_flow_r    <= i1_flow_r;
    i2_ticket_r  <= issue_ticket;
    i2_entry_r   <= free_entry;
    i2_pred_r    <= issue_record.last_entry[ENTRY_W-1:0];
    rsp_flow_r   <= i2_flow_r;
    rsp_ticket_r <= i2_ticket_r;
  end

  assign o_tkt_rsp_valid = rsp_valid_r;
  assign o_tkt_rsp_flow = rsp_flow_r;
  assign o_tkt_rsp_ticket = rsp_ticket_r;

  // Gate completions
  assign o_cpl_ready = running && (cfg_state_r != CFG_SERVE)
                    && (int'(unordered_count) + int'(c1_valid_r) + int'(c2_valid_r) + 1 <= OUT_DEPTH)
                    && (int'(dq_count) + int'(c1_valid_r) + int'(c2_valid_r) + 1 <= DQ_DEPTH);
  assign cpl_fire = i_cpl_valid && o_cpl_ready;

  // Read the mode of the flow. The restart sweep reads the restart ranges on the same
  // port while no completion is taken, selected from a register alone.
  assign flow_rd_en = cpl_fire || copy_read;
  assign flow_rd_addr = resweep_r ? sweep_addr_r : i_cpl_flow[FLOW_IDX_W-1:0];

  // Queue retirements and mode writes in front of the mode RAM
  assign mode_push = (i2_valid_r && i2_retire_r) || (cfg_serve_fire && cfg_apply_r);
  assign mode_push_addr = (i2_valid_r && i2_retire_r) ? i2_flow_r[FLOW_IDX_W-1:0] : cfg_flow_r;
  assign mode_push_data = (i2_valid_r && i2_retire_r) ? i2_mode_r : cfg_record_r;

  stm_order_wbuf #(
      .DEPTH(MQ_DEPTH),
      .ADDR_W(FLOW_IDX_W),
      .DATA_W(MODE_W),
      .KEEP_LAST(1'b1)
  ) u_mode_wbuf (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .i_push(mode_push),
      .i_push_addr(mode_push_addr),
      .i_push_data(MODE_W'(mode_push_data)),
      .o_count(mq_count),
      .o_hot(unused_mode_hot),
      .o_wr_en(mq_wr_en),
      .o_wr_addr(mq_wr_addr),
      .o_wr_data(mq_wr_data),
      .i_wr_ready(mode_wr_ready && sweep_done_r),
      .i_lookup_addr(c1_flow_r),
      .i_lookup_addr_nxt(c1_flow_r),
      .o_lookup_hit(mode_fwd_hit),
      .o_lookup_data(mode_fwd_data),
      .i_queued_addr(c1_flow_r),
      .o_queued(unused_mode_queued)
  );

  assign mode_wr_en   = sweep_done_r ? mq_wr_en : !resweep_r;
  assign mode_wr_addr = sweep_done_r ? mq_wr_addr : sweep_addr_r;
  assign mode_wr_data = sweep_done_r ? mq_wr_data : '0;

  stm_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(MODE_W),
      .TWIN (1'b1)
  ) u_mode_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(flow_rd_en),
      .i_rd_addr(flow_rd_addr),
      .o_rd_data(mode_rd_data),
      .i_wr_en(mode_wr_en),
      .i_wr_addr(mode_wr_addr),
      .i_wr_data(mode_wr_data),
      .o_wr_ready(mode_wr_ready)
  );

  // Releases and mode writes share the now-serving write port
  always_comb begin
    if (!sweep_done_r && resweep_r) begin
      serving_wr_en   = copy_valid_r;
      serving_wr_addr = copy_addr_r;
      serving_wr_data = issue_ram_data.next_ticket;
    end else if (!sweep_done_r) begin
      serving_wr_en   = 1'b1;
      serving_wr_addr = sweep_addr_r;
      serving_wr_data = '0;
    end else if (cfg_serve_fire && cfg_set_serving) begin
      serving_wr_en   = 1'b1;
      serving_wr_addr = cfg_flow_r;
      serving_wr_data = cfg_record_r.boundary;
    end else begin
      serving_wr_en   = release_fire;
      serving_wr_addr = release_flow;
      serving_wr_data = release_ticket + 1'b1;
    end
  end

  // Look up now-serving in C1, and for a FLOW table read in the cycle after its
  // C0 slot, when C1 is empty. The address comes from registers, so the cache
  // compare in front of the RAM stays off the completion port. The restart sweep
  // reads the old now-serving ticket past the cache, which is empty until the
  // sweep is done, while no completion is taken.
  assign serving_lookup  = c1_valid_r || (cfg_state_r == CFG_READ);
  assign serving_rd_addr = resweep_r ? sweep_addr_r : (cfg_state_r == CFG_READ) ? cfg_flow_r : c1_flow_r;
  assign serving_wr_taken = sweep_done_r && serving_wr_en && serving_wr_ready;

  // Serve a flow read in the last few lookups from the cache without a RAM read
  always_comb begin
    cache_hit  = 1'b0;
    cache_data = serving_now;
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      cache_match[e] = cache_valid_r[e] && (cache_flow_r[e] == serving_rd_addr);
      if (cache_match[e]) begin
        cache_hit  = 1'b1;
        cache_data = cache_serving_r[e];
      end
    end
    if (s2_valid_r && (s2_flow_r == serving_rd_addr)) begin
      cache_hit  = 1'b1;
      cache_data = serving_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= serving_lookup;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_hit_r  <= cache_hit;
    s2_flow_r <= serving_rd_addr;
    s2_data_r <= cache_data;
  end

  // Take the word as of the lookup, then the write made in the lookup cycle
  assign serving_read = s2_hit_r ? s2_data_r : serving_rd_data;
  assign serving_now = (hist0_valid_r && (hist0_flow_r == s2_flow_r)) ? hist0_serving_r : serving_read;

  // Fill the oldest entry after a lookup of a flow that is not cached
  always_comb begin
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      cache_present[e] = cache_valid_r[e] && (cache_flow_r[e] == s2_flow_r);
    end
    cache_fill = s2_valid_r && !(|cache_present);
    cache_fill_data = (serving_wr_taken && (serving_wr_addr == s2_flow_r)) ? serving_wr_data : serving_now;
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n || !sweep_done_r) begin
      cache_valid_r  <= '0;
      cache_victim_r <= '0;
    end else if (cache_fill) begin
      cache_valid_r[cache_victim_r] <= 1'b1;
      cache_victim_r <= cache_victim_r + 1'b1;
    end
  end

  // Write every taken now-serving write through to the RAM and into its entry
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < CACHE_ENTRIES; e++) begin
      if (serving_wr_taken && (cache_flow_r[e] == serving_wr_addr)) begin
        cache_serving_r[e] <= serving_wr_data;
      end
    end
    if (cache_fill) begin
      cache_flow_r[cache_victim_r]    <= s2_flow_r;
      cache_serving_r[cache_victim_r] <= cache_fill_data;
    end
  end

  stm_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(TICKET_W),
      .TWIN (1'b1)
  ) u_serving_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(copy_read || (serving_lookup && !cache_hit)),
      .i_rd_addr(serving_rd_addr),
      .o_rd_data(serving_rd_data),
      .i_wr_en(serving_wr_en),
      .i_wr_addr(serving_wr_addr),
      .i_wr_data(serving_wr_data),
      .o_wr_ready(serving_wr_ready)
  );

  // Keep the last now-serving write, which a read in the same cycle cannot see
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      hist0_valid_r <= 1'b0;
    end else begin
      hist0_valid_r <= sweep_done_r && serving_wr_en && serving_wr_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    hist0_flow_r    <= serving_wr_addr;
    hist0_serving_r <= serving_wr_data;
  end

  // Completion tag match stage
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      c1_valid_r <= 1'b0;
      c2_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= cpl_fire;
      c2_valid_r <= c1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cpl_fire) begin
      c1_flow_r   <= i_cpl_flow[FLOW_IDX_W-1:0];
      c1_ticket_r <= i_cpl_ticket;
      c1_skip_r   <= i_cpl_skip;
      c1_desc_r   <= i_cpl_desc;
    end
  end

  assign c1_mode_record = stm_flow_mode_t'(mode_fwd_hit ? mode_fwd_data : mode_rd_data);
  assign c1_ordered = (ticket_mode(c1_mode_record, c1_ticket_r) == MODE_ORDERED);

  // Send a remembered ticket to the ROB whatever its mode, so it is judged late there
  assign c1_to_rob = c1_ordered || c1_remembered;

  always_ff @(posedge i_clk) begin
    c2_ordered_r <= c1_to_rob;
    c2_skip_r    <= c1_skip_r;
    c2_flow_r    <= c1_flow_r;
    c2_ticket_r  <= c1_ticket_r;
    c2_desc_r    <= c1_desc_r;
  end

  // The completion in C2 made the last lookup
  assign c2_serving = serving_now;

  assign unordered_pass = c2_valid_r && !c2_ordered_r && !c2_skip_r;
  assign unordered_skip = c2_valid_r && !c2_ordered_r && c2_skip_r;

  // Other units read the remaining global settings
  logic unused_gcfg;
  assign unused_gcfg = ^{i_gcfg.resync_interval, i_gcfg.watchdog_interval, i_gcfg.shared_max};

  // Age ticks of the timeout and of the hold
  stm_order_tick u_timeout_tick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_interval(i_gcfg.timeout),
      .o_enable(timeout_enable),
      .o_tick(timeout_tick)
  );

  stm_order_tick u_lifetime_tick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_interval(i_gcfg.engine_lifetime),
      .o_enable(lifetime_enable),
      .o_tick(lifetime_tick)
  );

  // Reorder buffer
  assign release_allow = sweep_done_r && serving_wr_ready && !(cfg_serve_fire && cfg_set_serving)
                      && (int'(ordered_count) + int'(desc_inflight) + 1 <= OUT_DEPTH);

  stm_order_rob #(
      .ROB_ENTRIES(ROB_ENTRIES),
      .FLOW_IDX_W(FLOW_IDX_W),
      .ENTRY_W(ENTRY_W),
      .DQ_DEPTH(DQ_DEPTH)
  ) u_rob (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .o_free_entry(free_entry),
      .o_free_count(free_count),
      .i_probe_entry(issue_record.last_entry[ENTRY_W-1:0]),
      .i_probe_flow(i1_index),
      .o_probe_valid(probe_valid),
      .o_probe_flow(probe_flow),
      .o_probe_ticket(probe_ticket),
      .i_alloc_valid(i2_valid_r && i2_alloc_r),
      .i_alloc_entry(i2_entry_r),
      .i_alloc_flow(i2_flow_r[FLOW_IDX_W-1:0]),
      .i_alloc_ticket(i2_ticket_r),
      .i_alloc_pred(i2_pred_r),
      .i_alloc_age(i2_age_r + AGE_W'(timeout_tick)),
      .i_cpl_valid(c1_valid_r && c1_to_rob),
      .i_cpl_flow(c1_flow_r),
      .i_cpl_ticket(c1_ticket_r),
      .i_cpl_skip(c1_skip_r),
      .i_cpl_desc(c1_desc_r),
      .o_desc_queue_count(dq_count),
      .i_serving(c2_serving),
      .i_remembered(c2_remembered_r),
      .o_accepted(rob_accepted),
      .o_duplicate(rob_duplicate),
      .o_late(rob_late),
      .o_out_of_window(rob_out_of_window),
      .i_tick(timeout_tick),
      .i_timeout_enable(timeout_enable),
      .i_mark_allow(mark_allow),
      .o_marks(rob_marks),
      .i_release_allow(release_allow),
      .o_release(release_fire),
      .o_releasable(releasable),
      .o_release_flow(release_flow),
      .o_release_ticket(release_ticket),
      .o_release_skip(release_skip),
      .o_release_timeout(release_timeout),
      .o_desc_inflight(desc_inflight),
      .o_desc_valid(desc_valid),
      .o_desc(desc),
      .o_ecc(ecc_rob)
  );

  assign o_ecc_rob = ecc_rob;

  // Report timeouts at release and every late completion
  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      timeout_valid_r <= 1'b0;
      late_valid_r    <= 1'b0;
    end else begin
      timeout_valid_r <= release_fire && release_timeout;
      late_valid_r    <= rob_late;
    end
  end

  always_ff @(posedge i_clk) begin
    timeout_flow_r   <= release_flow;
    timeout_ticket_r <= release_ticket;
    late_flow_r      <= c2_flow_r;
    late_ticket_r    <= c2_ticket_r;
  end

  assign o_timeout_valid  = timeout_valid_r;
  assign o_timeout_flow   = FLOW_W'(timeout_flow_r);
  assign o_timeout_ticket = timeout_ticket_r;
  assign o_late_valid     = late_valid_r;
  assign o_late_flow      = FLOW_W'(late_flow_r);
  assign o_late_ticket    = late_ticket_r;

  // Remember timed-out tickets until their late completions come. The table takes the
  // hard reset only, so a soft reset keeps every range to the end of its lifetime.
  stm_order_hold #(
      .FLOW_IDX_W(FLOW_IDX_W),
      .RANGES(HOLD_RANGES)
  ) u_hold (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_tick(lifetime_tick),
      .i_marks(rob_marks),
      .i_report(timeout_valid_r),
      .o_mark_allow(mark_allow),
      .i_record_valid(timeout_valid_r && lifetime_enable),
      .i_record_flow(timeout_flow_r),
      .i_record_ticket(timeout_ticket_r),
      .i_lookup_flow(c1_flow_r),
      .i_lookup_ticket(c1_ticket_r),
      .o_lookup_hit(c1_held),
      .i_issue_valid(i1_issue),
      .i_issue_flow(i1_index),
      .i_issue_ticket(issue_ticket),
      .i_request_flow(issue_addr),
      .o_hold(hold),
      .i_config_flow(cfg_flow_r),
      .o_config_held(config_held)
  );

  // Remember the ordered tickets open at a restart, which the restart drops from the ROB
  stm_order_restart #(
      .FLOWS(FLOWS),
      .FLOW_IDX_W(FLOW_IDX_W),
      .AGE_W(AGE_W)
  ) u_restart (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_restart(i_restart),
      .i_lifetime_enable(lifetime_enable),
      .i_timeout_tick(timeout_tick),
      .i_lifetime_tick(lifetime_tick),
      .i_copy_valid(copy_valid_r),
      .i_copy_flow(copy_addr_r),
      .i_copy_next(issue_ram_data.next_ticket),
      .i_copy_mode(mode_view(issue_ram_data.switched, issue_ram_data.mode, issue_ram_data.boundary)),
      .i_copy_serving(serving_rd_data),
      .o_copy_ready(open_ready),
      .i_issue_read(issue_fire),
      .i_issue_flow(issue_addr),
      .i_ram_ticket(issue_ram_data.next_ticket),
      .i_fwd_ticket(issue_fwd_data.next_ticket),
      .i_fwd_hit(issue_fwd_hit),
      .o_issue_wait(open_wait),
      .i_cpl_read(flow_rd_en),
      .i_cpl_flow(flow_rd_addr),
      .i_cpl_ticket(c1_ticket_r),
      .o_cpl_held(c1_open)
  );

  // A restart range holds only completions that the mode still sends to the ROB. One that
  // the retired boundary now calls unordered is admitted, like any completion past the
  // 2,048 tickets an engine is given.
  assign c1_remembered = c1_held || (c1_open && c1_ordered);

  // A remembered ticket is late whatever the window says
  always_ff @(posedge i_clk) begin
    c2_remembered_r <= c1_remembered;
  end

  // Output queues, one per source
  stm_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(OUT_DEPTH)
  ) u_ordered_fifo (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_push (desc_valid),
      .i_data (desc),
      .i_pop  (ordered_pop),
      .o_data (ordered_head),
      .o_empty(ordered_empty),
      .o_full (ordered_full),
      .o_count(ordered_count)
  );

  stm_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(OUT_DEPTH)
  ) u_unordered_fifo (
      .i_clk  (i_clk),
      .i_rst_n(clear_n),
      .i_push (unordered_pass),
      .i_data (c2_desc_r),
      .i_pop  (unordered_pop),
      .o_data (unordered_head),
      .o_empty(unordered_empty),
      .o_full (unordered_full),
      .o_count(unordered_count)
  );

  // Alternate between the queues when both hold a descriptor
  always_comb begin
    out_load           = !enq_valid_r || i_enq_ready;
    out_take_unordered = !unordered_empty && (ordered_empty || prefer_unordered_r);
    ordered_pop        = out_load && !ordered_empty && !out_take_unordered;
    unordered_pop      = out_load && out_take_unordered;
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      enq_valid_r        <= 1'b0;
      prefer_unordered_r <= 1'b0;
    end else if (out_load) begin
      enq_valid_r <= ordered_pop || unordered_pop;
      if (ordered_pop || unordered_pop) begin
        prefer_unordered_r <= !out_take_unordered;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ordered_pop) begin
      enq_desc_r <= ordered_head;
    end else if (unordered_pop) begin
      enq_desc_r <= unordered_head;
    end
  end

  assign o_enq_valid = enq_valid_r;
  assign o_enq_desc = enq_desc_r;

  // Config access to the FLOW table
  assign cfg_request = i_cfg_req.valid && (i_cfg_req.table_id == TBL_FLOW);
  assign cfg_bad_index = int'(i_cfg_req.index) >= FLOWS;
  assign cfg_set_serving = cfg_apply_r && (cfg_record_r.mode == MODE_ORDERED);
  assign cfg_serve_fire = (cfg_state_r == CFG_SERVE)
                       && (!cfg_apply_r || (mq_room && !(i2_valid_r && i2_retire_r)))
                       && (!cfg_set_serving || serving_wr_ready);

  // The lookup in CFG_READ sees every write up to the C0 slot
  assign cfg_serving = serving_read;

  always_comb begin
    cfg_state_nxt = cfg_state_r;
    cfg_rsp_nxt   = '0;
    unique case (cfg_state_r)
      CFG_IDLE: begin
        if (cfg_request && cfg_bad_index) begin
          cfg_rsp_nxt.ack   = 1'b1;
          cfg_rsp_nxt.error = 1'b1;
        end else if (cfg_request) begin
          cfg_state_nxt = CFG_ISSUE;
        end
      end
      CFG_ISSUE: begin
        if (cfg_issue_fire) begin
          cfg_state_nxt = CFG_LOOKUP;
        end
      end
      CFG_LOOKUP: begin
        cfg_state_nxt = CFG_SERVE;
      end
      CFG_SERVE: begin
        if (cfg_serve_fire) begin
          cfg_state_nxt = cfg_write_r ? CFG_REPLY : CFG_READ;
        end
      end
      CFG_READ: begin
        cfg_state_nxt = CFG_REPLY;
      end
      CFG_REPLY: begin
        cfg_state_nxt     = CFG_IDLE;
        cfg_rsp_nxt.ack   = 1'b1;
        cfg_rsp_nxt.error = cfg_refused_r;
        if (!cfg_write_r) begin
          cfg_rsp_nxt.data[0]     = cfg_record_r.mode;
          cfg_rsp_nxt.data[1]     = cfg_pending_r;
          cfg_rsp_nxt.data[27:16] = cfg_next_r;
          cfg_rsp_nxt.data[43:32] = cfg_serving;
          cfg_rsp_nxt.data[59:48] = cfg_record_r.boundary;
        end
      end
      default: cfg_state_nxt = CFG_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_state_r <= CFG_IDLE;
      cfg_rsp_r   <= '0;
    end else begin
      cfg_state_r <= cfg_state_nxt;
      cfg_rsp_r   <= cfg_rsp_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((cfg_state_r == CFG_IDLE) && cfg_request) begin
      cfg_write_r <= i_cfg_req.write;
      cfg_mode_r  <= stm_mode_e'(i_cfg_req.data[0]);
      cfg_flow_r  <= i_cfg_req.index[FLOW_IDX_W-1:0];
    end
    if (i1_valid_r && i1_cfg_r) begin
      cfg_apply_r   <= cfg_change && !cfg_pending;
      cfg_refused_r <= cfg_change && cfg_pending;
      cfg_pending_r <= cfg_pending;
      cfg_next_r    <= issue_record.next_ticket;
      if (cfg_change && !cfg_pending) begin
        cfg_record_r <= mode_view(issue_update.switched, issue_update.mode, issue_update.boundary);
      end else begin
        cfg_record_r <= mode_view(issue_record.switched, issue_record.mode, issue_record.boundary);
      end
    end
  end

  assign o_cfg_rsp = cfg_rsp_r;

  // Count the completion outcomes a cycle after C2, to keep the adders off the classification
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outcome_r <= '0;
    end else begin
      outcome_r.accepted      <= rob_accepted;
      outcome_r.duplicate     <= rob_duplicate;
      outcome_r.late          <= rob_late;
      outcome_r.out_of_window <= rob_out_of_window;
    end
  end

  // Count events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r    <= '0;
      reject_r <= 1'b0;
    end else begin
      cnt_r.tickets <= cnt_r.tickets + 32'(i2_valid_r);
      cnt_r.completions <= cnt_r.completions + 32'(outcome_r.accepted);
      cnt_r.duplicates <= cnt_r.duplicates + 32'(outcome_r.duplicate);
      cnt_r.late <= cnt_r.late + 32'(outcome_r.late);
      cnt_r.out_of_window <= cnt_r.out_of_window + 32'(outcome_r.out_of_window);
      cnt_r.skips         <= cnt_r.skips + 32'(release_fire && release_skip && !release_timeout)
                           + 32'(unordered_skip);
      cnt_r.timeouts <= cnt_r.timeouts + 32'(release_fire && release_timeout);
      cnt_r.released <= cnt_r.released + 32'(release_fire && !release_skip);
      cnt_r.unordered <= cnt_r.unordered + 32'(unordered_pass);
      cnt_r.ecc_single <= cnt_r.ecc_single + 32'(ecc_rob.single);
      cnt_r.ecc_double <= cnt_r.ecc_double + 32'(ecc_rob.double);
      reject_r <= rob_duplicate || rob_late || rob_out_of_window;
    end
  end

  assign o_cnt = cnt_r;
  assign o_reject_evt = reject_r;

  // Nothing of a ticket request, a taken completion or a release is left in flight
  assign o_quiet = !i1_valid_r && !i2_valid_r && !rsp_valid_r && (wq_count == '0) && !issue_hot && (mq_count == '0)
                && !c1_valid_r && !c2_valid_r && !releasable && (desc_inflight == '0) && ordered_empty
                && unordered_empty && !enq_valid_r;

  // Handshakes
  tkt_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!clear_n) o_tkt_ready |-> sweep_done_r && i_datapath_ready);

  cpl_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!clear_n) o_cpl_ready |-> sweep_done_r && i_datapath_ready);

  // A ticket issued from I1 is answered two cycles later, and only such a ticket
  ticket_latency :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      i1_issue |-> ##(TICKET_LATENCY - 1) o_tkt_rsp_valid);

  response_follows_issue :
  assert property (@(posedge i_clk) disable iff (!clear_n) o_tkt_rsp_valid |-> $past(
      i1_issue, TICKET_LATENCY - 1
  ));

  // A request that is not parked reaches I1 in the next cycle
  request_reaches_i1 :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      tkt_fire && !squash_i0 |=> i1_valid_r && !i1_cfg_r && !i1_replay_r);

  enq_valid_held :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      o_enq_valid && !i_enq_ready |=> o_enq_valid && $stable(
      o_enq_desc
  ));

  output_queues_never_overflow :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      !(ordered_full && desc_valid && !ordered_pop) && !(unordered_full && unordered_pass && !unordered_pop));

  one_config_request :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      cfg_request |-> (cfg_state_r == CFG_IDLE));

  // A record whose RAM read was left out comes from the write queue
  skipped_read_forwarded :
  assert property (@(posedge i_clk) disable iff (!clear_n) i1_valid_r && i1_read_skipped_r |-> issue_fwd_hit);

  issue_write_queue_room :
  assert property (@(posedge i_clk) disable iff (!clear_n) int'(wq_count) <= WQ_DEPTH);

  mode_queue_room :
  assert property (@(posedge i_clk) disable iff (!clear_n) int'(mq_count) <= MQ_DEPTH);

  // The retirement reaches the mode copy before any completion of its ticket
  retire_after_window :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      i1_valid_r && retire |-> issue_record.switched && !i1_cfg_r && !flow_pending);

  // A mode change waits for the last boundary and every hold of its flow
  mode_write_waits :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      i1_valid_r && i1_cfg_r && (issue_record.switched || config_held) |-> !issue_push);

  // No request is taken while one waits, and the waiting ones fit the buffer
  waiting_blocks_requests :
  assert property (@(posedge i_clk) disable iff (!clear_n) (wait_count_r != '0) |-> !o_tkt_ready);

  wait_buffer_room :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      (int'(wait_count_r) <= WAIT_DEPTH) && !(i1_wait && !i1_replay_r && (wait_count_r != '0)));

  // A retry is in I1 only while its request is still parked
  replay_parked :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      i1_replay_r && i1_valid_r |-> (wait_count_r != '0) && (i1_flow_r == wait_oldest));

  // No ticket is issued in the old mode past the retirement point
  old_mode_window :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      i1_issue && issue_record.switched |-> retire || !boundary_distance[TICKET_W-1]);

  // A restart finds no ticket request in flight and no write queued
  restart_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> o_quiet);

  serving_write_ready :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      release_fire |-> serving_wr_ready && !(cfg_serve_fire && cfg_set_serving));

  // The FLOW table read takes the now-serving lookup only while C1 is empty
  config_lookup_alone :
  assert property (@(posedge i_clk) disable iff (!clear_n) (cfg_state_r == CFG_READ) |-> !c1_valid_r);

  // The restart sweep has the now-serving read port to itself
  sweep_lookup_alone :
  assert property (@(posedge i_clk) disable iff (!clear_n) resweep_r |-> !serving_lookup);

  cache_entries_distinct :
  assert property (@(posedge i_clk) disable iff (!clear_n)
      $onehot0(cache_match) && $onehot0(cache_present));

endmodule
