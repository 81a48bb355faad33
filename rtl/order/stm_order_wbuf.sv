// Order RAM write buffer

module stm_order_wbuf #(
    parameter int DEPTH = 4,
    parameter int ADDR_W = 10,
    parameter int DATA_W = 72,
    parameter bit KEEP_LAST = 1'b0,
    parameter bit KEEP_HOT = 1'b0,
    parameter bit MATCH_AHEAD = 1'b0,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [ ADDR_W-1:0] i_push_addr,
    input  logic [ DATA_W-1:0] i_push_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_hot,
    output logic               o_wr_en,
    output logic [ ADDR_W-1:0] o_wr_addr,
    output logic [ DATA_W-1:0] o_wr_data,
    input  logic               i_wr_ready,
    input  logic [ ADDR_W-1:0] i_lookup_addr,
    input  logic [ ADDR_W-1:0] i_lookup_addr_nxt,
    output logic               o_lookup_hit,
    output logic [ DATA_W-1:0] o_lookup_data,
    input  logic [ ADDR_W-1:0] i_queued_addr,
    output logic               o_queued
);

  logic [ ADDR_W-1:0] addr_r       [DEPTH];
  logic [ DATA_W-1:0] data_r       [DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] slot;
  logic               pop;
  logic               queue_push;
  logic [ ADDR_W-1:0] slot_addr;
  logic [ DATA_W-1:0] slot_data;
  logic               last_valid_r;
  logic [ ADDR_W-1:0] last_addr_r;
  logic [ DATA_W-1:0] last_data_r;

  // Hot record
  logic               hot_valid_r;
  logic [ ADDR_W-1:0] hot_base_addr_r;
  logic [ DATA_W-1:0] hot_base_data_r;
  logic [ ADDR_W-1:0] hot_push_addr_r;
  logic [ DATA_W-1:0] hot_push_data_r;
  logic               hot_took_r;
  logic               hot_moved_r;
  logic [ ADDR_W-1:0] hot_addr;
  logic [ DATA_W-1:0] hot_data;
  logic               prev_valid_r;
  logic [ ADDR_W-1:0] prev_addr_r;
  logic               hot_merge;
  logic               hot_promote;
  logic               hot_flush;
  logic               hot_moved_nxt;

  // Lookup matches
  logic [  DEPTH-1:0] direct_queue;
  logic               direct_hot;
  logic               direct_last;
  logic [  DEPTH-1:0] lookup_queue;
  logic               lookup_hot;
  logic               lookup_last;

  // Keep the record of a flow written in consecutive cycles out of the queue. It is
  // rewritten in place and reaches the RAM only when another such flow takes its
  // place, or once the pushes pause. The record is loaded every cycle and taken by
  // a registered flag, so the late push reaches no data register. A flush waits for
  // a ready port, because a push of its flow in that cycle is queued behind it.
  always_comb begin
    hot_addr    = hot_moved_r ? hot_push_addr_r : hot_base_addr_r;
    hot_data    = hot_took_r ? hot_push_data_r : hot_base_data_r;
    hot_flush   = KEEP_HOT && hot_valid_r && (count_r == '0) && !prev_valid_r && i_wr_ready;
    hot_merge   = KEEP_HOT && hot_valid_r && !hot_flush && (i_push_addr == hot_addr);
    hot_promote = KEEP_HOT && !hot_merge && prev_valid_r && (prev_addr_r == i_push_addr);
  end

  assign hot_moved_nxt = i_rst_n && i_push && hot_promote;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hot_valid_r  <= 1'b0;
      hot_took_r   <= 1'b0;
      hot_moved_r  <= 1'b0;
      prev_valid_r <= 1'b0;
    end else begin
      hot_took_r   <= i_push && (hot_merge || hot_promote);
      hot_moved_r  <= hot_moved_nxt;
      prev_valid_r <= KEEP_HOT && i_push;
      if (hot_flush) begin
        hot_valid_r <= 1'b0;
      end else if (i_push && hot_promote) begin
        hot_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    hot_base_addr_r <= hot_addr;
    hot_base_data_r <= hot_data;
    hot_push_addr_r <= i_push_addr;
    hot_push_data_r <= i_push_data;
    prev_addr_r     <= i_push_addr;
  end

  // Queue a push that the hot record does not take, or the record that a promotion
  // displaces
  assign queue_push = i_push && !hot_merge && !(hot_promote && !hot_valid_r);
  assign slot_addr  = hot_promote ? hot_addr : i_push_addr;
  assign slot_data  = hot_promote ? hot_data : i_push_data;

  // Write the queue first, and the hot record once the queue is empty
  assign pop       = (count_r != '0) && i_wr_ready;
  assign o_wr_en   = (count_r != '0) || hot_flush;
  assign o_wr_addr = (count_r != '0) ? addr_r[0] : hot_addr;
  assign o_wr_data = (count_r != '0) ? data_r[0] : hot_data;
  assign o_count   = count_r;
  assign o_hot     = hot_valid_r;

  // Count and push slot
  always_comb begin
    slot      = count_r - COUNT_W'(pop);
    count_nxt = slot + COUNT_W'(queue_push);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // Shift toward slot 0 as the oldest write leaves. The push slot is written
  // whether or not the push comes, because the push is decided late and the
  // slot holds no write otherwise.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < DEPTH; j++) begin
      if (int'(slot) == j) begin
        addr_r[j] <= slot_addr;
        data_r[j] <= slot_data;
      end else if (pop && (j < DEPTH - 1)) begin
        addr_r[j] <= addr_r[j+1];
        data_r[j] <= data_r[j+1];
      end
    end
  end

  // Keep the write that reached the RAM last cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else begin
      last_valid_r <= KEEP_LAST && (pop || hot_flush);
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop || hot_flush) begin
      last_addr_r <= o_wr_addr;
      last_data_r <= o_wr_data;
    end
  end

  // Compare the lookup address with every write
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      direct_queue[j] = (addr_r[j] == i_lookup_addr);
    end
    direct_hot  = (hot_addr == i_lookup_addr);
    direct_last = (last_addr_r == i_lookup_addr);
  end

  // Compare the next cycle's lookup address ahead of the edge instead, with each write
  // that will stand in a slot after it. The matches then reach the lookup from
  // registers, and the late push only selects among them.
  if (MATCH_AHEAD) begin : g_ahead
    logic [DEPTH-1:0] queue_same;
    logic [DEPTH-1:0] queue_behind;
    logic             push_same;
    logic             hot_same;
    logic             last_same;
    logic [DEPTH-1:0] queue_match_r;
    logic             hot_match_r;
    logic             last_match_r;

    always_comb begin
      for (int j = 0; j < DEPTH; j++) begin
        queue_same[j] = (addr_r[j] == i_lookup_addr_nxt);
      end
      queue_behind = queue_same >> 1;
      push_same    = (i_push_addr == i_lookup_addr_nxt);
      hot_same     = (hot_addr == i_lookup_addr_nxt);
      last_same    = (last_addr_r == i_lookup_addr_nxt);
    end

    always_ff @(posedge i_clk) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (int'(slot) == j) begin
          queue_match_r[j] <= hot_promote ? hot_same : push_same;
        end else if (pop && (j < DEPTH - 1)) begin
          queue_match_r[j] <= queue_behind[j];
        end else begin
          queue_match_r[j] <= queue_same[j];
        end
      end
      hot_match_r <= hot_moved_nxt ? push_same : hot_same;
      if (pop || hot_flush) begin
        last_match_r <= (count_r != '0) ? queue_same[0] : hot_same;
      end else begin
        last_match_r <= last_same;
      end
    end

    assign lookup_queue = queue_match_r;
    assign lookup_hot   = hot_match_r;
    assign lookup_last  = last_match_r;
  end else begin : g_direct
    logic unused_lookup_nxt;

    assign unused_lookup_nxt = ^i_lookup_addr_nxt;
    assign lookup_queue      = direct_queue;
    assign lookup_hot        = direct_hot;
    assign lookup_last       = direct_last;
  end

  // Look up the newest write to an address. The hot record is newer than every
  // queued write of its address.
  always_comb begin
    o_lookup_hit  = last_valid_r && lookup_last;
    o_lookup_data = last_data_r;
    for (int j = 0; j < DEPTH; j++) begin
      if ((j < int'(count_r)) && lookup_queue[j]) begin
        o_lookup_hit  = 1'b1;
        o_lookup_data = data_r[j];
      end
    end
    if (KEEP_HOT && hot_valid_r && lookup_hot) begin
      o_lookup_hit  = 1'b1;
      o_lookup_data = hot_data;
    end
  end

  // Find a queued or hot write to an address, which the lookup still sees in the next cycle
  always_comb begin
    o_queued = KEEP_HOT && hot_valid_r && (hot_addr == i_queued_addr);
    for (int j = 0; j < DEPTH; j++) begin
      if ((j < int'(count_r)) && (addr_r[j] == i_queued_addr)) begin
        o_queued = 1'b1;
      end
    end
  end

  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> (int'(count_r) < DEPTH) || pop);

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  // The matches made ahead hold for the address that the lookup takes
  if (MATCH_AHEAD) begin : g_ahead_check
    lookup_ahead_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_lookup_addr == $past(i_lookup_addr_nxt))
        |-> (lookup_queue == direct_queue) && (lookup_hot == direct_hot)
            && (lookup_last == direct_last));
  end

  // Only the hot record's own flow is rewritten in place
  hot_one_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hot_merge |-> !hot_promote && !hot_flush);

endmodule
