// Top-level reference functions

  // Release mode of a ticket against the latest boundary
  function automatic bit top_ticket_in_new_mode(input logic [11:0] ticket, input logic [11:0] boundary);
    logic [11:0] distance;
    distance = ticket - boundary;
    return distance < 12'd2048;
  endfunction

  function automatic bit top_ticket_ordered(input logic [11:0] ticket, input logic [11:0] boundary,
                                            input bit mode_unordered, input bit old_unordered);
    if (top_ticket_in_new_mode(ticket, boundary)) return !mode_unordered;
    return !old_unordered;
  endfunction

  // Outstanding tickets of a flow, from now-serving up to the next ticket
  function automatic bit top_ticket_outstanding(input logic [11:0] ticket, input logic [11:0] serving,
                                                input logic [11:0] next_ticket);
    logic [11:0] offset;
    logic [11:0] span;
    offset = ticket - serving;
    span = next_ticket - serving;
    return offset < span;
  endfunction

  // A completion ahead of the issued tickets is out of window while the span stays short
  function automatic bit top_ticket_out_of_window(input logic [11:0] ticket, input logic [11:0] serving,
                                                  input logic [11:0] next_ticket);
    logic [11:0] behind;
    behind = serving - ticket;
    if (top_ticket_outstanding(ticket, serving, next_ticket)) return 1'b0;
    return !((behind >= 12'd1) && (behind <= 12'd2048));
  endfunction

  // Credit arithmetic of one port
  function automatic int unsigned top_credit_outstanding(input logic [15:0] sent, input logic [15:0] consumed);
    logic [15:0] outstanding;
    outstanding = sent - consumed;
    return outstanding;
  endfunction

  function automatic bit top_credit_overrun(input logic [15:0] received, input logic [15:0] returned,
                                            input int unsigned limit);
    return top_credit_outstanding(received, returned) > limit;
  endfunction

  // Admission decision, -1 for accept or the drop reason
  function automatic int top_admit(input int unsigned len, input bit queue_enabled, input int unsigned free_count,
                                   input int unsigned queue_len, input int unsigned queue_max,
                                   input int unsigned group_occupancy, input int unsigned group_max,
                                   input int unsigned reserved, input int unsigned shared_occupancy,
                                   input int unsigned shared_max);
    if (len < stm_pkg::LEN_MIN || len > stm_pkg::LEN_MAX || !queue_enabled) return int'(stm_pkg::DROP_ERROR);
    if (free_count == 0) return int'(stm_pkg::DROP_POOL);
    if (queue_len >= queue_max) return int'(stm_pkg::DROP_QUEUE);
    if (group_occupancy >= group_max) return int'(stm_pkg::DROP_GROUP);
    if (queue_len >= reserved && shared_occupancy >= shared_max) return int'(stm_pkg::DROP_SHARED);
    return -1;
  endfunction

  // Length of a queue above its reserved share
  function automatic int unsigned top_above_reserve(input int unsigned len, input int unsigned reserved);
    return (len > reserved) ? len - reserved : 0;
  endfunction

  // Long-run DWRR byte share of one queue among queues of one class
  function automatic real top_dwrr_share(input int unsigned quantum, input int unsigned quantum_sum);
    return real'(quantum) / real'(quantum_sum);
  endfunction

  // Register map: 0 unmapped, 1 read-only, 2 read-write, 3 write-one-to-clear, 4 write-only
  localparam int TOP_REG_UNMAPPED = 0;
  localparam int TOP_REG_RO = 1;
  localparam int TOP_REG_RW = 2;
  localparam int TOP_REG_W1C = 3;
  localparam int TOP_REG_WO = 4;

  function automatic int top_reg_kind(input logic [15:0] address);
    logic [15:0] word;
    word = {address[15:2], 2'b00};
    case (word)
      16'h0000, 16'h0008, 16'h0054: return TOP_REG_RO;
      16'h0004, 16'h0014, 16'h0020, 16'h0024, 16'h0028, 16'h002C: return TOP_REG_RW;
      16'h0040, 16'h0044, 16'h0048, 16'h004C: return TOP_REG_RW;
      16'h0010: return TOP_REG_W1C;
      16'h0050: return TOP_REG_WO;
      default: begin
        if (word >= 16'h0100 && word <= 16'h011C) return TOP_REG_RO;
        if (word >= 16'h0140 && word <= 16'h016C) return TOP_REG_RO;
        if (word == 16'h0180 || word == 16'h0184) return TOP_REG_RO;
        return TOP_REG_UNMAPPED;
      end
    endcase
  endfunction

  // Reset value of a mapped register
  function automatic logic [31:0] top_reg_reset(input logic [15:0] address, input int unsigned descriptors);
    logic [15:0] word;
    word = {address[15:2], 2'b00};
    case (word)
      16'h0000: return 32'h53544D31;
      16'h0020: return 32'h00004000;
      16'h0024: return 32'h00000400;
      16'h0028: return 32'h00010000;
      16'h002C: return 32'h00010000;
      16'h0164: return 32'(descriptors);
      default: return 32'h0;
    endcase
  endfunction

  // Bits that hold state in a read-write register
  function automatic logic [31:0] top_reg_rw_mask(input logic [15:0] address);
    logic [15:0] word;
    word = {address[15:2], 2'b00};
    case (word)
      16'h0004: return 32'h0;
      16'h0014: return 32'h0000003F;
      16'h002C: return 32'h0001FFFF;
      16'h0040: return 32'h000000FF;
      16'h0044: return 32'h0000FFFF;
      default: return 32'hFFFFFFFF;
    endcase
  endfunction

  // Table words
  function automatic logic [63:0] top_pack_queue(input bit enable, input int unsigned group, input int unsigned maximum,
                                                 input int unsigned reserved);
    logic [63:0] word;
    word = '0;
    word[0] = enable;
    word[15:8] = group[7:0];
    word[32:16] = maximum[16:0];
    word[56:40] = reserved[16:0];
    return word;
  endfunction

  function automatic logic [63:0] top_pack_queue_sched(input int unsigned priority_level, input int unsigned quantum);
    logic [63:0] word;
    word = '0;
    word[2:0] = priority_level[2:0];
    word[35:16] = quantum[19:0];
    return word;
  endfunction

  function automatic logic [63:0] top_pack_group_sched(input int unsigned mode, input int unsigned port);
    logic [63:0] word;
    word = '0;
    word[1:0] = mode[1:0];
    word[11:8] = port[3:0];
    return word;
  endfunction
