// RAM wrapper testbench

module tb;

  localparam int CYCLES = 20000;
  localparam int WATCHDOG = 4 * CYCLES;

  logic clk;
  logic rst_n;
  logic [7:0] done;
  int errors[8];
  string test;
  int seed;
  int reset_count;

  ram_checker #(
      .DEPTH (65536),
      .WIDTH (72),
      .CYCLES(CYCLES),
      .NAME  ("desc")
  ) u_large (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  ram_checker #(
      .DEPTH (1024),
      .WIDTH (22),
      .CYCLES(CYCLES),
      .NAME  ("link")
  ) u_medium (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  ram_checker #(
      .DEPTH (256),
      .WIDTH (16),
      .CYCLES(CYCLES),
      .NAME  ("small")
  ) u_small (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  ram_queued_checker #(
      .DEPTH       (256),
      .WIDTH       (16),
      .READ_FORWARD(1'b1),
      .CYCLES      (CYCLES),
      .NAME        ("forward")
  ) u_forward (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  ram_queued_checker #(
      .DEPTH       (64),
      .WIDTH       (12),
      .SWEEP_VALUE (12'hA5C),
      .READ_FORWARD(1'b0),
      .CYCLES      (CYCLES),
      .NAME        ("queued")
  ) u_queued (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  ram_queued_checker #(
      .DEPTH       (128),
      .WIDTH       (20),
      .SWEEP       (1'b0),
      .READ_FORWARD(1'b0),
      .CYCLES      (CYCLES),
      .NAME        ("unswept")
  ) u_unswept (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  ram_queued_checker #(
      .DEPTH         (512),
      .WIDTH         (24),
      .READ_FORWARD  (1'b1),
      .WRITE_BUFFERED(1'b1),
      .CYCLES        (CYCLES),
      .NAME          ("buffered")
  ) u_buffered (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  ram_checker #(
      .DEPTH (4096),
      .WIDTH (36),
      .TWIN  (1'b1),
      .CYCLES(CYCLES),
      .NAME  ("twin")
  ) u_twin (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[7]),
      .o_errors(errors[7])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Sum the mismatches
  function automatic int total_errors();
    return errors.sum();
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("ram test %s, seed %0d", test, seed);

    // Refuse a test name that the bench does not know
    if (!(test inside {"random", "collide", "hot", "reset"})) begin
      $display("TEST FAILED: unknown test %s", test);
      $finish;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    fork
      begin
        wait (&done);
      end
      begin
        // Reset in mid-traffic, then send requests in the first cycle after it
        while (test == "reset") begin
          repeat ($urandom_range(3000, 500)) @(posedge clk);
          if (&done) break;
          @(negedge clk);
          rst_n = 1'b0;
          repeat ($urandom_range(3, 1)) @(negedge clk);
          rst_n = 1'b1;
          reset_count++;
          $display("reset %0d done", reset_count);
        end
        wait (0);
      end
      begin
        repeat (WATCHDOG) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG);
        $finish;
      end
    join_any
    disable fork;

    if (total_errors() != 0) begin
      $display("TEST FAILED: %0d read mismatches", total_errors());
    end else if (u_large.checked_reads < 1000 || u_medium.checked_reads < 1000 || u_small.checked_reads < 1000) begin
      $display("TEST FAILED: too few reads of written words were checked");
    end else if (u_forward.checked_reads < 1000 || u_queued.checked_reads < 1000 ||
                 u_unswept.checked_reads < 1000 || u_buffered.checked_reads < 1000) begin
      $display("TEST FAILED: too few reads checked behind the write queues");
    end else if (u_forward.refused_writes == 0 || u_queued.full_cycles == 0 ||
                 u_unswept.refused_writes == 0 || u_forward.forwarded_reads == 0 ||
                 u_buffered.full_cycles == 0 || u_buffered.forwarded_reads == 0) begin
      $display("TEST FAILED: no write queue filled up, or no read met a write of its cycle");
    end else if (u_twin.checked_reads < 1000 || u_twin.hit_reads == 0) begin
      $display("TEST FAILED: too few reads of the twin RAM checked, or none from its stage");
    end else if (test != "random" && u_twin.same_bank_cycles < 1000) begin
      $display("TEST FAILED: too few cycles with a read and a write in one bank of the twin RAM");
    end else if (test == "collide" && (u_large.refused_writes == 0 || u_large.hit_reads == 0)) begin
      $display("TEST FAILED: no write was refused or no read came from the buffer");
    end else if (test == "hot" && u_small.merged_writes == 0) begin
      $display("TEST FAILED: no write merged into the buffer");
    end else if (test == "reset" && reset_count == 0) begin
      $display("TEST FAILED: no reset was applied");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
