// Shaper types

package stm_shaper_pkg;
  import stm_pkg::*;

  // Tokens are signed bytes with the rate's fraction bits
  localparam int TOKEN_W = 53;
  localparam int TOKEN_FRAC = RATE_FRAC;
  localparam int TOKEN_BYTES_W = TOKEN_W - TOKEN_FRAC;

  // Debt never goes below 2^25 bytes, so the elapsed cap below fills any burst from it
  localparam int FLOOR_LOG = 25;

  // Elapsed cycles are capped at 2^38 - 1, which fills 2^24 + 2^25 bytes at the lowest rate
  localparam int ELAPSED_W = 38;
  localparam int REFILL_W = RATE_W + ELAPSED_W;

  // Debt of the due computation, rounded up to 14 fraction bits
  localparam int DEBT_W = 40;
  localparam int DEBT_FRAC = 14;
  localparam int DEBT_DROP = TOKEN_FRAC - DEBT_FRAC;
  localparam int DEBT_SUM_W = TOKEN_W - DEBT_DROP + 2;

  // Reciprocal rate as a mantissa and a right shift
  localparam int RECIP_W = 32;
  localparam int SHIFT_W = 6;
  localparam int RECIP_BIAS = 19;
  localparam int DUE_PRODUCT_W = DEBT_W + RECIP_W;

  // Sums of charge lengths
  localparam int PEND_W = 20;

  // Stages from the state read to the landing register, all of them in flight
  localparam int FLIGHT = 9;

  // Settings write: cycles from the state read to the commit
  localparam int COMMIT_STEP = 11;

  localparam int ALLOWANCE_SHIFT = 13;
  localparam int KILO_PER_FRAME = LEN_MAX / 1024;

  typedef logic signed [TOKEN_W-1:0] token_t;
  typedef logic signed [DEBT_SUM_W-1:0] debt_sum_t;

  localparam token_t FRAME_TOKENS = token_t'(LEN_MAX) <<< TOKEN_FRAC;
  localparam token_t TOKEN_FLOOR = -(token_t'(1) <<< (TOKEN_FRAC + FLOOR_LOG));

  // Rate above which the allowance is 8,192 cycles of it
  localparam logic [RATE_W-1:0] ALLOWANCE_RATE = RATE_W'(LEN_MAX) << (TOKEN_FRAC - ALLOWANCE_SHIFT);

  typedef struct packed {
    logic [RATE_W-1:0]  rate;
    logic [BURST_W-1:0] burst;
  } bucket_cfg_t;

  // Settings of a node, and the tokens and time of its last settings write
  typedef struct packed {
    bucket_cfg_t        committed;
    bucket_cfg_t        peak;
    logic [RECIP_W-1:0] recip;
    logic [SHIFT_W-1:0] shift;
    token_t             base_committed;
    token_t             base_peak;
    logic [TIME_W-1:0]  base_time;
  } node_cfg_t;

  // Tokens after the node's last charge
  typedef struct packed {
    token_t            committed;
    token_t            peak;
    logic [TIME_W-1:0] last;
  } node_state_t;

  localparam int NODE_CFG_W = $bits(node_cfg_t);
  localparam int NODE_STATE_W = $bits(node_state_t);

  function automatic token_t burst_tokens(input logic [BURST_W-1:0] burst);
    return token_t'({1'b0, burst}) <<< TOKEN_FRAC;
  endfunction

  function automatic token_t pend_tokens(input logic [PEND_W-1:0] bytes);
    return token_t'({1'b0, bytes}) <<< TOKEN_FRAC;
  endfunction

  function automatic token_t allowance(input logic [RATE_W-1:0] rate);
    if (rate > ALLOWANCE_RATE) return token_t'({1'b0, rate}) <<< ALLOWANCE_SHIFT;
    return FRAME_TOKENS;
  endfunction

  // Frame minus allowance at 14 fraction bits, plus one step; both terms are exact there
  function automatic debt_sum_t debt_start(input logic [RATE_W-1:0] rate);
    if (rate > ALLOWANCE_RATE) begin
      return debt_sum_t'(LEN_MAX) * debt_sum_t'(1 << DEBT_FRAC) - debt_sum_t'({1'b0, rate, 1'b0}) +
          debt_sum_t'(1);
    end
    return debt_sum_t'(1);
  endfunction

  function automatic debt_sum_t debt_of(input token_t tokens);
    return debt_sum_t'(tokens >>> DEBT_DROP);
  endfunction

  function automatic logic [DEBT_W-1:0] debt_clip(input debt_sum_t value);
    if (value < 0) return '0;
    if (value >= (debt_sum_t'(1) <<< DEBT_W)) return '1;
    return DEBT_W'(value);
  endfunction

  // Whole frames in tokens plus allowance, from parallel compares
  function automatic logic [BUDGET_W-1:0] budget_of(input token_t level);
    logic [TOKEN_BYTES_W-1:0] bytes;
    logic [9:0] kilo;
    logic [BUDGET_W-1:0] count;
    if (level < 0) return '0;
    bytes = level[TOKEN_W-1:TOKEN_FRAC];
    if (bytes >= TOKEN_BYTES_W'(BUDGET_MAX * LEN_MAX)) return BUDGET_W'(BUDGET_MAX);
    kilo  = bytes[19:10];
    count = '0;
    for (int k = 1; k <= BUDGET_MAX; k++) begin
      if (kilo >= 10'(k * KILO_PER_FRAME)) count = count + 1'b1;
    end
    return count;
  endfunction

  // Mask of the bits below a right shift
  function automatic logic [DUE_PRODUCT_W-1:0] below_mask(input logic [SHIFT_W-1:0] shift);
    return ~({DUE_PRODUCT_W{1'b1}} << shift);
  endfunction

endpackage
