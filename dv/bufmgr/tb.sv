// Buffer manager testbench

module tb;
  import stm_pkg::*;
  import stm_ref_pkg::*;

  localparam int SMALL_QUEUES = 64;
  localparam int SMALL_GROUPS = 8;
  localparam int SMALL_DESCRIPTORS = 1024;
  localparam int FULL_QUEUES = QUEUES_MAX;
  localparam int FULL_GROUPS = GROUPS_MAX;
  localparam int FULL_DESCRIPTORS = DESCRIPTORS_MAX;
  localparam int DESC_WORD_W = 72;
  localparam int LINK_WORD_W = 22;

  // Clock, reset and size select
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  `include "tb_common.svh"

  // RAM probe controls
  int unsigned ram_stall_percent = 0;
  bit flip_request = 1'b0;
  int flip_width = 0;
  int flip_depth = 0;
  int flipped_rams = 0;

  // The macro mapping has no refusal or bit-flip hooks, and refuses writes on
  // bank conflicts of its own
`ifndef STM_RAM_MACROS
  bind stm_ram_1r1w stm_ram_probe #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_probe (
      .i_clk(i_clk)
  );
`endif

  // Driven inputs
  logic enq_valid = 1'b0;
  stm_desc_t enq_desc = '0;
  logic pick_valid = 1'b0;
  logic [QUEUE_W-1:0] pick_queue = '0;
  logic [PORT_W-1:0] pick_port = '0;
  stm_cfg_req_t cfg_req = '0;
  logic notice_ready = 1'b1;
  logic regroup_ready = 1'b1;
  logic walk_running = 1'b0;
  stm_gcfg_t gcfg;
  logic [COUNT_W-1:0] shared_max = COUNT_W'(65536);

  assign gcfg.timeout = 32'h0000_4000;
  assign gcfg.resync_interval = 32'h0000_0400;
  assign gcfg.watchdog_interval = 32'h0001_0000;
  assign gcfg.shared_max = shared_max;

  `include "bufmgr_duts.svh"

  // Test state
  typedef struct {
    int queue;
    int port;
    stm_desc_t desc;
  } pick_t;

  ref_bufmgr model;
  int queues;
  int groups;
  int descriptors;

  stm_desc_t enqueue_queue[$];
  pick_t result_expected[$];
  pick_t deq_expected[$];
  int notice_group_expected[int][$];
  int sched_group[];
  bit pick_blocked[];
  int notice_low_percent = 0;
  int notice_low_left = 0;
  int notices_late = 0;
  int notices_late_max = 0;
  int notice_low_cycles = 0;
  int regroup_low_percent = 0;
  int regroup_events = 0;
  int regroups_expected = 0;
  int backlog[];
  int active[$];
  int enqueues_done = 0;
  int picks_done = 0;
  int results_seen = 0;
  int deqs_seen = 0;
  int drop_pulses = 0;
  int ecc_single_pulses[3];
  int scrub_fixed_pulses = 0;
  int ecc_double_pulses = 0;
  int last_activity_cycle = 0;
  int enq_gap_percent = 0;
  int pick_percent = 0;
  int backlog_limit = 1 << 30;
  int hot_queue = -1;
  int low_ready_picks = 0;
  int skid_limit = PICK_SKID;
  int pick_ready_low_cycles = 0;
  int deq_cycles[$];

  // Report a mismatch
  function automatic void fail(input string message);
    errors++;
    if (first_error == "") first_error = message;
    $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic stm_desc_t make_desc(input int queue, input bit bad_len = 1'b0);
    stm_desc_t desc;
    desc.queue = QUEUE_W'(queue);
    desc.len = LEN_W'($urandom_range(LEN_MAX, LEN_MIN));
    if (bad_len) desc.len = ($urandom_range(1, 0) == 0) ? LEN_W'($urandom_range(LEN_MIN - 1, 0)) :
        LEN_W'($urandom_range(16383, LEN_MAX + 1));
    desc.flags = FLAGS_W'($urandom());
    desc.ptr = PTR_W'($urandom());
    return desc;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus-functional models

  task automatic enqueue_driver();
    forever begin
      @(posedge clk);
      if (enq_valid && dut.enq_ready && rst_n) begin
        ref_admit_t outcome = model.admit(enq_desc);
        if (outcome.accept) begin
          notice_group_expected[int'(enq_desc.queue)].push_back(model.group_of[enq_desc.queue]);
        end
        if (enqueue_queue.size() > 0) void'(enqueue_queue.pop_front());
        enqueues_done++;
        last_activity_cycle = cycle;
        enq_valid <= 1'b0;
      end
      if (!(enq_valid && !dut.enq_ready) && enqueue_queue.size() > 0 &&
          model.queued < backlog_limit && $urandom_range(99, 0) >= enq_gap_percent) begin
        enq_valid <= 1'b1;
        enq_desc <= enqueue_queue[0];
      end else if (!(enq_valid && !dut.enq_ready)) begin
        enq_valid <= 1'b0;
      end
    end
  endtask

  task automatic notice_monitor();
    forever begin
      @(posedge clk);
      if (dut.notice_valid === 1'b1 && rst_n) begin
        int queue = int'(dut.notice_queue);
        last_activity_cycle = cycle;
        if (!notice_group_expected.exists(queue) || notice_group_expected[queue].size() == 0)
        begin
          fail($sformatf("notice for queue %0d with no accepted descriptor", queue));
        end else begin
          void'(notice_group_expected[queue].pop_front());
          if (int'(dut.notice_group) != sched_group[queue]) begin
            fail($sformatf("notice for queue %0d names group %0d, expected %0d", queue,
                           dut.notice_group, sched_group[queue]));
          end
          if (backlog[queue] == 0) active.push_back(queue);
          backlog[queue]++;
        end
      end
    end
  endtask

  // Drive the notice ready low in random runs and count the notices after it fell
  task automatic notice_flow();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        notices_late = 0;
        notice_ready <= 1'b1;
        continue;
      end
      if (notice_ready) begin
        notices_late = 0;
      end else begin
        notice_low_cycles++;
        if (dut.notice_valid === 1'b1) notices_late++;
        if (notices_late > notices_late_max) notices_late_max = notices_late;
        if (notices_late > NOTICE_SKID) begin
          fail($sformatf("%0d notices after the notice ready fell", notices_late));
        end
      end
      if (notice_low_left > 0) begin
        notice_low_left--;
        notice_ready <= 1'b0;
      end else if (notice_low_percent > 0 && $urandom_range(99, 0) < notice_low_percent) begin
        notice_low_left = $urandom_range(40, 0);
        notice_ready <= 1'b0;
      end else begin
        notice_ready <= 1'b1;
      end
    end
  endtask

  // Take regroup events, now and then late, and move the queue's notices to the new group
  task automatic regroup_monitor();
    forever begin
      @(posedge clk);
      if (rst_n && dut.regroup_valid === 1'b1 && regroup_ready) begin
        int queue = int'(dut.regroup_queue);
        regroup_events++;
        last_activity_cycle = cycle;
        if (queue >= queues || int'(dut.regroup_group) != model.group_of[queue]) begin
          fail($sformatf("regroup event moves queue %0d to group %0d, expected group %0d", queue,
                         dut.regroup_group, (queue < queues) ? model.group_of[queue] : -1));
        end else begin
          sched_group[queue] = int'(dut.regroup_group);
        end
      end
      regroup_ready <= (regroup_low_percent == 0) || ($urandom_range(99, 0) >= regroup_low_percent);
    end
  endtask

  // Pick a backlogged queue, keeping within the skid after pick ready falls
  task automatic picker();
    forever begin
      @(posedge clk);
      if (pick_valid && rst_n) begin
        pick_t item;
        item.queue = int'(pick_queue);
        item.port = int'(pick_port);
        if (!model.dequeue(item.queue, item.desc)) begin
          fail($sformatf("testbench picked empty queue %0d", item.queue));
        end
        result_expected.push_back(item);
        deq_expected.push_back(item);
        picks_done++;
        last_activity_cycle = cycle;
        if (!dut.pick_ready) low_ready_picks++;
      end
      if (dut.pick_ready) low_ready_picks = 0;
      else pick_ready_low_cycles++;
      pick_valid <= 1'b0;
      if (active.size() > 0 && $urandom_range(99, 0) < pick_percent &&
          (dut.pick_ready || low_ready_picks < skid_limit)) begin
        int slot;
        int queue;
        if (hot_queue >= 0) begin
          slot = -1;
          foreach (active[index]) if (active[index] == hot_queue) slot = index;
        end else begin
          slot = $urandom_range(active.size() - 1, 0);
          if (pick_blocked[active[slot]]) slot = -1;
        end
        if (slot >= 0) begin
          queue = active[slot];
          backlog[queue]--;
          if (backlog[queue] == 0) active.delete(slot);
          pick_valid <= 1'b1;
          pick_queue <= QUEUE_W'(queue);
          pick_port <= PORT_W'($urandom_range(PORTS_MAX - 1, 0));
        end
      end
    end
  endtask

  task automatic result_monitor();
    forever begin
      @(posedge clk);
      if (dut.result_valid === 1'b1 && rst_n) begin
        results_seen++;
        last_activity_cycle = cycle;
        if (result_expected.size() == 0) begin
          fail("pick result with no pick outstanding");
        end else begin
          pick_t item = result_expected.pop_front();
          if (dut.result_empty !== 1'b0 || int'(dut.result_queue) != item.queue ||
              dut.result_len != item.desc.len) begin
            fail($sformatf("result queue %0d len %0d empty %0d, expected queue %0d len %0d",
                           dut.result_queue, dut.result_len, dut.result_empty, item.queue,
                           item.desc.len));
          end
        end
      end
      if (dut.deq_valid === 1'b1 && rst_n) begin
        deqs_seen++;
        deq_cycles.push_back(cycle);
        last_activity_cycle = cycle;
        if (deq_expected.size() == 0) begin
          fail("dequeue with no pick outstanding");
        end else begin
          pick_t item = deq_expected.pop_front();
          if (dut.deq_empty !== 1'b0 || int'(dut.deq_port) != item.port ||
              dut.deq_desc != item.desc) begin
            fail($sformatf("dequeue port %0d desc %h empty %0d, expected port %0d desc %h",
                           dut.deq_port, dut.deq_desc, dut.deq_empty, item.port, item.desc));
          end
        end
      end
    end
  endtask

  task automatic event_monitor();
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (dut.drop_evt === 1'b1) drop_pulses++;
      if (dut.ecc_desc.single === 1'b1) ecc_single_pulses[0]++;
      if (dut.ecc_link0.single === 1'b1) ecc_single_pulses[1]++;
      if (dut.ecc_link1.single === 1'b1) ecc_single_pulses[2]++;
      if (dut.scrub_fixed === 1'b1) scrub_fixed_pulses++;
      if (dut.ecc_desc.double === 1'b1 || dut.ecc_link0.double === 1'b1 ||
          dut.ecc_link1.double === 1'b1) begin
        ecc_double_pulses++;
      end
    end
  endtask

  // Send one config request and wait for its acknowledge
  task automatic cfg_access(input bit write, input logic [7:0] table_id, input int index,
                            input logic [63:0] data, output bit error,
                            output logic [63:0] read_data);
    stm_cfg_req_t request;
    request.valid = 1'b1;
    request.write = write;
    request.table_id = table_id;
    request.index = 16'(index);
    request.data = data;
    @(posedge clk);
    cfg_req <= request;
    @(posedge clk);
    cfg_req <= '0;
    for (int wait_cycles = 0; wait_cycles <= CFG_ACK_TIMEOUT; wait_cycles++) begin
      if (dut.cfg_rsp.ack) begin
        error = dut.cfg_rsp.error;
        read_data = dut.cfg_rsp.data;
        return;
      end
      @(posedge clk);
    end
    fail($sformatf("no config acknowledge for table %0d index %0d", table_id, index));
    error = 1'b1;
    read_data = '0;
  endtask

  // Write a table entry and compare the outcome with the model
  task automatic table_write(input logic [7:0] table_id, input int index, input logic [63:0] data);
    bit error;
    logic [63:0] read_data;
    bit regroup = table_id == TBL_QUEUE && index < queues && int'(data[15:8]) < groups &&
        int'(data[15:8]) != model.group_of[index];
    bit accepted = model.table_write(table_id, index, data);
    if (regroup) regroups_expected++;
    cfg_access(1'b1, table_id, index, data, error, read_data);
    if (error == accepted) begin
      fail($sformatf("table %0d index %0d write %h: error %0d, expected %0d", table_id, index,
                     data, error, !accepted));
    end
  endtask

  // Read a table entry and compare it with the model
  task automatic table_check(input logic [7:0] table_id, input int index);
    bit error;
    logic [63:0] seen;
    logic [63:0] expected = model.table_read(table_id, index);
    cfg_access(1'b0, table_id, index, '0, error, seen);
    if (error) fail($sformatf("table %0d index %0d read gave an error", table_id, index));
    else if (seen != expected) begin
      fail($sformatf("table %0d index %0d reads %h, expected %h", table_id, index, seen,
                     expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test helpers

  // Count the backlogged queues that the picker may take
  function automatic int pickable();
    int count = 0;
    foreach (active[index]) if (!pick_blocked[active[index]]) count++;
    return count;
  endfunction

  task automatic wait_quiet(input int idle_cycles = 30);
    int start = cycle;
    forever begin
      @(posedge clk);
      if (enqueue_queue.size() == 0 && !enq_valid && !pick_valid &&
          (pick_percent == 0 || pickable() == 0) && result_expected.size() == 0 &&
          deq_expected.size() == 0 && cycle - last_activity_cycle > idle_cycles &&
          cycle - start > idle_cycles) begin
        break;
      end
      if (cycle - start > 300000) begin
        fail("traffic did not drain");
        return;
      end
    end
  endtask

  // Compare counters, occupancy and pool balance at a quiet point
  task automatic check_quiet_state(input bit read_tables = 1'b1);
    stm_buf_cnt_t expected = model.cnt;
    int drops = 0;
    if (dut.cnt.accepted != expected.accepted || dut.cnt.dequeued != expected.dequeued ||
        dut.cnt.drops != expected.drops || dut.cnt.free_count != expected.free_count) begin
      fail($sformatf(
           "counters accepted %0d dequeued %0d free %0d drops q%0d g%0d s%0d p%0d e%0d, expected %0d %0d %0d q%0d g%0d s%0d p%0d e%0d",
           dut.cnt.accepted, dut.cnt.dequeued, dut.cnt.free_count, dut.cnt.drops[DROP_QUEUE],
           dut.cnt.drops[DROP_GROUP], dut.cnt.drops[DROP_SHARED], dut.cnt.drops[DROP_POOL],
           dut.cnt.drops[DROP_ERROR], expected.accepted, expected.dequeued, expected.free_count,
           expected.drops[DROP_QUEUE], expected.drops[DROP_GROUP], expected.drops[DROP_SHARED],
           expected.drops[DROP_POOL], expected.drops[DROP_ERROR]));
    end
    if (!model.balanced(int'(dut.cnt.free_count))) begin
      fail($sformatf("pool unbalanced: free %0d queued %0d of %0d", dut.cnt.free_count,
                     model.queued, descriptors));
    end
    for (int reason = 0; reason < DROP_REASONS; reason++) drops += int'(expected.drops[reason]);
    if (drop_pulses != drops) fail($sformatf("%0d drop events, expected %0d", drop_pulses, drops));
    if (regroup_events != regroups_expected) begin
      fail($sformatf("%0d regroup events, expected %0d", regroup_events, regroups_expected));
    end
    foreach (notice_group_expected[queue]) begin
      if (notice_group_expected[queue].size() != 0) begin
        fail($sformatf("queue %0d: %0d accepted descriptors without a notice", queue,
                       notice_group_expected[queue].size()));
      end
    end
    if (read_tables) begin
      for (int queue = 0; queue < queues; queue += (full ? 61 : 1)) begin
        table_check(TBL_QUEUE_STAT, queue);
        table_check(TBL_QUEUE_DROP, queue);
      end
      for (int group = 0; group < groups; group += (full ? 17 : 1)) table_check(TBL_GROUP_ADM, group);
    end
    $display("cycle %0d: quiet, %0d enqueued, %0d accepted, %0d dequeued, %0d queued, free %0d",
             cycle, enqueues_done, expected.accepted, deqs_seen, model.queued,
             dut.cnt.free_count);
  endtask

  task automatic enqueue(input int queue, input int count = 1, input int bad_percent = 0);
    for (int index = 0; index < count; index++) begin
      enqueue_queue.push_back(make_desc(queue, $urandom_range(99, 0) < bad_percent));
    end
  endtask

  // Take every queued descriptor out
  task automatic drain();
    pick_percent = 100;
    wait_quiet();
    if (model.queued != 0) fail($sformatf("%0d descriptors left after the drain", model.queued));
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_smoke();
    for (int queue = 0; queue < 4; queue++) enqueue(queue, 10);
    wait_quiet();
    check_quiet_state();
    drain();
    check_quiet_state();
  endtask

  task automatic test_random(input int count, input int stall_percent, input int notice_percent = 0);
    enq_gap_percent = 20;
    pick_percent = 70;
    notice_low_percent = notice_percent;
    backlog_limit = descriptors / 2;
    ram_stall_percent = stall_percent;
    table_write(TBL_QUEUE, queues - 1, pack_queue(1'b0, GROUP_W'(groups - 1), COUNT_W'(65536), 0));
    table_write(TBL_QUEUE, queues - 2, pack_queue(1'b0, GROUP_W'(groups - 1), COUNT_W'(65536), 0));
    for (int index = 0; index < count; index++) begin
      int queue = ($urandom_range(3, 0) == 0) ? $urandom_range(queues - 1, 0) :
          $urandom_range(7, 0);

      // Name a queue beyond the reduced table now and then
      if (!full && $urandom_range(99, 0) == 0) queue = $urandom_range(QUEUES_MAX - 1, queues);
      enqueue(queue, 1, 3);
      if (index % 1000 == 999) begin
        while (enqueue_queue.size() > 0) @(posedge clk);
        $display("cycle %0d: %0d enqueued, %0d dequeued, %0d queued", cycle, enqueues_done,
                 deqs_seen, model.queued);
      end
    end
    wait_quiet();
    ram_stall_percent = 0;
    notice_low_percent = 0;
    check_quiet_state();
    drain();
    check_quiet_state();
    if (pick_ready_low_cycles > 0) $display("pick ready was low in %0d cycles", pick_ready_low_cycles);
    if (notice_percent > 0) begin
      $display("notice ready was low in %0d cycles", notice_low_cycles);
      $display("MEASURE notices_after_ready_fell_max %0d", notices_late_max);
      if (notice_low_cycles == 0) fail("the notice ready never fell");
    end
  endtask

  // Thresholds against a queue held still
  task automatic test_admission(input int rounds);
    pick_percent = 0;
    for (int round = 0; round < rounds; round++) begin
      int burst = descriptors + descriptors / 4;

      // Draw limits, then fill with no dequeue
      for (int queue = 0; queue < queues && queue < 64; queue++) begin
        int maximum = ($urandom_range(3, 0) == 0 || round == 0) ? 65536 : $urandom_range(40, 0);
        int reserved = ($urandom_range(3, 0) == 0 && round != 0) ? $urandom_range(20, 0) : 0;
        table_write(TBL_QUEUE, queue, pack_queue($urandom_range(15, 0) != 0,
                                                 GROUP_W'(model.group_of[queue]),
                                                 COUNT_W'(maximum), COUNT_W'(reserved)));
      end
      for (int group = 0; group < groups && group < 16; group++) begin
        table_write(TBL_GROUP_ADM, group,
                    pack_group_adm(COUNT_W'(($urandom_range(1, 0) || round == 0) ? 65536 : $urandom_range(200, 0)),
                                   '0));
      end
      shared_max = (round % 2 == 0) ? COUNT_W'(65536) : COUNT_W'($urandom_range(400, 50));
      model.shared_max = int'(shared_max);
      $display("round %0d: shared maximum %0d", round, shared_max);
      for (int index = 0; index < burst; index++) enqueue($urandom_range(63, 0), 1, 2);
      wait_quiet();
      check_quiet_state();
      for (int queue = 0; queue < 64; queue++) table_check(TBL_QUEUE, queue);

      // Queue drop counters are writable
      table_write(TBL_QUEUE_DROP, 3, 64'd1000);
      table_check(TBL_QUEUE_DROP, 3);

      // A new group takes the queue's descriptors along
      for (int queue = 0; queue < 64; queue++) begin
        if (model.length[queue] != 0) begin
          table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'((model.group_of[queue] + 1) % groups),
                                                   COUNT_W'(65536), '0));
          table_check(TBL_QUEUE, queue);
          break;
        end
      end
      drain();
      check_quiet_state();

      // Restore open limits
      for (int queue = 0; queue < queues && queue < 64; queue++) begin
        table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(model.group_of[queue]),
                                                 COUNT_W'(65536), '0));
      end
      for (int group = 0; group < groups && group < 16; group++) begin
        table_write(TBL_GROUP_ADM, group, pack_group_adm(COUNT_W'(65536), '0));
      end
      pick_percent = 0;
    end
    if (model.cnt.drops[DROP_POOL] == 0 || model.cnt.drops[DROP_QUEUE] == 0 ||
        model.cnt.drops[DROP_GROUP] == 0 || model.cnt.drops[DROP_SHARED] == 0 ||
        model.cnt.drops[DROP_ERROR] == 0) begin
      fail("admission rounds did not reach every drop reason");
    end
  endtask

  // One queue dequeued every cycle
  task automatic test_rate(input int count);
    int first;
    int last;
    enqueue(5, count);
    wait_quiet();
    hot_queue = 5;
    deq_cycles.delete();
    pick_ready_low_cycles = 0;
    drain();
    first = deq_cycles[0];
    last = deq_cycles[deq_cycles.size() - 1];
    $display("one queue: %0d descriptors dequeued in %0d cycles, pick ready low in %0d", count,
             last - first + 1, pick_ready_low_cycles);
    if (last - first + 1 != count) begin
      fail($sformatf("%0d descriptors of one queue took %0d cycles", count, last - first + 1));
    end
    check_quiet_state();
  endtask

  // Enqueue and dequeue of one queue meeting in the same cycles
  task automatic test_same_queue(input int count);
    hot_queue = 9;
    pick_percent = 100;
    for (int index = 0; index < count; index++) begin
      enqueue(9);
      if ($urandom_range(3, 0) == 0) repeat ($urandom_range(6, 0)) @(posedge clk);
      while (enqueue_queue.size() > 2) @(posedge clk);
    end
    wait_quiet();
    check_quiet_state();
  endtask

  // Single-bit errors in every stored word, corrected on the way out
  task automatic test_ecc(input int width, input int count);
    int single_total;
    pick_percent = 0;
    for (int index = 0; index < count; index++) enqueue($urandom_range(15, 0));
    wait_quiet();
    flipped_rams = 0;
    flip_width = width;
    flip_depth = descriptors;
    flip_request = 1'b1;
    @(posedge clk);
    flip_request = 1'b0;
    @(posedge clk);
    if (flipped_rams == 0) fail($sformatf("no RAM of %0d x %0d bits found", descriptors, width));
    drain();
    check_quiet_state();

    // Let the scrubber finish two passes, reading every other cycle, so that
    // it leaves no stale word to correct and its counts are settled
    repeat (4 * descriptors + 100) @(posedge clk);
    single_total = ecc_single_pulses[0] + ecc_single_pulses[1] + ecc_single_pulses[2];
    $display("single-bit events: descriptor %0d, link %0d and %0d; counter %0d; scrub write-backs %0d",
             ecc_single_pulses[0], ecc_single_pulses[1], ecc_single_pulses[2],
             dut.cnt.ecc_single, scrub_fixed_pulses);

    // Each descriptor's word is corrected once, by the scrubber or by its
    // dequeue, whose correction is written back to the freed entry
    if (width == DESC_WORD_W && ecc_single_pulses[0] != count) begin
      fail($sformatf("%0d descriptor corrections, expected %0d", ecc_single_pulses[0], count));
    end
    if (width == LINK_WORD_W && ecc_single_pulses[1] + ecc_single_pulses[2] == 0) begin
      fail("no link correction reported");
    end
    if (int'(dut.cnt.ecc_single) != single_total) begin
      fail($sformatf("single-bit counter %0d, events %0d", dut.cnt.ecc_single, single_total));
    end
    if (ecc_double_pulses != 0 || dut.cnt.ecc_double != 0) fail("double-bit error reported");
  endtask

  // Reset in mid-traffic, then start again
  task automatic test_reset();
    enq_gap_percent = 10;
    pick_percent = 60;
    for (int index = 0; index < 300; index++) enqueue($urandom_range(queues - 1, 0));
    repeat (200) @(posedge clk);
    $display("cycle %0d: reset in traffic", cycle);
    rst_n <= 1'b0;
    enqueue_queue.delete();
    pick_percent = 0;
    repeat (3) @(posedge clk);
    enq_valid <= 1'b0;
    pick_valid <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    model = new(queues, groups, descriptors);
    foreach (sched_group[queue]) sched_group[queue] = queue / (queues / groups);
    regroup_events = 0;
    regroups_expected = 0;
    result_expected.delete();
    deq_expected.delete();
    notice_group_expected.delete();
    active.delete();
    foreach (backlog[queue]) backlog[queue] = 0;
    drop_pulses = 0;
    @(posedge clk);
    wait_init();
    check_quiet_state(1'b0);
    test_smoke();
  endtask

  // Read one table entry as the unit reports it
  task automatic table_read(input logic [7:0] table_id, input int index, output logic [63:0] seen);
    bit error;
    cfg_access(1'b0, table_id, index, '0, error, seen);
    if (error) fail($sformatf("table %0d index %0d read gave an error", table_id, index));
  endtask

  // Pick one queue until it is empty and let the picks settle
  task automatic empty_queue(input int queue);
    int start = cycle;
    hot_queue = queue;
    pick_percent = 100;
    while (backlog[queue] != 0 && cycle - start < 10000) @(posedge clk);
    pick_percent = 0;
    hot_queue = -1;
    wait_quiet();
  endtask

  // Group change of a queue that holds descriptors, with new limits
  task automatic test_regroup();
    int queue = 5;
    int old_group = model.group_of[queue];
    int new_group = (old_group + 3) % groups;
    int neighbour = new_group * (queues / groups);
    pick_percent = 0;

    // Fill the queue and a queue of the target group
    enqueue(queue, 10);
    enqueue(neighbour, 3);
    wait_quiet();
    $display("cycle %0d: queue %0d holds %0d in group %0d, group %0d holds %0d", cycle, queue,
             model.length[queue], old_group, new_group, model.occupancy[new_group]);

    // The whole write lands, and the length moves with the queue
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(new_group), COUNT_W'(12), COUNT_W'(2)));
    table_check(TBL_QUEUE, queue);
    table_check(TBL_QUEUE_STAT, queue);
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);

    // Later admissions count against the new limits and the new group
    enqueue(queue, 4);
    wait_quiet();
    if (model.cnt.drops[DROP_QUEUE] == 0) fail("the new queue maximum dropped nothing");
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    table_write(TBL_GROUP_ADM, new_group, pack_group_adm(COUNT_W'(model.occupancy[new_group] + 1), '0));
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(new_group), COUNT_W'(65536), '0));
    enqueue(queue, 5);
    wait_quiet();
    if (model.cnt.drops[DROP_GROUP] == 0) fail("the new group's maximum dropped nothing");
    check_quiet_state(1'b0);
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    table_check(TBL_QUEUE_DROP, queue);

    // Move back while full, then dequeue against the old group
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(old_group), COUNT_W'(65536), '0));
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    empty_queue(queue);
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    $display("cycle %0d: group %0d occupancy %0d, group %0d occupancy %0d after the dequeues",
             cycle, old_group, model.occupancy[old_group], new_group, model.occupancy[new_group]);
    table_write(TBL_GROUP_ADM, new_group, pack_group_adm(COUNT_W'(65536), '0));
    drain();
    check_quiet_state();
  endtask

  // Start random enqueues to queues outside one group, with picks of all but one queue
  task automatic background_traffic(input int count, input int avoid_group, input int held_queue);
    for (int index = 0; index < count; index++) begin
      int queue;
      do queue = $urandom_range(queues - 1, 0);
      while (model.group_of[queue] == avoid_group || queue == held_queue);
      enqueue(queue);
    end
  endtask

  // A queue with 100 descriptors moves to an empty group under traffic
  task automatic test_regroup_traffic();
    int queue = 7;
    int old_group = 3;
    int new_group = (groups > 9) ? 9 : groups - 3;
    enq_gap_percent = 10;
    pick_percent = 60;
    regroup_low_percent = 30;
    pick_blocked[queue] = 1'b1;

    // Bring the queue into the old group and fill it under traffic
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(old_group), COUNT_W'(65536), '0));
    background_traffic(400, new_group, queue);
    enqueue(queue, 100);
    background_traffic(400, new_group, queue);
    while (model.length[queue] < 100) @(posedge clk);
    if (model.occupancy[new_group] != 0) fail($sformatf("group %0d is not empty", new_group));
    $display("cycle %0d: queue %0d holds %0d, group %0d holds %0d, %0d enqueues waiting", cycle,
             queue, model.length[queue], old_group, model.occupancy[old_group],
             enqueue_queue.size());

    // Move it while the other queues keep going
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(new_group), COUNT_W'(65536), '0));
    wait_quiet();
    check_quiet_state();
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    if (model.occupancy[new_group] != 100) begin
      fail($sformatf("model puts %0d in group %0d", model.occupancy[new_group], new_group));
    end

    // Admission of both groups against limits at their occupancy
    pick_percent = 0;
    wait_quiet();
    table_write(TBL_GROUP_ADM, new_group, pack_group_adm(COUNT_W'(103), '0));
    table_write(TBL_GROUP_ADM, old_group, pack_group_adm(COUNT_W'(model.occupancy[old_group]), '0));
    enqueue(queue, 6);
    enqueue(old_group * (queues / groups), 2);
    wait_quiet();
    if (model.length[queue] != 103) fail($sformatf("queue %0d holds %0d, expected 103", queue,
                                                    model.length[queue]));
    check_quiet_state();
    table_write(TBL_GROUP_ADM, new_group, pack_group_adm(COUNT_W'(65536), '0));
    table_write(TBL_GROUP_ADM, old_group, pack_group_adm(COUNT_W'(65536), '0));

    // Dequeues now count in the new group
    pick_blocked[queue] = 1'b0;
    drain();
    check_quiet_state();
    regroup_low_percent = 0;
  endtask

  // Expect a write to be refused, and leave the model as it is
  task automatic table_write_refused(input logic [7:0] table_id, input int index,
                                     input logic [63:0] data);
    bit error;
    logic [63:0] read_data;
    cfg_access(1'b1, table_id, index, data, error, read_data);
    if (!error) begin
      fail($sformatf("table %0d index %0d write %h was taken, expected a refusal", table_id, index,
                     data));
    end
  endtask

  // Group changes are refused while the scheduler walks, other QUEUE writes are taken
  task automatic test_regroup_walk();
    int queue = 6;
    int old_group = model.group_of[queue];
    int new_group = (old_group + 5) % groups;
    int events_before;
    enq_gap_percent = 10;
    pick_percent = 50;
    pick_blocked[queue] = 1'b1;

    // Fill the queue under traffic, then let the traffic settle
    enqueue(queue, 20);
    background_traffic(300, new_group, queue);
    wait_quiet();
    $display("cycle %0d: queue %0d holds %0d in group %0d", cycle, queue, model.length[queue],
             old_group);

    // Refuse the change while a walk runs, and take a write that keeps the group
    walk_running <= 1'b1;
    @(posedge clk);
    events_before = regroup_events;
    table_write_refused(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(new_group), COUNT_W'(30),
                                                     COUNT_W'(4)));
    repeat (10) @(posedge clk);
    if (regroup_events != events_before) fail("a refused group change sent a regroup event");
    table_check(TBL_QUEUE, queue);
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(old_group), COUNT_W'(60),
                                             COUNT_W'(2)));
    table_check(TBL_QUEUE, queue);
    $display("cycle %0d: group change refused while walking, group %0d holds %0d", cycle,
             old_group, model.occupancy[old_group]);

    // Take the change once the walk has ended
    walk_running <= 1'b0;
    @(posedge clk);
    table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(new_group), COUNT_W'(65536), '0));
    wait_quiet();
    check_quiet_state();
    table_check(TBL_QUEUE, queue);
    table_check(TBL_GROUP_ADM, old_group);
    table_check(TBL_GROUP_ADM, new_group);
    $display("cycle %0d: group change taken, group %0d holds %0d", cycle, new_group,
             model.occupancy[new_group]);
    pick_blocked[queue] = 1'b0;
    drain();
    check_quiet_state();
  endtask

  // Move one queue back and forth while it is enqueued and dequeued every cycle
  task automatic test_regroup_churn(input int moves);
    int queue = 9;
    int groups_used[2];
    groups_used[0] = model.group_of[queue];
    groups_used[1] = (groups_used[0] + groups / 2) % groups;
    hot_queue = queue;
    pick_percent = 100;
    regroup_low_percent = 20;
    enqueue(queue, 40);
    fork
      begin
        for (int index = 0; index < 40 * moves; index++) begin
          enqueue(queue);
          while (enqueue_queue.size() > 2) @(posedge clk);
        end
      end
      begin
        repeat (50) @(posedge clk);
        for (int move = 0; move < moves; move++) begin
          table_write(TBL_QUEUE, queue, pack_queue(1'b1, GROUP_W'(groups_used[(move+1)%2]),
                                                   COUNT_W'(65536), '0));
          repeat ($urandom_range(30, 0)) @(posedge clk);
        end
      end
    join
    $display("cycle %0d: %0d moves, %0d regroup events, queue %0d holds %0d", cycle, moves,
             regroup_events, queue, model.length[queue]);
    wait_quiet();
    check_quiet_state();
    table_check(TBL_GROUP_ADM, groups_used[0]);
    table_check(TBL_GROUP_ADM, groups_used[1]);
    hot_queue = -1;
    drain();
    check_quiet_state();
    regroup_low_percent = 0;
  endtask

  task automatic wait_init();
    int start = cycle;
    while (dut.init_done !== 1'b1) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail("initialization sweep did not end");
        return;
      end
    end
    $display("cycle %0d: initialization done after %0d cycles", cycle, cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    read_test_args("smoke", 400000);
    select_size();
    queues = full ? FULL_QUEUES : SMALL_QUEUES;
    groups = full ? FULL_GROUPS : SMALL_GROUPS;
    descriptors = full ? FULL_DESCRIPTORS : SMALL_DESCRIPTORS;
    model = new(queues, groups, descriptors);
    backlog = new[QUEUES_MAX];
    pick_blocked = new[QUEUES_MAX];
    sched_group = new[queues];
    foreach (sched_group[queue]) sched_group[queue] = queue / (queues / groups);
    $display("bufmgr test %s seed %0d, %0d queues, %0d groups, %0d descriptors", test_name, seed,
             queues, groups, descriptors);

    fork
      enqueue_driver();
      notice_monitor();
      picker();
      result_monitor();
      event_monitor();
      notice_flow();
      regroup_monitor();
    join_none

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    case (test_name)
      "smoke": test_smoke();
      "random": test_random(full ? 6000 : 5000, 0);
      "stall": test_random(3000, 20);
      "admission": test_admission(4);
      "rate": test_rate(full ? 2000 : 300);
      "same_queue": test_same_queue(3000);
      "ecc_desc": test_ecc(DESC_WORD_W, descriptors / 2);
      "ecc_link": test_ecc(LINK_WORD_W, descriptors / 2);
      "reset": test_reset();
      "regroup": test_regroup();
      "regroup_traffic": test_regroup_traffic();
      "regroup_churn": test_regroup_churn(full ? 20 : 40);
      "regroup_walk": test_regroup_walk();
      "notice": test_random(full ? 6000 : 5000, 0, 5);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    report_result();
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
