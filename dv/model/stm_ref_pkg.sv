// Stettler-TM reference model

package stm_ref_pkg;
  import stm_pkg::*;

  localparam int TICKET_SPACE = 1 << TICKET_W;
  localparam int TICKET_HALF = TICKET_SPACE / 2;
  localparam int CREDIT_SPACE = 1 << CREDIT_W;
  localparam int QUANTUM_MIN = 9216;

  // Completion outcomes
  typedef enum int {
    CPL_ACCEPT,
    CPL_DUPLICATE,
    CPL_LATE,
    CPL_OUT_OF_WINDOW,
    CPL_UNORDERED
  } ref_cpl_e;

  // Admission outcome: a drop reason or accepted
  typedef struct packed {
    logic      accept;
    stm_drop_e reason;
  } ref_admit_t;

  // Register access kinds
  typedef enum int {
    REG_UNMAPPED,
    REG_RO,
    REG_RW,
    REG_W1C,
    REG_WO,
    REG_CMD
  } ref_reg_kind_e;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_CTRL = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_TIMEOUT = 16'h0020;
  localparam logic [15:0] REG_RESYNC_INTERVAL = 16'h0024;
  localparam logic [15:0] REG_WATCHDOG_INTERVAL = 16'h0028;
  localparam logic [15:0] REG_SHARED_MAX = 16'h002C;
  localparam logic [15:0] REG_ENGINE_LIFETIME = 16'h0030;
  localparam logic [15:0] REG_TIMEOUT_LOG = 16'h0060;
  localparam logic [15:0] REG_TIMEOUT_LOG_LOST = 16'h0064;
  localparam logic [15:0] REG_LATE_LOG = 16'h0068;
  localparam logic [15:0] REG_LATE_LOG_LOST = 16'h006C;
  localparam logic [15:0] REG_FLUSH = 16'h0080;
  localparam logic [15:0] REG_FLUSH_COUNT = 16'h0084;
  localparam logic [15:0] REG_QUARANTINE_LOG = 16'h0088;
  localparam logic [15:0] REG_AUDIT_STATUS = 16'h008C;
  localparam logic [15:0] REG_STUCK_LOG = 16'h0090;
  localparam logic [15:0] REG_ECC_ADDR_DESC = 16'h00A0;
  localparam logic [15:0] REG_ECC_ADDR_LINK0 = 16'h00A4;
  localparam logic [15:0] REG_ECC_ADDR_LINK1 = 16'h00A8;
  localparam logic [15:0] REG_ECC_ADDR_ROB = 16'h00AC;
  localparam logic [15:0] REG_TBL_ID = 16'h0040;
  localparam logic [15:0] REG_TBL_INDEX = 16'h0044;
  localparam logic [15:0] REG_TBL_DATA0 = 16'h0048;
  localparam logic [15:0] REG_TBL_DATA1 = 16'h004C;
  localparam logic [15:0] REG_TBL_CMD = 16'h0050;
  localparam logic [15:0] REG_TBL_STATUS = 16'h0054;
  localparam logic [15:0] REG_CNT_TICKETS = 16'h0100;
  localparam logic [15:0] REG_CNT_COMPLETIONS = 16'h0104;
  localparam logic [15:0] REG_CNT_DUPLICATES = 16'h0108;
  localparam logic [15:0] REG_CNT_LATE = 16'h010C;
  localparam logic [15:0] REG_CNT_OUT_OF_WINDOW = 16'h0110;
  localparam logic [15:0] REG_CNT_SKIPS = 16'h0114;
  localparam logic [15:0] REG_CNT_RELEASED = 16'h0118;
  localparam logic [15:0] REG_CNT_UNORDERED = 16'h011C;
  localparam logic [15:0] REG_CNT_TIMEOUTS = 16'h0120;
  localparam logic [15:0] REG_CNT_ACCEPTED = 16'h0140;
  localparam logic [15:0] REG_CNT_DEQUEUED = 16'h0144;
  localparam logic [15:0] REG_CNT_DROP_QUEUE = 16'h0148;
  localparam logic [15:0] REG_CNT_DROP_GROUP = 16'h014C;
  localparam logic [15:0] REG_CNT_DROP_SHARED = 16'h0150;
  localparam logic [15:0] REG_CNT_DROP_POOL = 16'h0154;
  localparam logic [15:0] REG_CNT_DROP_ERROR = 16'h0158;
  localparam logic [15:0] REG_CNT_DROP_FLUSH = 16'h015C;
  localparam logic [15:0] REG_CNT_DROP_QUARANTINE = 16'h0160;
  localparam logic [15:0] REG_FREE_COUNT = 16'h0164;
  localparam logic [15:0] REG_CNT_ECC_SINGLE = 16'h0168;
  localparam logic [15:0] REG_CNT_ECC_DOUBLE = 16'h016C;
  localparam logic [15:0] REG_CNT_ECC_DROPPED = 16'h0170;
  localparam logic [15:0] REG_CNT_FLUSHED = 16'h0174;
  localparam logic [15:0] REG_CNT_SCRUB_FIXED = 16'h0178;
  localparam logic [15:0] REG_CNT_SENT = 16'h0180;
  localparam logic [15:0] REG_CNT_RESYNCS = 16'h0184;
  localparam logic [15:0] REG_CNT_ECC_DESC_SINGLE = 16'h01A0;
  localparam logic [15:0] REG_CNT_ECC_DESC_DOUBLE = 16'h01A4;
  localparam logic [15:0] REG_CNT_ECC_LINK_SINGLE = 16'h01A8;
  localparam logic [15:0] REG_CNT_ECC_LINK_DOUBLE = 16'h01AC;
  localparam logic [15:0] REG_CNT_ECC_ROB_SINGLE = 16'h01B0;
  localparam logic [15:0] REG_CNT_ECC_ROB_DOUBLE = 16'h01B4;
  localparam int REG_COUNT = 61;

  localparam logic [31:0] ID_VALUE = 32'h53544D31;
  localparam int IRQ_BITS = 11;

  // Interrupt bits
  localparam int IRQ_INIT_DONE = 0;
  localparam int IRQ_REJECT = 1;
  localparam int IRQ_DROP = 2;
  localparam int IRQ_RESYNC = 3;
  localparam int IRQ_ECC_SINGLE = 4;
  localparam int IRQ_ECC_DOUBLE = 5;
  localparam int IRQ_TIMEOUT = 6;
  localparam int IRQ_QUARANTINE = 7;
  localparam int IRQ_AUDIT = 8;
  localparam int IRQ_STUCK = 9;
  localparam int IRQ_FLUSH_DONE = 10;

  // ---------------------------------------------------------------------------
  // Ticket arithmetic

  function automatic logic [TICKET_W-1:0] ticket_add(input logic [TICKET_W-1:0] ticket,
                                                     input int step);
    return TICKET_W'(int'(ticket) + step);
  endfunction

  // Distance from a to b, modulo the ticket space
  function automatic int ticket_distance(input logic [TICKET_W-1:0] from_ticket,
                                         input logic [TICKET_W-1:0] to_ticket);
    return int'(TICKET_W'(to_ticket - from_ticket));
  endfunction

  function automatic stm_mode_e ticket_mode(input logic [TICKET_W-1:0] ticket,
                                            input logic [TICKET_W-1:0] boundary,
                                            input stm_mode_e new_mode, input stm_mode_e old_mode);
    return (ticket_distance(boundary, ticket) < TICKET_HALF) ? new_mode : old_mode;
  endfunction

  function automatic ref_cpl_e classify(input logic [TICKET_W-1:0] serving,
                                        input logic [TICKET_W-1:0] next_ticket,
                                        input logic [TICKET_W-1:0] ticket, input bit completed);
    int behind;
    if (ticket_distance(serving, ticket) < ticket_distance(serving, next_ticket)) begin
      return completed ? CPL_DUPLICATE : CPL_ACCEPT;
    end
    behind = ticket_distance(ticket, serving);
    if (behind >= 1 && behind <= TICKET_HALF) return CPL_LATE;
    return CPL_OUT_OF_WINDOW;
  endfunction

  // Cycles after issue within which an incomplete ticket expires
  function automatic void timeout_window(input logic [31:0] timeout, output longint earliest,
                                         output longint latest);
    longint tick = (timeout / 16 == 0) ? 1 : longint'(timeout / 16);
    earliest = 16 * tick;
    latest = 17 * tick;
  endfunction

  // ---------------------------------------------------------------------------
  // Ordered release

  class ref_flow;
    logic [TICKET_W-1:0] next_ticket = '0;
    logic [TICKET_W-1:0] serving = '0;
    logic [TICKET_W-1:0] boundary = '0;
    stm_mode_e mode = MODE_ORDERED;
    stm_mode_e old_mode = MODE_ORDERED;
    bit held[int];
    bit held_skip[int];
    stm_desc_t held_desc[int];

    // Set by the timeout model while the flow has timed-out tickets remembered
    bit remembered = 1'b0;

    function automatic stm_mode_e mode_of(input logic [TICKET_W-1:0] ticket);
      return ticket_mode(ticket, boundary, mode, old_mode);
    endfunction

    // Ordered tickets before the boundary still unreleased. A soft reset moves
    // now-serving to the next ticket, past the boundary, and leaves none.
    function automatic bit stuck_before_boundary();
      return (mode == MODE_UNORDERED) && (old_mode == MODE_ORDERED) && (serving != boundary) &&
          ticket_distance(serving, boundary) <= ticket_distance(serving, next_ticket);
    endfunction

    function automatic bit boundary_in_force();
      return old_mode != mode;
    endfunction

    // A mode change is refused: the FLOW table's pending field
    function automatic bit pending();
      return boundary_in_force() || remembered;
    endfunction

    function automatic int outstanding();
      if (mode == MODE_ORDERED) return ticket_distance(serving, next_ticket);
      if (stuck_before_boundary()) return ticket_distance(serving, boundary);
      return 0;
    endfunction

    function automatic bit is_completed(input logic [TICKET_W-1:0] ticket);
      return held.exists(int'(ticket));
    endfunction
  endclass

  class ref_order;
    int flows;
    int rob_entries;
    ref_flow flow_state[int];
    stm_order_cnt_t cnt;
    int rejects;
    int ordered_outstanding;
    bit unordered_seen[int];

    function new(input int flows = FLOWS_MAX, input int rob_entries = ROB_MAX);
      this.flows = flows;
      this.rob_entries = rob_entries;
      cnt = '0;
      rejects = 0;
      ordered_outstanding = 0;
    endfunction

    function automatic ref_flow get(input int flow);
      if (!flow_state.exists(flow)) flow_state[flow] = new();
      return flow_state[flow];
    endfunction

    // The flow's next ticket is half the ticket space past a boundary that old ordered
    // tickets keep open, so its issue waits until they are released
    function automatic bit issue_waits(input int flow);
      ref_flow state = get(flow);
      return state.boundary_in_force() && state.stuck_before_boundary() &&
          ticket_distance(state.boundary, state.next_ticket) >= TICKET_HALF;
    endfunction

    // Issue one ticket, returned with the mode it belongs to
    function automatic logic [TICKET_W-1:0] issue(input int flow, output stm_mode_e mode);
      ref_flow state = get(flow);
      logic [TICKET_W-1:0] ticket = state.next_ticket;

      // Retire the boundary once the window has passed with nothing older held
      if (state.boundary_in_force() && ticket_distance(state.boundary, ticket) >= TICKET_HALF &&
          !state.stuck_before_boundary()) begin
        state.old_mode = state.mode;
      end
      mode = state.mode_of(ticket);
      state.next_ticket = ticket_add(ticket, 1);
      cnt.tickets++;
      if (mode == MODE_ORDERED) ordered_outstanding++;
      return ticket;
    endfunction

    // Classify a completion and record it
    function automatic ref_cpl_e complete(input int flow, input logic [TICKET_W-1:0] ticket,
                                          input bit skip, input stm_desc_t desc);
      ref_flow state = get(flow);
      ref_cpl_e outcome;
      if (state.mode_of(ticket) == MODE_UNORDERED) begin
        if (skip) cnt.skips++;
        else cnt.unordered++;
        return CPL_UNORDERED;
      end
      outcome = classify(state.serving, ordered_limit(state), ticket, state.is_completed(ticket));
      case (outcome)
        CPL_ACCEPT: begin
          cnt.completions++;
          state.held[int'(ticket)] = 1'b1;
          state.held_skip[int'(ticket)] = skip;
          state.held_desc[int'(ticket)] = desc;
        end
        CPL_DUPLICATE: cnt.duplicates++;
        CPL_LATE: cnt.late++;
        default: cnt.out_of_window++;
      endcase
      if (outcome != CPL_ACCEPT) rejects++;
      return outcome;
    endfunction

    // End of the ordered tickets: the boundary once the flow went unordered
    function automatic logic [TICKET_W-1:0] ordered_limit(input ref_flow state);
      if (state.mode == MODE_ORDERED) return state.next_ticket;
      if (state.old_mode == MODE_ORDERED) return state.boundary;
      return state.serving;
    endfunction

    // Take the next releasable descriptor of a flow, dropping skips on the way
    function automatic bit release_next(input int flow, output logic [TICKET_W-1:0] ticket,
                                        output stm_desc_t desc);
      ref_flow state = get(flow);
      while (state.serving != ordered_limit(state) && state.is_completed(state.serving)) begin
        int key = int'(state.serving);
        bit skip = state.held_skip[key];
        ticket = state.serving;
        desc = state.held_desc[key];
        state.held.delete(key);
        state.held_skip.delete(key);
        state.held_desc.delete(key);
        state.serving = ticket_add(state.serving, 1);
        ordered_outstanding--;
        if (skip) begin
          cnt.skips++;
        end else begin
          cnt.released++;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Drop the completed skips at the head of one flow; 1 when a descriptor is then releasable
    function automatic bit settle_flow(input int flow);
      ref_flow state = get(flow);
      while (state.serving != ordered_limit(state) && state.is_completed(state.serving) &&
             state.held_skip[int'(state.serving)]) begin
        state.held.delete(int'(state.serving));
        state.held_skip.delete(int'(state.serving));
        state.held_desc.delete(int'(state.serving));
        state.serving = ticket_add(state.serving, 1);
        ordered_outstanding--;
        cnt.skips++;
      end
      return state.serving != ordered_limit(state) && state.is_completed(state.serving);
    endfunction

    // Drop the completed skips at the head of every flow
    function automatic int settle();
      int left = 0;
      foreach (flow_state[flow]) begin
        if (settle_flow(flow)) left++;
      end
      return left;
    endfunction

    // Skip the flow's incomplete now-serving ticket on its timeout
    function automatic bit time_out(input int flow);
      ref_flow state = get(flow);
      if (state.serving == ordered_limit(state) || state.is_completed(state.serving)) return 1'b0;
      state.serving = ticket_add(state.serving, 1);
      ordered_outstanding--;
      cnt.timeouts++;
      return 1'b1;
    endfunction

    // Apply a FLOW table mode write; returns 0 when refused
    function automatic bit write_mode(input int flow, input stm_mode_e mode);
      ref_flow state = get(flow);
      if (mode == state.mode) return 1'b1;
      if (state.pending()) return 1'b0;
      if (state.mode == MODE_ORDERED) begin
        state.old_mode = MODE_ORDERED;
      end else begin
        state.old_mode = MODE_UNORDERED;
        state.serving = state.next_ticket;
      end
      state.boundary = state.next_ticket;
      state.mode = mode;
      return 1'b1;
    endfunction

    function automatic logic [63:0] flow_word(input int flow);
      ref_flow state = get(flow);
      return pack_flow(state.mode, state.pending(), state.next_ticket, state.serving,
                       state.boundary);
    endfunction

    function automatic int total_outstanding();
      return ordered_outstanding;
    endfunction

    // Soft reset: completed tickets are discarded and every flow serves from
    // its next ticket, so completions of earlier tickets are late. Counters stay.
    function automatic void soft_reset();
      foreach (flow_state[flow]) begin
        ref_flow state = flow_state[flow];
        state.held.delete();
        state.held_skip.delete();
        state.held_desc.delete();
        state.serving = state.next_ticket;
        state.boundary = state.next_ticket;
        state.old_mode = state.mode;
        state.remembered = 1'b0;
      end
      ordered_outstanding = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Table field packing

  function automatic logic [63:0] pack_flow(input stm_mode_e mode, input bit pending,
                                            input logic [TICKET_W-1:0] next_ticket,
                                            input logic [TICKET_W-1:0] serving,
                                            input logic [TICKET_W-1:0] boundary);
    logic [63:0] word = '0;
    word[0] = mode;
    word[1] = pending;
    word[27:16] = next_ticket;
    word[43:32] = serving;
    word[59:48] = boundary;
    return word;
  endfunction

  function automatic logic [63:0] pack_queue(input bit enable, input logic [GROUP_W-1:0] group,
                                             input logic [COUNT_W-1:0] maximum,
                                             input logic [COUNT_W-1:0] reserved);
    logic [63:0] word = '0;
    word[0] = enable;
    word[15:8] = group;
    word[32:16] = maximum;
    word[56:40] = reserved;
    return word;
  endfunction

  function automatic logic [63:0] pack_queue_stat(input logic [COUNT_W-1:0] length);
    return 64'(length);
  endfunction

  function automatic logic [63:0] pack_queue_drop(input logic [31:0] drops);
    return 64'(drops);
  endfunction

  function automatic logic [63:0] pack_group_adm(input logic [COUNT_W-1:0] maximum,
                                                 input logic [COUNT_W-1:0] occupancy);
    logic [63:0] word = '0;
    word[16:0] = maximum;
    word[48:32] = occupancy;
    return word;
  endfunction

  function automatic logic [63:0] pack_queue_sched(input logic [PRIO_W-1:0] priority_level,
                                                   input logic [QUANTUM_W-1:0] quantum);
    logic [63:0] word = '0;
    word[2:0] = priority_level;
    word[35:16] = quantum;
    return word;
  endfunction

  function automatic logic [63:0] pack_group_sched(
      input logic [1:0] mode, input logic [PORT_W-1:0] port,
      input logic [PRIO_W-1:0] priority_level = '0,
      input logic [QUANTUM_W-1:0] quantum = QUANTUM_W'(QUANTUM_MIN));
    logic [63:0] word = '0;
    word[1:0] = mode;
    word[11:8] = port;
    word[18:16] = priority_level;
    word[51:32] = quantum;
    return word;
  endfunction

  function automatic logic [63:0] pack_port_sched(input logic [1:0] mode);
    return 64'(mode);
  endfunction

  function automatic logic [63:0] pack_port(input logic [CREDIT_W-1:0] limit,
                                            input logic [CREDIT_W-1:0] sent,
                                            input logic [CREDIT_W-1:0] consumed);
    logic [63:0] word = '0;
    word[15:0] = limit;
    word[31:16] = sent;
    word[47:32] = consumed;
    return word;
  endfunction

  function automatic logic [63:0] pack_calendar(input logic [PORT_W-1:0] port);
    return 64'(port);
  endfunction

  // Bits a write may set, per table; the rest read 0 or are read only
  function automatic logic [63:0] table_write_mask(input logic [7:0] table_id);
    case (table_id)
      TBL_FLOW: return 64'h1;
      TBL_QUEUE: return pack_queue(1'b1, '1, '1, '1);
      TBL_QUEUE_DROP: return 64'hFFFF_FFFF;
      TBL_GROUP_ADM: return 64'h1_FFFF;
      TBL_QUEUE_SCHED: return pack_queue_sched('1, '1);
      TBL_GROUP_SCHED: return pack_group_sched('1, '1, '1, '1);
      TBL_PORT_SCHED: return pack_port_sched('1);
      TBL_PORT: return 64'hFFFF;
      TBL_CALENDAR: return 64'hF;
      default: return '0;
    endcase
  endfunction

  function automatic int table_size(input logic [7:0] table_id, input int flows, input int queues,
                                    input int groups, input int ports);
    case (table_id)
      TBL_FLOW: return flows;
      TBL_QUEUE, TBL_QUEUE_STAT, TBL_QUEUE_DROP, TBL_QUEUE_SCHED: return queues;
      TBL_GROUP_ADM, TBL_GROUP_SCHED: return groups;
      TBL_PORT, TBL_PORT_SCHED: return ports;
      TBL_CALENDAR: return CALENDAR_SLOTS;
      default: return 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Admission and queues

  class ref_bufmgr;
    int queues;
    int groups;
    int descriptors;
    bit enable[];
    int group_of[];
    int queue_max[];
    int reserved[];
    int length[];
    logic [31:0] queue_drops[];
    int group_max[];
    int occupancy[];
    int shared_occupancy;
    int shared_max;
    int queued;
    stm_buf_cnt_t cnt;
    stm_desc_t fifo[][$];

    // Errors and recovery: quarantined queues and their entries, the queue
    // whose arrivals a flush drops, and what flushes freed
    bit quarantined[];
    int stranded;
    int flush_queue;
    int flushed;

    function new(input int queues = QUEUES_MAX, input int groups = GROUPS_MAX,
                 input int descriptors = DESCRIPTORS_MAX);
      this.queues = queues;
      this.groups = groups;
      this.descriptors = descriptors;
      reset();
    endfunction

    function automatic void reset();
      enable = new[queues];
      group_of = new[queues];
      queue_max = new[queues];
      reserved = new[queues];
      length = new[queues];
      queue_drops = new[queues];
      group_max = new[groups];
      occupancy = new[groups];
      fifo = new[queues];
      quarantined = new[queues];
      stranded = 0;
      flush_queue = -1;
      flushed = 0;
      foreach (enable[queue]) begin
        enable[queue] = 1'b1;
        group_of[queue] = queue / (queues / groups);
        queue_max[queue] = 65536;
        reserved[queue] = 0;
        length[queue] = 0;
        queue_drops[queue] = 0;
      end
      foreach (group_max[group]) begin
        group_max[group] = 65536;
        occupancy[group] = 0;
      end
      shared_occupancy = 0;
      shared_max = 65536;
      queued = 0;
      cnt = '0;
      cnt.free_count = COUNT_W'(descriptors);
    endfunction

    function automatic int free_count();
      return descriptors - queued;
    endfunction

    // Decide one admission in rule order
    function automatic ref_admit_t decide(input stm_desc_t desc);
      int queue = int'(desc.queue);
      ref_admit_t outcome;
      outcome.accept = 1'b0;
      outcome.reason = DROP_ERROR;
      if (queue >= queues || !len_ok(desc.len) || !enable[queue]) return outcome;
      outcome.reason = DROP_QUARANTINE;
      if (quarantined[queue]) return outcome;
      outcome.reason = DROP_FLUSH;
      if (queue == flush_queue) return outcome;
      outcome.reason = DROP_POOL;
      if (free_count() == 0) return outcome;
      outcome.reason = DROP_QUEUE;
      if (length[queue] >= queue_max[queue]) return outcome;
      outcome.reason = DROP_GROUP;
      if (occupancy[group_of[queue]] >= group_max[group_of[queue]]) return outcome;
      outcome.reason = DROP_SHARED;
      if (length[queue] >= reserved[queue] && shared_occupancy >= shared_max) return outcome;
      outcome.accept = 1'b1;
      return outcome;
    endfunction

    // Admit or drop one descriptor and update every count
    function automatic ref_admit_t admit(input stm_desc_t desc);
      int queue = int'(desc.queue);
      ref_admit_t outcome = decide(desc);
      if (outcome.accept) begin
        if (length[queue] >= reserved[queue]) shared_occupancy++;
        length[queue]++;
        occupancy[group_of[queue]]++;
        queued++;
        fifo[queue].push_back(desc);
        cnt.accepted++;
      end else begin
        cnt.drops[outcome.reason]++;
        if (queue < queues) queue_drops[queue]++;
      end
      cnt.free_count = COUNT_W'(free_count());
      return outcome;
    endfunction

    // Take the head of a queue; returns 0 when it is empty
    function automatic bit dequeue(input int queue, output stm_desc_t desc);
      if (length[queue] == 0) return 1'b0;
      desc = fifo[queue].pop_front();
      if (length[queue] > reserved[queue]) shared_occupancy--;
      length[queue]--;
      occupancy[group_of[queue]]--;
      queued--;
      cnt.dequeued++;
      cnt.free_count = COUNT_W'(free_count());
      return 1'b1;
    endfunction

    // Take one queued descriptor out without a dequeue
    function automatic void take_out(input int queue);
      if (length[queue] > reserved[queue]) shared_occupancy--;
      length[queue]--;
      occupancy[group_of[queue]]--;
      queued--;
      cnt.free_count = COUNT_W'(free_count());
    endfunction

    // A double-bit error in a descriptor word drops it instead of sending it
    function automatic bit ecc_drop(input int queue, input int unsigned pointer);
      foreach (fifo[queue][index]) begin
        if (fifo[queue][index].ptr == pointer) begin
          fifo[queue].delete(index);
          take_out(queue);
          cnt.ecc_dropped++;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // A quarantined queue keeps what it holds and drops its arrivals
    function automatic void quarantine(input int queue);
      if (!quarantined[queue]) stranded += length[queue];
      quarantined[queue] = 1'b1;
    endfunction

    // A flush frees everything the queue still holds
    function automatic int flush(input int queue);
      int count = length[queue];
      while (length[queue] != 0) begin
        void'(fifo[queue].pop_front());
        take_out(queue);
      end
      flushed += count;
      return count;
    endfunction

    // A flush that meets a failed next pointer frees every element but those
    // behind the failed one in its lane, which stay queued
    function automatic int flush_behind(input int queue, input int failed);
      stm_desc_t kept[$];
      int count = 0;
      foreach (fifo[queue][element]) begin
        if (element > failed && (element - failed) % 4 == 0) kept.push_back(fifo[queue][element]);
      end
      while (length[queue] != 0) begin
        void'(fifo[queue].pop_front());
        take_out(queue);
        count++;
      end
      foreach (kept[element]) begin
        fifo[queue].push_back(kept[element]);
        if (length[queue] >= reserved[queue]) shared_occupancy++;
        length[queue]++;
        occupancy[group_of[queue]]++;
        queued++;
        count--;
      end
      cnt.free_count = COUNT_W'(free_count());
      flushed += count;
      return count;
    endfunction

    // Soft reset: every held descriptor is discarded and every quarantine
    // ends. Settings and counters stay. Returns the descriptors discarded.
    function automatic int soft_reset();
      int discarded = queued;
      foreach (length[queue]) begin
        fifo[queue].delete();
        length[queue] = 0;
        quarantined[queue] = 1'b0;
      end
      foreach (occupancy[group]) occupancy[group] = 0;
      shared_occupancy = 0;
      queued = 0;
      stranded = 0;
      flush_queue = -1;
      cnt.free_count = COUNT_W'(free_count());
      return discarded;
    endfunction

    function automatic void recount_shared();
      shared_occupancy = 0;
      foreach (length[queue]) begin
        if (length[queue] > reserved[queue]) shared_occupancy += length[queue] - reserved[queue];
      end
    endfunction

    // Apply a table write; returns 0 when refused
    function automatic bit table_write(input logic [7:0] table_id, input int index,
                                       input logic [63:0] data);
      int new_group;
      case (table_id)
        TBL_QUEUE: begin
          if (index >= queues || int'(data[15:8]) >= groups) return 1'b0;

          // A new group takes the queue's length along
          new_group = int'(data[15:8]);
          occupancy[group_of[index]] = occupancy[group_of[index]] - length[index];
          occupancy[new_group] = occupancy[new_group] + length[index];
          enable[index] = data[0];
          group_of[index] = new_group;
          queue_max[index] = int'(data[32:16]);
          reserved[index] = int'(data[56:40]);
          recount_shared();
          return 1'b1;
        end
        TBL_QUEUE_DROP: begin
          if (index >= queues) return 1'b0;
          queue_drops[index] = data[31:0];
          return 1'b1;
        end
        TBL_GROUP_ADM: begin
          if (index >= groups) return 1'b0;
          group_max[index] = int'(data[16:0]);
          return 1'b1;
        end
        default: return 1'b0;
      endcase
    endfunction

    // Expected read data of a table entry
    function automatic logic [63:0] table_read(input logic [7:0] table_id, input int index);
      case (table_id)
        TBL_QUEUE:
        return pack_queue(enable[index], GROUP_W'(group_of[index]), COUNT_W'(queue_max[index]),
                          COUNT_W'(reserved[index]));
        TBL_QUEUE_STAT:
        return pack_queue_stat(COUNT_W'(length[index])) | (64'(quarantined[index]) << COUNT_W)
            | (64'(index == flush_queue) << (COUNT_W + 1));
        TBL_QUEUE_DROP: return pack_queue_drop(queue_drops[index]);
        TBL_GROUP_ADM: return pack_group_adm(COUNT_W'(group_max[index]), COUNT_W'(occupancy[index]));
        default: return '0;
      endcase
    endfunction

    // Pool balance at a quiet point
    function automatic bit balanced(input int free_seen);
      return free_seen + queued == descriptors;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Scheduling expectations

  // Long-run byte share of each queue of one group with constant backlog
  function automatic void expected_share(input int quantum[], input int priority_level[],
                                         input bit backlogged[], input stm_arb_e mode,
                                         output real share[]);
    int best = CLASSES;
    real total = 0.0;
    share = new[quantum.size()];
    if (mode == ARB_SP) begin
      foreach (quantum[queue]) begin
        if (backlogged[queue] && priority_level[queue] < best) best = priority_level[queue];
      end
    end
    foreach (quantum[queue]) begin
      share[queue] = 0.0;
      if (backlogged[queue] && (mode != ARB_SP || priority_level[queue] == best)) begin
        share[queue] = real'(quantum[queue]);
        total += share[queue];
      end
    end
    foreach (share[queue]) begin
      if (total > 0.0) share[queue] = share[queue] / total;
    end
  endfunction

  // Round-robin turn of the groups of one port
  function automatic int next_group(input bit eligible[], input int last_group);
    int count = eligible.size();
    for (int step = 1; step <= count; step++) begin
      int group = (last_group + step) % count;
      if (eligible[group]) return group;
    end
    return -1;
  endfunction

  // Port offered from a calendar slot, or -1 when no port qualifies
  function automatic int calendar_offer(input logic [PORT_W-1:0] calendar[CALENDAR_SLOTS],
                                        input int slot, input bit qualifies[PORTS_MAX]);
    for (int step = 0; step < CALENDAR_SLOTS; step++) begin
      int port = int'(calendar[(slot + step) % CALENDAR_SLOTS]);
      if (qualifies[port]) return port;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Credits and resync

  function automatic int credit_outstanding(input logic [CREDIT_W-1:0] sent,
                                            input logic [CREDIT_W-1:0] consumed);
    return int'(CREDIT_W'(sent - consumed));
  endfunction

  function automatic bit credit_may_send(input logic [CREDIT_W-1:0] sent,
                                         input logic [CREDIT_W-1:0] consumed,
                                         input logic [CREDIT_W-1:0] limit);
    return credit_outstanding(sent, consumed) < int'(limit);
  endfunction

  class ref_port;
    logic [CREDIT_W-1:0] limit = CREDIT_W'(32);
    logic [CREDIT_W-1:0] sent = '0;
    logic [CREDIT_W-1:0] consumed = '0;
    longint quiet_cycles = 0;

    function automatic bit may_send();
      return credit_may_send(sent, consumed, limit);
    endfunction

    function automatic void send();
      sent++;
    endfunction

    function automatic void credit_return(input logic [CREDIT_W-1:0] count);
      consumed = count;
      quiet_cycles = 0;
    endfunction

    // Step one cycle; returns 1 when a sync request is due in this cycle
    function automatic bit step(input logic [31:0] interval);
      if (interval == 0 || credit_outstanding(sent, consumed) == 0) begin
        quiet_cycles = 0;
        return 1'b0;
      end
      quiet_cycles++;
      if (quiet_cycles >= longint'(interval)) begin
        quiet_cycles = 0;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Registers

  function automatic ref_reg_kind_e reg_kind(input logic [15:0] address);
    case ({address[15:2], 2'b00})
      REG_CTRL, REG_IRQ_ENABLE, REG_TIMEOUT, REG_RESYNC_INTERVAL, REG_WATCHDOG_INTERVAL,
      REG_SHARED_MAX, REG_ENGINE_LIFETIME, REG_TBL_ID, REG_TBL_INDEX, REG_TBL_DATA0,
      REG_TBL_DATA1:
      return REG_RW;
      REG_IRQ_STATUS: return REG_W1C;
      REG_TBL_CMD: return REG_WO;
      REG_ID, REG_STATUS, REG_TIMEOUT_LOG, REG_TIMEOUT_LOG_LOST, REG_LATE_LOG, REG_LATE_LOG_LOST,
      REG_TBL_STATUS, REG_CNT_TICKETS, REG_CNT_COMPLETIONS, REG_CNT_DUPLICATES,
      REG_CNT_LATE, REG_CNT_OUT_OF_WINDOW, REG_CNT_SKIPS, REG_CNT_RELEASED, REG_CNT_UNORDERED,
      REG_CNT_TIMEOUTS, REG_CNT_ACCEPTED, REG_CNT_DEQUEUED, REG_CNT_DROP_QUEUE, REG_CNT_DROP_GROUP,
      REG_CNT_DROP_SHARED, REG_CNT_DROP_POOL, REG_CNT_DROP_ERROR, REG_CNT_DROP_FLUSH,
      REG_CNT_DROP_QUARANTINE, REG_FREE_COUNT, REG_CNT_ECC_SINGLE, REG_CNT_ECC_DOUBLE, REG_CNT_SENT,
      REG_CNT_RESYNCS, REG_QUARANTINE_LOG, REG_AUDIT_STATUS, REG_STUCK_LOG, REG_ECC_ADDR_DESC,
      REG_ECC_ADDR_LINK0, REG_ECC_ADDR_LINK1, REG_ECC_ADDR_ROB, REG_CNT_ECC_DROPPED,
      REG_CNT_ECC_DESC_SINGLE, REG_CNT_ECC_DESC_DOUBLE, REG_CNT_ECC_LINK_SINGLE,
      REG_CNT_ECC_LINK_DOUBLE, REG_CNT_ECC_ROB_SINGLE, REG_CNT_ECC_ROB_DOUBLE, REG_FLUSH_COUNT,
      REG_CNT_FLUSHED, REG_CNT_SCRUB_FIXED:
      return REG_RO;
      REG_FLUSH: return REG_CMD;
      default: return REG_UNMAPPED;
    endcase
  endfunction

  // Registers that can hold entries which a read removes
  function automatic bit reg_read_removes(input logic [15:0] address);
    logic [15:0] word = {address[15:2], 2'b00};
    return word == REG_TIMEOUT_LOG || word == REG_LATE_LOG || word == REG_QUARANTINE_LOG
        || word == REG_STUCK_LOG;
  endfunction

  function automatic logic [31:0] reg_reset(input logic [15:0] address, input int descriptors);
    case ({address[15:2], 2'b00})
      REG_ID: return ID_VALUE;
      REG_TIMEOUT: return 32'h0000_4000;
      REG_RESYNC_INTERVAL: return 32'h0000_0400;
      REG_WATCHDOG_INTERVAL: return 32'h0001_0000;
      REG_SHARED_MAX: return 32'h0001_0000;
      REG_ENGINE_LIFETIME: return 32'h0001_0000;
      REG_FREE_COUNT: return 32'(descriptors);
      default: return '0;
    endcase
  endfunction

  // Bits of a read-write register that store what is written
  function automatic logic [31:0] reg_write_mask(input logic [15:0] address);
    case ({address[15:2], 2'b00})
      REG_CTRL: return '0;
      REG_IRQ_ENABLE: return 32'((1 << IRQ_BITS) - 1);
      REG_TIMEOUT, REG_RESYNC_INTERVAL, REG_WATCHDOG_INTERVAL, REG_ENGINE_LIFETIME, REG_TBL_DATA0,
      REG_TBL_DATA1:
      return '1;
      REG_SHARED_MAX: return 32'h0001_FFFF;
      REG_TBL_ID: return 32'h0000_00FF;
      REG_TBL_INDEX: return 32'h0000_FFFF;
      default: return '0;
    endcase
  endfunction

  // New value of a read-write register after a write with byte strobes
  function automatic logic [31:0] reg_apply_write(input logic [15:0] address,
                                                  input logic [31:0] old_value,
                                                  input logic [31:0] data,
                                                  input logic [3:0] strobe);
    logic [31:0] byte_mask;
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) byte_mask[lane*8+:8] = {8{strobe[lane]}};
    mask = byte_mask & reg_write_mask(address);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // Interrupt status after a write-one-to-clear and the events of the same cycle
  function automatic logic [31:0] irq_update(input logic [31:0] status, input logic [31:0] clear,
                                             input logic [31:0] events);
    logic [31:0] valid_bits = 32'((1 << IRQ_BITS) - 1);
    return ((status & ~clear) | events) & valid_bits;
  endfunction

  function automatic logic irq_level(input logic [31:0] status, input logic [31:0] enable);
    return |(status & enable & 32'((1 << IRQ_BITS) - 1));
  endfunction

  `include "stm_ref_sched.svh"
  `include "stm_ref_wheel.svh"
  `include "stm_ref_shape.svh"
  `include "stm_ref_timeout.svh"
  `include "stm_ref_top.svh"
  `include "stm_ref_hier.svh"

endpackage
