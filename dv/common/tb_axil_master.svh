  // AXI4-Lite master

  // Bus nets
  logic        awvalid;
  logic        awready;
  logic [15:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [15:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  // Write one word, both channels at once
  task automatic axi_write(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe, output logic [1:0] response);
    @(negedge i_clk);
    awvalid = 1'b1;
    awaddr  = address;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strobe;
    while (awvalid || wvalid) begin
      @(posedge i_clk);
      if (awready) awvalid <= 1'b0;
      if (wready) wvalid <= 1'b0;
      @(negedge i_clk);
    end
    bready = 1'b1;
    do @(posedge i_clk); while (!bvalid);
    response = bresp;
    @(negedge i_clk);
    bready = 1'b0;
  endtask

  // Read one word; the task returns one clock after the read data
  task automatic axi_read(input logic [15:0] address, output logic [31:0] data,
                          output logic [1:0] response);
    @(negedge i_clk);
    arvalid = 1'b1;
    araddr  = address;
    do @(posedge i_clk); while (!arready);
    @(negedge i_clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge i_clk);
    data     = rdata;
    response = rresp;
    @(posedge i_clk);
    @(negedge i_clk);
    rready = 1'b0;
  endtask
