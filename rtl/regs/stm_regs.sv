// Registers and interrupts

module stm_regs
  import stm_pkg::*;
  import stm_regs_pkg::*;
  import stm_errmon_pkg::*;
#(
    parameter int FLOWS = 4096,
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS = 16,
    parameter int DESCRIPTORS = 65536
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // AXI4-Lite
    input  logic                      i_axil_awvalid,
    output logic                      o_axil_awready,
    input  logic               [15:0] i_axil_awaddr,
    input  logic               [ 2:0] i_axil_awprot,
    input  logic                      i_axil_wvalid,
    output logic                      o_axil_wready,
    input  logic               [31:0] i_axil_wdata,
    input  logic               [ 3:0] i_axil_wstrb,
    output logic                      o_axil_bvalid,
    input  logic                      i_axil_bready,
    output logic               [ 1:0] o_axil_bresp,
    input  logic                      i_axil_arvalid,
    output logic                      o_axil_arready,
    input  logic               [15:0] i_axil_araddr,
    input  logic               [ 2:0] i_axil_arprot,
    output logic                      o_axil_rvalid,
    input  logic                      i_axil_rready,
    output logic               [31:0] o_axil_rdata,
    output logic               [ 1:0] o_axil_rresp,
    output logic                      o_irq,
    // Config bus and global settings
    output stm_cfg_req_t              o_cfg_req,
    input  stm_cfg_rsp_t              i_cfg_rsp,
    output stm_gcfg_t                 o_gcfg,
    // Status, counters and events
    input  logic                      i_init_done,
    input  logic                      i_quiet,
    input  logic                      i_switch_busy,
    output logic                      o_restart,
    output logic                      o_datapath_ready,
    // The reorder buffer's own ECC counts stay unused, because the error
    // monitor counts the events of every memory
    /* verilator lint_off UNUSEDSIGNAL */
    input  stm_order_cnt_t            i_order_cnt,
    /* verilator lint_on UNUSEDSIGNAL */
    // The audit terms and the unit's own ECC counts go to the error monitor
    /* verilator lint_off UNUSEDSIGNAL */
    input  stm_buf_cnt_t              i_buf_cnt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  stm_pacer_cnt_t            i_pacer_cnt,
    input  logic                      i_reject_evt,
    input  logic                      i_drop_evt,
    input  logic                      i_resync_evt,
    // Error monitor
    input  stm_errmon_status_t        i_errmon,
    input  stm_errmon_irq_t           i_errmon_irq,
    output logic                      o_quarantine_log_pop,
    output logic                      o_stuck_log_pop,
    output logic                      o_flush_start,
    output logic               [11:0] o_flush_queue,
    input  logic                      i_flush_refused,
    // Timeout and late reports
    input  logic                      i_timeout_valid,
    input  logic               [11:0] i_timeout_flow,
    input  logic               [11:0] i_timeout_ticket,
    input  logic                      i_late_valid,
    input  logic               [11:0] i_late_flow,
    input  logic               [11:0] i_late_ticket
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int LOG_W = 24;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;

  // Which register an address selects and how it may be accessed
  function automatic stm_access_e access_of(input logic [ADDR_W-1:0] address);
    logic [ADDR_W-1:0] word;
    word = address & ~ADDR_W'(3);
    case (word)
      REG_CTRL, REG_IRQ_ENABLE, REG_TIMEOUT, REG_RESYNC_INTERVAL, REG_WATCHDOG_INTERVAL, REG_FLUSH,
          REG_SHARED_MAX, REG_ENGINE_LIFETIME, REG_TBL_ID, REG_TBL_INDEX, REG_TBL_DATA0, REG_TBL_DATA1:
      return ACCESS_RW;
      REG_IRQ_STATUS: return ACCESS_W1C;
      REG_TBL_CMD: return ACCESS_WO;
      REG_ID, REG_STATUS, REG_TBL_STATUS, REG_CNT_TICKETS, REG_CNT_COMPLETIONS,
          REG_CNT_DUPLICATES, REG_CNT_LATE, REG_CNT_OUT_OF_WINDOW, REG_CNT_SKIPS,
          REG_CNT_RELEASED, REG_CNT_UNORDERED, REG_CNT_TIMEOUTS, REG_TIMEOUT_LOG,
          REG_TIMEOUT_LOG_LOST, REG_LATE_LOG, REG_LATE_LOG_LOST, REG_CNT_ACCEPTED,
          REG_CNT_DEQUEUED,
          REG_CNT_DROP_QUEUE, REG_CNT_DROP_GROUP, REG_CNT_DROP_SHARED, REG_CNT_DROP_POOL,
          REG_CNT_DROP_ERROR, REG_CNT_DROP_FLUSH, REG_CNT_DROP_QUARANTINE, REG_FREE_COUNT,
          REG_CNT_ECC_SINGLE, REG_CNT_ECC_DOUBLE, REG_CNT_SENT, REG_CNT_RESYNCS,
          REG_QUARANTINE_LOG, REG_AUDIT_STATUS, REG_STUCK_LOG, REG_ECC_ADDR_DESC,
          REG_ECC_ADDR_LINK0, REG_ECC_ADDR_LINK1, REG_ECC_ADDR_ROB, REG_CNT_ECC_DROPPED,
          REG_CNT_ECC_DESC_SINGLE, REG_CNT_ECC_DESC_DOUBLE, REG_CNT_ECC_LINK_SINGLE,
          REG_CNT_ECC_LINK_DOUBLE, REG_CNT_ECC_ROB_SINGLE, REG_CNT_ECC_ROB_DOUBLE, REG_FLUSH_COUNT,
          REG_CNT_FLUSHED, REG_CNT_SCRUB_FIXED:
      return ACCESS_RO;
      default: return ACCESS_NONE;
    endcase
  endfunction

  // Word address of a byte address
  function automatic logic [ADDR_W-1:0] word_of(input logic [ADDR_W-1:0] address);
    return address & ~ADDR_W'(3);
  endfunction

  // Pack a log entry for reading
  function automatic logic [DATA_W-1:0] log_word(input logic valid, input logic [23:0] entry);
    logic [DATA_W-1:0] word;
    word                     = '0;
    word[LOG_VALID]          = valid;
    word[LOG_FLOW_LSB+:12]   = valid ? entry[23:12] : '0;
    word[LOG_TICKET_LSB+:12] = valid ? entry[11:0] : '0;
    return word;
  endfunction

  // Pack a queue log entry for reading
  function automatic logic [DATA_W-1:0] queue_log_word(input logic valid,
                                                       input logic [QUEUE_W-1:0] queue);
    logic [DATA_W-1:0] word;
    word              = '0;
    word[LOG_VALID]   = valid;
    word[QUEUE_W-1:0] = valid ? queue : '0;
    return word;
  endfunction

  // Pack the last error of a memory
  function automatic logic [DATA_W-1:0] ecc_addr_word(input stm_ecc_last_t last);
    logic [DATA_W-1:0] word;
    word                  = '0;
    word[ECC_ADDR_DOUBLE] = last.double_bit;
    word[ECC_ADDR_VALID]  = last.valid;
    word[DESC_IDX_W-1:0]  = last.addr;
    return word;
  endfunction

  // Merge written bytes into a register
  function automatic logic [DATA_W-1:0] merge(
      input logic [DATA_W-1:0] current, input logic [DATA_W-1:0] data, input logic [3:0] strobe);
    logic [DATA_W-1:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? data[lane*8+:8] : current[lane*8+:8];
    end
    return result;
  endfunction

  // Write channel state
  logic                           aw_ready_r;
  logic                           w_ready_r;
  logic                           aw_held_r;
  logic        [      ADDR_W-1:0] aw_addr_r;
  logic                           w_held_r;
  logic        [      DATA_W-1:0] w_data_r;
  logic        [             3:0] w_strb_r;
  logic                           b_valid_r;
  logic        [             1:0] b_resp_r;
  logic                           update_r;
  logic                           soft_write_r;
  logic                           aw_held_nxt;
  logic                           w_held_nxt;
  logic                           b_valid_nxt;

  // Read channel state
  logic                           ar_ready_r;
  logic                           ar_held_r;
  logic        [      ADDR_W-1:0] ar_addr_r;
  logic                           read_timeout_log_r;
  logic                           read_late_log_r;
  logic                           read_quarantine_log_r;
  logic                           read_stuck_log_r;
  logic                           r_valid_r;
  logic                           r_valid_nxt;
  logic        [      DATA_W-1:0] r_data_r;
  logic        [             1:0] r_resp_r;

  // Register file
  logic        [    IRQ_BITS-1:0] irq_status_r;
  logic        [    IRQ_BITS-1:0] irq_enable_r;
  logic        [      DATA_W-1:0] timeout_r;
  logic        [      DATA_W-1:0] resync_interval_r;
  logic        [      DATA_W-1:0] watchdog_interval_r;
  logic        [SHARED_MAX_W-1:0] shared_max_r;
  logic        [      DATA_W-1:0] engine_lifetime_r;
  logic        [    TBL_ID_W-1:0] tbl_id_r;
  logic        [ TBL_INDEX_W-1:0] tbl_index_r;
  logic        [      DATA_W-1:0] tbl_data0_r;
  logic        [      DATA_W-1:0] tbl_data1_r;
  logic                           init_done_r;

  // Write decode
  logic                           aw_take;
  logic                           w_take;
  logic                           write_apply;
  stm_access_e                    write_access;
  logic        [      ADDR_W-1:0] write_word;
  logic                           write_error;
  logic                           write_ok;
  logic        [             1:0] command;
  logic                           command_start;
  logic                           flush_asked;
  logic        [    IRQ_BITS-1:0] irq_clear;
  logic        [    IRQ_BITS-1:0] irq_event;
  logic        [    IRQ_BITS-1:0] irq_event_r;

  // Read decode
  logic                           ar_take;
  logic        [      ADDR_W-1:0] read_word;
  stm_access_e                    read_access;
  logic        [      DATA_W-1:0] read_value;

  // Timeout and late logs
  logic                           timeout_log_push;
  logic                           timeout_log_pop;
  logic        [       LOG_W-1:0] timeout_log_head;
  logic                           timeout_log_empty;
  logic                           timeout_log_full;
  logic        [ LOG_COUNT_W-1:0] timeout_log_count;
  logic        [      DATA_W-1:0] timeout_log_lost_r;
  logic                           late_log_push;
  logic                           late_log_pop;
  logic        [       LOG_W-1:0] late_log_head;
  logic                           late_log_empty;
  logic                           late_log_full;
  logic        [ LOG_COUNT_W-1:0] late_log_count;
  logic        [      DATA_W-1:0] late_log_lost_r;

  // Table engine
  logic                           tbl_busy;
  logic                           tbl_error;
  logic                           tbl_load;
  logic        [            63:0] tbl_load_data;

  // Soft reset
  typedef enum logic [1:0] {
    SOFT_IDLE,
    SOFT_DRAIN,
    SOFT_SWEEP
  } soft_e;

  soft_e soft_r;
  soft_e soft_nxt;
  logic  soft_asked;
  logic  restart_r;
  logic  datapath_ready;
  logic  tbl_wait_ack;

  // Accept one write and one read at a time. The readies come from registers
  // that reset high and are gated by the reset on the way out, because a ready
  // that must be low in reset and high in the first cycle after cannot be a
  // register alone.
  assign o_axil_awready = i_rst_n && aw_ready_r;
  assign o_axil_wready = i_rst_n && w_ready_r;
  assign o_axil_arready = i_rst_n && ar_ready_r;
  assign aw_take = i_axil_awvalid && o_axil_awready;
  assign w_take = i_axil_wvalid && o_axil_wready;
  assign ar_take = i_axil_arvalid && o_axil_arready;
  assign write_apply = aw_held_r && w_held_r;

  // A flush starts from its bit in byte 3, for the queue in the low bytes
  assign flush_asked = w_strb_r[3] && w_data_r[FLUSH_START];
  assign o_flush_queue = w_data_r[11:0];

  // Classify the held write
  always_comb begin
    write_word   = {aw_addr_r[ADDR_W-1:2], 2'b00};
    write_access = access_of(aw_addr_r);
    command      = w_strb_r[0] ? w_data_r[TBL_CMD_WRITE:TBL_CMD_READ] : 2'b00;
    write_error  = 1'b0;
    case (write_access)
      ACCESS_NONE, ACCESS_RO: write_error = 1'b1;
      ACCESS_WO: write_error = tbl_busy || (command == 2'b11);
      default: begin
        if ((write_word == REG_TBL_ID) || (write_word == REG_TBL_INDEX)
            || (write_word == REG_TBL_DATA0) || (write_word == REG_TBL_DATA1)) begin
          write_error = tbl_busy;
        end
        if (write_word == REG_CTRL) begin
          write_error = w_strb_r[0] && w_data_r[CTRL_SOFT_RESET] && i_switch_busy;
        end
        if (write_word == REG_FLUSH) begin
          write_error = flush_asked && (i_flush_refused || (soft_r != SOFT_IDLE));
        end
      end
    endcase
    write_ok = write_apply && !write_error;
    command_start = update_r && (write_word == REG_TBL_CMD) && (command != 2'b00);
    o_flush_start = update_r && (write_word == REG_FLUSH) && flush_asked;
    soft_asked = soft_write_r && !i_switch_busy;
    irq_clear = '0;
    if (update_r && (write_word == REG_IRQ_STATUS)) begin
      irq_clear = IRQ_BITS'(merge('0, w_data_r, w_strb_r));
    end
  end

  // Hold address and data until both are in
  always_comb begin
    aw_held_nxt = (aw_held_r || aw_take) && !write_apply;
    w_held_nxt  = (w_held_r || w_take) && !write_apply;
    b_valid_nxt = write_apply || (b_valid_r && !i_axil_bready);
  end

  // Reply in the cycle after both are held and update the register file one
  // cycle later. A read decodes its address in the cycle after acceptance, so
  // the late update keeps the old value for a read accepted with the reply.
  // A soft reset write is decoded with the reply, because the ports close
  // from it in the update cycle. Only the switch check is left for then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_ready_r   <= 1'b1;
      w_ready_r    <= 1'b1;
      aw_held_r    <= 1'b0;
      w_held_r     <= 1'b0;
      b_valid_r    <= 1'b0;
      b_resp_r     <= RESP_OKAY;
      update_r     <= 1'b0;
      soft_write_r <= 1'b0;
    end else begin
      aw_ready_r   <= !aw_held_nxt && !b_valid_nxt;
      w_ready_r    <= !w_held_nxt && !b_valid_nxt;
      aw_held_r    <= aw_held_nxt;
      w_held_r     <= w_held_nxt;
      b_valid_r    <= b_valid_nxt;
      update_r     <= write_ok;
      soft_write_r <= write_ok && (write_word == REG_CTRL) && w_strb_r[0]
          && w_data_r[CTRL_SOFT_RESET];
      if (write_apply) begin
        b_resp_r <= write_error ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // Sequence a soft reset. The restart waits for a table command that is
  // already out on the config bus and for the datapath to empty its
  // pipelines, so every ticket and command is answered and every count stays
  // whole. Then the units see one restart cycle and rerun their sweeps, which
  // drops their own ready in the cycle after it.
  always_comb begin
    soft_nxt = soft_r;
    case (soft_r)
      SOFT_IDLE: begin
        if (soft_asked) soft_nxt = SOFT_DRAIN;
      end
      SOFT_DRAIN: begin
        if (!tbl_wait_ack && i_quiet) soft_nxt = SOFT_SWEEP;
      end
      SOFT_SWEEP: begin
        if (!restart_r && i_init_done) soft_nxt = SOFT_IDLE;
      end
      default: soft_nxt = SOFT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_r    <= SOFT_IDLE;
      restart_r <= 1'b0;
    end else begin
      soft_r    <= soft_nxt;
      restart_r <= (soft_r == SOFT_DRAIN) && (soft_nxt == SOFT_SWEEP);
    end
  end

  // Close the ports in the cycle that takes the write, one cycle before the drain starts
  assign datapath_ready = i_init_done && (soft_r == SOFT_IDLE) && !soft_asked;
  assign o_datapath_ready = datapath_ready;
  assign o_restart = restart_r;

  // Collect interrupt events
  assign irq_event[IRQ_INIT_DONE] = datapath_ready && !init_done_r;
  assign irq_event[IRQ_REJECT] = i_reject_evt;
  assign irq_event[IRQ_DROP] = i_drop_evt;
  assign irq_event[IRQ_RESYNC] = i_resync_evt;
  assign irq_event[IRQ_ECC_SINGLE] = i_errmon_irq.ecc_single;
  assign irq_event[IRQ_ECC_DOUBLE] = i_errmon_irq.ecc_double;
  assign irq_event[IRQ_TIMEOUT] = i_timeout_valid;
  assign irq_event[IRQ_QUARANTINE] = i_errmon_irq.quarantine;
  assign irq_event[IRQ_AUDIT] = i_errmon_irq.audit;
  assign irq_event[IRQ_STUCK] = i_errmon_irq.stuck;
  assign irq_event[IRQ_FLUSH_DONE] = i_errmon_irq.flush_done;

  // Update the register file. Events are taken one cycle late because the
  // clear lands one cycle after the write is applied, and an event of the
  // apply cycle must meet the clear and win.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r         <= 1'b0;
      irq_event_r         <= '0;
      irq_status_r        <= '0;
      irq_enable_r        <= '0;
      timeout_r           <= TIMEOUT_RESET;
      resync_interval_r   <= RESYNC_INTERVAL_RESET;
      watchdog_interval_r <= WATCHDOG_INTERVAL_RESET;
      shared_max_r        <= SHARED_MAX_RESET[SHARED_MAX_W-1:0];
      engine_lifetime_r   <= ENGINE_LIFETIME_RESET;
      tbl_id_r            <= '0;
      tbl_index_r         <= '0;
      tbl_data0_r         <= '0;
      tbl_data1_r         <= '0;
    end else begin
      init_done_r  <= datapath_ready;
      irq_event_r  <= irq_event;
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event_r;
      if (update_r) begin
        case (write_word)
          REG_IRQ_ENABLE: begin
            irq_enable_r <= IRQ_BITS'(merge(DATA_W'(irq_enable_r), w_data_r, w_strb_r));
          end
          REG_TIMEOUT: timeout_r <= merge(timeout_r, w_data_r, w_strb_r);
          REG_RESYNC_INTERVAL: begin
            resync_interval_r <= merge(resync_interval_r, w_data_r, w_strb_r);
          end
          REG_WATCHDOG_INTERVAL: begin
            watchdog_interval_r <= merge(watchdog_interval_r, w_data_r, w_strb_r);
          end
          REG_SHARED_MAX: begin
            shared_max_r <= SHARED_MAX_W'(merge(DATA_W'(shared_max_r), w_data_r, w_strb_r));
          end
          REG_ENGINE_LIFETIME: begin
            engine_lifetime_r <= merge(engine_lifetime_r, w_data_r, w_strb_r);
          end
          REG_TBL_ID: tbl_id_r <= TBL_ID_W'(merge(DATA_W'(tbl_id_r), w_data_r, w_strb_r));
          REG_TBL_INDEX: begin
            tbl_index_r <= TBL_INDEX_W'(merge(DATA_W'(tbl_index_r), w_data_r, w_strb_r));
          end
          REG_TBL_DATA0: tbl_data0_r <= merge(tbl_data0_r, w_data_r, w_strb_r);
          REG_TBL_DATA1: tbl_data1_r <= merge(tbl_data1_r, w_data_r, w_strb_r);
          default: ;
        endcase
      end
      if (tbl_load) begin
        tbl_data0_r <= tbl_load_data[31:0];
        tbl_data1_r <= tbl_load_data[63:32];
      end
    end
  end

  // Take the read address, and decode the reads that pop a log
  // The pops and the lost counts then start from registers.
  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r             <= i_axil_araddr;
      read_timeout_log_r    <= (word_of(i_axil_araddr) == REG_TIMEOUT_LOG);
      read_late_log_r       <= (word_of(i_axil_araddr) == REG_LATE_LOG);
      read_quarantine_log_r <= (word_of(i_axil_araddr) == REG_QUARANTINE_LOG);
      read_stuck_log_r      <= (word_of(i_axil_araddr) == REG_STUCK_LOG);
    end
  end

  // Select read data
  always_comb begin
    read_word   = {ar_addr_r[ADDR_W-1:2], 2'b00};
    read_access = access_of(ar_addr_r);
    read_value  = '0;
    case (read_word)
      REG_ID: read_value = ID_VALUE;
      REG_CTRL: read_value[CTRL_SOFT_RESET] = (soft_r != SOFT_IDLE);
      REG_STATUS: read_value[STATUS_INIT_DONE] = datapath_ready;
      REG_IRQ_STATUS: read_value = DATA_W'(irq_status_r);
      REG_IRQ_ENABLE: read_value = DATA_W'(irq_enable_r);
      REG_TIMEOUT: read_value = timeout_r;
      REG_RESYNC_INTERVAL: read_value = resync_interval_r;
      REG_WATCHDOG_INTERVAL: read_value = watchdog_interval_r;
      REG_SHARED_MAX: read_value = DATA_W'(shared_max_r);
      REG_ENGINE_LIFETIME: read_value = engine_lifetime_r;
      REG_TIMEOUT_LOG: read_value = log_word(!timeout_log_empty, timeout_log_head);
      REG_TIMEOUT_LOG_LOST: read_value = timeout_log_lost_r;
      REG_LATE_LOG: read_value = log_word(!late_log_empty, late_log_head);
      REG_LATE_LOG_LOST: read_value = late_log_lost_r;
      REG_TBL_ID: read_value = DATA_W'(tbl_id_r);
      REG_TBL_INDEX: read_value = DATA_W'(tbl_index_r);
      REG_TBL_DATA0: read_value = tbl_data0_r;
      REG_TBL_DATA1: read_value = tbl_data1_r;
      REG_TBL_STATUS: begin
        read_value[TBL_STATUS_BUSY]  = tbl_busy;
        read_value[TBL_STATUS_ERROR] = tbl_error;
      end
      REG_CNT_TICKETS: read_value = i_order_cnt.tickets;
      REG_CNT_COMPLETIONS: read_value = i_order_cnt.completions;
      REG_CNT_DUPLICATES: read_value = i_order_cnt.duplicates;
      REG_CNT_LATE: read_value = i_order_cnt.late;
      REG_CNT_OUT_OF_WINDOW: read_value = i_order_cnt.out_of_window;
      REG_CNT_SKIPS: read_value = i_order_cnt.skips;
      REG_CNT_RELEASED: read_value = i_order_cnt.released;
      REG_CNT_UNORDERED: read_value = i_order_cnt.unordered;
      REG_CNT_TIMEOUTS: read_value = i_order_cnt.timeouts;
      REG_CNT_ACCEPTED: read_value = i_buf_cnt.accepted;
      REG_CNT_DEQUEUED: read_value = i_buf_cnt.dequeued;
      REG_CNT_DROP_QUEUE: read_value = i_buf_cnt.drops[DROP_QUEUE];
      REG_CNT_DROP_GROUP: read_value = i_buf_cnt.drops[DROP_GROUP];
      REG_CNT_DROP_SHARED: read_value = i_buf_cnt.drops[DROP_SHARED];
      REG_CNT_DROP_POOL: read_value = i_buf_cnt.drops[DROP_POOL];
      REG_CNT_DROP_ERROR: read_value = i_buf_cnt.drops[DROP_ERROR];
      REG_CNT_DROP_FLUSH: read_value = i_buf_cnt.drops[DROP_FLUSH];
      REG_CNT_DROP_QUARANTINE: read_value = i_buf_cnt.drops[DROP_QUARANTINE];
      REG_FREE_COUNT: read_value = DATA_W'(i_buf_cnt.free_count);
      REG_CNT_ECC_SINGLE: read_value = i_errmon.ecc_single;
      REG_CNT_ECC_DOUBLE: read_value = i_errmon.ecc_double;
      REG_CNT_ECC_DROPPED: read_value = i_errmon.ecc_dropped;
      REG_CNT_FLUSHED: read_value = i_errmon.flushed;
      REG_CNT_SCRUB_FIXED: read_value = i_errmon.scrub_fixed;
      REG_FLUSH_COUNT: read_value = DATA_W'(i_errmon.flush_count);
      REG_FLUSH: begin
        read_value[FLUSH_START] = i_errmon.flush_busy;
        read_value[QUEUE_W-1:0] = i_errmon.flush_queue;
      end
      REG_CNT_ECC_DESC_SINGLE: read_value = i_errmon.desc_single;
      REG_CNT_ECC_DESC_DOUBLE: read_value = i_errmon.desc_double;
      REG_CNT_ECC_LINK_SINGLE: read_value = i_errmon.link_single;
      REG_CNT_ECC_LINK_DOUBLE: read_value = i_errmon.link_double;
      REG_CNT_ECC_ROB_SINGLE: read_value = i_errmon.rob_single;
      REG_CNT_ECC_ROB_DOUBLE: read_value = i_errmon.rob_double;
      REG_ECC_ADDR_DESC: read_value = ecc_addr_word(i_errmon.last_desc);
      REG_ECC_ADDR_LINK0: read_value = ecc_addr_word(i_errmon.last_link0);
      REG_ECC_ADDR_LINK1: read_value = ecc_addr_word(i_errmon.last_link1);
      REG_ECC_ADDR_ROB: read_value = ecc_addr_word(i_errmon.last_rob);
      REG_AUDIT_STATUS: read_value = DATA_W'(i_errmon.audit);
      REG_QUARANTINE_LOG: begin
        read_value = queue_log_word(i_errmon.quarantine_log_valid, i_errmon.quarantine_log_queue);
      end
      REG_STUCK_LOG:
      read_value = queue_log_word(i_errmon.stuck_log_valid, i_errmon.stuck_log_queue);
      REG_CNT_SENT: read_value = i_pacer_cnt.sent;
      REG_CNT_RESYNCS: read_value = i_pacer_cnt.resyncs;
      default: read_value = '0;
    endcase
  end

  // Keep the oldest 16 reports of each kind; a read of the log removes its oldest entry
  assign timeout_log_pop = ar_held_r && !timeout_log_empty && read_timeout_log_r;
  assign timeout_log_push = i_timeout_valid && (!timeout_log_full || timeout_log_pop);
  assign late_log_pop = ar_held_r && !late_log_empty && read_late_log_r;
  assign late_log_push = i_late_valid && (!late_log_full || late_log_pop);
  assign o_quarantine_log_pop = ar_held_r && read_quarantine_log_r;
  assign o_stuck_log_pop = ar_held_r && read_stuck_log_r;

  stm_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_timeout_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (timeout_log_push),
      .i_data ({i_timeout_flow, i_timeout_ticket}),
      .i_pop  (timeout_log_pop),
      .o_data (timeout_log_head),
      .o_empty(timeout_log_empty),
      .o_full (timeout_log_full),
      .o_count(timeout_log_count)
  );

  stm_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_late_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (late_log_push),
      .i_data ({i_late_flow, i_late_ticket}),
      .i_pop  (late_log_pop),
      .o_data (late_log_head),
      .o_empty(late_log_empty),
      .o_full (late_log_full),
      .o_count(late_log_count)
  );

  // Count reports that found their log full
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_log_lost_r <= '0;
      late_log_lost_r    <= '0;
    end else begin
      timeout_log_lost_r <= timeout_log_lost_r + DATA_W'(i_timeout_valid && !timeout_log_push);
      late_log_lost_r    <= late_log_lost_r + DATA_W'(i_late_valid && !late_log_push);
    end
  end

  // Capture the read reply in the cycle after acceptance
  assign r_valid_nxt = ar_held_r || (r_valid_r && !i_axil_rready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready_r <= 1'b1;
      ar_held_r  <= 1'b0;
      r_valid_r  <= 1'b0;
      r_data_r   <= '0;
      r_resp_r   <= RESP_OKAY;
    end else begin
      ar_ready_r <= !ar_take && !r_valid_nxt;
      ar_held_r  <= ar_take;
      r_valid_r  <= r_valid_nxt;
      if (ar_held_r) begin
        r_data_r <= (read_access == ACCESS_NONE) ? '0 : read_value;
        r_resp_r <= (read_access == ACCESS_NONE) ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  stm_regs_table #(
      .FLOWS (FLOWS),
      .QUEUES(QUEUES),
      .GROUPS(GROUPS),
      .PORTS (PORTS)
  ) u_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init_done(datapath_ready),
      .i_start(command_start),
      .i_write(command[TBL_CMD_WRITE]),
      .i_table_id(tbl_id_r),
      .i_index(tbl_index_r),
      .i_data({tbl_data1_r, tbl_data0_r}),
      .o_busy(tbl_busy),
      .o_wait_ack(tbl_wait_ack),
      .o_error(tbl_error),
      .o_load(tbl_load),
      .o_load_data(tbl_load_data),
      .o_cfg_req(o_cfg_req),
      .i_cfg_rsp(i_cfg_rsp)
  );

  // Protection bits are ignored
  logic unused_prot;
  assign unused_prot = ^{i_axil_awprot, i_axil_arprot};

  // Outputs
  assign o_axil_bvalid = b_valid_r;
  assign o_axil_bresp = b_resp_r;
  assign o_axil_rvalid = r_valid_r;
  assign o_axil_rdata = r_data_r;
  assign o_axil_rresp = r_resp_r;
  assign o_irq = |(irq_status_r & irq_enable_r);
  assign o_gcfg.timeout = timeout_r;
  assign o_gcfg.resync_interval = resync_interval_r;
  assign o_gcfg.watchdog_interval = watchdog_interval_r;
  assign o_gcfg.shared_max = shared_max_r;
  assign o_gcfg.engine_lifetime = engine_lifetime_r;

