// Table window command engine

module stm_regs_table
  import stm_pkg::*;
#(
    parameter int FLOWS  = 4096,
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS  = 16
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_init_done,
    // Command from the window registers, held stable while busy
    input  logic                i_start,
    input  logic                i_write,
    input  logic         [ 7:0] i_table_id,
    input  logic         [15:0] i_index,
    input  logic         [63:0] i_data,
    output logic                o_busy,
    output logic                o_wait_ack,
    output logic                o_error,
    output logic                o_load,
    output logic         [63:0] o_load_data,
    // Config bus
    output stm_cfg_req_t        o_cfg_req,
    input  stm_cfg_rsp_t        i_cfg_rsp
);

  localparam int TIMER_W = $clog2(CFG_ACK_TIMEOUT + 1);

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_WAIT_INIT,
    STATE_WAIT_ACK
  } state_e;

  state_e                     state_r;
  state_e                     state_nxt;
  logic                       write_r;
  logic                       write_nxt;
  logic                       error_r;
  logic                       error_nxt;
  logic         [TIMER_W-1:0] timer_r;
  logic         [TIMER_W-1:0] timer_nxt;
  logic                       request_nxt;
  logic                       known_table;
  logic                       read_only_table;
  logic         [       16:0] table_size;
  logic                       index_in_range;
  stm_cfg_req_t               cfg_req_r;

  // Size and access of the addressed table
  always_comb begin
    known_table     = 1'b1;
    read_only_table = 1'b0;
    table_size      = '0;
    case (i_table_id)
      TBL_FLOW:                                       table_size = 17'(FLOWS);
      TBL_QUEUE, TBL_QUEUE_DROP, TBL_QUEUE_SCHED:     table_size = 17'(QUEUES);
      TBL_QUEUE_STAT: begin
        table_size      = 17'(QUEUES);
        read_only_table = 1'b1;
      end
      TBL_GROUP_ADM, TBL_GROUP_SCHED, TBL_LAYOUT_GRP: table_size = 17'(GROUPS);
      TBL_PORT, TBL_PORT_SCHED, TBL_LAYOUT_PORT:      table_size = 17'(PORTS);
      TBL_CALENDAR, TBL_LAYOUT_CAL:                   table_size = 17'(CALENDAR_SLOTS);
      TBL_QUEUE_SHAPE:                                table_size = 17'(2 * QUEUES);
      TBL_GROUP_SHAPE:                                table_size = 17'(2 * GROUPS);
      TBL_PORT_SHAPE:                                 table_size = 17'(2 * PORTS);
      TBL_LAYOUT:                                     table_size = 17'(1);
      default:                                        known_table = 1'b0;
    endcase
    index_in_range = ({1'b0, i_index} < table_size);
  end

  // Sequence one command
  always_comb begin
    state_nxt   = state_r;
    write_nxt   = write_r;
    error_nxt   = error_r;
    timer_nxt   = timer_r;
    request_nxt = 1'b0;
    o_load      = 1'b0;
    case (state_r)
      STATE_IDLE: begin
        if (i_start) begin
          state_nxt = STATE_WAIT_INIT;
          write_nxt = i_write;
          error_nxt = 1'b0;
        end
      end
      STATE_WAIT_INIT: begin
        if (i_init_done) begin
          if (!known_table || !index_in_range || (write_r && read_only_table)) begin
            state_nxt = STATE_IDLE;
            error_nxt = 1'b1;
          end else begin
            state_nxt   = STATE_WAIT_ACK;
            request_nxt = 1'b1;
            timer_nxt   = '0;
          end
        end
      end
      STATE_WAIT_ACK: begin
        timer_nxt = timer_r + 1'b1;
        if (i_cfg_rsp.ack) begin
          state_nxt = STATE_IDLE;
          error_nxt = i_cfg_rsp.error;
          o_load    = !write_r && !i_cfg_rsp.error;
        end else if (int'(timer_r) == CFG_ACK_TIMEOUT) begin
          state_nxt = STATE_IDLE;
          error_nxt = 1'b1;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= STATE_IDLE;
      write_r   <= 1'b0;
      error_r   <= 1'b0;
      timer_r   <= '0;
      cfg_req_r <= '0;
    end else begin
      state_r            <= state_nxt;
      write_r            <= write_nxt;
      error_r            <= error_nxt;
      timer_r            <= timer_nxt;
      cfg_req_r.valid    <= request_nxt;
      cfg_req_r.write    <= write_r;
      cfg_req_r.table_id <= i_table_id;
      cfg_req_r.index    <= i_index;
      cfg_req_r.data     <= i_data;
    end
  end

  assign o_busy      = (state_r != STATE_IDLE);
  assign o_wait_ack  = (state_r == STATE_WAIT_ACK);
  assign o_error     = error_r;
  assign o_load_data = i_cfg_rsp.data;
  assign o_cfg_req   = cfg_req_r;

  // Config bus protocol
  request_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_req_r.valid |-> (state_r == STATE_WAIT_ACK) && (timer_r == '0));

  request_needs_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_req_r.valid |-> i_init_done);

  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == STATE_IDLE));

  quiet_bus_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != STATE_WAIT_ACK) |-> (i_cfg_rsp == '0));

endmodule
