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

  // Sums split in three parts. The middle and high parts are added for both values of the
  // carry into them, and the next stage chooses them by the carry of the part below.
  localparam int TIME_LOW_W = TIME_W / 3;
  localparam int TIME_MID_W = TIME_W / 3;
  localparam int TIME_HIGH_W = TIME_W - TIME_LOW_W - TIME_MID_W;
  localparam int TOKEN_LOW_W = (TOKEN_W + 2) / 3;
  localparam int TOKEN_MID_W = (TOKEN_W + 2) / 3;
  localparam int TOKEN_HIGH_W = TOKEN_W - TOKEN_LOW_W - TOKEN_MID_W;

  typedef struct packed {
    logic [TIME_LOW_W-1:0] low;
    logic                  low_carry;
    logic [TIME_MID_W:0]   mid;
    logic [TIME_MID_W:0]   mid_plus;
    logic [TIME_HIGH_W:0]  high;
    logic [TIME_HIGH_W:0]  high_plus;
  } time_split_t;

  typedef struct packed {
    logic [TOKEN_LOW_W-1:0] low;
    logic                   low_carry;
    logic [TOKEN_MID_W:0]   mid;
    logic [TOKEN_MID_W:0]   mid_plus;
    logic [TOKEN_HIGH_W:0]  high;
    logic [TOKEN_HIGH_W:0]  high_plus;
  } token_split_t;

  // Sum of the middle part with its carry out, for either carry in
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TIME_MID_W:0] time_mid(input time_split_t sum);
    return sum.low_carry ? sum.mid_plus : sum.mid;
  endfunction

  function automatic logic [TIME_HIGH_W:0] time_high(input time_split_t sum);
    logic [TIME_MID_W:0] mid;
    mid = time_mid(sum);
    return mid[TIME_MID_W] ? sum.high_plus : sum.high;
  endfunction

  function automatic logic [TIME_W-1:0] time_join(input time_split_t sum);
    logic [TIME_MID_W:0] mid;
    logic [TIME_HIGH_W:0] high;
    mid  = time_mid(sum);
    high = time_high(sum);
    return {high[TIME_HIGH_W-1:0], mid[TIME_MID_W-1:0], sum.low};
  endfunction

  function automatic logic [TOKEN_MID_W:0] token_mid(input token_split_t sum);
    return sum.low_carry ? sum.mid_plus : sum.mid;
  endfunction

  function automatic token_t token_join(input token_split_t sum);
    logic [TOKEN_MID_W:0] mid;
    logic [TOKEN_HIGH_W:0] high;
    mid  = token_mid(sum);
    high = mid[TOKEN_MID_W] ? sum.high_plus : sum.high;
    return {high[TOKEN_HIGH_W-1:0], mid[TOKEN_MID_W-1:0], sum.low};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Add in three parts, with the carry in folded in as a low bit of both operands
  function automatic time_split_t time_add(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b,
                                           input logic carry);
    time_split_t sum;
    logic [TIME_LOW_W+1:0] low;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TIME_MID_W+1:0] mid_plus;
    logic [TIME_HIGH_W+1:0] high_plus;
    /* verilator lint_on UNUSEDSIGNAL */
    low = (TIME_LOW_W + 2)'({a[TIME_LOW_W-1:0], carry}) +
        (TIME_LOW_W + 2)'({b[TIME_LOW_W-1:0], carry});
    mid_plus = (TIME_MID_W + 2)'({a[TIME_LOW_W+:TIME_MID_W], 1'b1}) +
        (TIME_MID_W + 2)'({b[TIME_LOW_W+:TIME_MID_W], 1'b1});
    high_plus = (TIME_HIGH_W + 2)'({a[TIME_W-1-:TIME_HIGH_W], 1'b1}) +
        (TIME_HIGH_W + 2)'({b[TIME_W-1-:TIME_HIGH_W], 1'b1});
    sum.low = low[TIME_LOW_W:1];
    sum.low_carry = low[TIME_LOW_W+1];
    sum.mid = (TIME_MID_W + 1)'(a[TIME_LOW_W+:TIME_MID_W]) +
        (TIME_MID_W + 1)'(b[TIME_LOW_W+:TIME_MID_W]);
    sum.mid_plus = mid_plus[TIME_MID_W+1:1];
    sum.high = (TIME_HIGH_W + 1)'(a[TIME_W-1-:TIME_HIGH_W]) +
        (TIME_HIGH_W + 1)'(b[TIME_W-1-:TIME_HIGH_W]);
    sum.high_plus = high_plus[TIME_HIGH_W+1:1];
    return sum;
  endfunction

  function automatic token_split_t token_add(input token_t a, input token_t b, input logic carry);
    token_split_t sum;
    logic [TOKEN_LOW_W+1:0] low;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [TOKEN_MID_W+1:0] mid_plus;
    logic [TOKEN_HIGH_W+1:0] high_plus;
    /* verilator lint_on UNUSEDSIGNAL */
    low = (TOKEN_LOW_W + 2)'({a[TOKEN_LOW_W-1:0], carry}) +
        (TOKEN_LOW_W + 2)'({b[TOKEN_LOW_W-1:0], carry});
    mid_plus = (TOKEN_MID_W + 2)'({a[TOKEN_LOW_W+:TOKEN_MID_W], 1'b1}) +
        (TOKEN_MID_W + 2)'({b[TOKEN_LOW_W+:TOKEN_MID_W], 1'b1});
    high_plus = (TOKEN_HIGH_W + 2)'({a[TOKEN_W-1-:TOKEN_HIGH_W], 1'b1}) +
        (TOKEN_HIGH_W + 2)'({b[TOKEN_W-1-:TOKEN_HIGH_W], 1'b1});
    sum.low = low[TOKEN_LOW_W:1];
    sum.low_carry = low[TOKEN_LOW_W+1];
    sum.mid = (TOKEN_MID_W + 1)'(a[TOKEN_LOW_W+:TOKEN_MID_W]) +
        (TOKEN_MID_W + 1)'(b[TOKEN_LOW_W+:TOKEN_MID_W]);
    sum.mid_plus = mid_plus[TOKEN_MID_W+1:1];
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
    logic [TIME_HIGH_W:0] high;
    high = time_high(sum);
    return high[TIME_HIGH_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A value that needs no add, in the split form
  function automatic token_split_t token_split(input token_t value);
    token_split_t sum;
    sum.low = value[TOKEN_LOW_W-1:0];
    sum.low_carry = 1'b0;
    sum.mid = {1'b0, value[TOKEN_LOW_W+:TOKEN_MID_W]};
    sum.mid_plus = '0;
    sum.high = {1'b0, value[TOKEN_W-1-:TOKEN_HIGH_W]};
    sum.high_plus = '0;
    return sum;
  endfunction

  // Due debt of a bucket at 14 fraction bits: the frame less the allowance and the tokens,
  // plus the pending bytes and one step, all exact there. The allowance's rate term and both
  // negations are folded into four terms, which full adders reduce to two before the add.
  function automatic token_split_t debt_add(input logic [RATE_W-1:0] rate, input token_t tokens,
                                            input logic [PEND_W-1:0] pend);
    token_t start;
    token_t rate_term;
    token_t token_term;
    token_t pend_term;
    token_t sum;
    token_t carry;
    if (rate > ALLOWANCE_RATE) begin
      start = token_t'(LEN_MAX) * token_t'(1 << DEBT_FRAC) + token_t'(2);
      rate_term = ~(token_t'({1'b0, rate, 1'b0}));
    end else begin
      start = token_t'(1);
      rate_term = '0;
    end
    token_term = ~(tokens >>> DEBT_DROP);
    pend_term = token_t'({1'b0, pend}) <<< DEBT_FRAC;
    sum = start ^ rate_term ^ token_term;
    carry = ((start & rate_term) | (start & token_term) | (rate_term & token_term)) << 1;
    return token_add(sum ^ carry ^ pend_term,
                     ((sum & carry) | (sum & pend_term) | (carry & pend_term)) << 1, 1'b1);
  endfunction

  // Clip a joined debt to the multiplier's operand
  function automatic logic [DEBT_W-1:0] debt_clip(input token_t value);
    if (value < 0) return '0;
    if (value[TOKEN_W-2:DEBT_W] != '0) return '1;
    return value[DEBT_W-1:0];
  endfunction

  // Mask of the bits below a right shift
  function automatic logic [DUE_PRODUCT_W-1:0] below_mask(input logic [SHIFT_W-1:0] shift);
    return ~({DUE_PRODUCT_W{1'b1}} << shift);
  endfunction

endpackage
