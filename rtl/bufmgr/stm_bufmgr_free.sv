// Free descriptor list

module stm_bufmgr_free
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int DESCRIPTORS = 65536
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Pop at admission
    input  logic                      i_pop,
    output logic                      o_pop_avail,
    output stm_entry_t                o_pop_entry,
    // Two push ports, the second reserved for the flush
    input  logic       [         1:0] i_push_req,
    input  stm_entry_t [         1:0] i_push_entry,
    input  logic                      i_push_commit,
    output logic                      o_push_ready,
    output logic       [ COUNT_W-1:0] o_free_count,
    output logic       [DESC_IDX_W:0] o_used
);

  localparam int ENTRY_AW = $clog2(DESCRIPTORS);
  localparam int BANK_DEPTH = DESCRIPTORS / 2;
  localparam int BANK_AW = ENTRY_AW - 1;
  localparam int PREFETCH_DEPTH = 4;

  logic [ENTRY_AW:0] fresh_r;
  logic [ENTRY_AW-1:0] head_r;
  logic [ENTRY_AW-1:0] tail_r;
  logic [ENTRY_AW:0] stored_r;
  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;
  logic [COUNT_W-1:0] count_less_one;
  logic [COUNT_W-1:0] count_plus_one;
  logic [COUNT_W-1:0] count_plus_two;
  logic fetch_pending_r;
  logic fetch_bank_r;

  logic fresh_left;
  logic fetch;
  logic [1:0] push;
  logic [1:0] push_count;
  logic [1:0] bank_wr_en;
  logic [BANK_AW-1:0] bank_wr_addr[2];
  stm_entry_t bank_wr_data[2];
  logic [1:0] bank_wr_ready;
  logic [1:0] bank_rd_en;
  stm_entry_t bank_rd_data[2];
  logic prefetch_pop;
  stm_entry_t prefetch_entry;
  logic prefetch_empty;
  logic prefetch_full;
  logic [$clog2(PREFETCH_DEPTH):0] prefetch_count;

  assign fresh_left = (fresh_r != (ENTRY_AW + 1)'(DESCRIPTORS));

  // Hand out never-used entries before recycled ones
  assign o_pop_avail = fresh_left || !prefetch_empty;
  assign o_pop_entry = fresh_left ? stm_entry_t'(fresh_r) : prefetch_entry;
  assign prefetch_pop = i_pop && !fresh_left;

  // Place the first push in the tail bank and a second in the other
  assign push = i_push_req & {2{i_push_commit}};
  assign push_count = 2'(push[0]) + 2'(push[1]);

  always_comb begin
    bank_wr_en = '0;
    for (int bank = 0; bank < 2; bank++) begin
      bank_wr_addr[bank] = '0;
      bank_wr_data[bank] = '0;
    end
    if (push != '0) begin
      bank_wr_en[tail_r[0]]   = 1'b1;
      bank_wr_addr[tail_r[0]] = tail_r[ENTRY_AW-1:1];
      bank_wr_data[tail_r[0]] = push[0] ? i_push_entry[0] : i_push_entry[1];
    end
    if (push == 2'b11) begin
      bank_wr_en[!tail_r[0]]   = 1'b1;
      bank_wr_addr[!tail_r[0]] = BANK_AW'((tail_r + 1'b1) >> 1);
      bank_wr_data[!tail_r[0]] = i_push_entry[1];
    end
  end

  always_comb begin
    unique case (i_push_req)
      2'b00:   o_push_ready = 1'b1;
      2'b11:   o_push_ready = &bank_wr_ready;
      default: o_push_ready = bank_wr_ready[tail_r[0]];
    endcase
  end

  // Refill the prefetch buffer one entry per cycle
  assign fetch = (stored_r != '0)
               && ((int'(prefetch_count) + int'(fetch_pending_r)) < PREFETCH_DEPTH);

  always_comb begin
    bank_rd_en = '0;
    bank_rd_en[head_r[0]] = fetch;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    stm_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DESC_IDX_W)
    ) u_ram (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_rd_en(bank_rd_en[bank]),
        .i_rd_addr(head_r[ENTRY_AW-1:1]),
        .o_rd_data(bank_rd_data[bank]),
        .i_wr_en(bank_wr_en[bank]),
        .i_wr_addr(bank_wr_addr[bank]),
        .i_wr_data(bank_wr_data[bank]),
        .o_wr_ready(bank_wr_ready[bank])
    );
  end

  stm_fifo #(
      .WIDTH(DESC_IDX_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fetch_pending_r),
      .i_data (bank_rd_data[fetch_bank_r]),
      .i_pop  (prefetch_pop),
      .o_data (prefetch_entry),
      .o_empty(prefetch_empty),
      .o_full (prefetch_full),
      .o_count(prefetch_count)
  );

  // Step the free count from precomputed sums. The pop comes late from the
  // admission and the stall, so it only selects one of them.
  always_comb begin
    count_less_one = free_count_r - 1'b1;
    count_plus_one = free_count_r + 1'b1;
    count_plus_two = free_count_r + COUNT_W'(2);
    case ({
      push_count, i_pop
    })
      3'b001:  free_count_nxt = count_less_one;
      3'b010:  free_count_nxt = count_plus_one;
      3'b100:  free_count_nxt = count_plus_two;
      3'b101:  free_count_nxt = count_plus_one;
      default: free_count_nxt = free_count_r;
    endcase
  end

  // Pointers and counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      stored_r <= '0;
      free_count_r <= COUNT_W'(DESCRIPTORS);
      fetch_pending_r <= 1'b0;
      fetch_bank_r <= 1'b0;
    end else begin
      if (i_pop && fresh_left) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (fetch) begin
        head_r <= head_r + 1'b1;
      end
      tail_r <= tail_r + ENTRY_AW'(push_count);
      stored_r <= stored_r + (ENTRY_AW + 1)'(push_count) - (ENTRY_AW + 1)'(fetch);
      free_count_r <= free_count_nxt;
      fetch_pending_r <= fetch;
      fetch_bank_r <= head_r[0];
    end
  end

  assign o_free_count = free_count_r;

  // Entries handed out from the counter at least once
  assign o_used = (DESC_IDX_W + 1)'(fresh_r);

  // Free list checks
  at_most_two_pushes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_count != 2'd3);

  pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_pop_avail);

  push_needs_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push != '0) |-> o_push_ready);

  prefetch_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_pending_r |-> !prefetch_full);

  free_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(free_count_r) == DESCRIPTORS - int'(fresh_r) + int'(stored_r)
                            + int'(prefetch_count) + int'(fetch_pending_r));

  never_overfull :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_count_r) <= DESCRIPTORS);

endmodule
