// Descriptor memory scrubber

module stm_bufmgr_scrub
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int DESCRIPTORS = 65536
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Read slot: free when the dequeue neither reads nor holds the read data
    input  logic                           i_slot_free,
    input  logic         [   DESC_IDX_W:0] i_used,
    output logic                           o_rd_en,
    output stm_entry_t                     o_rd_addr,
    // Corrected word of the read, a cycle later
    input  stm_desc_t                      i_data,
    input  logic                           i_single,
    input  logic                           i_double,
    // Word that a dequeue corrected, and whether its write-back already waits
    input  logic                           i_fix_valid,
    input  stm_entry_t                     i_fix_addr,
    output logic                           o_fix_waiting,
    // Entries that the dequeue reads now or still holds for its report
    input  logic         [            1:0] i_deq_valid,
    input  stm_entry_t   [            1:0] i_deq_entry,
    // Writes of the datapath and the write-back
    input  logic                           i_desc_we,
    input  stm_entry_t                     i_desc_waddr,
    output logic                           o_wr_en,
    output stm_entry_t                     o_wr_addr,
    output logic         [DESC_CODE_W-1:0] o_wr_data,
    input  logic                           i_wr_ready,
    // Errors found and write-backs done
    output stm_ecc_evt_t                   o_event,
    output logic                           o_fixed
);

  localparam int ENTRY_AW = $clog2(DESCRIPTORS);

  // Write-backs waiting for a cycle without an admission write
  localparam int BACKS = 4;
  localparam int BACK_W = $clog2(BACKS);

  stm_entry_t              addr_r;
  logic                    read_r;
  stm_entry_t              read_addr_r;
  logic                    written_r;
  logic       [ BACKS-1:0] back_valid_r;
  logic       [ BACKS-1:0] back_scrub_r;
  stm_entry_t              back_addr_r  [BACKS];
  stm_desc_t               back_data_r  [BACKS];
  logic       [ BACKS-1:0] back_written;
  logic       [ BACKS-1:0] back_match;
  logic                    back_any;
  logic       [BACK_W-1:0] back_sel;
  logic                    back_write;
  logic                    back_deq;
  logic                    load;
  logic                    load_scrub;
  logic                    load_room;
  logic       [BACK_W-1:0] load_sel;
  stm_entry_t              load_addr;

  // ---------------------------------------------------------------------------
  // Read: the entries handed out so far, one per free slot, while no
  // write-back waits or arrives
  // ---------------------------------------------------------------------------

  // Skip every cycle in which R1 holds a descriptor, because a correction
  // reported there could meet a scrub read of the same word before its
  // write-back. The decoder's flag itself comes too late for the read enable.
  assign o_rd_en = i_slot_free && (back_valid_r == '0) && !i_deq_valid[1] && !read_r
                 && (i_used != '0);
  assign o_rd_addr = addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      read_r <= 1'b0;
      read_addr_r <= '0;
      written_r <= 1'b0;
    end else begin
      read_r <= o_rd_en;
      if (o_rd_en) begin
        read_addr_r <= addr_r;
        addr_r <= ((ENTRY_AW + 1)'(addr_r) + 1'b1 >= i_used) ? '0 : addr_r + 1'b1;
      end

      // A write of the datapath in the cycle of the read comes after it
      written_r <= o_rd_en && i_desc_we && (i_desc_waddr == addr_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Check the word read
  // ---------------------------------------------------------------------------

  // Report a corrected word as an error event, and an uncorrectable one only
  // for the address log, because the dequeue counts it when it acts on it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_event <= '0;
    end else begin
      o_event.single <= read_r && i_single;
      o_event.double <= read_r && i_double;
      o_event.addr   <= read_r ? read_addr_r : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Keep corrections of the scrubber and of the dequeue for write-back
  // ---------------------------------------------------------------------------

  // A dequeue's correction is written back too, so the scrubber never finds
  // the same error again in the freed entry and counts it twice. The scrubber
  // reads only while nothing waits, so its own correction always finds room.
  always_comb begin
    for (int index = 0; index < BACKS; index++) begin
      back_match[index]   = back_valid_r[index] && (back_addr_r[index] == i_fix_addr);
      back_written[index] = i_desc_we && (i_desc_waddr == back_addr_r[index]);
    end
  end

  assign o_fix_waiting = i_fix_valid && (back_match != '0);
  assign load_scrub = read_r && i_single;
  assign load = load_scrub || (i_fix_valid && !o_fix_waiting);
  assign load_addr = read_r ? read_addr_r : i_fix_addr;

  always_comb begin
    load_room = 1'b0;
    load_sel  = '0;
    for (int index = BACKS - 1; index >= 0; index--) begin
      if (!back_valid_r[index]) begin
        load_room = 1'b1;
        load_sel  = BACK_W'(index);
      end
    end
  end

  // Write back the lowest waiting entry in a cycle without a datapath write
  always_comb begin
    back_any = 1'b0;
    back_sel = '0;
    for (int index = BACKS - 1; index >= 0; index--) begin
      if (back_valid_r[index]) begin
        back_any = 1'b1;
        back_sel = BACK_W'(index);
      end
    end
  end

  // Hold back the write-back of an entry that the dequeue has read and not yet
  // reported, because its word is older than the write-back and the report
  // must find the entry still waiting to count nothing
  assign back_deq = (i_deq_valid[0] && (i_deq_entry[0] == back_addr_r[back_sel]))
                 || (i_deq_valid[1] && (i_deq_entry[1] == back_addr_r[back_sel]));
  assign back_write = back_any && !back_deq && !i_desc_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_valid_r <= '0;
      back_scrub_r <= '0;
      o_fixed <= 1'b0;
    end else begin
      o_fixed <= back_write && i_wr_ready && back_scrub_r[back_sel];

      // Drop an entry that the datapath writes, and the one written back
      for (int index = 0; index < BACKS; index++) begin
        if (back_written[index]) begin
          back_valid_r[index] <= 1'b0;
        end
      end
      if (back_write && i_wr_ready) begin
        back_valid_r[back_sel] <= 1'b0;
      end

      // Take a new correction, unless the datapath wrote its entry after the
      // scrub read or writes it now
      if (load && load_room) begin
        back_valid_r[load_sel] <= !(load_scrub && written_r)
            && !(i_desc_we && (i_desc_waddr == load_addr));
        back_scrub_r[load_sel] <= load_scrub;
      end
    end
  end

  // Fill the free entry in every cycle, and let only its valid bit wait for
  // the decoder's flag. The entry is free, so a word that is not taken harms
  // nothing.
  always_ff @(posedge i_clk) begin
    if (load_room) begin
      back_addr_r[load_sel] <= load_addr;
      back_data_r[load_sel] <= i_data;
    end
  end

  stm_secded_enc #(
      .DATA_W(DESC_W)
  ) u_enc (
      .i_data(back_data_r[back_sel]),
      .o_code(o_wr_data)
  );

  assign o_wr_en   = back_write;
  assign o_wr_addr = back_addr_r[back_sel];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The read slot is never taken from the dequeue
  read_in_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> i_slot_free);

  // A write-back never meets a datapath write
  write_back_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> !i_desc_we);

  scrub_within_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_en |-> ((ENTRY_AW + 1)'(o_rd_addr) < i_used));

  // The scrubber and the dequeue share the decoder, so they never correct in
  // the same cycle
  one_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(read_r && i_fix_valid));

  // The scrubber's own correction is the only one waiting
  scrub_back_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_scrub |-> (back_valid_r == '0));

endmodule
