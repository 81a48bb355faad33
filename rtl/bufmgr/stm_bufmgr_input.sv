// Buffer manager input stage

module stm_bufmgr_input
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_init_done,
    input  logic                         i_advance,
    // Enqueue and the scheduler's notice flow control
    input  logic                         i_enq_valid,
    input  stm_desc_t                    i_enq_desc,
    output logic                         o_enq_ready,
    output logic                         o_enq_empty,
    input  logic                         i_notice_ready,
    // Picks
    input  logic                         i_pick_valid,
    input  logic           [QUEUE_W-1:0] i_pick_queue,
    input  logic           [ PORT_W-1:0] i_pick_port,
    output logic                         o_pick_ready,
    // Table requests and flush starts
    input  stm_cfg_req_t                 i_cfg_req,
    input  logic                         i_flush_start,
    input  logic                         i_restore_start,
    input  logic           [QUEUE_W-1:0] i_flush_queue,
    // Stage A operations
    output stm_bm_enq_op_t               o_enq_op,
    output stm_bm_deq_op_t               o_deq_op
);

  localparam int QUEUE_AW = $clog2(QUEUES);
  localparam int ENQ_FIFO_DEPTH = 2;
  localparam int PICK_FIFO_DEPTH = 2 * PICK_SKID;
  localparam int PICK_W = QUEUE_W + PORT_W;
  localparam int FENCE_W = $clog2(FENCE_CYCLES + 1);

  stm_desc_t                                enq_head;
  logic                                     enq_empty;
  logic                                     enq_full;
  logic                                     enq_pop;
  // Only empty and full are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [ $clog2(ENQ_FIFO_DEPTH):0] enq_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [               PICK_W-1:0] pick_head;
  logic         [              QUEUE_W-1:0] pick_head_queue;
  logic         [               PORT_W-1:0] pick_head_port;
  logic                                     pick_empty;
  logic                                     pick_full;
  logic                                     pick_pop;
  logic         [$clog2(PICK_FIFO_DEPTH):0] pick_count;
  stm_cfg_req_t                             cfg_pending_r;
  logic                                     cfg_ours;
  logic                                     cfg_take;
  logic                                     queue_write;
  logic                                     notice_open_r;
  logic         [              FENCE_W-1:0] fence_count_r;
  logic         [             QUEUE_AW-1:0] fence_queue_r;
  logic                                     fence_active;
  logic                                     enq_fenced;
  logic                                     pick_fenced;
  logic                                     flush_pending_r;
  logic         [              QUEUE_W-1:0] flush_queue_r;
  logic                                     flush_take;
  logic                                     restore_pending_r;
  logic                                     restore_take;

  assign o_enq_ready  = i_init_done && !enq_full;
  assign o_enq_empty  = enq_empty;
  assign o_pick_ready = i_init_done && (int'(pick_count) < PICK_FIFO_DEPTH - PICK_SKID);

  stm_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(ENQ_FIFO_DEPTH)
  ) u_enq_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_enq_valid && o_enq_ready),
      .i_data (i_enq_desc),
      .i_pop  (enq_pop),
      .o_data (enq_head),
      .o_empty(enq_empty),
      .o_full (enq_full),
      .o_count(enq_count)
  );

  // Picks are always taken, PICK_SKID of them after ready falls
  stm_fifo #(
      .WIDTH(PICK_W),
      .DEPTH(PICK_FIFO_DEPTH)
  ) u_pick_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_pick_valid),
      .i_data ({i_pick_queue, i_pick_port}),
      .i_pop  (pick_pop),
      .o_data (pick_head),
      .o_empty(pick_empty),
      .o_full (pick_full),
      .o_count(pick_count)
  );

  assign {pick_head_queue, pick_head_port} = pick_head;

  // Hold one table request of our own until the enqueue pipeline takes it
  always_comb begin
    unique case (i_cfg_req.table_id)
      TBL_QUEUE, TBL_QUEUE_STAT, TBL_QUEUE_DROP, TBL_GROUP_ADM: cfg_ours = i_cfg_req.valid;
      default: cfg_ours = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_pending_r <= '0;
    end else if (cfg_ours) begin
      cfg_pending_r <= i_cfg_req;
    end else if (cfg_take) begin
      cfg_pending_r.valid <= 1'b0;
    end
  end

  assign queue_write = cfg_pending_r.valid && cfg_pending_r.write
                     && (cfg_pending_r.table_id == TBL_QUEUE);

  // Register the notice ready, which leaves five notices in flight after it
  // falls: the notice on the port and the enqueues in A to M
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_open_r <= 1'b0;
    end else begin
      notice_open_r <= i_notice_ready;
    end
  end

  // Hold back the queue of a QUEUE write while the write is in B to M, because
  // an operation that starts then reads the old group
  assign fence_active = fence_count_r != '0;
  assign enq_fenced   = fence_active && (enq_head.queue[QUEUE_AW-1:0] == fence_queue_r);
  assign pick_fenced  = fence_active && (pick_head_queue[QUEUE_AW-1:0] == fence_queue_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_count_r <= '0;
      fence_queue_r <= '0;
    end else if (i_advance) begin
      if (cfg_take && queue_write) begin
        fence_count_r <= FENCE_W'(FENCE_CYCLES);
        fence_queue_r <= cfg_pending_r.index[QUEUE_AW-1:0];
      end else if (fence_active) begin
        fence_count_r <= fence_count_r - 1'b1;
      end
    end
  end

  // Select the enqueue slot: a table request, else the enqueue buffer head
  always_comb begin
    o_enq_op = '0;
    if (cfg_pending_r.valid) begin
      o_enq_op.valid = i_init_done;
      o_enq_op.cfg = 1'b1;
      o_enq_op.write = cfg_pending_r.write;
      o_enq_op.table_id = cfg_pending_r.table_id;
      o_enq_op.index = cfg_pending_r.index;
      o_enq_op.data = cfg_pending_r.data;
      o_enq_op.queue_id = cfg_pending_r.index[QUEUE_W-1:0];
      if (cfg_pending_r.table_id == TBL_GROUP_ADM) begin
        o_enq_op.in_range = int'(cfg_pending_r.index) < GROUPS;
      end else begin
        o_enq_op.in_range = int'(cfg_pending_r.index) < QUEUES;
      end
    end else begin
      o_enq_op.valid = i_init_done && !enq_empty && notice_open_r && !enq_fenced;
      o_enq_op.desc = enq_head;
      o_enq_op.queue_id = enq_head.queue;
      o_enq_op.in_range = int'(enq_head.queue) < QUEUES;
    end
  end

  // Hold a flush start until the dequeue slot takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_pending_r <= 1'b0;
    end else if (i_flush_start) begin
      flush_pending_r <= 1'b1;
    end else if (flush_take) begin
      flush_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_flush_start) begin
      flush_queue_r <= i_flush_queue;
    end
  end

  // Hold the return of entries that a flush could not free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_pending_r <= 1'b0;
    end else if (i_restore_start) begin
      restore_pending_r <= 1'b1;
    end else if (restore_take) begin
      restore_pending_r <= 1'b0;
    end
  end

  // Select the dequeue slot: a QUEUE write takes it for its old group, then a
  // flush, else a pick
  always_comb begin
    o_deq_op = '0;
    if (queue_write) begin
      o_deq_op.valid = i_init_done;
      o_deq_op.move = 1'b1;
      o_deq_op.queue_id = cfg_pending_r.index[QUEUE_W-1:0];
      o_deq_op.in_range = int'(cfg_pending_r.index) < QUEUES;
    end else if (flush_pending_r || restore_pending_r) begin
      o_deq_op.valid = i_init_done;
      o_deq_op.flush = flush_pending_r;
      o_deq_op.restore = !flush_pending_r;
      o_deq_op.queue_id = flush_queue_r;
      o_deq_op.in_range = int'(flush_queue_r) < QUEUES;
    end else begin
      o_deq_op.valid = i_init_done && !pick_empty && !pick_fenced;
      o_deq_op.queue_id = pick_head_queue;
      o_deq_op.port = pick_head_port;
      o_deq_op.in_range = int'(pick_head_queue) < QUEUES;
    end
  end

  assign enq_pop = i_advance && o_enq_op.valid && !o_enq_op.cfg;
  assign cfg_take = i_advance && o_enq_op.valid && o_enq_op.cfg;
  assign pick_pop = i_advance && o_deq_op.valid && !o_deq_op.move && !o_deq_op.flush
                  && !o_deq_op.restore;
  assign flush_take = i_advance && o_deq_op.valid && o_deq_op.flush;
  assign restore_take = i_advance && o_deq_op.valid && o_deq_op.restore;

  // Handshakes
  enq_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_enq_valid && !o_enq_ready) |=> (i_enq_valid && $stable(
      i_enq_desc
  )));

  enq_ready_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_enq_ready |-> i_init_done);

  pick_within_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_valid |-> !pick_full);

  one_flush_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_start |-> !flush_pending_r);

  one_table_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_ours |-> !cfg_pending_r.valid);

  // A QUEUE write never waits behind a fence of its own queue
  fence_over_before_next_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_write |-> !fence_active);

endmodule
