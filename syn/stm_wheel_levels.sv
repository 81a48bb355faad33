// Wheels of the three scheduler levels

module stm_wheel_levels #(
    parameter int QUEUES = 4096,
    parameter int GROUPS = 256,
    parameter int PORTS  = 16,
    parameter int TIME_W = 32,
    parameter int LEVELS = 3,
    parameter int NODE_W = $clog2(QUEUES)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [TIME_W-1:0]             i_now,
    input  logic [LEVELS-1:0]             i_park_valid,
    // The smaller levels read only the low bits of a node
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LEVELS-1:0][NODE_W-1:0] i_park_node,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [LEVELS-1:0][TIME_W-1:0] i_park_due,
    output logic [LEVELS-1:0]             o_park_ready,
    input  logic [LEVELS-1:0]             i_unlink_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [LEVELS-1:0][NODE_W-1:0] i_unlink_node,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [LEVELS-1:0]             o_unlink_ready,
    output logic [LEVELS-1:0]             o_unlink_done,
    output logic [LEVELS-1:0]             o_unlink_found,
    output logic [LEVELS-1:0]             o_return_valid,
    output logic [LEVELS-1:0][NODE_W-1:0] o_return_node,
    input  logic [LEVELS-1:0]             i_return_ready,
    output logic [LEVELS-1:0]             o_init_done
);

  localparam int LEVEL_NODES[LEVELS] = '{QUEUES, GROUPS, PORTS};

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int NODES = LEVEL_NODES[level];
    localparam int BITS = $clog2(NODES);

    logic [BITS-1:0] return_node;

    stm_wheel #(
        .NODES (NODES),
        .TIME_W(TIME_W)
    ) u_wheel (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_now         (i_now),
        .i_park_valid  (i_park_valid[level]),
        .i_park_node   (i_park_node[level][BITS-1:0]),
        .i_park_due    (i_park_due[level]),
        .o_park_ready  (o_park_ready[level]),
        .i_unlink_valid(i_unlink_valid[level]),
        .i_unlink_node (i_unlink_node[level][BITS-1:0]),
        .o_unlink_ready(o_unlink_ready[level]),
        .o_unlink_done (o_unlink_done[level]),
        .o_unlink_found(o_unlink_found[level]),
        .o_return_valid(o_return_valid[level]),
        .o_return_node (return_node),
        .i_return_ready(i_return_ready[level]),
        .o_init_done   (o_init_done[level])
    );

    assign o_return_node[level] = NODE_W'(return_node);
  end

endmodule
