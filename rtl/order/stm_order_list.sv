// Release list with registered front

module stm_order_list #(
    parameter int ROB_ENTRIES = 1024,
    parameter int ENTRY_W = (ROB_ENTRIES > 1) ? $clog2(ROB_ENTRIES) : 1
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Pop of the head and up to two pushes at the tail
    input  logic                            i_pop,
    input  logic [        1:0]              i_push_count,
    input  logic [        1:0][ENTRY_W-1:0] i_push_entry,
    input  logic [        1:0]              i_push_succ_valid,
    input  logic [        1:0][ENTRY_W-1:0] i_push_succ,
    // List link and successor of the third entry, read from the arrays
    output logic [ENTRY_W-1:0]              o_third,
    input  logic [ENTRY_W-1:0]              i_third_next,
    input  logic                            i_third_succ_valid,
    input  logic [ENTRY_W-1:0]              i_third_succ,
    // Allocation linked behind an entry in this cycle
    input  logic                            i_alloc_link,
    input  logic [ENTRY_W-1:0]              i_alloc_pred,
    input  logic [ENTRY_W-1:0]              i_alloc_entry,
    // Front of the list
    output logic                            o_any,
    output logic                            o_any_nxt,
    output logic [  ENTRY_W:0]              o_count,
    output logic [ENTRY_W-1:0]              o_head,
    output logic                            o_head_succ_valid,
    output logic [ENTRY_W-1:0]              o_head_succ,
    output logic                            o_many,
    output logic [ENTRY_W-1:0]              o_second,
    output logic                            o_second_succ_valid,
    output logic [ENTRY_W-1:0]              o_second_succ,
    // List link writes
    output logic [        1:0]              o_link_wr_en,
    output logic [        1:0][ENTRY_W-1:0] o_link_wr_addr,
    output logic [        1:0][ENTRY_W-1:0] o_link_wr_data
);

  localparam int COUNT_W = ENTRY_W + 1;

  // Count and the flags of at least one to four entries
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [        3:0] at_least_r;
  logic [        3:0] at_least_nxt;
  logic [        2:0] kept_at_least;
  logic [        3:0] kept_more;

  // Front entries, the successors of the first two, and the tail
  logic [ENTRY_W-1:0] head_r;
  logic [ENTRY_W-1:0] head_nxt;
  logic               head_succ_valid_r;
  logic               head_succ_valid_nxt;
  logic [ENTRY_W-1:0] head_succ_r;
  logic [ENTRY_W-1:0] head_succ_nxt;
  logic [ENTRY_W-1:0] second_r;
  logic [ENTRY_W-1:0] second_nxt;
  logic               second_succ_valid_r;
  logic               second_succ_valid_nxt;
  logic [ENTRY_W-1:0] second_succ_r;
  logic [ENTRY_W-1:0] second_succ_nxt;
  logic [ENTRY_W-1:0] third_r;
  logic [ENTRY_W-1:0] third_nxt;
  logic [ENTRY_W-1:0] tail_r;
  logic [ENTRY_W-1:0] tail_nxt;
  logic               head_link_valid;
  logic [ENTRY_W-1:0] head_link;
  logic               second_link_valid;
  logic [ENTRY_W-1:0] second_link;
  logic               third_link_valid;
  logic [ENTRY_W-1:0] third_link;

  // Entries left after the pop, before the pushes
  always_comb begin
    kept_at_least[0] = i_pop ? at_least_r[1] : at_least_r[0];
    kept_at_least[1] = i_pop ? at_least_r[2] : at_least_r[1];
    kept_at_least[2] = i_pop ? at_least_r[3] : at_least_r[2];
  end

  assign count_nxt = count_r - COUNT_W'(i_pop) + COUNT_W'(i_push_count);

  // Take the flags from the count and the pop, so the late pushes only select among them
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      kept_more[k] = i_pop ? (count_r > COUNT_W'(k + 1)) : (count_r > COUNT_W'(k));
    end
    for (int k = 0; k < 4; k++) begin
      unique case (i_push_count)
        2'd0: at_least_nxt[k] = kept_more[k];
        2'd1: at_least_nxt[k] = (k == 0) ? 1'b1 : kept_more[k-1];
        default: at_least_nxt[k] = (k <= 1) ? 1'b1 : kept_more[k-2];
      endcase
    end
  end

  // Take a link written by the allocation in this cycle over the stored one. Each front
  // entry is compared on its own, so the fill below only selects.
  always_comb begin
    head_link_valid = head_succ_valid_r || (i_alloc_link && (i_alloc_pred == head_r));
    head_link = (i_alloc_link && (i_alloc_pred == head_r)) ? i_alloc_entry : head_succ_r;
    second_link_valid = second_succ_valid_r || (i_alloc_link && (i_alloc_pred == second_r));
    second_link = (i_alloc_link && (i_alloc_pred == second_r)) ? i_alloc_entry : second_succ_r;
    third_link_valid = i_third_succ_valid || (i_alloc_link && (i_alloc_pred == third_r));
    third_link = (i_alloc_link && (i_alloc_pred == third_r)) ? i_alloc_entry : i_third_succ;
  end

  // Fill the front from the kept entries, then from the pushes. The third kept entry
  // after a pop is the link of the present third, read from a register index.
  always_comb begin
    head_nxt            = i_push_entry[0];
    head_succ_valid_nxt = i_push_succ_valid[0];
    head_succ_nxt       = i_push_succ[0];
    if (kept_at_least[0]) begin
      head_nxt            = i_pop ? second_r : head_r;
      head_succ_valid_nxt = i_pop ? second_link_valid : head_link_valid;
      head_succ_nxt       = i_pop ? second_link : head_link;
    end

    second_nxt            = kept_at_least[0] ? i_push_entry[0] : i_push_entry[1];
    second_succ_valid_nxt = kept_at_least[0] ? i_push_succ_valid[0] : i_push_succ_valid[1];
    second_succ_nxt       = kept_at_least[0] ? i_push_succ[0] : i_push_succ[1];
    if (kept_at_least[1]) begin
      second_nxt            = i_pop ? third_r : second_r;
      second_succ_valid_nxt = i_pop ? third_link_valid : second_link_valid;
      second_succ_nxt       = i_pop ? third_link : second_link;
    end

    third_nxt = kept_at_least[1] ? i_push_entry[0] : i_push_entry[1];
    if (kept_at_least[2]) begin
      third_nxt = i_pop ? i_third_next : third_r;
    end

  end

  // Append the pushes behind the tail
  always_comb begin
    tail_nxt = tail_r;
    if (i_push_count == 2'd1) begin
      tail_nxt = i_push_entry[0];
    end else if (i_push_count == 2'd2) begin
      tail_nxt = i_push_entry[1];
    end

    o_link_wr_en      = '0;
    o_link_wr_addr[0] = tail_r;
    o_link_wr_data[0] = i_push_entry[0];
    o_link_wr_addr[1] = i_push_entry[0];
    o_link_wr_data[1] = i_push_entry[1];
    o_link_wr_en[0]   = (i_push_count != '0) && kept_at_least[0];
    o_link_wr_en[1]   = (i_push_count == 2'd2);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r             <= '0;
      at_least_r          <= '0;
      head_r              <= '0;
      head_succ_valid_r   <= 1'b0;
      head_succ_r         <= '0;
      second_r            <= '0;
      second_succ_valid_r <= 1'b0;
      second_succ_r       <= '0;
      third_r             <= '0;
      tail_r              <= '0;
    end else begin
      count_r             <= count_nxt;
      at_least_r          <= at_least_nxt;
      head_r              <= head_nxt;
      head_succ_valid_r   <= head_succ_valid_nxt;
      head_succ_r         <= head_succ_nxt;
      second_r            <= second_nxt;
      second_succ_valid_r <= second_succ_valid_nxt;
      second_succ_r       <= second_succ_nxt;
      third_r             <= third_nxt;
      tail_r              <= tail_nxt;
    end
  end

  assign o_any               = at_least_r[0];
  assign o_any_nxt           = kept_at_least[0] || (i_push_count != '0);
  assign o_count             = count_r;
  assign o_head              = head_r;
  assign o_head_succ_valid   = head_succ_valid_r;
  assign o_head_succ         = head_succ_r;
  assign o_many              = at_least_r[1];
  assign o_second            = second_r;
  assign o_second_succ_valid = second_succ_valid_r;
  assign o_second_succ       = second_succ_r;
  assign o_third             = third_r;

  // The flags follow the count
  flags_follow_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (at_least_r[0] == (count_r > 0)) && (at_least_r[1] == (count_r > 1))
      && (at_least_r[2] == (count_r > 2)) && (at_least_r[3] == (count_r > 3)));

  // A pop needs an entry, and the list never holds more than the ROB
  pop_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> at_least_r[0]);

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= ROB_ENTRIES);

  // The front entries are distinct
  front_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!at_least_r[1] || (head_r != second_r)) && (!at_least_r[2] || (second_r != third_r))
      && (!at_least_r[2] || (head_r != third_r)));

endmodule
