// Descriptor store

module stm_bufmgr_store
  import stm_pkg::*;
  import stm_bufmgr_pkg::*;
#(
    parameter int DESCRIPTORS = 65536
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_restart,
    input  logic                          i_advance,
    // Free list
    input  logic                          i_free_pop,
    output logic                          o_free_avail,
    output stm_entry_t                    o_free_entry,
    output logic            [COUNT_W-1:0] o_free_count,
    output logic                          o_push_ready,
    // Writes of an admitted descriptor
    input  logic                          i_desc_we,
    input  stm_desc_t                     i_desc,
    input  logic                          i_link_we,
    input  stm_entry_t                    i_link_addr,
    output logic                          o_desc_ready,
    output logic                          o_link_ready,
    // Dequeue reads from M
    input  stm_bm_read_op_t               i_read,
    output logic                          o_in_flight,
    // Lane head writes of R2
    output logic            [  LANES-1:0] o_head_req,
    output logic            [  LANES-1:0] o_head_we,
    output logic            [QUEUE_W-1:0] o_head_queue,
    output stm_entry_t                    o_head_data,
    input  logic            [  LANES-1:0] i_head_ready,
    // Pick results and the dequeue stream
    output logic                          o_result_valid,
    output logic            [QUEUE_W-1:0] o_result_queue,
    output logic            [  LEN_W-1:0] o_result_len,
    output logic                          o_result_empty,
    output logic                          o_result_dropped,
    output logic                          o_deq_valid,
    output logic            [ PORT_W-1:0] o_deq_port,
    output stm_desc_t                     o_deq_desc,
    output logic                          o_deq_empty,
    // ECC events and their counts
    output stm_ecc_evt_t                  o_ecc_desc,
    output stm_ecc_evt_t                  o_ecc_link0,
    output stm_ecc_evt_t                  o_ecc_link1,
    output logic            [       31:0] o_ecc_single,
    output logic            [       31:0] o_ecc_double,
    // Flush: reads of link copy 1 and pushes through the second port
    input  logic                          i_link1_rd_en,
    input  stm_entry_t                    i_link1_rd_addr,
    output stm_entry_t                    o_link1_data,
    output logic                          o_link1_double,
    input  logic                          i_flush_push_valid,
    input  stm_entry_t                    i_flush_push_entry,
    // Quarantine of a queue whose next pointer failed, and the exit counts
    output logic                          o_quarantine_valid,
    output logic            [QUEUE_W-1:0] o_quarantine_queue,
    output logic                          o_desc_drop,
    output logic            [       31:0] o_dequeued,
    output logic            [       31:0] o_ecc_dropped,
    output logic                          o_scrub_fixed,
    output stm_ecc_evt_t                  o_scrub_bad,
    output stm_ecc_evt_t                  o_scrub_bad_link0,
    output stm_ecc_evt_t                  o_scrub_bad_link1
);

  localparam int ENTRY_AW = $clog2(DESCRIPTORS);

  // R1 and R2 carry the whole operation, and each stage uses its part
  /* verilator lint_off UNUSEDSIGNAL */
  stm_bm_read_op_t r1_r;
  stm_bm_read_op_t r2_r;
  stm_entry_t r2_next_r;
  stm_desc_t r2_desc_r;
  logic r2_drop_r;
  logic r2_broken_r;
  /* verilator lint_on UNUSEDSIGNAL */

  logic clear_n;

  // Drop the reads in flight on a restart
  assign clear_n = i_rst_n && !i_restart;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      r1_r <= '0;
      r2_r <= '0;
    end else if (i_advance) begin
      r1_r <= i_read;
      r2_r <= r1_r;
    end
  end

  assign o_in_flight = r1_r.valid && r1_r.found;

  // Entries handed out so far, for the scrubber
  logic [DESC_IDX_W:0] used;

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  // The second push port takes the flush
  stm_bufmgr_free #(
      .DESCRIPTORS(DESCRIPTORS)
  ) u_free (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .i_pop(i_free_pop),
      .o_pop_avail(o_free_avail),
      .o_pop_entry(o_free_entry),
      .i_push_req({i_flush_push_valid, r1_r.valid && r1_r.found}),
      .i_push_entry({i_flush_push_entry, r1_r.entry}),
      .i_push_commit(i_advance),
      .o_push_ready(o_push_ready),
      .o_free_count(o_free_count),
      .o_used(used)
  );

  // ---------------------------------------------------------------------------
  // Descriptor and link memories
  // ---------------------------------------------------------------------------

  logic         [DESC_CODE_W-1:0] desc_code;
  logic                           scrub_rd_en;
  stm_entry_t                     scrub_rd_addr;
  logic                           scrub_wr_en;
  stm_entry_t                     scrub_wr_addr;
  logic         [DESC_CODE_W-1:0] scrub_wr_data;
  stm_ecc_evt_t                   scrub_event;
  logic                           scrub_slot_free;
  logic                           desc_fix_waiting;
  stm_ecc_evt_t                   ecc_desc_r;
  logic         [LINK_CODE_W-1:0] link_code;
  logic         [DESC_CODE_W-1:0] desc_rd;
  logic         [LINK_CODE_W-1:0] link0_rd;
  logic         [LINK_CODE_W-1:0] link1_rd;
  logic                           link0_ready;
  logic                           link1_ready;
  logic                           desc_rd_en;
  logic                           link_rd_en;
  logic                           link_we;
  logic                           desc_scrub_fixed;
  logic                           link_scrub_fixed;
  logic                           link_scrub_init_done;
  logic                           link_scrub_hold;
  logic         [LINK_COPIES-1:0] link_slot_free;
  logic         [LINK_COPIES-1:0] link_scrub_rd_en;
  stm_entry_t                     link_scrub_rd_addr;
  logic         [LINK_COPIES-1:0] link_scrub_wr_en;
  stm_entry_t                     link_scrub_wr_addr;
  logic         [LINK_CODE_W-1:0] link_scrub_wr_data;
  stm_ecc_evt_t [LINK_COPIES-1:0] link_scrub_event;
  stm_ecc_evt_t                   ecc_link0_r;
  stm_ecc_evt_t                   ecc_link1_r;

  stm_secded_enc #(
      .DATA_W(DESC_W)
  ) u_desc_enc (
      .i_data(i_desc),
      .o_code(desc_code)
  );

  stm_secded_enc #(
      .DATA_W(DESC_IDX_W)
  ) u_link_enc (
      .i_data(o_free_entry),
      .o_code(link_code)
  );

  // Read only in advancing cycles; the read data holds while R1 is stalled
  assign desc_rd_en = i_advance && i_read.found;
  assign link_rd_en = i_advance && i_read.chase;
  assign link_we = i_advance && i_link_we;

  stm_ram_1r1w #(
      .DEPTH(DESCRIPTORS),
      .WIDTH(DESC_CODE_W)
  ) u_desc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(desc_rd_en || scrub_rd_en),
      .i_rd_addr(desc_rd_en ? ENTRY_AW'(i_read.entry) : ENTRY_AW'(scrub_rd_addr)),
      .o_rd_data(desc_rd),
      .i_wr_en((i_advance && i_desc_we) || scrub_wr_en),
      .i_wr_addr(scrub_wr_en ? ENTRY_AW'(scrub_wr_addr) : ENTRY_AW'(o_free_entry)),
      .i_wr_data(scrub_wr_en ? scrub_wr_data : desc_code),
      .o_wr_ready(o_desc_ready)
  );

  stm_ram_1r1w #(
      .DEPTH(DESCRIPTORS),
      .WIDTH(LINK_CODE_W)
  ) u_link0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(link_rd_en || link_scrub_rd_en[0]),
      .i_rd_addr(link_rd_en ? ENTRY_AW'(i_read.entry) : ENTRY_AW'(link_scrub_rd_addr)),
      .o_rd_data(link0_rd),
      .i_wr_en(link_we || link_scrub_wr_en[0]),
      .i_wr_addr(link_scrub_wr_en[0] ? ENTRY_AW'(link_scrub_wr_addr) : ENTRY_AW'(i_link_addr)),
      .i_wr_data(link_scrub_wr_en[0] ? link_scrub_wr_data : link_code),
      .o_wr_ready(link0_ready)
  );

  // Copy 1 is written with copy 0 and read by the flush and the scrubber
  stm_ram_1r1w #(
      .DEPTH(DESCRIPTORS),
      .WIDTH(LINK_CODE_W)
  ) u_link1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(i_link1_rd_en || link_scrub_rd_en[1]),
      .i_rd_addr(i_link1_rd_en ? ENTRY_AW'(i_link1_rd_addr) : ENTRY_AW'(link_scrub_rd_addr)),
      .o_rd_data(link1_rd),
      .i_wr_en(link_we || link_scrub_wr_en[1]),
      .i_wr_addr(link_scrub_wr_en[1] ? ENTRY_AW'(link_scrub_wr_addr) : ENTRY_AW'(i_link_addr)),
      .i_wr_data(link_scrub_wr_en[1] ? link_scrub_wr_data : link_code),
      .o_wr_ready(link1_ready)
  );

  // Link writes also wait for the scrubber's map of linked entries
  assign o_link_ready = link0_ready && link1_ready && link_scrub_init_done && !link_scrub_hold;

  // ---------------------------------------------------------------------------
  // R1: correct the words read at M
  // ---------------------------------------------------------------------------

  stm_desc_t  desc_data;
  logic       desc_single;
  logic       desc_double;
  stm_entry_t link_data;
  logic       link_single;
  logic       link_double;
  logic       r1_read_desc;
  logic       r1_read_link;

  stm_secded_dec #(
      .DATA_W(DESC_W)
  ) u_desc_dec (
      .i_code  (desc_rd),
      .o_data  (desc_data),
      .o_single(desc_single),
      .o_double(desc_double)
  );

  stm_secded_dec #(
      .DATA_W(DESC_IDX_W)
  ) u_link_dec (
      .i_code  (link0_rd),
      .o_data  (link_data),
      .o_single(link_single),
      .o_double(link_double)
  );

  assign r1_read_desc = i_advance && r1_r.valid && r1_r.found;
  assign r1_read_link = i_advance && r1_r.valid && r1_r.chase;

  // A double-bit error drops the descriptor, or breaks the lane at its link
  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      r2_next_r <= link_data;
      r2_desc_r <= (r1_r.found && !desc_double) ? desc_data : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      r2_drop_r   <= 1'b0;
      r2_broken_r <= 1'b0;
    end else if (i_advance) begin
      r2_drop_r   <= r1_r.valid && r1_r.found && desc_double;
      r2_broken_r <= r1_r.valid && r1_r.chase && link_double;
    end
  end

  // ---------------------------------------------------------------------------
  // R2: write the lane head and send the outputs
  // ---------------------------------------------------------------------------

  // Lane heads need no sweep, because a lane starts from its first entry. A
  // failed link is never written, and the quarantine keeps the lane from use.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_head
    assign o_head_req[lane] = r2_r.valid && r2_r.chase && !r2_broken_r
                            && (r2_r.lane == LANE_W'(lane));
    assign o_head_we[lane] = i_advance && o_head_req[lane];
  end

  assign o_head_queue = r2_r.queue_id;
  assign o_head_data  = r2_next_r;

  always_ff @(posedge i_clk) begin
    if (!clear_n) begin
      o_result_valid <= 1'b0;
      o_deq_valid <= 1'b0;
      ecc_desc_r <= '0;
      ecc_link0_r <= '0;
    end else begin
      o_result_valid <= i_advance && r2_r.valid;
      o_deq_valid <= i_advance && r2_r.valid;
      // A word whose scrub write-back still waits has been counted already
      ecc_desc_r.single <= r1_read_desc && desc_single && !desc_fix_waiting;
      ecc_desc_r.double <= r1_read_desc && desc_double;
      ecc_desc_r.addr <= r1_read_desc ? r1_r.entry : '0;
      ecc_link0_r.single <= r1_read_link && link_single;
      ecc_link0_r.double <= r1_read_link && link_double;
      ecc_link0_r.addr <= r1_read_link ? r1_r.entry : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_result_queue <= r2_r.queue_id;
    o_result_len <= r2_desc_r.len;
    o_result_empty <= !r2_r.found || r2_drop_r;
    o_result_dropped <= r2_drop_r;
    o_deq_port <= r2_r.port;
    o_deq_desc <= r2_desc_r;
    o_deq_empty <= !r2_r.found || r2_drop_r;
  end

  // Scrub in read slots that the dequeue leaves, and only while no stalled
  // dequeue still needs the word on the read port
  assign scrub_slot_free = !desc_rd_en && !(r1_r.valid && r1_r.found && !i_advance);

  stm_bufmgr_scrub #(
      .DESCRIPTORS(DESCRIPTORS)
  ) u_scrub (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .i_slot_free(scrub_slot_free),
      .i_used(used),
      .o_rd_en(scrub_rd_en),
      .o_rd_addr(scrub_rd_addr),
      .i_data(desc_data),
      .i_single(desc_single),
      .i_double(desc_double),
      .i_fix_valid(r1_read_desc && desc_single),
      .i_fix_addr(r1_r.entry),
      .o_fix_waiting(desc_fix_waiting),
      .i_deq_valid({r1_r.valid && r1_r.found, desc_rd_en}),
      .i_deq_entry({r1_r.entry, i_read.entry}),
      .i_desc_we(i_advance && i_desc_we),
      .i_desc_waddr(o_free_entry),
      .o_wr_en(scrub_wr_en),
      .o_wr_addr(scrub_wr_addr),
      .o_wr_data(scrub_wr_data),
      .i_wr_ready(o_desc_ready),
      .o_event(scrub_event),
      .o_fixed(desc_scrub_fixed)
  );

  // The scrubber reports in cycles in which R1 reads no descriptor. An
  // uncorrectable word it finds goes to the address log only.
  always_comb begin
    o_ecc_desc = ecc_desc_r;
    o_ecc_desc.single = ecc_desc_r.single || scrub_event.single;
    if (scrub_event.single) begin
      o_ecc_desc.addr = scrub_event.addr;
    end
    o_scrub_bad = '0;
    o_scrub_bad.double = scrub_event.double;
    o_scrub_bad.addr = scrub_event.addr;
  end

  // Correct the flush's link reads, which it takes in its next advancing cycle
  logic       link1_single;
  logic       link1_double;
  logic       link1_pending_r;
  stm_entry_t link1_addr_r;

  stm_secded_dec #(
      .DATA_W(DESC_IDX_W)
  ) u_link1_dec (
      .i_code  (link1_rd),
      .o_data  (o_link1_data),
      .o_single(link1_single),
      .o_double(link1_double)
  );

  assign o_link1_double = link1_double;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link1_pending_r <= 1'b0;
      ecc_link1_r <= '0;
    end else begin
      if (i_link1_rd_en) begin
        link1_pending_r <= 1'b1;
      end else if (i_advance) begin
        link1_pending_r <= 1'b0;
      end
      ecc_link1_r.single <= i_advance && link1_pending_r && link1_single;
      ecc_link1_r.double <= i_advance && link1_pending_r && link1_double;
      ecc_link1_r.addr   <= (i_advance && link1_pending_r) ? link1_addr_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_link1_rd_en) begin
      link1_addr_r <= i_link1_rd_addr;
    end
  end

  // Scrub both link copies in read slots that the dequeue and the flush leave,
  // and only while no stalled reader still needs the word on the read port
  assign link_slot_free[0] = !link_rd_en && !(r1_r.valid && r1_r.chase && !i_advance);
  assign link_slot_free[1] = !i_link1_rd_en && !link1_pending_r;

  stm_bufmgr_scrub_link #(
      .DESCRIPTORS(DESCRIPTORS)
  ) u_scrub_link (
      .i_clk(i_clk),
      .i_rst_n(clear_n),
      .o_init_done(link_scrub_init_done),
      .i_link_we(link_we),
      .i_link_addr(i_link_addr),
      .o_hold(link_scrub_hold),
      .i_used(used),
      .i_slot_free(link_slot_free),
      .o_rd_en(link_scrub_rd_en),
      .o_rd_addr(link_scrub_rd_addr),
      .i_data({o_link1_data, link_data}),
      .i_single({link1_single, link_single}),
      .i_double({link1_double, link_double}),
      .i_busy(scrub_wr_en),
      .o_wr_en(link_scrub_wr_en),
      .o_wr_addr(link_scrub_wr_addr),
      .o_wr_data(link_scrub_wr_data),
      .i_wr_ready({link1_ready, link0_ready}),
      .o_event(link_scrub_event),
      .o_fixed(link_scrub_fixed)
  );

  // The scrubber reads a copy only in cycles in which its datapath reader
  // reports nothing. An uncorrectable word it finds goes to the address log
  // only.
  always_comb begin
    o_ecc_link0 = ecc_link0_r;
    o_ecc_link0.single = ecc_link0_r.single || link_scrub_event[0].single;
    if (link_scrub_event[0].single) begin
      o_ecc_link0.addr = link_scrub_event[0].addr;
    end
    o_ecc_link1 = ecc_link1_r;
    o_ecc_link1.single = ecc_link1_r.single || link_scrub_event[1].single;
    if (link_scrub_event[1].single) begin
      o_ecc_link1.addr = link_scrub_event[1].addr;
    end
    o_scrub_bad_link0 = '0;
    o_scrub_bad_link0.double = link_scrub_event[0].double;
    o_scrub_bad_link0.addr = link_scrub_event[0].addr;
    o_scrub_bad_link1 = '0;
    o_scrub_bad_link1.double = link_scrub_event[1].double;
    o_scrub_bad_link1.addr = link_scrub_event[1].addr;
  end

  // The two scrubbers never write back in the same cycle
  assign o_scrub_fixed = desc_scrub_fixed || link_scrub_fixed;

  // Count the reported ECC events, to keep the add off the decoders' paths
  logic [31:0] ecc_single_r;
  logic [31:0] ecc_double_r;
  logic [ 2:0] single_count_r;
  logic [ 2:0] double_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      single_count_r <= '0;
      double_count_r <= '0;
      ecc_single_r   <= '0;
      ecc_double_r   <= '0;
    end else begin
      single_count_r <= 3'(ecc_desc_r.single) + 3'(scrub_event.single) + 3'(o_ecc_link0.single)
                      + 3'(o_ecc_link1.single);
      double_count_r <= 3'(ecc_desc_r.double) + 3'(o_ecc_link0.double) + 3'(o_ecc_link1.double);
      ecc_single_r <= ecc_single_r + 32'(single_count_r);
      ecc_double_r <= ecc_double_r + 32'(double_count_r);
    end
  end

  assign o_ecc_single = ecc_single_r;
  assign o_ecc_double = ecc_double_r;

  // Count each read descriptor as dequeued or dropped, with its push
  // Each count keeps its next value ready, so that the decoder's flag only
  // selects it and no add follows the decoder.
  logic [31:0] dequeued_r;
  logic [31:0] dequeued_next_r;
  logic [31:0] ecc_dropped_r;
  logic [31:0] ecc_dropped_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dequeued_r <= '0;
      dequeued_next_r <= 32'd1;
      ecc_dropped_r <= '0;
      ecc_dropped_next_r <= 32'd1;
      o_desc_drop <= 1'b0;
      o_quarantine_valid <= 1'b0;
    end else begin
      if (r1_read_desc && !desc_double) begin
        dequeued_r <= dequeued_next_r;
        dequeued_next_r <= dequeued_next_r + 1'b1;
      end
      if (r1_read_desc && desc_double) begin
        ecc_dropped_r <= ecc_dropped_next_r;
        ecc_dropped_next_r <= ecc_dropped_next_r + 1'b1;
      end
      o_desc_drop <= r1_read_desc && desc_double;
      o_quarantine_valid <= r1_read_link && link_double;
    end
  end

  always_ff @(posedge i_clk) begin
    o_quarantine_queue <= r1_r.queue_id;
  end

  assign o_dequeued = dequeued_r;
  assign o_ecc_dropped = ecc_dropped_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  outputs_paired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_result_valid == o_deq_valid);

  // No lane head is written into a refusing RAM
  head_write_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|(o_head_we & ~i_head_ready)) == 1'b0);

  // A descriptor read is always followed by its free-list push
  // The scrubbers' write-backs are counted one at a time
  one_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(desc_scrub_fixed && link_scrub_fixed));

  // No datapath decoder and link scrub report in the same cycle
  link_reports_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((ecc_link0_r.single || ecc_link0_r.double) && (link_scrub_event[0] != '0))
      && !((ecc_link1_r.single || ecc_link1_r.double) && (link_scrub_event[1] != '0)));

  counts_next_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dequeued_next_r == dequeued_r + 1'b1) && (ecc_dropped_next_r == ecc_dropped_r + 1'b1));

  push_ready_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_advance && r1_r.valid && r1_r.found) |-> o_push_ready);

endmodule
