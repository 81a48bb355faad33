// Charges awaiting their landing

module stm_sched_charges
  import stm_pkg::*;
#(
    parameter int NODES   = 4096,
    // Charges between the shaper input and its landing, a power of two
    parameter int DEPTH   = 16,
    parameter int INDEX_W = (NODES > 1) ? $clog2(NODES) : 1,
    parameter int GAIN_W  = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // Charges in result order, and their landings in the same order
    input  logic               i_charge_valid,
    input  logic [INDEX_W-1:0] i_charge_node,
    input  logic [  LEN_W-1:0] i_charge_len,
    input  logic               i_land_valid,
    input  logic [INDEX_W-1:0] i_land_node,
    // Picks of the landing node charged after it, less the maximum frames they fill
    output logic [ GAIN_W-1:0] o_land_gain
);

  localparam int SLOT_W = $clog2(DEPTH);

  logic [ DEPTH-1:0]              valid_r;
  logic [ DEPTH-1:0][INDEX_W-1:0] node_r;
  logic [ DEPTH-1:0][ GAIN_W-1:0] gain_r;
  logic [ DEPTH-1:0][  LEN_W-1:0] room_r;
  logic [SLOT_W-1:0]              wr_r;
  logic [SLOT_W-1:0]              rd_r;

  // Push at the charge and pop at the landing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      wr_r    <= '0;
      rd_r    <= '0;
    end else begin
      if (i_land_valid) begin
        valid_r[rd_r] <= 1'b0;
        rd_r <= rd_r + 1'b1;
      end
      if (i_charge_valid) begin
        valid_r[wr_r] <= 1'b1;
        wr_r <= wr_r + 1'b1;
      end
    end
  end

  // Pack the lengths of later charges of the same node into maximum frames. A
  // charge that fits in the room left by those before it adds one pick but no
  // frame, and one that does not opens a new frame.
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (i_charge_valid && wr_r == SLOT_W'(slot)) begin
        node_r[slot] <= i_charge_node;
        gain_r[slot] <= '0;
        room_r[slot] <= '0;
      end else if (i_charge_valid && valid_r[slot] && node_r[slot] == i_charge_node) begin
        if (i_charge_len > room_r[slot]) begin
          room_r[slot] <= room_r[slot] + LEN_W'(LEN_MAX) - i_charge_len;
        end else begin
          room_r[slot] <= room_r[slot] - i_charge_len;
          gain_r[slot] <= gain_r[slot] + 1'b1;
        end
      end
    end
  end

  assign o_land_gain = gain_r[rd_r];

  // Assertions
  charges_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> !valid_r[wr_r] || (i_land_valid && rd_r == wr_r));

  landing_of_charge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_land_valid |-> valid_r[rd_r] && node_r[rd_r] == i_land_node);

  charge_len_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_charge_valid |-> i_charge_len <= LEN_W'(LEN_MAX));

  room_below_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[rd_r] |-> room_r[rd_r] < LEN_W'(LEN_MAX));

endmodule
