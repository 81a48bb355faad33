// Reorder buffer

module stm_order_rob
  import stm_pkg::*;
  import stm_order_pkg::*;
#(
    parameter int ROB_ENTRIES = 1024,
    parameter int FLOW_IDX_W = 12,
    parameter int ENTRY_W = (ROB_ENTRIES > 1) ? $clog2(ROB_ENTRIES) : 1,
    parameter int DQ_DEPTH = 4,
    parameter int DQ_COUNT_W = $clog2(DQ_DEPTH + 1),
    parameter int AGE_W = 5
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Free entries
    output logic         [   ENTRY_W-1:0] o_free_entry,
    output logic         [     ENTRY_W:0] o_free_count,
    // Entry probe
    input  logic         [   ENTRY_W-1:0] i_probe_entry,
    input  logic         [FLOW_IDX_W-1:0] i_probe_flow,
    output logic                          o_probe_valid,
    output logic         [FLOW_IDX_W-1:0] o_probe_flow,
    output logic         [  TICKET_W-1:0] o_probe_ticket,
    // Allocation
    input  logic                          i_alloc_valid,
    input  logic         [   ENTRY_W-1:0] i_alloc_entry,
    input  logic         [FLOW_IDX_W-1:0] i_alloc_flow,
    input  logic         [  TICKET_W-1:0] i_alloc_ticket,
    input  logic         [   ENTRY_W-1:0] i_alloc_pred,
    input  logic         [     AGE_W-1:0] i_alloc_age,
    // Ordered completion, tag match stage
    input  logic                          i_cpl_valid,
    input  logic         [FLOW_IDX_W-1:0] i_cpl_flow,
    input  logic         [  TICKET_W-1:0] i_cpl_ticket,
    input  logic                          i_cpl_skip,
    input  logic         [    DESC_W-1:0] i_cpl_desc,
    output logic         [DQ_COUNT_W-1:0] o_desc_queue_count,
    // Ordered completion, ordering stage
    input  logic         [  TICKET_W-1:0] i_serving,
    input  logic                          i_remembered,
    output logic                          o_accepted,
    output logic                          o_duplicate,
    output logic                          o_late,
    output logic                          o_out_of_window,
    // Timeout
    input  logic                          i_tick,
    input  logic                          i_timeout_enable,
    input  logic                          i_mark_allow,
    output logic         [           1:0] o_marks,
    // Release
    input  logic                          i_release_allow,
    output logic                          o_release,
    output logic                          o_releasable,
    output logic         [FLOW_IDX_W-1:0] o_release_flow,
    output logic         [  TICKET_W-1:0] o_release_ticket,
    output logic                          o_release_skip,
    output logic                          o_release_timeout,
    output logic         [           1:0] o_desc_inflight,
    output logic                          o_desc_valid,
    output stm_desc_t                     o_desc,
    output stm_ecc_evt_t                  o_ecc
);

  localparam int CODE_W = DESC_W + stm_secded_pkg::check_bits(DESC_W);
  localparam logic [AGE_W-1:0] AGE_EXPIRED = AGE_W'(17);
  localparam int GROUP_SIZE = 32;
  localparam int GROUPS = (ROB_ENTRIES + GROUP_SIZE - 1) / GROUP_SIZE;
  localparam int SLOT_W = $clog2(GROUP_SIZE);
  localparam int TREE_SIZE = 1 << ENTRY_W;
  localparam int LINK_WRITES = 4;

  // Entry state bits
  logic [      ROB_ENTRIES-1:0]              valid_r;
  logic [      ROB_ENTRIES-1:0]              valid_nxt;
  logic [      ROB_ENTRIES-1:0]              complete_r;
  logic [      ROB_ENTRIES-1:0]              complete_nxt;
  logic [      ROB_ENTRIES-1:0]              head_r;
  logic [      ROB_ENTRIES-1:0]              head_nxt;
  logic [      ROB_ENTRIES-1:0]              skip_r;
  logic [      ROB_ENTRIES-1:0]              skip_nxt;
  logic [      ROB_ENTRIES-1:0]              link_valid_r;
  logic [      ROB_ENTRIES-1:0]              link_valid_nxt;
  logic [      ROB_ENTRIES-1:0]              timed_out_r;
  logic [      ROB_ENTRIES-1:0]              timed_out_nxt;

  // Entry tags and links
  logic [       FLOW_IDX_W-1:0]              flow_r                  [ROB_ENTRIES];
  logic [         TICKET_W-1:0]              ticket_r                [ROB_ENTRIES];
  logic [          ENTRY_W-1:0]              link_r                  [ROB_ENTRIES];
  logic [          ENTRY_W-1:0]              ready_next_r            [ROB_ENTRIES];
  logic [            AGE_W-1:0]              age_r                   [ROB_ENTRIES];

  logic [            ENTRY_W:0]              free_count_r;
  logic [            ENTRY_W:0]              free_count_nxt;

  // Ready list and skip list of timed-out heads
  logic                                      ready_any;
  logic                                      ready_any_nxt;
  logic [            ENTRY_W:0]              ready_count;
  logic [          ENTRY_W-1:0]              ready_head;
  logic                                      ready_head_succ_valid;
  logic [          ENTRY_W-1:0]              ready_head_succ;
  logic                                      ready_many;
  logic [          ENTRY_W-1:0]              ready_second;
  logic                                      ready_second_succ_valid;
  logic [          ENTRY_W-1:0]              ready_second_succ;
  logic [          ENTRY_W-1:0]              ready_third;
  logic [                  1:0]              ready_push_count;
  logic [                  1:0][ENTRY_W-1:0] ready_push_entry;
  logic [                  1:0]              ready_push_succ_valid;
  logic [                  1:0][ENTRY_W-1:0] ready_push_succ;
  logic [                  1:0]              ready_link_wr_en;
  logic [                  1:0][ENTRY_W-1:0] ready_link_wr_addr;
  logic [                  1:0][ENTRY_W-1:0] ready_link_wr_data;
  logic                                      skip_any;
  logic                                      skip_any_nxt;
  logic [            ENTRY_W:0]              skip_count;
  logic [          ENTRY_W-1:0]              skip_head;
  logic                                      skip_head_succ_valid;
  logic [          ENTRY_W-1:0]              skip_head_succ;
  logic                                      skip_many;
  logic [          ENTRY_W-1:0]              skip_second;
  logic                                      skip_second_succ_valid;
  logic [          ENTRY_W-1:0]              skip_second_succ;
  logic [          ENTRY_W-1:0]              skip_third;
  logic [                  1:0]              skip_push_count;
  logic [                  1:0][ENTRY_W-1:0] skip_push_entry;
  logic [                  1:0]              skip_push_succ_valid;
  logic [                  1:0][ENTRY_W-1:0] skip_push_succ;
  logic [                  1:0]              skip_link_wr_en;
  logic [                  1:0][ENTRY_W-1:0] skip_link_wr_addr;
  logic [                  1:0][ENTRY_W-1:0] skip_link_wr_data;
  logic                                      cpl_link_valid;
  logic [          ENTRY_W-1:0]              cpl_link;
  logic                                      pick_link_valid;
  logic [          ENTRY_W-1:0]              pick_link;
  logic                                      successor_link_valid;
  logic [          ENTRY_W-1:0]              successor_link;
  logic [      LINK_WRITES-1:0]              link_wr_en_r;
  logic [      LINK_WRITES-1:0][ENTRY_W-1:0] link_wr_addr_r;
  logic [      LINK_WRITES-1:0][ENTRY_W-1:0] link_wr_data_r;
  logic [          ENTRY_W-1:0]              ready_third_next;
  logic [          ENTRY_W-1:0]              skip_third_next;
  logic                                      ready_pop;
  logic                                      skip_pop;
  logic                                      prefer_skip_r;
  logic                                      prefer_skip_nxt;
  logic                                      take_skip_r;
  logic                                      take_skip_nxt;

  // Tag match stage
  logic [      ROB_ENTRIES-1:0]              cam_match;
  logic [          ENTRY_W-1:0]              cam_entry;
  logic [           CODE_W-1:0]              cpl_code;

  // Ordering stage
  logic                                      c2_valid_r;
  logic [      ROB_ENTRIES-1:0]              c2_match_r;
  logic [          ENTRY_W-1:0]              c2_entry_r;
  logic [         TICKET_W-1:0]              c2_ticket_r;
  logic                                      c2_skip_r;
  logic [           CODE_W-1:0]              c2_code_r;
  logic [      ROB_ENTRIES-1:0]              match_live;
  logic                                      hit;
  logic                                      duplicate;
  logic                                      accept;
  logic                                      miss;
  logic                                      late_window;
  logic                                      hit_timed_out;
  logic                                      late;

  // Allocation
  logic [        TREE_SIZE-1:0]              free_mask;
  logic                                      tree_found              [  ENTRY_W+1] [TREE_SIZE];
  logic [          ENTRY_W-1:0]              tree_index              [  ENTRY_W+1] [TREE_SIZE];
  logic [          ENTRY_W-1:0]              offered_before_r;
  logic [          ENTRY_W-1:0]              free_entry_r;
  logic                                      probe_hit_r;
  logic                                      probe_released_r;
  logic                                      pred_live;

  // Release
  logic                                      release_fire;
  logic [          ENTRY_W-1:0]              release_entry;
  logic                                      successor_valid;
  logic [          ENTRY_W-1:0]              successor;
  logic                                      successor_ready;
  logic                                      head_ready;

  // Timeout
  logic [      ROB_ENTRIES-1:0]              expired;
  logic [GROUPS*GROUP_SIZE-1:0]              candidates;
  logic [           GROUPS-1:0]              group_any_r;
  logic [           SLOT_W-1:0]              group_slot_r            [     GROUPS];
  logic [           GROUPS-1:0]              group_first;
  logic [GROUPS*GROUP_SIZE-1:0]              in_flight;
  logic                                      pick_valid_r;
  logic [          ENTRY_W-1:0]              pick_entry_r;
  logic                                      pick_timeout;
  logic                                      successor_timeout;

  // Descriptor read pipeline
  logic                                      desc_push;
  logic                                      desc_wr_en;
  logic [          ENTRY_W-1:0]              desc_wr_addr;
  logic [           CODE_W-1:0]              desc_wr_data;
  logic                                      desc_wr_ready;
  logic [           CODE_W-1:0]              desc_rd_data;
  logic                                      desc_fwd_hit;
  logic [           CODE_W-1:0]              desc_fwd_data;
  logic                                      read1_valid_r;
  logic                                      read1_fwd_r;
  logic [           CODE_W-1:0]              read1_fwd_data_r;
  logic [           CODE_W-1:0]              read1_code;
  logic [           DESC_W-1:0]              read1_desc;
  logic                                      read1_single;
  logic                                      read1_double;
  logic [          ENTRY_W-1:0]              read1_entry_r;
  logic                                      read2_valid_r;
  logic                                      read2_single_r;
  logic                                      read2_double_r;
  logic [          ENTRY_W-1:0]              read2_entry_r;
  logic [           DESC_W-1:0]              read2_desc_r;

  // Offer a free entry chosen at the previous edge. The choice leaves out the entry offered
  // in that cycle, which I1 may take, and the one offered the cycle before, which I2 then
  // allocates. That one is left out whether or not it was taken, so the allocation does not
  // fan out to the mask.
  always_comb begin
    free_mask = '0;
    free_mask[ROB_ENTRIES-1:0] = ~valid_r;
    free_mask[offered_before_r] = 1'b0;
    free_mask[free_entry_r] = 1'b0;
  end

  // Find the lowest candidate in a binary tree
  always_comb begin
    for (int n = 0; n < TREE_SIZE; n++) begin
      tree_found[0][n] = free_mask[n];
      tree_index[0][n] = '0;
    end
    for (int l = 1; l <= ENTRY_W; l++) begin
      for (int n = 0; n < TREE_SIZE; n++) begin
        if (n < (TREE_SIZE >> l)) begin
          tree_found[l][n] = tree_found[l-1][2*n] || tree_found[l-1][2*n+1];
          tree_index[l][n] = tree_found[l-1][2*n] ? tree_index[l-1][2*n]
                                                  : (tree_index[l-1][2*n+1] | ENTRY_W'(1 << (l - 1)));
        end else begin
          tree_found[l][n] = 1'b0;
          tree_index[l][n] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_entry_r     <= '0;
      offered_before_r <= '0;
    end else begin
      free_entry_r     <= tree_index[ENTRY_W][0];
      offered_before_r <= free_entry_r;
    end
  end

  assign o_free_entry   = free_entry_r;

  assign o_free_count   = free_count_r;
  assign o_probe_valid  = valid_r[i_probe_entry];
  assign o_probe_flow   = flow_r[i_probe_entry];
  assign o_probe_ticket = ticket_r[i_probe_entry];

  // Register the probe of the flow's last entry, which I2 links behind. The entry that I2
  // allocates in the cycle of the probe counts as valid. An entry released in that cycle
  // is gone by the next I2, and no entry freed then is allocated in it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_hit_r      <= 1'b0;
      probe_released_r <= 1'b0;
    end else begin
      probe_hit_r      <= (o_probe_valid && (o_probe_flow == i_probe_flow))
                       || (i_alloc_valid && (i_alloc_entry == i_probe_entry)
                           && (i_alloc_flow == i_probe_flow));
      probe_released_r <= release_fire && (release_entry == i_probe_entry);
    end
  end

  // Match the completion tag
  always_comb begin
    cam_entry = '0;
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      cam_match[i] = valid_r[i] && (flow_r[i] == i_cpl_flow) && (ticket_r[i] == i_cpl_ticket);
      if (cam_match[i]) begin
        cam_entry = cam_entry | ENTRY_W'(i);
      end
    end
  end

  stm_secded_enc #(
      .DATA_W(DESC_W)
  ) u_desc_enc (
      .i_data(i_cpl_desc),
      .o_code(cpl_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r <= 1'b0;
    end else begin
      c2_valid_r <= i_cpl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_match_r  <= cam_match;
    c2_entry_r  <= cam_entry;
    c2_ticket_r <= i_cpl_ticket;
    c2_skip_r   <= i_cpl_skip;
    c2_code_r   <= cpl_code;
  end

  // Classify at the ordering stage
  always_comb begin
    match_live    = c2_match_r & valid_r;
    hit           = c2_valid_r && (match_live != '0);
    hit_timed_out = hit && ((match_live & timed_out_r) != '0);
    accept        = hit && ((match_live & complete_r) == '0);
    duplicate     = hit && !accept && !hit_timed_out;
    miss          = c2_valid_r && !hit;
    late_window   = ticket_late(i_serving, c2_ticket_r);
    late          = c2_valid_r && (i_remembered || hit_timed_out || (miss && late_window));
    if (i_remembered) begin
      accept    = 1'b0;
      duplicate = 1'b0;
    end
  end

  assign o_accepted = accept;
  assign o_duplicate = duplicate;
  assign o_late = late;
  assign o_out_of_window = miss && !late_window && !i_remembered;

  // Take the release and its successor from the registered list fronts
  assign release_entry = take_skip_r ? skip_head : ready_head;
  assign release_fire = i_release_allow && (ready_any || skip_any);
  assign ready_pop = release_fire && !take_skip_r;
  assign skip_pop = release_fire && take_skip_r;
  assign successor_valid = take_skip_r ? skip_head_succ_valid : ready_head_succ_valid;
  assign successor = take_skip_r ? skip_head_succ : ready_head_succ;

  // Mask the picks still in T1 and T2, which stay incomplete until T2 marks them, so the
  // picker can take a new head every cycle
  always_comb begin
    group_first = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_r[g]) begin
        group_first    = '0;
        group_first[g] = 1'b1;
      end
    end
    in_flight = '0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int j = 0; j < GROUP_SIZE; j++) begin
        in_flight[g*GROUP_SIZE+j] = group_first[g] && (group_slot_r[g] == SLOT_W'(j));
      end
    end
    if (pick_valid_r) begin
      in_flight[pick_entry_r] = 1'b1;
    end
  end

  // Find expired heads, lowest entry first, in two registered steps of 32. An entry
  // counts as expired in the cycle of its seventeenth tick to save a cycle.
  always_comb begin
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      expired[i] = i_timeout_enable && ((age_r[i] >= AGE_EXPIRED)
                                     || (i_tick && (age_r[i] == AGE_EXPIRED - 1'b1)));
    end
    candidates = '0;
    candidates[ROB_ENTRIES-1:0] = valid_r & head_r & ~complete_r & expired;
    candidates = candidates & ~in_flight;
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_any_r[g]  <= |candidates[g*GROUP_SIZE+:GROUP_SIZE];
      group_slot_r[g] <= '0;
      for (int j = GROUP_SIZE - 1; j >= 0; j--) begin
        if (candidates[g*GROUP_SIZE+j]) begin
          group_slot_r[g] <= SLOT_W'(j);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= |group_any_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pick_entry_r <= '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any_r[g]) begin
        pick_entry_r <= ENTRY_W'(g * GROUP_SIZE + int'(group_slot_r[g]));
      end
    end
  end

  // Recheck the pick against the present state; a completion in the same cycle wins. A
  // mark also waits for room in the hold table.
  assign pick_timeout = pick_valid_r && valid_r[pick_entry_r]
                     && i_mark_allow && head_r[pick_entry_r] && !complete_r[pick_entry_r]
                     && expired[pick_entry_r] && !(accept && (c2_entry_r == pick_entry_r));

  // An expired successor is skipped as soon as it becomes head
  assign successor_timeout = release_fire && successor_valid && i_mark_allow
                          && !complete_r[successor] && expired[successor]
                          && !(accept && (c2_entry_r == successor));

  // A successor that completes in this cycle becomes ready through the release side
  assign successor_ready = release_fire && successor_valid
                        && (complete_r[successor] || (accept && (c2_entry_r == successor)));
  assign head_ready = accept && head_r[c2_entry_r];

  assign o_marks = 2'(pick_timeout) + 2'(successor_timeout);

  assign o_release = release_fire;
  assign o_releasable = ready_any || skip_any || ready_any_nxt || skip_any_nxt;
  assign o_release_flow = flow_r[release_entry];
  assign o_release_ticket = ticket_r[release_entry];
  assign o_release_skip = skip_r[release_entry];
  assign o_release_timeout = timed_out_r[release_entry];

  // Link behind the flow's newest entry unless it is gone or leaving now
  assign pred_live = i_alloc_valid && probe_hit_r && !probe_released_r
                  && !(release_fire && (release_entry == i_alloc_pred));

  // Update entry bits
  always_comb begin
    valid_nxt      = valid_r;
    complete_nxt   = complete_r;
    head_nxt       = head_r;
    skip_nxt       = skip_r;
    link_valid_nxt = link_valid_r;
    timed_out_nxt  = timed_out_r;

    if (i_alloc_valid) begin
      valid_nxt[i_alloc_entry]      = 1'b1;
      complete_nxt[i_alloc_entry]   = 1'b0;
      head_nxt[i_alloc_entry]       = !pred_live;
      skip_nxt[i_alloc_entry]       = 1'b0;
      link_valid_nxt[i_alloc_entry] = 1'b0;
      timed_out_nxt[i_alloc_entry]  = 1'b0;
    end
    if (pred_live) begin
      link_valid_nxt[i_alloc_pred] = 1'b1;
    end

    if (accept) begin
      complete_nxt[c2_entry_r] = 1'b1;
      skip_nxt[c2_entry_r]     = c2_skip_r;
    end

    if (pick_timeout) begin
      complete_nxt[pick_entry_r]  = 1'b1;
      skip_nxt[pick_entry_r]      = 1'b1;
      timed_out_nxt[pick_entry_r] = 1'b1;
    end
    if (successor_timeout) begin
      complete_nxt[successor]  = 1'b1;
      skip_nxt[successor]      = 1'b1;
      timed_out_nxt[successor] = 1'b1;
    end

    if (release_fire) begin
      valid_nxt[release_entry]      = 1'b0;
      complete_nxt[release_entry]   = 1'b0;
      head_nxt[release_entry]       = 1'b0;
      skip_nxt[release_entry]       = 1'b0;
      link_valid_nxt[release_entry] = 1'b0;
      timed_out_nxt[release_entry]  = 1'b0;
      if (successor_valid) begin
        head_nxt[successor] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      complete_r   <= '0;
      head_r       <= '0;
      skip_r       <= '0;
      link_valid_r <= '0;
      timed_out_r  <= '0;
    end else begin
      valid_r      <= valid_nxt;
      complete_r   <= complete_nxt;
      head_r       <= head_nxt;
      skip_r       <= skip_nxt;
      link_valid_r <= link_valid_nxt;
      timed_out_r  <= timed_out_nxt;
    end
  end

  // Step the age of every incomplete entry at each tick
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ROB_ENTRIES; i++) begin
      if (i_alloc_valid && (int'(i_alloc_entry) == i)) begin
        age_r[i] <= i_alloc_age;
      end else if (i_tick && valid_r[i] && !complete_r[i] && (age_r[i] < AGE_EXPIRED)) begin
        age_r[i] <= age_r[i] + 1'b1;
      end
    end
  end

  // Write tags and links
  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      flow_r[i_alloc_entry]   <= i_alloc_flow;
      ticket_r[i_alloc_entry] <= i_alloc_ticket;
    end
    if (pred_live) begin
      link_r[i_alloc_pred] <= i_alloc_entry;
    end
  end

  // Count free entries
  assign free_count_nxt = free_count_r + (ENTRY_W + 1)'(release_fire) - (ENTRY_W + 1)'(i_alloc_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= (ENTRY_W + 1)'(ROB_ENTRIES);
    end else begin
      free_count_r <= free_count_nxt;
    end
  end

  // Read the links of every entry that can join a list in this cycle. Each index is a
  // register, and the push choice only selects among the results. A link written by the
  // allocation in this cycle is taken over the stored one.
  always_comb begin
    cpl_link_valid = link_valid_r[c2_entry_r] || (pred_live && (i_alloc_pred == c2_entry_r));
    cpl_link = (pred_live && (i_alloc_pred == c2_entry_r)) ? i_alloc_entry : link_r[c2_entry_r];
    pick_link_valid = link_valid_r[pick_entry_r] || (pred_live && (i_alloc_pred == pick_entry_r));
    pick_link = (pred_live && (i_alloc_pred == pick_entry_r)) ? i_alloc_entry
                                                              : link_r[pick_entry_r];
    successor_link_valid = link_valid_r[successor] || (pred_live && (i_alloc_pred == successor));
    successor_link = (pred_live && (i_alloc_pred == successor)) ? i_alloc_entry : link_r[successor];
  end

  // Append completed heads to the ready list, with the successor of each
  always_comb begin
    ready_push_count    = 2'(head_ready) + 2'(successor_ready);
    ready_push_entry[0] = head_ready ? c2_entry_r : successor;
    ready_push_entry[1] = successor;
  end

  // Take the successors of the pushed entries
  always_comb begin
    ready_push_succ_valid[0] = head_ready ? cpl_link_valid : successor_link_valid;
    ready_push_succ[0]       = head_ready ? cpl_link : successor_link;
    ready_push_succ_valid[1] = successor_link_valid;
    ready_push_succ[1]       = successor_link;
  end

  stm_order_list #(
      .ROB_ENTRIES(ROB_ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_ready_list (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pop(ready_pop),
      .i_push_count(ready_push_count),
      .i_push_entry(ready_push_entry),
      .i_push_succ_valid(ready_push_succ_valid),
      .i_push_succ(ready_push_succ),
      .o_third(ready_third),
      .i_third_next(ready_third_next),
      .i_third_succ_valid(link_valid_r[ready_third]),
      .i_third_succ(link_r[ready_third]),
      .i_alloc_link(pred_live),
      .i_alloc_pred(i_alloc_pred),
      .i_alloc_entry(i_alloc_entry),
      .o_any(ready_any),
      .o_any_nxt(ready_any_nxt),
      .o_count(ready_count),
      .o_head(ready_head),
      .o_head_succ_valid(ready_head_succ_valid),
      .o_head_succ(ready_head_succ),
      .o_many(ready_many),
      .o_second(ready_second),
      .o_second_succ_valid(ready_second_succ_valid),
      .o_second_succ(ready_second_succ),
      .o_link_wr_en(ready_link_wr_en),
      .o_link_wr_addr(ready_link_wr_addr),
      .o_link_wr_data(ready_link_wr_data)
  );

  // Append timed-out heads to the skip list
  always_comb begin
    skip_push_count    = 2'(pick_timeout) + 2'(successor_timeout);
    skip_push_entry[0] = pick_timeout ? pick_entry_r : successor;
    skip_push_entry[1] = successor;
  end

  // Take the successors of the pushed entries
  always_comb begin
    skip_push_succ_valid[0] = pick_timeout ? pick_link_valid : successor_link_valid;
    skip_push_succ[0]       = pick_timeout ? pick_link : successor_link;
    skip_push_succ_valid[1] = successor_link_valid;
    skip_push_succ[1]       = successor_link;
  end

  stm_order_list #(
      .ROB_ENTRIES(ROB_ENTRIES),
      .ENTRY_W(ENTRY_W)
  ) u_skip_list (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_pop(skip_pop),
      .i_push_count(skip_push_count),
      .i_push_entry(skip_push_entry),
      .i_push_succ_valid(skip_push_succ_valid),
      .i_push_succ(skip_push_succ),
      .o_third(skip_third),
      .i_third_next(skip_third_next),
      .i_third_succ_valid(link_valid_r[skip_third]),
      .i_third_succ(link_r[skip_third]),
      .i_alloc_link(pred_live),
      .i_alloc_pred(i_alloc_pred),
      .i_alloc_entry(i_alloc_entry),
      .o_any(skip_any),
      .o_any_nxt(skip_any_nxt),
      .o_count(skip_count),
      .o_head(skip_head),
      .o_head_succ_valid(skip_head_succ_valid),
      .o_head_succ(skip_head_succ),
      .o_many(skip_many),
      .o_second(skip_second),
      .o_second_succ_valid(skip_second_succ_valid),
      .o_second_succ(skip_second_succ),
      .o_link_wr_en(skip_link_wr_en),
      .o_link_wr_addr(skip_link_wr_addr),
      .o_link_wr_data(skip_link_wr_data)
  );

  // Alternate between the lists while both hold entries. A timed-out head waits for at most
  // one ordinary release, and a dead flow still leaves every other release to the live flows.
  always_comb begin
    prefer_skip_nxt = release_fire ? !take_skip_r : prefer_skip_r;
    take_skip_nxt   = skip_any_nxt && (!ready_any_nxt || prefer_skip_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_skip_r <= 1'b0;
      take_skip_r   <= 1'b0;
    end else begin
      prefer_skip_r <= prefer_skip_nxt;
      take_skip_r   <= take_skip_nxt;
    end
  end

  // Both lists are threaded through the same links, as an entry is on one list at most.
  // The writes are registered and made a cycle late, to keep the push decision off the
  // write enables of all 1,024 links, and the reads of the third entries take them over.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_wr_en_r <= '0;
    end else begin
      link_wr_en_r <= {skip_link_wr_en, ready_link_wr_en};
    end
  end

  always_ff @(posedge i_clk) begin
    link_wr_addr_r <= {skip_link_wr_addr, ready_link_wr_addr};
    link_wr_data_r <= {skip_link_wr_data, ready_link_wr_data};
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LINK_WRITES; k++) begin
      if (link_wr_en_r[k]) begin
        ready_next_r[link_wr_addr_r[k]] <= link_wr_data_r[k];
      end
    end
  end

  always_comb begin
    ready_third_next = ready_next_r[ready_third];
    skip_third_next  = ready_next_r[skip_third];
    for (int k = 0; k < LINK_WRITES; k++) begin
      if (link_wr_en_r[k] && (link_wr_addr_r[k] == ready_third)) begin
        ready_third_next = link_wr_data_r[k];
      end
      if (link_wr_en_r[k] && (link_wr_addr_r[k] == skip_third)) begin
        skip_third_next = link_wr_data_r[k];
      end
    end
  end

  // Queue descriptor writes in front of the RAM
  assign desc_push = accept && !c2_skip_r;

  logic unused_desc_queued;
  logic unused_desc_hot;

  stm_order_wbuf #(
      .DEPTH(DQ_DEPTH),
      .ADDR_W(ENTRY_W),
      .DATA_W(CODE_W),
      .KEEP_LAST(1'b0)
  ) u_desc_wbuf (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push(desc_push),
      .i_push_addr(c2_entry_r),
      .i_push_data(c2_code_r),
      .o_count(o_desc_queue_count),
      .o_hot(unused_desc_hot),
      .o_wr_en(desc_wr_en),
      .o_wr_addr(desc_wr_addr),
      .o_wr_data(desc_wr_data),
      .i_wr_ready(desc_wr_ready),
      .i_lookup_addr(release_entry),
      .i_lookup_addr_nxt(release_entry),
      .o_lookup_hit(desc_fwd_hit),
      .o_lookup_data(desc_fwd_data),
      .i_queued_addr(release_entry),
      .o_queued(unused_desc_queued)
  );

  stm_ram_1r1w #(
      .DEPTH(ROB_ENTRIES),
      .WIDTH(CODE_W)
  ) u_desc_ram (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(release_fire && !o_release_skip),
      .i_rd_addr(release_entry),
      .o_rd_data(desc_rd_data),
      .i_wr_en(desc_wr_en),
      .i_wr_addr(desc_wr_addr),
      .i_wr_data(desc_wr_data),
      .o_wr_ready(desc_wr_ready)
  );

  // Read the descriptor, taking a write still queued over the RAM word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read1_valid_r <= 1'b0;
      read2_valid_r <= 1'b0;
    end else begin
      read1_valid_r <= release_fire && !o_release_skip;
      read2_valid_r <= read1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read1_fwd_r      <= desc_fwd_hit;
    read1_fwd_data_r <= desc_fwd_data;
    read1_entry_r    <= release_entry;
    read2_desc_r     <= read1_desc;
    read2_entry_r    <= read1_entry_r;
  end

  // Register the decoder flags with the word they belong to
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read2_single_r <= 1'b0;
      read2_double_r <= 1'b0;
    end else begin
      read2_single_r <= read1_valid_r && read1_single;
      read2_double_r <= read1_valid_r && read1_double;
    end
  end

  assign read1_code = read1_fwd_r ? read1_fwd_data_r : desc_rd_data;

  stm_secded_dec #(
      .DATA_W(DESC_W)
  ) u_desc_dec (
      .i_code  (read1_code),
      .o_data  (read1_desc),
      .o_single(read1_single),
      .o_double(read1_double)
  );

  // Drop a descriptor with a double-bit error instead of releasing it
  assign o_desc_valid    = read2_valid_r && !read2_double_r;
  assign o_desc          = stm_desc_t'(read2_desc_r);
  assign o_desc_inflight = {1'b0, read1_valid_r} + {1'b0, read2_valid_r};

  always_comb begin
    o_ecc        = '0;
    o_ecc.single = read2_single_r;
    o_ecc.double = read2_double_r;
    o_ecc.addr   = DESC_IDX_W'(read2_entry_r);
  end

  // Release needs head and complete
  release_is_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_fire |-> valid_r[release_entry] && head_r[release_entry] && complete_r[release_entry]);

  // Only a valid entry holds state bits
  bits_need_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((~valid_r) & (complete_r | head_r | link_valid_r | skip_r | timed_out_r)) == '0);

  // The two lists hold exactly the releasable entries
  ready_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(ready_count) + int'(skip_count) == $countones(
      valid_r & head_r & complete_r
  ));

  skip_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(skip_count) <= $countones(
      timed_out_r
  ));

  // Only timed-out entries take the skip list
  skip_list_timed_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_pop |-> timed_out_r[release_entry]);

  // The registered choice follows the list flags
  release_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_skip_r |-> skip_any);

  // The registered successors follow the links of the list fronts
  ready_successors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!ready_any || ((ready_head_succ_valid == link_valid_r[ready_head])
                      && (!ready_head_succ_valid || (ready_head_succ == link_r[ready_head]))))
      && (!ready_many || ((ready_second_succ_valid == link_valid_r[ready_second])
                          && (!ready_second_succ_valid || (ready_second_succ == link_r[ready_second])))));

  skip_successors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!skip_any || ((skip_head_succ_valid == link_valid_r[skip_head])
                     && (!skip_head_succ_valid || (skip_head_succ == link_r[skip_head]))))
      && (!skip_many || ((skip_second_succ_valid == link_valid_r[skip_second])
                         && (!skip_second_succ_valid || (skip_second_succ == link_r[skip_second])))));

  // The list fronts follow the list links
  list_fronts_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (link_wr_en_r == '0) |-> (!ready_many || (ready_next_r[ready_head] == ready_second))
                              && (!skip_many || (ready_next_r[skip_head] == skip_second)));

  free_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_count_r) == $countones(
      ~valid_r
  ));

  free_count_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(free_count_r) <= ROB_ENTRIES);

  // The registered probe gives the link that the entry bits give
  pred_live_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pred_live == (i_alloc_valid && valid_r[i_alloc_pred] && (flow_r[i_alloc_pred] == i_alloc_flow)
                    && !(release_fire && (release_entry == i_alloc_pred))));

  // I2 allocates the entry offered two cycles before
  alloc_offered_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (i_alloc_entry == offered_before_r));

  alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !valid_r[i_alloc_entry]);

  tag_match_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match_live));

  // A successor is never a head while its predecessor is still there
  successor_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_fire && successor_valid |-> !head_r[successor] && valid_r[successor]);

  // A timed-out entry is a complete skip
  timed_out_is_skip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (timed_out_r & ~(complete_r & skip_r)) == '0);

  // Only an expired incomplete head is skipped, and never one that completes now
  timeout_needs_expired_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_timeout |-> head_r[pick_entry_r] && !complete_r[pick_entry_r] && expired[pick_entry_r]);

  timeouts_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_timeout && successor_timeout |-> pick_entry_r != successor);

  completion_beats_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> !(pick_timeout && (pick_entry_r == c2_entry_r))
                 && !(successor_timeout && (successor == c2_entry_r)));

  age_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> i_alloc_age < AGE_EXPIRED);

  held_ticket_is_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_valid_r && i_remembered |-> late && !accept);

  completion_outcome_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {accept, duplicate, late, miss && !late}
  ));

endmodule
