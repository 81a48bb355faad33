// One-read one-write RAM

module stm_ram_1r1w #(
    parameter int DEPTH = 1024,
    parameter int WIDTH = 72,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    // Read by the macro mapping only
    /* verilator lint_off UNUSEDPARAM */
    parameter bit TWIN = 1'b0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic              o_wr_ready
);

`ifdef STM_RAM_MACROS
  // Map arrays over 4,096 bits onto the PDK's single-port macros. A twin RAM
  // takes a read and a write in every cycle whatever their banks, at twice the
  // macros.
  if (TWIN && (DEPTH * WIDTH > 4096)) begin : g_twin
    stm_ram_twin #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_twin (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_rd_en   (i_rd_en),
        .i_rd_addr (i_rd_addr),
        .o_rd_data (o_rd_data),
        .i_wr_en   (i_wr_en),
        .i_wr_addr (i_wr_addr),
        .i_wr_data (i_wr_data),
        .o_wr_ready(o_wr_ready)
    );
  end else if (DEPTH * WIDTH > 4096) begin : g_banked
    stm_ram_banked #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .ADDR_W(ADDR_W)
    ) u_banked (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_rd_en   (i_rd_en),
        .i_rd_addr (i_rd_addr),
        .o_rd_data (o_rd_data),
        .i_wr_en   (i_wr_en),
        .i_wr_addr (i_wr_addr),
        .i_wr_data (i_wr_data),
        .o_wr_ready(o_wr_ready)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem[i_rd_addr];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
    end

    assign o_wr_ready = 1'b1;
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];
  logic             stall_r;

  // Read first, one cycle of latency
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem[i_rd_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en && o_wr_ready) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

`ifndef SYNTHESIS
  // Simulation only: refused writes and injected bit flips, driven from the testbench
  int unsigned wr_stall_percent = 0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b0;
    end else begin
      stall_r <= (wr_stall_percent != 0) && ($urandom_range(99, 0) < wr_stall_percent);
    end
  end

  // Testbench indices are plain integers, wider than the array needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void flip_bit(input int unsigned addr, input int unsigned bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
  endfunction

  function automatic logic [WIDTH-1:0] peek(input int unsigned addr);
    return mem[addr];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`else
  assign stall_r = 1'b0;
`endif

  assign o_wr_ready = !stall_r;
`endif

  wr_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_addr) < DEPTH));

  rd_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_addr) < DEPTH));

endmodule
