// Link memory scrubber

module stm_bufmgr_scrub_link
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int DESCRIPTORS = 65536
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    output logic                           o_init_done,
    // Link writes of the datapath, and a pause while the linked map fills
    input  logic                           i_link_we,
    input  stm_entry_t                     i_link_addr,
    output logic                           o_hold,
    input  logic         [   DESC_IDX_W:0] i_used,
    // Read slots of both copies
    input  logic         [LINK_COPIES-1:0] i_slot_free,
    output logic         [LINK_COPIES-1:0] o_rd_en,
    output stm_entry_t                     o_rd_addr,
    // Corrected words of the reads, a cycle later
    input  stm_entry_t   [LINK_COPIES-1:0] i_data,
    input  logic         [LINK_COPIES-1:0] i_single,
    input  logic         [LINK_COPIES-1:0] i_double,
    // Write-back to one copy
    input  logic                           i_busy,
    output logic         [LINK_COPIES-1:0] o_wr_en,
    output stm_entry_t                     o_wr_addr,
    output logic         [LINK_CODE_W-1:0] o_wr_data,
    input  logic         [LINK_COPIES-1:0] i_wr_ready,
    // Errors found and write-backs done
    output stm_ecc_evt_t [LINK_COPIES-1:0] o_event,
    output logic                           o_fixed
);

  localparam int ENTRY_AW = $clog2(DESCRIPTORS);

  // One bit per entry, set once its link has been written, 16 entries a word
  localparam int MAP_BITS = 16;
  localparam int BIT_W = $clog2(MAP_BITS);
  // Keep two words at least, so that small pools of the proofs still get an address
  localparam int MAP_WORDS = (DESCRIPTORS > 2 * MAP_BITS) ? DESCRIPTORS / MAP_BITS : 2;
  localparam int MAP_AW = $clog2(MAP_WORDS);

  typedef logic [MAP_AW-1:0] map_addr_t;

  function automatic map_addr_t word_of(input stm_entry_t entry);
    return map_addr_t'(entry >> BIT_W);
  endfunction

  // ---------------------------------------------------------------------------
  // Linked map: set the bit of every entry whose link is written
  // ---------------------------------------------------------------------------

  logic                         set_read_r;
  stm_entry_t                   set_entry_r;
  logic                         set_write_r;
  stm_entry_t                   set_write_entry_r;
  logic                         map_rd_en;
  map_addr_t                    map_rd_addr;
  logic       [   MAP_BITS-1:0] map_rd_data;
  logic                         map_wr_ready;
  logic                         map_hold;
  logic                         map_read;
  logic                         map_read_r;

  // Scrub position and write-back
  stm_entry_t                   addr_r;
  logic       [   MAP_BITS-1:0] linked_r;
  logic                         linked_valid_r;
  logic                         copy_r;
  logic       [LINK_COPIES-1:0] read_r;
  stm_entry_t                   read_addr_r;
  logic       [LINK_COPIES-1:0] written_r;
  logic                         entry_linked;
  logic                         entry_done;
  logic                         read_now;
  logic                         back_valid_r;
  logic                         back_copy_r;
  stm_entry_t                   back_addr_r;
  stm_entry_t                   back_data_r;
  logic                         back_stale_r;
  logic                         back_write;
  logic                         has_used;

  // Read the word of a set in the cycle after its link write, and write it
  // with the bit a cycle later. The map forwards the write of the cycle to a
  // read of the same word, so sets in back-to-back cycles are merged. The link
  // write is registered first because it ends the admission decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_read_r  <= 1'b0;
      set_write_r <= 1'b0;
    end else begin
      set_read_r  <= i_link_we;
      set_write_r <= set_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_link_we) begin
      set_entry_r <= i_link_addr;
    end
    if (set_read_r) begin
      set_write_entry_r <= set_entry_r;
    end
  end

  // The scrubber reads the map in cycles without a set
  assign map_rd_en   = set_read_r || map_read;
  assign map_rd_addr = set_read_r ? word_of(set_entry_r) : word_of(addr_r);

  stm_ram_queued #(
      .DEPTH       (MAP_WORDS),
      .WIDTH       (MAP_BITS),
      .QUEUE_DEPTH (8),
      .HOLD_LEVEL  (4),
      .SWEEP       (1'b1),
      .SWEEP_VALUE ('0),
      .READ_FORWARD(1'b1)
  ) u_map (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_init_done(o_init_done),
      .i_rd_en(map_rd_en),
      .i_rd_addr(map_rd_addr),
      .o_rd_data(map_rd_data),
      .i_wr_en(set_write_r),
      .i_wr_addr(word_of(set_write_entry_r)),
      .i_wr_data(map_rd_data | (MAP_BITS'(1) << set_write_entry_r[BIT_W-1:0])),
      .o_wr_ready(map_wr_ready),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_hold(map_hold)
  );

  assign o_hold = map_hold;

  // ---------------------------------------------------------------------------
  // Scrub: load the map word of 16 entries, then read both copies of each
  // entry whose bit is set
  // ---------------------------------------------------------------------------


  assign has_used = i_used != '0;
  assign map_read = o_init_done && has_used && !linked_valid_r && !map_read_r && !set_read_r;
  assign entry_linked = linked_r[addr_r[BIT_W-1:0]];

  // Read the entry's copy in a free slot of that copy, while no write-back
  // waits and no read is being checked
  assign read_now = linked_valid_r && entry_linked && !back_valid_r && (read_r == '0)
                  && i_slot_free[copy_r];
  assign entry_done = linked_valid_r && (!entry_linked || (read_now && copy_r));

  always_comb begin
    o_rd_en = '0;
    o_rd_en[copy_r] = read_now;
  end

  assign o_rd_addr = addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      linked_valid_r <= 1'b0;
      map_read_r <= 1'b0;
      copy_r <= 1'b0;
      read_r <= '0;
      written_r <= '0;
      read_addr_r <= '0;
    end else begin
      map_read_r <= map_read;
      if (map_read_r) begin
        linked_valid_r <= 1'b1;
      end
      read_r <= o_rd_en;
      if (read_now) begin
        read_addr_r <= addr_r;
        copy_r <= !copy_r;
      end
      if (entry_done) begin
        // Move to the next entry handed out, and load a new map word at each
        // boundary of 16
        if ((ENTRY_AW + 1)'(addr_r) + 1'b1 >= i_used) begin
          addr_r <= '0;
          linked_valid_r <= 1'b0;
        end else begin
          addr_r <= addr_r + 1'b1;
          if (addr_r[BIT_W-1:0] == '1) linked_valid_r <= 1'b0;
        end
      end

      // A link write of the datapath in the cycle of the read comes after it
      written_r <= o_rd_en & {LINK_COPIES{i_link_we && (i_link_addr == addr_r)}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (map_read_r) begin
      linked_r <= map_rd_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Check the word read: report it, and keep a correction for write-back
  // ---------------------------------------------------------------------------

  logic check_copy;
  logic check_single;

  assign check_copy   = read_r[1];
  assign check_single = (read_r != '0) && i_single[check_copy];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event <= '0;
    end else begin
      for (int copy = 0; copy < LINK_COPIES; copy++) begin
        o_event[copy].single <= read_r[copy] && i_single[copy];
        o_event[copy].double <= read_r[copy] && i_double[copy];
        o_event[copy].addr   <= read_r[copy] ? read_addr_r : '0;
      end
    end
  end

  // Write back in a cycle without a datapath link write or a write-back of
  // the descriptor scrubber, unless the datapath wrote the entry after the read
  assign back_write = back_valid_r && !back_stale_r && !i_link_we && !i_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_valid_r <= 1'b0;
      back_stale_r <= 1'b0;
      o_fixed <= 1'b0;
    end else begin
      o_fixed <= back_write && i_wr_ready[back_copy_r];
      if (check_single) begin
        back_valid_r <= 1'b1;
        back_stale_r <= written_r[check_copy] || (i_link_we && (i_link_addr == read_addr_r));
      end else if (back_valid_r) begin
        if (back_stale_r || (back_write && i_wr_ready[back_copy_r])) begin
          back_valid_r <= 1'b0;
        end else if (i_link_we && (i_link_addr == back_addr_r)) begin
          back_stale_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_single) begin
      back_copy_r <= check_copy;
      back_addr_r <= read_addr_r;
      back_data_r <= i_data[check_copy];
    end
  end

  stm_secded_enc #(
      .DATA_W(DESC_IDX_W)
  ) u_enc (
      .i_data(back_data_r),
      .o_code(o_wr_data)
  );

  always_comb begin
    o_wr_en = '0;
    o_wr_en[back_copy_r] = back_write;
  end

  assign o_wr_addr = back_addr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The map never refuses a set, because its hold pauses the link writes
  map_never_refuses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_write_r |-> map_wr_ready);

  no_set_before_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_link_we |-> o_init_done);

  read_in_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_rd_en & ~i_slot_free) == '0);

  write_back_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wr_en != '0) |-> !i_link_we);

  scrub_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_en != '0) |-> ((ENTRY_AW + 1)'(o_rd_addr) < i_used));

  // A word read is checked in the next cycle, one copy at a time
  one_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(read_r));

endmodule
