// Air-time unit test

module tb_clm_airtime;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned RESET_AT = 5000;
  localparam int unsigned SLIDE_VECTORS = 50;

  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  int unsigned cycle = 0;
  logic        large_done;
  logic        small_done;
  int unsigned large_errors;
  int unsigned small_errors;
  int unsigned large_latency;
  int unsigned small_latency;

  always #5 clk = ~clk;

  tb_clm_airtime_bench #(
      .SMALL_BUILD(1'b0),
      .NAME("large"),
      .SLIDE_VECTORS(SLIDE_VECTORS)
  ) u_large (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(large_done),
      .errors(large_errors),
      .max_latency(large_latency)
  );

  tb_clm_airtime_bench #(
      .SMALL_BUILD(1'b1),
      .NAME("small"),
      .SLIDE_VECTORS(SLIDE_VECTORS)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle),
      .done(small_done),
      .errors(small_errors),
      .max_latency(small_latency)
  );

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_airtime watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && large_errors + small_errors != 0) $fatal(1, "stopped at the first error");
  end

  // Reset at start and once in mid-traffic
  initial begin
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    $display("tb_clm_airtime: reset released, requests offered from the first cycle");
    wait (cycle == RESET_AT);
    @(negedge clk);
    rst_n = 1'b0;
    $display("tb_clm_airtime: reset in mid-traffic at cycle %0d", cycle);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // Finish when both builds have drained
  initial begin
    int unsigned errors;
    wait (cycle > RESET_AT + 10);
    wait (large_done && small_done);
    repeat (60) @(posedge clk);
    errors = large_errors + small_errors;
    foreach (u_large.pending[c]) begin
      if (u_large.inflight[c].size() != 0 || u_small.inflight[c].size() != 0) errors++;
    end
    $display(
        "tb_clm_airtime: large build, %0d checked, %0d of %0d slide figures, %0d lost to reset",
        u_large.checked, u_large.slides_checked, SLIDE_VECTORS, u_large.dropped);
    $display(
        "tb_clm_airtime: small build, %0d checked, %0d of %0d slide figures, %0d lost to reset",
        u_small.checked, u_small.slides_checked, SLIDE_VECTORS, u_small.dropped);
    $display("tb_clm_airtime: worst-case latency %0d cycles (large), %0d cycles (small), bound 40",
             large_latency, small_latency);
    if (u_large.slides_checked != SLIDE_VECTORS || u_small.slides_checked != SLIDE_VECTORS)
      errors++;
    if (large_latency > 40 || small_latency > 40) errors++;
    if (errors != 0) begin
      $display("FAIL tb_clm_airtime: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_airtime");
    $finish;
  end

endmodule
