// Queue flush

module stm_errmon_flush
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int QUEUES = 4096
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_restart,
    // Register block
    input  logic                       i_start,
    input  logic         [QUEUE_W-1:0] i_start_queue,
    output logic                       o_busy,
    output logic         [QUEUE_W-1:0] o_queue,
    output logic         [COUNT_W-1:0] o_count,
    output logic         [       31:0] o_flushed,
    output logic                       o_done,
    // Buffer manager
    output logic                       o_flush_start,
    output logic                       o_flush_active,
    output logic                       o_restore_start,
    output logic         [COUNT_W-1:0] o_kept,
    input  logic                       i_restore_taken,
    input  logic                       i_snap_valid,
    input  stm_bm_snap_t               i_snap,
    input  logic                       i_advance,
    input  logic         [  LANES-1:0] i_head_we,
    input  logic         [QUEUE_W-1:0] i_head_queue,
    input  stm_entry_t                 i_head_data,
    output logic                       o_link1_rd_en,
    output stm_entry_t                 o_link1_rd_addr,
    input  stm_entry_t                 i_link1_data,
    input  logic                       i_link1_double,
    output logic                       o_push_valid,
    output stm_entry_t                 o_push_entry,
    // Quarantines of the queue, and one found by the walk
    input  logic         [ QUEUES-1:0] i_quarantined,
    input  logic                       i_quarantine_valid,
    input  logic         [QUEUE_W-1:0] i_quarantine_queue,
    output logic                       o_quarantine_valid,
    output logic         [QUEUE_W-1:0] o_quarantine_queue,
    // Entries taken from the queue and not yet freed, for the audit
    output logic         [COUNT_W+1:0] o_held
);

  localparam int QUEUE_AW = $clog2(QUEUES);

  // Flush states
  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_WAIT,
    FLUSH_WALK,
    FLUSH_RESTORE
  } flush_state_e;

  flush_state_e               state_r;
  logic                       start_r;
  logic         [QUEUE_W-1:0] queue_r;
  logic         [COUNT_W-1:0] len_r;
  logic         [COUNT_W-1:0] next_r;
  logic         [ LANE_W-1:0] lane_r;
  stm_entry_t   [  LANES-1:0] cur_r;
  logic         [  LANES-1:0] broken_r;
  logic         [COUNT_W-1:0] count_r;
  logic         [       31:0] flushed_r;
  logic         [COUNT_W+1:0] left_r;
  logic                       done_r;
  logic                       restore_r;
  logic         [COUNT_W-1:0] kept_r;

  // Second stage: the entry to free and the link read for its lane
  logic                       w1_valid_r;
  stm_entry_t                 w1_entry_r;
  logic         [ LANE_W-1:0] w1_lane_r;
  logic                       w1_chase_r;

  logic                       issue;
  logic                       issue_free;
  logic                       issue_chase;
  logic                       free_commit;
  logic                       walk_over;
  logic                       queue_hit;

  // ---------------------------------------------------------------------------
  // Start, state taken at M, end
  // ---------------------------------------------------------------------------

  // The walk has issued every element and freed the last one
  assign walk_over = (state_r == FLUSH_WALK) && (next_r == len_r) && !w1_valid_r;

  // A quarantine of the queue from the dequeue pipeline stops the walk, because
  // a lane head it took may be an entry that was never relinked
  assign queue_hit = i_quarantine_valid
                   && (i_quarantine_queue[QUEUE_AW-1:0] == queue_r[QUEUE_AW-1:0]);

  // Give the entries that stay behind a failed pointer back to the queue's
  // length before the end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      state_r <= FLUSH_IDLE;
      start_r <= 1'b0;
      done_r <= 1'b0;
      restore_r <= 1'b0;
      kept_r <= '0;
    end else begin
      start_r <= 1'b0;
      done_r <= 1'b0;
      restore_r <= 1'b0;
      unique case (state_r)
        FLUSH_IDLE: begin
          if (i_start) begin
            state_r <= FLUSH_WAIT;
            start_r <= 1'b1;
          end
        end
        FLUSH_WAIT: begin
          if (i_snap_valid) begin
            state_r <= FLUSH_WALK;
          end
        end
        FLUSH_WALK: begin
          if (walk_over && (left_r != '0)) begin
            state_r <= FLUSH_RESTORE;
            restore_r <= 1'b1;
            kept_r <= COUNT_W'(left_r);
          end else if (walk_over) begin
            state_r <= FLUSH_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: begin
          if (i_restore_taken) begin
            state_r <= FLUSH_IDLE;
            done_r  <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
    end else if ((state_r == FLUSH_IDLE) && i_start) begin
      queue_r <= i_start_queue;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk: issue one element per advancing cycle, free it in the next
  // ---------------------------------------------------------------------------

  assign issue = i_advance && (state_r == FLUSH_WALK) && (next_r != len_r);
  assign issue_free = issue && !broken_r[lane_r];
  assign issue_chase = issue_free && ((next_r + COUNT_W'(LANES)) < len_r);
  assign free_commit = i_advance && w1_valid_r;

  assign o_link1_rd_en = issue_chase;
  assign o_link1_rd_addr = cur_r[lane_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      len_r <= '0;
      next_r <= '0;
      lane_r <= '0;
      broken_r <= '0;
      w1_valid_r <= 1'b0;
    end else begin
      if ((state_r == FLUSH_WAIT) && i_snap_valid) begin
        len_r <= i_snap.len;
        next_r <= '0;
        lane_r <= i_snap.count[LANE_W-1:0];
        broken_r <= i_quarantined[queue_r[QUEUE_AW-1:0]] ? '1 : '0;
        w1_valid_r <= 1'b0;
      end else if (state_r == FLUSH_WALK) begin
        if (issue) begin
          next_r <= next_r + 1'b1;
          lane_r <= lane_r + 1'b1;
        end
        if (i_advance) begin
          w1_valid_r <= issue_free;
        end
        if (free_commit && w1_chase_r && i_link1_double) begin
          broken_r[w1_lane_r] <= 1'b1;
        end
      end
      if ((state_r != FLUSH_IDLE) && queue_hit) begin
        broken_r <= '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      w1_entry_r <= cur_r[lane_r];
      w1_lane_r  <= lane_r;
      w1_chase_r <= issue_chase;
    end
  end

  // Lane heads: the state taken, then head writes of dequeues that passed M
  // before the flush, then the links the walk reads
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if ((state_r == FLUSH_WAIT) && i_snap_valid) begin
        cur_r[lane] <= i_snap.head[lane];
      end
      if ((state_r != FLUSH_IDLE) && i_head_we[lane]
          && (i_head_queue[QUEUE_AW-1:0] == queue_r[QUEUE_AW-1:0])) begin
        cur_r[lane] <= i_head_data;
      end
      if (free_commit && w1_chase_r && (w1_lane_r == LANE_W'(lane))) begin
        cur_r[lane] <= i_link1_data;
      end
    end
  end

  assign o_push_valid = w1_valid_r;
  assign o_push_entry = w1_entry_r;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r   <= '0;
      flushed_r <= '0;
      left_r    <= '0;
    end else begin
      if ((state_r == FLUSH_IDLE) && i_start) begin
        count_r <= '0;
      end else if (free_commit) begin
        count_r <= count_r + 1'b1;
      end
      flushed_r <= flushed_r + 32'(free_commit);
      left_r <= left_r + ((i_snap_valid && (state_r == FLUSH_WAIT)) ? (COUNT_W + 2)'(i_snap.len) : '0)
              - (COUNT_W + 2)'(free_commit) - (i_restore_taken ? (COUNT_W + 2)'(kept_r) : '0);

      // Give the held entries back to the refilled pool on a restart
      if (i_restart) begin
        left_r <= '0;
      end
    end
  end

  // Take the state's length into the held entries in the cycle it leaves the
  // queue count
  assign o_held = left_r + ((i_snap_valid && (state_r == FLUSH_WAIT)) ? (COUNT_W + 2)'(i_snap.len) : '0)
                - (i_restore_taken ? (COUNT_W + 2)'(kept_r) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      o_quarantine_valid <= 1'b0;
    end else begin
      o_quarantine_valid <= free_commit && w1_chase_r && i_link1_double;
    end
  end

  assign o_quarantine_queue = queue_r;
  assign o_busy = state_r != FLUSH_IDLE;
  assign o_queue = queue_r;
  assign o_count = count_r;
  assign o_flushed = flushed_r;
  assign o_done = done_r;
  assign o_flush_start = start_r;
  assign o_restore_start = restore_r;
  assign o_kept = kept_r;
  assign o_flush_active = state_r != FLUSH_IDLE;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  restore_only_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_taken |-> (state_r == FLUSH_RESTORE));

  state_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_valid |-> (state_r == FLUSH_WAIT));

  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == FLUSH_IDLE));

  no_walk_past_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == FLUSH_WALK) |-> (next_r <= len_r));

  // Every freed entry was held
  free_was_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_commit |-> (left_r != '0));

endmodule
