// Wheel open-list cursor

module stm_wheel_cursor #(
    parameter int NODE_W  = 12,
    parameter int SEQ_W   = 32,
    parameter int SLOT_W  = 10,
    parameter int ENTRY_W = NODE_W + SEQ_W + SLOT_W
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_clear,
    input  logic                            i_load,
    input  logic [        1:0][ENTRY_W-1:0] i_load_head,
    input  logic [        1:0][ NODE_W-1:0] i_load_tail,
    input  logic [        1:0]              i_load_valid,
    input  logic                            i_append,
    input  logic                            i_append_lane,
    input  logic [ENTRY_W-1:0]              i_append_entry,
    input  logic                            i_unlink,
    input  logic                            i_unlink_lane,
    input  logic [ NODE_W-1:0]              i_unlink_node,
    input  logic [ NODE_W-1:0]              i_unlink_prev,
    input  logic [ENTRY_W-1:0]              i_unlink_next,
    input  logic                            i_pop_ready,
    output logic                            o_pop,
    output logic [ENTRY_W-1:0]              o_pop_entry,
    output logic                            o_empty,
    output logic [        1:0]              o_valid,
    output logic [        1:0][ NODE_W-1:0] o_head_node,
    output logic [        1:0][ NODE_W-1:0] o_tail,
    output logic                            o_rd_en,
    output logic [ NODE_W-1:0]              o_rd_addr,
    input  logic [ENTRY_W-1:0]              i_rd_data
);

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [SEQ_W-1:0]  seq;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  // Successor of a lane head: none (head is the tail), to be read, being read, known
  typedef enum logic [1:0] {
    NEXT_NONE    = 2'd0,
    NEXT_PENDING = 2'd1,
    NEXT_WAIT    = 2'd2,
    NEXT_VALID   = 2'd3
  } next_state_e;

  // Where a lane's next head comes from
  typedef enum logic [2:0] {
    HEAD_KEEP,
    HEAD_NEXT,
    HEAD_APPEND,
    HEAD_LOAD,
    HEAD_UNLINK
  } head_source_e;

  logic        [1:0]             valid_r;
  logic        [1:0]             valid_nxt;
  entry_t      [1:0]             head_r;
  entry_t      [1:0]             head_nxt;
  entry_t      [1:0]             next_r;
  entry_t      [1:0]             next_nxt;
  next_state_e [1:0]             state_r;
  next_state_e [1:0]             state_nxt;
  logic        [1:0][NODE_W-1:0] tail_r;
  logic        [1:0][NODE_W-1:0] tail_nxt;

  logic                          rd_pending_r;
  logic                          rd_lane_r;
  logic                          pop_lane;
  logic                          pop_ok;
  logic                          seq_older_r;
  logic                          seq_older_nxt;
  head_source_e [1:0]            head_source;
  logic        [1:0]             next_tail_r;
  logic        [1:0]             next_tail_nxt;
  entry_t                        append_entry;
  entry_t                        unlink_next;
  entry_t                        rd_entry;
  entry_t      [1:0]             load_entry;
  logic                          chase_lane;
  logic                          chase_pending;

  assign append_entry = entry_t'(i_append_entry);
  assign unlink_next  = entry_t'(i_unlink_next);
  assign rd_entry     = entry_t'(i_rd_data);
  assign load_entry   = i_load_head;

  // Pick the lane whose head was parked first
  always_comb begin
    if (valid_r[0] && valid_r[1]) pop_lane = !seq_older_r;
    else pop_lane = !valid_r[0];
    pop_ok = (|valid_r) && !i_load && !i_unlink && i_pop_ready &&
        (state_r[pop_lane] == NEXT_NONE || state_r[pop_lane] == NEXT_VALID);
  end

  assign o_pop       = pop_ok;
  assign o_pop_entry = head_r[pop_lane];

  // Update each lane
  always_comb begin
    valid_nxt     = valid_r;
    head_nxt      = head_r;
    next_nxt      = next_r;
    state_nxt     = state_r;
    tail_nxt      = tail_r;
    o_rd_en       = 1'b0;
    o_rd_addr     = head_r[0].node;
    chase_pending = 1'b0;
    chase_lane    = 1'b0;
    head_source   = {HEAD_KEEP, HEAD_KEEP};

    if (i_clear) begin
      valid_nxt = '0;
      state_nxt = {NEXT_NONE, NEXT_NONE};
    end else if (i_load) begin
      for (int lane = 0; lane < 2; lane++) begin
        valid_nxt[lane] = i_load_valid[lane];
        head_nxt[lane] = load_entry[lane];
        head_source[lane] = HEAD_LOAD;
        tail_nxt[lane] = i_load_tail[lane];
        state_nxt[lane] = (i_load_head[lane][ENTRY_W-1-:NODE_W] == i_load_tail[lane]) ?
            NEXT_NONE : NEXT_PENDING;
      end
    end else begin
      // Take in a successor that was read last cycle
      if (rd_pending_r && state_r[rd_lane_r] == NEXT_WAIT) begin
        next_nxt[rd_lane_r]  = rd_entry;
        state_nxt[rd_lane_r] = NEXT_VALID;
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (pop_ok && pop_lane == 1'(lane)) begin
          // Pop, with an append to the same lane folded in
          if (state_r[lane] == NEXT_VALID) begin
            head_nxt[lane] = next_r[lane];
            head_source[lane] = HEAD_NEXT;
            if (i_append && i_append_lane == 1'(lane)) begin
              tail_nxt[lane] = append_entry.node;
              if (next_tail_r[lane]) begin
                next_nxt[lane]  = append_entry;
                state_nxt[lane] = NEXT_VALID;
              end else begin
                state_nxt[lane] = NEXT_WAIT;
                o_rd_en         = 1'b1;
                o_rd_addr       = next_r[lane].node;
              end
            end else if (next_tail_r[lane]) begin
              state_nxt[lane] = NEXT_NONE;
            end else begin
              state_nxt[lane] = NEXT_WAIT;
              o_rd_en         = 1'b1;
              o_rd_addr       = next_r[lane].node;
            end
          end else if (i_append && i_append_lane == 1'(lane)) begin
            head_nxt[lane]    = append_entry;
            head_source[lane] = HEAD_APPEND;
            tail_nxt[lane]    = append_entry.node;
            state_nxt[lane]   = NEXT_NONE;
          end else begin
            valid_nxt[lane] = 1'b0;
          end
        end else if (i_append && i_append_lane == 1'(lane)) begin
          // Append at the tail
          tail_nxt[lane] = append_entry.node;
          if (!valid_r[lane]) begin
            valid_nxt[lane]   = 1'b1;
            head_nxt[lane]    = append_entry;
            head_source[lane] = HEAD_APPEND;
            state_nxt[lane]   = NEXT_NONE;
          end else if (state_r[lane] == NEXT_NONE) begin
            next_nxt[lane]  = append_entry;
            state_nxt[lane] = NEXT_VALID;
          end
        end else if (i_unlink && i_unlink_lane == 1'(lane)) begin
          // Take one node out
          if (i_unlink_node == head_r[lane].node) begin
            if (i_unlink_node == tail_r[lane]) begin
              valid_nxt[lane] = 1'b0;
              state_nxt[lane] = NEXT_NONE;
            end else begin
              head_nxt[lane]    = unlink_next;
              head_source[lane] = HEAD_UNLINK;
              state_nxt[lane]   = (unlink_next.node == tail_r[lane]) ? NEXT_NONE : NEXT_PENDING;
            end
          end else if (i_unlink_node == tail_r[lane]) begin
            tail_nxt[lane] = i_unlink_prev;
            if (i_unlink_prev == head_r[lane].node) state_nxt[lane] = NEXT_NONE;
          end else if (state_r[lane] == NEXT_VALID && next_r[lane].node == i_unlink_node) begin
            next_nxt[lane] = unlink_next;
          end else if (state_r[lane] == NEXT_WAIT) begin
            // The successor in flight may be the node just taken out
            state_nxt[lane] = NEXT_PENDING;
          end
        end
      end

      // Read a successor that is still unknown when the port is free, the
      // lane that pops next first
      if (!o_rd_en && !i_unlink) begin
        if (valid_r[pop_lane] && state_r[pop_lane] == NEXT_PENDING) begin
          chase_pending = 1'b1;
          chase_lane    = pop_lane;
        end else if (valid_r[!pop_lane] && state_r[!pop_lane] == NEXT_PENDING) begin
          chase_pending = 1'b1;
          chase_lane    = !pop_lane;
        end
        if (chase_pending) begin
          o_rd_en               = 1'b1;
          o_rd_addr             = head_r[chase_lane].node;
          state_nxt[chase_lane] = NEXT_WAIT;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      state_r      <= {NEXT_NONE, NEXT_NONE};
      rd_pending_r <= 1'b0;
      rd_lane_r    <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      state_r      <= state_nxt;
      rd_pending_r <= o_rd_en;
      rd_lane_r    <= chase_pending ? chase_lane : pop_lane;
    end
  end

  // Compare the heads' park times a cycle ahead, so the pop choice is a register. Every head
  // that may come next is compared with the other lane's head first, and the sources only
  // choose the result. A cycle changes one lane's head, or both by a load or by a pop beside
  // an append, and the heads kept are compared as they are.
  function automatic logic older(input logic [SEQ_W-1:0] first, input logic [SEQ_W-1:0] second);
    return $signed(first - second) < 0;
  endfunction

  always_comb begin
    case ({head_source[0], head_source[1]})
      {HEAD_NEXT, HEAD_KEEP}:     seq_older_nxt = older(next_r[0].seq, head_r[1].seq);
      {HEAD_APPEND, HEAD_KEEP}:   seq_older_nxt = older(append_entry.seq, head_r[1].seq);
      {HEAD_UNLINK, HEAD_KEEP}:   seq_older_nxt = older(unlink_next.seq, head_r[1].seq);
      {HEAD_KEEP, HEAD_NEXT}:     seq_older_nxt = older(head_r[0].seq, next_r[1].seq);
      {HEAD_KEEP, HEAD_APPEND}:   seq_older_nxt = older(head_r[0].seq, append_entry.seq);
      {HEAD_KEEP, HEAD_UNLINK}:   seq_older_nxt = older(head_r[0].seq, unlink_next.seq);
      {HEAD_NEXT, HEAD_APPEND}:   seq_older_nxt = older(next_r[0].seq, append_entry.seq);
      {HEAD_APPEND, HEAD_NEXT}:   seq_older_nxt = older(append_entry.seq, next_r[1].seq);
      {HEAD_LOAD, HEAD_LOAD}:     seq_older_nxt = older(load_entry[0].seq, load_entry[1].seq);
      default:                    seq_older_nxt = older(head_r[0].seq, head_r[1].seq);
    endcase
  end

  // Keep whether each lane's successor is its tail
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      next_tail_nxt[lane] = next_nxt[lane].node == tail_nxt[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    head_r      <= head_nxt;
    next_r      <= next_nxt;
    tail_r      <= tail_nxt;
    seq_older_r <= seq_older_nxt;
    next_tail_r <= next_tail_nxt;
  end

  assign o_empty = !(|valid_r);
  assign o_valid = valid_r;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      o_head_node[lane] = head_r[lane].node;
    end
  end

  assign o_tail = tail_r;

  // Assertions
  load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_unlink && !i_append);

  load_into_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !(|valid_r) && !rd_pending_r);

  older_head_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_older_r == ($signed(
      head_r[0].seq - head_r[1].seq
  ) < 0));

  next_tail_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      next_tail_r[0] == (next_r[0].node == tail_r[0]) &&
      next_tail_r[1] == (next_r[1].node == tail_r[1]));

  append_and_unlink_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_append && i_unlink));

  unlink_from_listed_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unlink |-> valid_r[i_unlink_lane]);

  successor_read_when_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[0] && state_r[0] == NEXT_NONE) |-> head_r[0].node == tail_r[0]);

endmodule
