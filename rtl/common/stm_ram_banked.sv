// Banked one-read one-write RAM

module stm_ram_banked #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 72,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter int MACRO_DEPTH = (DEPTH >= 8192) ? 2048 : (DEPTH >= 1024) ? 256 : 64,
    parameter int MACRO_WIDTH = (DEPTH >= 8192) ? 39 : (DEPTH >= 1024) ? 34 : 28,
    parameter int BUFFER_DEPTH = 4
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic              o_wr_ready
);

  // Each bank is one row of macros. Use 16 banks or more from 256 words up,
  // filling the macros only in part where needed, because with a read and a
  // write every cycle fewer banks still fill the write buffer now and then.
  localparam int MACRO_BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MIN_BANKS = (DEPTH >= 256 && MACRO_BANKS < 16) ? 16 : MACRO_BANKS;
  localparam int BANK_W = (MIN_BANKS > 2) ? $clog2(MIN_BANKS) : 1;
  localparam int BANKS = 1 << BANK_W;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROW_W = ADDR_W - BANK_W;
  localparam int ENTRY_W = $clog2(BUFFER_DEPTH);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [MACRO_ADDR_W-1:0] row_t;
  typedef logic [COLUMNS*MACRO_WIDTH-1:0] line_t;
  typedef logic [BUFFER_DEPTH-1:0][BANK_W-1:0] bank_list_t;

  typedef struct packed {
    logic               first_valid;
    logic [ENTRY_W-1:0] first_slot;
    logic               second_valid;
    logic [ENTRY_W-1:0] second_slot;
  } candidates_t;

  // Fold the whole address into the bank number, so that tables indexed by
  // {node, class} do not put every node's class 0 into one bank. For a given
  // row the fold is a permutation of the low bits, so no two words meet.
  function automatic bank_t bank_of(input logic [ADDR_W-1:0] addr);
    bank_t bank;
    bank = '0;
    for (int low = 0; low < ADDR_W; low += BANK_W) begin
      for (int bit_index = 0; bit_index < BANK_W; bit_index++) begin
        if (low + bit_index < ADDR_W) begin
          bank[bit_index] ^= addr[low+bit_index];
        end
      end
    end
    return bank;
  endfunction

  // The row reads only the upper part of the address
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic row_t row_of(input logic [ADDR_W-1:0] addr);
    return MACRO_ADDR_W'(addr[ADDR_W-1:BANK_W]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the first buffered entry, then the first one in another bank
  function automatic candidates_t find_candidates(input logic [BUFFER_DEPTH-1:0] present,
                                                  input bank_list_t banks);
    candidates_t        found;
    logic [ENTRY_W-1:0] slot;
    found = '0;
    for (int step = BUFFER_DEPTH - 1; step >= 0; step--) begin
      slot = ENTRY_W'(step);
      if (present[slot]) begin
        found.first_valid = 1'b1;
        found.first_slot  = slot;
      end
    end
    for (int step = BUFFER_DEPTH - 1; step >= 0; step--) begin
      slot = ENTRY_W'(step);
      if (present[slot] && banks[slot] != banks[found.first_slot]) begin
        found.second_valid = 1'b1;
        found.second_slot  = slot;
      end
    end
    return found;
  endfunction

  // Input stage, with the bank of its write found a cycle ahead
  logic                           stage_valid_r;
  logic                           stage_valid_nxt;
  logic                           ready_r;
  logic                           ready_nxt;
  logic        [      ADDR_W-1:0] stage_addr_r;
  bank_t                          stage_bank_r;
  logic        [       WIDTH-1:0] stage_data_r;
  logic                           stage_hit;

  // Write buffer
  logic        [BUFFER_DEPTH-1:0] valid_r;
  logic        [BUFFER_DEPTH-1:0] valid_nxt;
  logic        [      ADDR_W-1:0] addr_r            [BUFFER_DEPTH];
  // Keep each entry's bank, so that no fold sits behind the slot selects
  bank_t                          bank_r            [BUFFER_DEPTH];
  logic        [       WIDTH-1:0] data_r            [BUFFER_DEPTH];
  bank_list_t                     buffer_banks;

  // Read side
  logic        [BUFFER_DEPTH-1:0] rd_match;
  logic                           rd_hit;
  logic        [       WIDTH-1:0] rd_hit_data;
  logic                           rd_pending_r;
  logic                           rd_hit_r;
  logic        [       WIDTH-1:0] rd_hit_data_r;
  logic        [       BANKS-1:0] rd_from_bank_r;
  logic        [       WIDTH-1:0] rd_hold_r;
  line_t                          rd_bank_data;
  line_t                          bank_rd_data      [       BANKS];

  // Write side
  logic                           buffer_ready;
  logic                           wr_take;
  logic        [BUFFER_DEPTH-1:0] slot_load;
  logic        [BUFFER_DEPTH-1:0] wr_match;
  logic                           wr_merge;
  logic                           wr_direct;
  logic        [             1:0] direct_if;
  logic                           wr_alloc;
  logic                           alloc_if_taken;
  logic        [     ENTRY_W-1:0] wr_slot;
  logic        [     ENTRY_W-1:0] free_slot;
  bank_list_t                     alloc_banks;
  logic        [BUFFER_DEPTH-1:0] free_mask;
  logic        [BUFFER_DEPTH-1:0] stage_match;
  logic        [BUFFER_DEPTH-1:0] route_match       [           2];
  logic        [BUFFER_DEPTH-1:0] route_kept        [           2];
  logic        [BUFFER_DEPTH-1:0] route_filled      [           2];
  logic        [     ENTRY_W-1:0] route_wr_slot     [           2];
  logic        [     ENTRY_W-1:0] route_slot        [           2];
  bank_t                          route_bank        [           2];
  logic        [             1:0] route_drain;
  logic        [             1:0] route_conflict;
  logic                           stage_on_second;
  logic        [             1:0] route_open;
  logic        [             1:0] alloc_read;
  logic        [             1:0] alloc_idle;
  logic        [BUFFER_DEPTH-1:0] valid_read        [           2];
  logic        [BUFFER_DEPTH-1:0] valid_idle        [           2];
  candidates_t                    candidates_read   [           2];
  candidates_t                    candidates_idle   [           2];
  candidates_t                    outcome           [           4];
  candidates_t                    candidates_nxt;
  logic                           first_valid_r;
  logic        [     ENTRY_W-1:0] first_slot_r;
  logic                           second_valid_r;
  logic        [     ENTRY_W-1:0] second_slot_r;
  bank_t                          first_bank;
  row_t                           first_row;
  bank_t                          second_bank;
  row_t                           second_row;
  bank_t                          read_bank;
  logic                           first_blocked;
  logic                           read_on_stage;
  logic                           drain;
  bank_t                          drain_bank;

  // Macro controls
  logic        [       BANKS-1:0] bank_read;
  logic        [       BANKS-1:0] bank_drain_first;
  logic        [       BANKS-1:0] bank_drain_second;
  logic        [       BANKS-1:0] bank_direct;
  row_t                           write_row         [       BANKS];
  line_t                          write_line        [       BANKS];
  logic        [       BANKS-1:0] macro_enable;
  logic        [       BANKS-1:0] macro_write;
  row_t                           macro_addr        [       BANKS];
  line_t                          macro_wr_data     [       BANKS];

  // Register every write before the buffer logic sees it. The writer's enable
  // is often the last signal of a long decision, and the routing below would
  // otherwise sit behind it.
  assign buffer_ready = !(&valid_r);
  assign wr_take      = stage_valid_r && buffer_ready;

  // Keep the ready in a register of its own, because the writer's stall and
  // the stage's loads both hang on it
  always_comb begin
    stage_valid_nxt = ready_r ? i_wr_en : stage_valid_r;
    ready_nxt = !stage_valid_nxt || !(&valid_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      ready_r       <= 1'b1;
    end else begin
      stage_valid_r <= stage_valid_nxt;
      ready_r       <= ready_nxt;
    end
  end

  assign o_wr_ready = ready_r;

  always_ff @(posedge i_clk) begin
    if (ready_r) begin
      stage_addr_r <= i_wr_addr;
      stage_bank_r <= bank_of(i_wr_addr);
      stage_data_r <= i_wr_data;
    end
  end

  // Search the buffer and then the newer stage for the read. The write of the
  // same cycle is not yet visible.
  always_comb begin
    rd_hit_data = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      rd_match[i] = valid_r[i] && (addr_r[i] == i_rd_addr);
      if (rd_match[i]) begin
        rd_hit_data = data_r[i];
      end
    end
    stage_hit = stage_valid_r && (stage_addr_r == i_rd_addr);
    if (stage_hit) begin
      rd_hit_data = stage_data_r;
    end
    rd_hit = (|rd_match) || stage_hit;
  end

  // Drain the first buffered write whose bank is not being read. That is the
  // first entry, or else the first entry of another bank, so the read only
  // picks between two registered candidates.
  always_comb begin
    first_bank    = bank_r[first_slot_r];
    first_row     = row_of(addr_r[first_slot_r]);
    second_bank   = bank_r[second_slot_r];
    second_row    = row_of(addr_r[second_slot_r]);

    read_bank     = bank_of(i_rd_addr);
    first_blocked = i_rd_en && first_valid_r && (read_bank == first_bank);
    read_on_stage = i_rd_en && (read_bank == stage_bank_r);
    drain         = first_blocked ? second_valid_r : first_valid_r;
    drain_bank    = first_blocked ? second_bank : first_bank;
  end

  // Route the staged write for either drain, from registers alone, so that
  // the read bank only picks a route at the end
  always_comb begin
    free_slot = '0;
    for (int i = BUFFER_DEPTH - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        free_slot = ENTRY_W'(i);
      end
    end

    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      stage_match[i] = valid_r[i] && (addr_r[i] == stage_addr_r);
    end

    for (int route = 0; route < 2; route++) begin
      route_drain[route] = (route == 0) ? first_valid_r : second_valid_r;
      route_slot[route]  = (route == 0) ? first_slot_r : second_slot_r;
      route_bank[route]  = (route == 0) ? first_bank : second_bank;

      // A match that drains this cycle is leaving, so the write takes a new entry
      route_match[route] = stage_match;
      if (route_drain[route]) begin
        route_match[route][route_slot[route]] = 1'b0;
      end
      route_wr_slot[route] = free_slot;
      for (int i = 0; i < BUFFER_DEPTH; i++) begin
        if (route_match[route][i]) begin
          route_wr_slot[route] = ENTRY_W'(i);
        end
      end
      route_conflict[route] = route_drain[route] && (route_bank[route] == stage_bank_r);
      route_open[route] = buffer_ready && !(|route_match[route]);

      // Clear the draining entry, and set the new one for a write that waits
      route_kept[route] = valid_r;
      if (route_drain[route]) begin
        route_kept[route][route_slot[route]] = 1'b0;
      end
      route_filled[route] = route_kept[route];
      route_filled[route][route_wr_slot[route]] = 1'b1;
    end

    // Keep a direct write off the second candidate's bank even while the first
    // one drains. Each bank's write data then comes from registers alone, and
    // the read bank, which arrives late, only enables the macros.
    stage_on_second = second_valid_r && (second_bank == stage_bank_r);
    route_conflict[0] = route_conflict[0] || stage_on_second;

    // Decide the route as if the write came, and apply its enable last
    wr_match = first_blocked ? route_match[1] : route_match[0];
    wr_slot = first_blocked ? route_wr_slot[1] : route_wr_slot[0];
    alloc_if_taken = first_blocked ? (route_open[1] && (read_on_stage || route_conflict[1]))
                                   : (route_open[0] && (read_on_stage || route_conflict[0]));
    wr_merge = wr_take && (|wr_match);
    wr_direct = wr_take && !wr_merge && !alloc_if_taken;

    // Find the direct write of each route without the read compare. A read on
    // the stage's bank enables that bank anyway and keeps it from writing.
    for (int route = 0; route < 2; route++) begin
      direct_if[route] = wr_take && !(|route_match[route]) && !route_conflict[route];
    end
    wr_alloc = stage_valid_r && alloc_if_taken;
  end

  // Settle each route's next state with the read on the stage's bank and
  // without it, so that the two read compares only select among registers
  always_comb begin
    for (int route = 0; route < 2; route++) begin
      alloc_read[route] = stage_valid_r && route_open[route];
      alloc_idle[route] = stage_valid_r && route_open[route] && route_conflict[route];
      valid_read[route] = alloc_read[route] ? route_filled[route] : route_kept[route];
      valid_idle[route] = alloc_idle[route] ? route_filled[route] : route_kept[route];
    end
  end

  // Update the buffer
  always_comb begin
    if (first_blocked) begin
      valid_nxt = read_on_stage ? valid_read[1] : valid_idle[1];
    end else begin
      valid_nxt = read_on_stage ? valid_read[0] : valid_idle[0];
    end
  end

  // Find the next drain candidates for each outcome of the cycle from the
  // registered buffer alone, and let the read and write only pick one. A search
  // of the next buffer state would put the whole search behind the late
  // address inputs. A merge keeps its entry's address, so only a new entry
  // changes a bank.
  always_comb begin
    free_mask = '0;
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      buffer_banks[i] = bank_r[i];
      alloc_banks[i]  = buffer_banks[i];
    end
    free_mask[free_slot] = 1'b1;
    alloc_banks[free_slot] = stage_bank_r;

    outcome[0] = find_candidates(route_kept[0], buffer_banks);
    outcome[1] = find_candidates(route_kept[0] | free_mask, alloc_banks);
    outcome[2] = find_candidates(route_kept[1], buffer_banks);
    outcome[3] = find_candidates(route_kept[1] | free_mask, alloc_banks);
    for (int route = 0; route < 2; route++) begin
      candidates_read[route] = alloc_read[route] ? outcome[2*route+1] : outcome[2*route];
      candidates_idle[route] = alloc_idle[route] ? outcome[2*route+1] : outcome[2*route];
    end
    if (first_blocked) begin
      candidates_nxt = read_on_stage ? candidates_read[1] : candidates_idle[1];
    end else begin
      candidates_nxt = read_on_stage ? candidates_read[0] : candidates_idle[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r        <= '0;
      first_valid_r  <= 1'b0;
      first_slot_r   <= '0;
      second_valid_r <= 1'b0;
      second_slot_r  <= '0;
    end else begin
      valid_r        <= valid_nxt;
      first_valid_r  <= candidates_nxt.first_valid;
      first_slot_r   <= candidates_nxt.first_slot;
      second_valid_r <= candidates_nxt.second_valid;
      second_slot_r  <= candidates_nxt.second_slot;
    end
  end

  // Load every write into the free slot as well as into an entry of its
  // address, even one that drains. A loaded entry that the write does not keep
  // is invalid after the cycle, so its word is never used, and neither the late
  // write enable nor the read address passes through the routing to the loads.
  always_comb begin
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      slot_load[i] = (stage_valid_r && !valid_r[i] && (free_slot == ENTRY_W'(i)))
                   || (wr_take && valid_r[i] && (addr_r[i] == stage_addr_r));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < BUFFER_DEPTH; i++) begin
      if (slot_load[i]) begin
        addr_r[i] <= stage_addr_r;
        bank_r[i] <= stage_bank_r;
        data_r[i] <= stage_data_r;
      end
    end
  end

  // Pick each bank's write. The two candidates lie in different banks, and a
  // direct write goes to neither of them, so no select waits for the read.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_read[b] = i_rd_en && (read_bank == bank_t'(b));
      bank_drain_first[b] = first_valid_r && (first_bank == bank_t'(b));
      bank_drain_second[b] = second_valid_r && (second_bank == bank_t'(b));
      bank_direct[b] = (stage_bank_r == bank_t'(b)) && (first_blocked ? direct_if[1] : direct_if[0]);
      if (bank_drain_first[b]) begin
        write_row[b]  = first_row;
        write_line[b] = line_t'(data_r[first_slot_r]);
      end else if (bank_drain_second[b]) begin
        write_row[b]  = second_row;
        write_line[b] = line_t'(data_r[second_slot_r]);
      end else begin
        write_row[b]  = row_of(stage_addr_r);
        write_line[b] = line_t'(stage_data_r);
      end
    end
  end

  // Drive the banks, with the read row going straight to the read bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      macro_enable[b] = bank_read[b] || bank_drain_first[b] || (bank_drain_second[b] && first_blocked)
          || bank_direct[b];
      macro_write[b] = !bank_read[b];
      macro_addr[b] = bank_read[b] ? row_of(i_rd_addr) : write_row[b];
      macro_wr_data[b] = write_line[b];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      stm_ram_macro #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_WIDTH)
      ) u_macro (
          .i_clk    (i_clk),
          .i_enable (macro_enable[b]),
          .i_write  (macro_write[b]),
          .i_addr   (macro_addr[b]),
          .i_wr_data(macro_wr_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .o_rd_data(bank_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // Register the read's buffer hit, and its bank as one select per bank
  // The selects are decoded here, so the output multiplexer starts from
  // registers that each drive only their own bank's word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r   <= 1'b0;
      rd_hit_r       <= 1'b0;
      rd_from_bank_r <= '0;
    end else begin
      rd_pending_r <= i_rd_en;
      rd_hit_r     <= i_rd_en && rd_hit;
      for (int b = 0; b < BANKS; b++) begin
        rd_from_bank_r[b] <= i_rd_en && !rd_hit && (read_bank == bank_t'(b));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_hit_data_r <= rd_hit_data;
    end
  end

  // Hold the last word between reads, as a macro output is lost on its next write
  always_ff @(posedge i_clk) begin
    if (rd_pending_r) begin
      rd_hold_r <= o_rd_data;
    end
  end

  always_comb begin
    rd_bank_data = '0;
    for (int b = 0; b < BANKS; b++) begin
      rd_bank_data |= bank_rd_data[b] & {$bits(line_t){rd_from_bank_r[b]}};
    end
    o_rd_data = (rd_hold_r & {WIDTH{!rd_pending_r}}) | (rd_hit_data_r & {WIDTH{rd_hit_r}})
              | WIDTH'(rd_bank_data);
  end

  if (ROW_W > MACRO_ADDR_W) begin : g_bad_size
    $error("stm_ram_banked: %0d words do not fit %0d banks of %0d", DEPTH, BANKS, MACRO_DEPTH);
  end

  // Exactly one source drives the read data
  one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot({!rd_pending_r, rd_hit_r, rd_from_bank_r}));

  one_entry_per_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> $onehot0(rd_match));

  drain_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain |-> !(i_rd_en && (drain_bank == bank_of(
      i_rd_addr
  ))));

  one_write_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(drain && wr_direct && (drain_bank == stage_bank_r)));

  direct_enables_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_direct |-> bank_direct[stage_bank_r] && !bank_read[stage_bank_r]);

  direct_off_candidates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_direct |-> !(first_valid_r && (first_bank == stage_bank_r))
      && !(second_valid_r && (second_bank == stage_bank_r)));

  ready_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ready_r == (!stage_valid_r || buffer_ready));

  stage_held_while_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r && !buffer_ready |=> stage_valid_r && $stable(
      stage_addr_r
  ) && $stable(
      stage_data_r
  ));

  stage_bank_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r |-> (stage_bank_r == bank_of(
      stage_addr_r
  )));

  candidates_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {first_valid_r, first_slot_r, second_valid_r, second_slot_r}
      == find_candidates(
      valid_r, buffer_banks
  ));

  one_merge_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_match));

  routes_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      candidates_nxt == outcome[{first_blocked, wr_alloc}]);

  no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_alloc |-> !valid_r[wr_slot]);

  wr_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_addr) < DEPTH));

  rd_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_addr) < DEPTH));

endmodule
