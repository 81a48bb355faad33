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
  localparam int COMMIT_STEP = 13;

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

  // Sums split in two parts, whose high part is chosen by the carry of the low
  // part in the next stage
  localparam int TIME_LOW_W = TIME_W / 2;
  localparam int TIME_HIGH_W = TIME_W - TIME_LOW_W;
  localparam int TOKEN_LOW_W = TOKEN_FRAC + 1;
  localparam int TOKEN_HIGH_W = TOKEN_W - TOKEN_LOW_W;

  typedef struct packed {
    logic [TIME_LOW_W-1:0] low;
    logic                  low_carry;
    logic [TIME_HIGH_W:0]  high;
    logic [TIME_HIGH_W:0]  high_plus;
  } time_split_t;

  typedef struct packed {
    logic [TOKEN_LOW_W-1:0] low;
    logic                   low_carry;
    logic [TOKEN_HIGH_W:0]  high;
    logic [TOKEN_HIGH_W:0]  high_plus;
  } token_split_t;

  function automatic logic [TIME_W-1:0] time_join(input time_split_t sum);
    return {sum.low_carry ? sum.high_plus[TIME_HIGH_W-1:0] : sum.high[TIME_HIGH_W-1:0], sum.low};
  endfunction

  function automatic token_t token_join(input token_split_t sum);
    return {sum.low_carry ? sum.high_plus[TOKEN_HIGH_W-1:0] : sum.high[TOKEN_HIGH_W-1:0], sum.low};
  endfunction

  // Add in two parts, with the carry in folded in as a low bit of both operands
  function automatic time_split_t time_add(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b,
                                           input logic carry);
    time_split_t sum;
    logic [TIME_LOW_W+1:0] low;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TIME_HIGH_W+1:0] high_plus;
    /* verilator lint_on UNUSEDSIGNAL */
    low = (TIME_LOW_W + 2)'({a[TIME_LOW_W-1:0], carry}) +
        (TIME_LOW_W + 2)'({b[TIME_LOW_W-1:0], carry});
    high_plus = (TIME_HIGH_W + 2)'({a[TIME_W-1-:TIME_HIGH_W], 1'b1}) +
        (TIME_HIGH_W + 2)'({b[TIME_W-1-:TIME_HIGH_W], 1'b1});
    sum.low = low[TIME_LOW_W:1];
    sum.low_carry = low[TIME_LOW_W+1];
    sum.high = (TIME_HIGH_W + 1)'(a[TIME_W-1-:TIME_HIGH_W]) +
        (TIME_HIGH_W + 1)'(b[TIME_W-1-:TIME_HIGH_W]);
    sum.high_plus = high_plus[TIME_HIGH_W+1:1];
    return sum;
  endfunction

  function automatic token_split_t token_add(input token_t a, input token_t b, input logic carry);
    token_split_t sum;
    logic [TOKEN_LOW_W+1:0] low;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TOKEN_HIGH_W+1:0] high_plus;
    /* verilator lint_on UNUSEDSIGNAL */
    low = (TOKEN_LOW_W + 2)'({a[TOKEN_LOW_W-1:0], carry}) +
        (TOKEN_LOW_W + 2)'({b[TOKEN_LOW_W-1:0], carry});
    high_plus = (TOKEN_HIGH_W + 2)'({a[TOKEN_W-1-:TOKEN_HIGH_W], 1'b1}) +
        (TOKEN_HIGH_W + 2)'({b[TOKEN_W-1-:TOKEN_HIGH_W], 1'b1});
    sum.low = low[TOKEN_LOW_W:1];
    sum.low_carry = low[TOKEN_LOW_W+1];
    sum.high = (TOKEN_HIGH_W + 1)'(a[TOKEN_W-1-:TOKEN_HIGH_W]) +
        (TOKEN_HIGH_W + 1)'(b[TOKEN_W-1-:TOKEN_HIGH_W]);
    sum.high_plus = high_plus[TOKEN_HIGH_W+1:1];
    return sum;
  endfunction

  // Three terms, reduced to two with full adders before the add
  function automatic token_split_t token_add3(input token_t a, input token_t b, input token_t c,
                                              input logic carry);
    return token_add(a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1, carry);
  endfunction

  // Carry out of a split time sum
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic time_carry(input time_split_t sum);
    return sum.low_carry ? sum.high_plus[TIME_HIGH_W] : sum.high[TIME_HIGH_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A value that needs no add, in the split form
  function automatic token_split_t token_split(input token_t value);
    token_split_t sum;
    sum.low = value[TOKEN_LOW_W-1:0];
    sum.low_carry = 1'b0;
    sum.high = {1'b0, value[TOKEN_W-1-:TOKEN_HIGH_W]};
    sum.high_plus = '0;
    return sum;
  endfunction

  // Mask of the bits below a right shift
  function automatic logic [DUE_PRODUCT_W-1:0] below_mask(input logic [SHIFT_W-1:0] shift);
    return ~({DUE_PRODUCT_W{1'b1}} << shift);
  endfunction

endpackage
