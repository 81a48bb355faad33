// Layout switch sequencer

module stm_pacer_switch
  import stm_pkg::*;
#(
    parameter int PORTS = 16
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Shadow and layout tables
    input  stm_cfg_req_t                                    i_cfg_req,
    output stm_cfg_rsp_t                                    o_cfg_rsp,
    input  logic                                            i_calendar_write,
    input  logic                                            i_limit_write,
    // Active and shadow layout
    input  logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] i_calendar,
    input  logic         [         PORTS-1:0][CREDIT_W-1:0] i_limit,
    output logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] o_calendar,
    output logic         [         PORTS-1:0][CREDIT_W-1:0] o_limit,
    // Port state from the pacer
    input  logic         [         PORTS-1:0]               i_port_reserved,
    input  logic         [         PORTS-1:0]               i_port_outstanding,
    input  logic         [         PORTS-1:0]               i_sync_hit,
    output logic         [         PORTS-1:0]               o_stop,
    output logic         [         PORTS-1:0]               o_sync,
    output logic                                            o_prepare,
    output logic                                            o_install,
    output logic                                            o_busy,
    // Scheduler side
    output logic                                            o_switch_scan,
    input  logic                                            i_switch_scan_done,
    input  logic         [         PORTS-1:0]               i_switch_ports,
    input  logic                                            i_switch_done
);

  localparam int SLOT_W = $clog2(CALENDAR_SLOTS);
  localparam logic [CREDIT_W-1:0] LIMIT_RESET = CREDIT_W'(32);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_SCAN,
    STATE_DRAIN,
    STATE_PREPARE,
    STATE_INSTALL,
    STATE_FINISH
  } state_e;

  state_e                                          state_r;
  state_e                                          state_nxt;
  logic                                            scan_r;
  logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] shadow_calendar_r;
  logic         [         PORTS-1:0][CREDIT_W-1:0] shadow_limit_r;
  logic         [         PORTS-1:0]               stop_r;
  logic         [         PORTS-1:0]               synced_r;
  logic         [         PORTS-1:0]               sync_r;
  logic         [         PORTS-1:0]               local_ports;
  logic         [         PORTS-1:0]               port_clear;
  logic         [         PORTS-1:0]               sync_wanted;
  logic         [              31:0]               switches_r;

  // Config bus
  logic                                            cfg_calendar_hit;
  logic                                            cfg_port_hit;
  logic                                            cfg_layout_hit;
  logic                                            cfg_slot_in_range;
  logic                                            cfg_port_in_range;
  logic                                            cfg_layout_in_range;
  logic         [        SLOT_W-1:0]               cfg_slot;
  logic         [        PORT_W-1:0]               cfg_port;
  logic                                            start;
  stm_cfg_rsp_t                                    cfg_rsp_nxt;
  stm_cfg_rsp_t                                    cfg_rsp_r;

  // Decode config requests
  assign cfg_calendar_hit = i_cfg_req.valid && (i_cfg_req.table_id == TBL_LAYOUT_CAL);
  assign cfg_port_hit = i_cfg_req.valid && (i_cfg_req.table_id == TBL_LAYOUT_PORT);
  assign cfg_layout_hit = i_cfg_req.valid && (i_cfg_req.table_id == TBL_LAYOUT);
  assign cfg_slot_in_range = (int'(i_cfg_req.index) < CALENDAR_SLOTS);
  assign cfg_port_in_range = (int'(i_cfg_req.index) < PORTS);
  assign cfg_layout_in_range = (i_cfg_req.index == '0);
  assign cfg_slot = SLOT_W'(i_cfg_req.index);
  assign cfg_port = PORT_W'(i_cfg_req.index);
  assign start = cfg_layout_hit && cfg_layout_in_range && i_cfg_req.write && i_cfg_req.data[0]
      && (state_r == STATE_IDLE);

  // Write shadow entries
  // An accepted CALENDAR or PORT write outside a switch lands here too, so the
  // shadow tables keep the layout in force between switches.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
        shadow_calendar_r[slot] <= PORT_W'(slot);
      end
      for (int port = 0; port < PORTS; port++) begin
        shadow_limit_r[port] <= LIMIT_RESET;
      end
    end else if (state_r == STATE_IDLE) begin
      if ((cfg_calendar_hit && i_cfg_req.write && cfg_slot_in_range) || i_calendar_write) begin
        shadow_calendar_r[cfg_slot] <= i_cfg_req.data[PORT_W-1:0];
      end
      if ((cfg_port_hit && i_cfg_req.write && cfg_port_in_range) || i_limit_write) begin
        shadow_limit_r[cfg_port] <= i_cfg_req.data[CREDIT_W-1:0];
      end
    end
  end

  // Find the ports whose slots or limit change
  always_comb begin
    local_ports = '0;
    for (int slot = 0; slot < CALENDAR_SLOTS; slot++) begin
      if (shadow_calendar_r[slot] != i_calendar[slot]) begin
        for (int port = 0; port < PORTS; port++) begin
          if ((int'(i_calendar[slot]) == port) || (int'(shadow_calendar_r[slot]) == port)) begin
            local_ports[port] = 1'b1;
          end
        end
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (shadow_limit_r[port] != i_limit[port]) begin
        local_ports[port] = 1'b1;
      end
    end
  end

  // Judge each stopped port
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      port_clear[port] = !stop_r[port] || (!i_port_reserved[port] && !i_port_outstanding[port]);
      sync_wanted[port] = (state_r == STATE_DRAIN) && stop_r[port] && !i_port_reserved[port]
          && i_port_outstanding[port] && !synced_r[port] && !i_sync_hit[port];
    end
  end

  // Step the switch
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (start) begin
          state_nxt = STATE_SCAN;
        end
      end
      STATE_SCAN: begin
        if (i_switch_scan_done) begin
          state_nxt = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        if (port_clear == '1) begin
          state_nxt = STATE_PREPARE;
        end
      end
      STATE_PREPARE: state_nxt = STATE_INSTALL;
      STATE_INSTALL: state_nxt = STATE_FINISH;
      STATE_FINISH: begin
        if (i_switch_done) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  // Track the affected ports and their sync requests
  // A port asks for one sync request once its picks are out, and the ordinary
  // resync interval repeats it, so a lost return cannot hold the switch.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= STATE_IDLE;
      scan_r     <= 1'b0;
      stop_r     <= '0;
      synced_r   <= '0;
      sync_r     <= '0;
      switches_r <= '0;
    end else begin
      state_r <= state_nxt;
      scan_r  <= start;
      sync_r  <= sync_wanted;
      if (start) begin
        stop_r   <= local_ports;
        synced_r <= '0;
      end else if ((state_r == STATE_SCAN) && i_switch_scan_done) begin
        stop_r <= stop_r | i_switch_ports;
      end else if ((state_r == STATE_FINISH) && i_switch_done) begin
        stop_r     <= '0;
        switches_r <= switches_r + 1'b1;
      end
      if (state_r == STATE_DRAIN) begin
        synced_r <= synced_r | (i_sync_hit & stop_r);
      end
    end
  end

  // Answer table accesses
  always_comb begin
    cfg_rsp_nxt = '0;
    if (cfg_calendar_hit) begin
      cfg_rsp_nxt.ack   = 1'b1;
      cfg_rsp_nxt.error = !cfg_slot_in_range || (i_cfg_req.write && (state_r != STATE_IDLE));
      if (cfg_slot_in_range && !i_cfg_req.write) begin
        cfg_rsp_nxt.data[PORT_W-1:0] = shadow_calendar_r[cfg_slot];
      end
    end else if (cfg_port_hit) begin
      cfg_rsp_nxt.ack   = 1'b1;
      cfg_rsp_nxt.error = !cfg_port_in_range || (i_cfg_req.write && (state_r != STATE_IDLE));
      if (cfg_port_in_range && !i_cfg_req.write) begin
        cfg_rsp_nxt.data[CREDIT_W-1:0] = shadow_limit_r[cfg_port];
      end
    end else if (cfg_layout_hit) begin
      cfg_rsp_nxt.ack = 1'b1;
      cfg_rsp_nxt.error = !cfg_layout_in_range
          || (i_cfg_req.write && i_cfg_req.data[0] && (state_r != STATE_IDLE));
      if (cfg_layout_in_range && !i_cfg_req.write) begin
        cfg_rsp_nxt.data[0]     = (state_r != STATE_IDLE);
        cfg_rsp_nxt.data[63:32] = switches_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_rsp_r <= '0;
    end else begin
      cfg_rsp_r <= cfg_rsp_nxt;
    end
  end

  // Outputs
  assign o_cfg_rsp = cfg_rsp_r;
  assign o_calendar = shadow_calendar_r;
  assign o_limit = shadow_limit_r;
  assign o_stop = stop_r;
  assign o_sync = sync_r;
  assign o_prepare = (state_r == STATE_PREPARE);
  assign o_install = (state_r == STATE_INSTALL);
  assign o_busy = (state_r != STATE_IDLE);
  assign o_switch_scan = scan_r;

`ifndef SYNTHESIS
  // Switch sequence
  scan_done_while_scanning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch_scan_done |-> (state_r == STATE_SCAN));

  done_after_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch_done |-> (state_r == STATE_FINISH));

  install_needs_clear_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prepare |-> (port_clear == '1));

  install_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_install |=> !o_install);

  no_shadow_write_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |=> $stable(
      shadow_calendar_r
  ) && $stable(
      shadow_limit_r
  ));

  stop_only_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> (stop_r == '0));

  sync_only_for_stopped_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_sync & ~stop_r) == '0);

  active_stable_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r inside {STATE_SCAN, STATE_DRAIN, STATE_PREPARE})
          |=> $stable(
      i_calendar
  ) && $stable(
      i_limit
  ));
`endif

endmodule