`ifndef SYNTHESIS
  // Master side of the handshakes
  awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_axil_awvalid && !o_axil_awready) |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));

  wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_axil_wvalid && !o_axil_wready)
      |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ));

  arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_axil_arvalid && !o_axil_arready) |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));

  // Slave side of the handshakes
  bvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axil_bvalid && !i_axil_bready) |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  rvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axil_rvalid && !i_axil_rready)
      |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));

  // One transaction of each kind
  one_write_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_held_r || b_valid_r) |-> !o_axil_awready);

  one_read_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ar_held_r || o_axil_rvalid) |-> !o_axil_arready);

  // Ready registers follow the channel state
  ready_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (aw_ready_r == (!aw_held_r && !b_valid_r)) && (w_ready_r == (!w_held_r && !b_valid_r))
      && (ar_ready_r == (!ar_held_r && !r_valid_r)));

  // The late update still finds the write's address and data held
  update_holds_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_r |-> !o_axil_awready && !o_axil_wready && !write_apply);

  reply_after_apply :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_apply |=> o_axil_bvalid);

  free_count_within_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_buf_cnt.free_count) <= DESCRIPTORS);

  log_count_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(timeout_log_count) <= LOG_DEPTH) && (int'(late_log_count) <= LOG_DEPTH));

  // A report is either logged or counted as lost
  timeout_log_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_timeout_valid && !timeout_log_push |-> timeout_log_full && !timeout_log_pop);

  // Decodes taken a cycle early
  soft_write_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      soft_write_r == (update_r && (write_word == REG_CTRL) && w_strb_r[0]
      && w_data_r[CTRL_SOFT_RESET]));

  log_read_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_held_r |-> (read_timeout_log_r == (read_word == REG_TIMEOUT_LOG))
      && (read_late_log_r == (read_word == REG_LATE_LOG))
      && (read_quarantine_log_r == (read_word == REG_QUARANTINE_LOG))
      && (read_stuck_log_r == (read_word == REG_STUCK_LOG)));

  // Soft reset
  restart_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |=> !restart_r);

  restart_without_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_r |-> !tbl_wait_ack);

  not_ready_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (soft_r != SOFT_IDLE) |-> !o_datapath_ready);

  slverr_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axil_rvalid && (o_axil_rresp == RESP_SLVERR)) |-> (o_axil_rdata == '0));
`endif

endmodule
