// Reciprocal rate divider

module stm_shaper_div
  import stm_pkg::*;
  import stm_shaper_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [ RATE_W-1:0] i_rate,
    output logic               o_done,
    output logic [RECIP_W-1:0] o_recip,
    output logic [SHIFT_W-1:0] o_shift
);

  localparam int LEAD_W = $clog2(RATE_W);
  localparam int STEPS = RECIP_W;
  localparam int STEP_COUNT_W = $clog2(STEPS + 1);

  // Normalized divisor in [2^32, 2^33), and 2^63 divided by it
  logic                    busy_r;
  logic [STEP_COUNT_W-1:0] count_r;
  logic                    zero_r;
  logic [      RATE_W-1:0] divisor_r;
  logic [        RATE_W:0] remainder_r;
  logic [     RECIP_W-1:0] quotient_r;
  logic [      LEAD_W-1:0] lead_r;
  logic [      LEAD_W-1:0] lead;
  logic [        RATE_W:0] doubled;
  logic                    finish;

  // Find the leading one of the rate
  always_comb begin
    lead = '0;
    for (int i = 0; i < RATE_W; i++) begin
      if (i_rate[i]) lead = LEAD_W'(i);
    end
  end

  assign doubled = {remainder_r[RATE_W-1:0], 1'b0};
  assign finish  = busy_r && (count_r == '0);

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      o_done  <= 1'b0;
    end else begin
      o_done <= finish;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= STEP_COUNT_W'(STEPS);
      end else if (finish) begin
        busy_r <= 1'b0;
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  // Restoring division, one quotient bit a cycle
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      zero_r      <= (i_rate == '0);
      lead_r      <= lead;
      divisor_r   <= i_rate << (RATE_W - 1 - int'(lead));
      remainder_r <= (RATE_W + 1)'(1) << (RECIP_W - 1);
      quotient_r  <= '0;
    end else if (busy_r && !finish) begin
      if (doubled >= {1'b0, divisor_r}) begin
        remainder_r <= doubled - {1'b0, divisor_r};
        quotient_r  <= {quotient_r[RECIP_W-2:0], 1'b1};
      end else begin
        remainder_r <= doubled;
        quotient_r  <= {quotient_r[RECIP_W-2:0], 1'b0};
      end
    end
  end

  // Round the reciprocal up, so a due time is never early
  always_ff @(posedge i_clk) begin
    if (finish) begin
      o_recip <= zero_r ? '0 : quotient_r + RECIP_W'(remainder_r != '0);
      o_shift <= zero_r ? '0 : SHIFT_W'(RECIP_BIAS + int'(lead_r));
    end
  end

  // Assertions
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  divisor_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && !zero_r |-> divisor_r[RATE_W-1]);

endmodule
