// Buffer manager conservation checks

module stm_bufmgr_sva
  import stm_pkg::*;
#(
    parameter int QUEUES = 4096
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_notice_valid,
    input logic [QUEUE_W-1:0] i_notice_queue,
    input logic               i_pick_valid,
    input logic [QUEUE_W-1:0] i_pick_queue,
    input logic               i_result_valid,
    input logic [QUEUE_W-1:0] i_result_queue,
    input logic               i_result_empty,
    input logic               i_deq_valid,
    input logic [ DESC_W-1:0] i_deq_desc,
    input logic               i_desc_drop,
    input logic               i_quarantine_valid,
    input logic [QUEUE_W-1:0] i_quarantine_queue
);

  localparam int QUEUE_AW = $clog2(QUEUES);

  // Notices, picks and dequeues of every queue
  int unsigned noticed_r      [QUEUES];
  int unsigned picked_r       [QUEUES];
  int unsigned dequeued_r     [QUEUES];
  logic        broken_r       [QUEUES];
  logic        had_backlog    [     $];
  logic        pick_backlog;
  logic        result_backlog;
  logic        result_found;
  stm_desc_t   deq_desc;

  assign deq_desc = stm_desc_t'(i_deq_desc);
  assign result_found = i_result_valid && !i_result_empty;

  always_comb begin
    pick_backlog   = noticed_r[i_pick_queue[QUEUE_AW-1:0]] > picked_r[i_pick_queue[QUEUE_AW-1:0]];
    result_backlog = (had_backlog.size() != 0) && had_backlog[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < QUEUES; q++) begin
        noticed_r[q]  <= 0;
        picked_r[q]   <= 0;
        dequeued_r[q] <= 0;
        broken_r[q]   <= 1'b0;
      end
      had_backlog.delete();
    end else begin
      if (i_notice_valid) begin
        noticed_r[i_notice_queue[QUEUE_AW-1:0]] <= noticed_r[i_notice_queue[QUEUE_AW-1:0]] + 1;
      end
      if (i_pick_valid) begin
        picked_r[i_pick_queue[QUEUE_AW-1:0]] <= picked_r[i_pick_queue[QUEUE_AW-1:0]] + 1;
        had_backlog.push_back(pick_backlog);
      end
      if (i_result_valid && (had_backlog.size() != 0)) begin
        void'(had_backlog.pop_front());
      end
      if (result_found) begin
        dequeued_r[i_result_queue[QUEUE_AW-1:0]] <= dequeued_r[i_result_queue[QUEUE_AW-1:0]] + 1;
      end
      if (i_quarantine_valid) begin
        broken_r[i_quarantine_queue[QUEUE_AW-1:0]] <= 1'b1;
      end
    end
  end

  // Nothing is dequeued that was not queued, so nothing leaves twice
  dequeued_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_found |-> dequeued_r[i_result_queue[QUEUE_AW-1:0]]
      < noticed_r[i_result_queue[QUEUE_AW-1:0]]);

  // A pick of a queue with backlog returns one of its descriptors, unless the
  // descriptor is dropped for a double-bit error or the queue's chain is broken
  pick_finds_descriptor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && result_backlog && !i_desc_drop && !i_quarantine_valid
      && !broken_r[i_result_queue[QUEUE_AW-1:0]]
      |-> !i_result_empty && i_deq_valid && (deq_desc.queue == i_result_queue));

  results_follow_picks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_valid |-> had_backlog.size() != 0);

endmodule

bind stm_bufmgr stm_bufmgr_sva #(
    .QUEUES(QUEUES)
) u_bufmgr_sva (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_notice_valid(o_notice_valid),
    .i_notice_queue(o_notice_queue),
    .i_pick_valid(i_pick_valid),
    .i_pick_queue(i_pick_queue),
    .i_result_valid(o_result_valid),
    .i_result_queue(o_result_queue),
    .i_result_empty(o_result_empty),
    .i_deq_valid(o_deq_valid),
    .i_deq_desc(o_deq_desc),
    .i_desc_drop(o_desc_drop),
    .i_quarantine_valid(o_quarantine_valid),
    .i_quarantine_queue(o_quarantine_queue)
);
