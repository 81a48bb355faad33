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

  stm_entry_t addr_r;
  logic       read_r;
  stm_entry_t read_addr_r;
  logic       written_r;
  logic       back_valid_r;
  stm_entry_t back_addr_r;
  stm_desc_t  back_data_r;
  logic       back_stale_r;
  logic       back_write;

  // ---------------------------------------------------------------------------
  // Read: the entries handed out so far, one per free slot, while no
  // write-back waits
  // ---------------------------------------------------------------------------

  assign o_rd_en   = i_slot_free && !back_valid_r && !read_r && (i_used != '0);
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
  // Check the word read and keep a correction for write-back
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
  // Write back in a cycle without a datapath write, unless the datapath wrote
  // the entry after the read
  // ---------------------------------------------------------------------------

  assign back_write = back_valid_r && !back_stale_r && !i_desc_we;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      back_valid_r <= 1'b0;
      back_stale_r <= 1'b0;
      o_fixed <= 1'b0;
    end else begin
      o_fixed <= back_write && i_wr_ready;
      if (read_r && i_single) begin
        back_valid_r <= 1'b1;
        back_stale_r <= written_r || (i_desc_we && (i_desc_waddr == read_addr_r));
      end else if (back_valid_r) begin
        if (back_stale_r || (back_write && i_wr_ready)) begin
          back_valid_r <= 1'b0;
        end else if (i_desc_we && (i_desc_waddr == back_addr_r)) begin
          back_stale_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r && i_single) begin
      back_addr_r <= read_addr_r;
      back_data_r <= i_data;
    end
  end

  stm_secded_enc #(
      .DATA_W(DESC_W)
  ) u_enc (
      .i_data(back_data_r),
      .o_code(o_wr_data)
  );

  assign o_wr_en   = back_write;
  assign o_wr_addr = back_addr_r;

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

endmodule
