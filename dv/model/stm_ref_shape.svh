  // Token-bucket model

  // Tokens and rates are in units of 2^-26 bytes and 2^-26 bytes per cycle
  localparam int SHAPE_FRAC = RATE_FRAC;
  localparam longint SHAPE_ONE = longint'(1) << SHAPE_FRAC;
  localparam longint SHAPE_FRAME = longint'(LEN_MAX) * SHAPE_ONE;
  localparam longint SHAPE_ALLOWANCE_CYCLES = 8192;

  // Debt below this is cut off when the tokens are stored
  localparam longint SHAPE_FLOOR = -(longint'(1) << (SHAPE_FRAC + 25));

  function automatic longint shape_bytes(input longint bytes);
    return bytes * SHAPE_ONE;
  endfunction

  // Rate in bytes per cycle as written to a shaping table
  function automatic longint shape_rate_of(input real gbps, input real clock_mhz = 450.0);
    return longint'(gbps * 1.0e9 / 8.0 / (clock_mhz * 1.0e6) * real'(SHAPE_ONE));
  endfunction

  // A table write is refused for a non-zero rate under 1 Mb/s or with a burst under one frame
  function automatic bit shape_write_ok(input longint rate, input longint burst);
    return rate == 0 || (rate >= longint'(RATE_MIN) && burst >= LEN_MAX);
  endfunction

  // Debt allowance: one maximum frame or 8,192 cycles of the peak rate
  function automatic longint shape_allowance(input longint rate);
    longint earned = rate * SHAPE_ALLOWANCE_CYCLES;
    return (earned > SHAPE_FRAME) ? earned : SHAPE_FRAME;
  endfunction

  // Tokens after the given cycles of refill, never above the burst
  function automatic longint shape_refill(input longint tokens, input longint rate,
                                          input longint burst, input longint cycles);
    longint full = shape_bytes(burst);
    longint headroom = full - tokens;
    if (headroom <= 0) return full;
    if (rate == 0) return tokens;
    if (cycles >= (headroom + rate - 1) / rate) return full;
    return tokens + rate * cycles;
  endfunction

  function automatic longint shape_charge(input longint tokens, input longint bytes);
    return tokens - shape_bytes(bytes);
  endfunction

  function automatic longint shape_store(input longint tokens);
    return (tokens < SHAPE_FLOOR) ? SHAPE_FLOOR : tokens;
  endfunction

  // Whole maximum frames that the peak bucket and its allowance hold, up to BUDGET_MAX
  function automatic int shape_budget(input longint peak_tokens, input longint peak_rate);
    longint level;
    longint frames;
    if (peak_rate == 0) return BUDGET_MAX;
    level = peak_tokens + shape_allowance(peak_rate);
    if (level < 0) return 0;
    frames = level / SHAPE_FRAME;
    return (frames > BUDGET_MAX) ? BUDGET_MAX : int'(frames);
  endfunction

  function automatic bit shape_green(input longint committed_tokens, input longint committed_rate);
    return committed_rate != 0 && committed_tokens >= 0;
  endfunction

  // Earliest time at which the budget is one or more
  function automatic longint shape_due(input longint now, input longint peak_tokens,
                                       input longint peak_rate);
    longint deficit = SHAPE_FRAME - shape_allowance(peak_rate) - peak_tokens;
    if (deficit <= 0 || peak_rate == 0) return now;
    return now + (deficit + peak_rate - 1) / peak_rate;
  endfunction

  // Tokens of a bucket that is on when its rate or burst is rewritten
  function automatic longint shape_clamp(input longint tokens, input longint rate,
                                         input longint burst);
    longint low = -shape_allowance(rate);
    longint high = shape_bytes(burst);
    if (tokens > high) return high;
    if (tokens < low) return low;
    return tokens;
  endfunction

  // Tokens of the written bucket: full when turned on, none when off, else clamped
  function automatic longint shape_rewrite(input longint tokens, input longint old_rate,
                                           input longint rate, input longint burst);
    if (rate == 0) return 0;
    if (old_rate == 0) return shape_bytes(burst);
    return shape_clamp(tokens, rate, burst);
  endfunction
