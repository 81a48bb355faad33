// Layout switch with in-range table indices

module equiv_m036
  import stm_pkg::*;
#(
    parameter int PORTS = 16
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_cfg_valid,
    input  logic                                            i_cfg_write,
    input  logic         [               7:0]               i_cfg_table_id,
    input  logic         [               3:0]               i_cfg_index,
    input  logic         [              63:0]               i_cfg_data,
    output stm_cfg_rsp_t                                    o_cfg_rsp,
    input  logic                                            i_calendar_write,
    input  logic                                            i_limit_write,
    input  logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] i_calendar,
    input  logic         [         PORTS-1:0][CREDIT_W-1:0] i_limit,
    output logic         [CALENDAR_SLOTS-1:0][  PORT_W-1:0] o_calendar,
    output logic         [         PORTS-1:0][CREDIT_W-1:0] o_limit,
    input  logic         [         PORTS-1:0]               i_port_reserved,
    input  logic         [         PORTS-1:0]               i_port_outstanding,
    input  logic         [         PORTS-1:0]               i_sync_hit,
    output logic         [         PORTS-1:0]               o_stop,
    output logic         [         PORTS-1:0]               o_sync,
    output logic                                            o_prepare,
    output logic                                            o_install,
    output logic                                            o_switch_busy,
    output logic                                            o_switch_scan,
    input  logic                                            i_switch_scan_done,
    input  logic         [         PORTS-1:0]               i_switch_ports,
    input  logic                                            i_switch_done
);

  stm_cfg_req_t cfg_req;

  // Send only indices inside a 16-entry table, as the register unit does
  always_comb begin
    cfg_req          = '0;
    cfg_req.valid    = i_cfg_valid;
    cfg_req.write    = i_cfg_write;
    cfg_req.table_id = i_cfg_table_id;
    cfg_req.index    = 16'(i_cfg_index);
    cfg_req.data     = i_cfg_data;
  end

  stm_pacer_switch #(
      .PORTS(PORTS)
  ) u_switch (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg_req(cfg_req),
      .o_cfg_rsp(o_cfg_rsp),
      .i_calendar_write(i_calendar_write),
      .i_limit_write(i_limit_write),
      .i_calendar(i_calendar),
      .i_limit(i_limit),
      .o_calendar(o_calendar),
      .o_limit(o_limit),
      .i_port_reserved(i_port_reserved),
      .i_port_outstanding(i_port_outstanding),
      .i_sync_hit(i_sync_hit),
      .o_stop(o_stop),
      .o_sync(o_sync),
      .o_prepare(o_prepare),
      .o_install(o_install),
      .o_busy(o_switch_busy),
      .o_switch_scan(o_switch_scan),
      .i_switch_scan_done(i_switch_scan_done),
      .i_switch_ports(i_switch_ports),
      .i_switch_done(i_switch_done)
  );

endmodule
