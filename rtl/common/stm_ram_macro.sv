// ASAP7 single-port macro

module stm_ram_macro #(
    parameter int DEPTH  = 2048,
    parameter int WIDTH  = 39,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_enable,
    input  logic              i_write,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 256 && WIDTH == 34) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else if (DEPTH == 64 && WIDTH == 28) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (i_clk),
        .ce_in  (i_enable),
        .we_in  (i_write),
        .addr_in(i_addr),
        .wd_in  (i_wr_data),
        .rd_out (o_rd_data)
    );
  end else begin : g_unsupported
    $error("stm_ram_macro: no ASAP7 macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
