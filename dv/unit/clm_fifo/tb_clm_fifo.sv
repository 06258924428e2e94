// FIFO unit test

module tb_clm_fifo;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  // Deep, single-entry and three-entry instances share one stimulus style
  logic             deep_in_valid;
  logic             deep_in_ready;
  logic [WIDTH-1:0] deep_in_data;
  logic             deep_out_valid;
  logic             deep_out_ready;
  logic [WIDTH-1:0] deep_out_data;
  logic [      3:0] deep_count;

  logic             one_in_valid;
  logic             one_in_ready;
  logic [WIDTH-1:0] one_in_data;
  logic             one_out_valid;
  logic             one_out_ready;
  logic [WIDTH-1:0] one_out_data;
  logic [      0:0] one_count;

  logic             odd_in_valid;
  logic             odd_in_ready;
  logic [WIDTH-1:0] odd_in_data;
  logic             odd_out_valid;
  logic             odd_out_ready;
  logic [WIDTH-1:0] odd_out_data;
  logic [      2:0] odd_count;

  clm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(8)
  ) u_deep (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(deep_in_valid),
      .in_ready(deep_in_ready),
      .in_data(deep_in_data),
      .out_valid(deep_out_valid),
      .out_ready(deep_out_ready),
      .out_data(deep_out_data),
      .count(deep_count)
  );

  clm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(1)
  ) u_one (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(one_in_valid),
      .in_ready(one_in_ready),
      .in_data(one_in_data),
      .out_valid(one_out_valid),
      .out_ready(one_out_ready),
      .out_data(one_out_data),
      .count(one_count)
  );

  clm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(3)
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(odd_in_valid),
      .in_ready(odd_in_ready),
      .in_data(odd_in_data),
      .out_valid(odd_out_valid),
      .out_ready(odd_out_ready),
      .out_data(odd_out_data),
      .count(odd_count)
  );

  logic [WIDTH-1:0] deep_model[$];
  logic [WIDTH-1:0] one_model[$];
  logic [WIDTH-1:0] odd_model[$];
  int unsigned odd_pops = 0;
  int unsigned deep_pops = 0;
  int unsigned one_pops = 0;
  int unsigned push_bias = 50;

  // Drive new stimulus after each edge
  task automatic drive();
    deep_in_valid <= ($urandom_range(99) < push_bias);
    deep_in_data <= WIDTH'($urandom);
    deep_out_ready <= ($urandom_range(99) < 100 - push_bias);
    one_in_valid <= $urandom_range(1);
    one_in_data <= WIDTH'($urandom);
    one_out_ready <= $urandom_range(1);
    odd_in_valid <= ($urandom_range(99) < push_bias);
    odd_in_data <= WIDTH'($urandom);
    odd_out_ready <= ($urandom_range(99) < 100 - push_bias);
  endtask

  // Compare against the queues at each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_fifo watchdog");
      $fatal(1);
    end
    if (rst_n) begin
      if (deep_count != 4'(deep_model.size())) begin
        errors++;
        $display("error: deep count %0d, model %0d", deep_count, deep_model.size());
      end
      if (one_count != 1'(one_model.size())) begin
        errors++;
        $display("error: single count %0d, model %0d", one_count, one_model.size());
      end
      if (deep_out_valid && deep_out_ready) begin
        if (deep_out_data != deep_model[0]) begin
          errors++;
          $display("error: deep data %h, model %h", deep_out_data, deep_model[0]);
        end
        void'(deep_model.pop_front());
        deep_pops++;
      end
      if (deep_in_valid && deep_in_ready) begin
        deep_model.push_back(deep_in_data);
      end
      if (one_out_valid && one_out_ready) begin
        if (one_out_data != one_model[0]) begin
          errors++;
          $display("error: single data %h, model %h", one_out_data, one_model[0]);
        end
        void'(one_model.pop_front());
        one_pops++;
      end
      if (one_in_valid && one_in_ready) begin
        one_model.push_back(one_in_data);
      end
      if (odd_count != 3'(odd_model.size())) begin
        errors++;
        $display("error: three-entry count %0d, model %0d", odd_count, odd_model.size());
      end
      if (odd_out_valid && odd_out_ready) begin
        if (odd_out_data != odd_model[0]) begin
          errors++;
          $display("error: three-entry data %h, model %h", odd_out_data, odd_model[0]);
        end
        void'(odd_model.pop_front());
        odd_pops++;
      end
      if (odd_in_valid && odd_in_ready) begin
        odd_model.push_back(odd_in_data);
      end
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  initial begin
    deep_in_valid = 1'b0;
    deep_out_ready = 1'b0;
    one_in_valid = 1'b0;
    one_out_ready = 1'b0;
    odd_in_valid = 1'b0;
    odd_out_ready = 1'b0;
    odd_in_data = '0;
    deep_in_data = '0;
    one_in_data = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run random traffic in phases of push bias
    for (int phase = 0; phase < 4; phase++) begin
      push_bias = (phase == 0) ? 50 : (phase == 1) ? 85 : (phase == 2) ? 15 : 50;
      for (int i = 0; i < CYCLES / 4; i++) begin
        @(posedge clk);
        drive();
      end
      $display("phase %0d: %0d deep and %0d single pops, %0d errors", phase, deep_pops, one_pops,
               errors);

      // Reset in mid-traffic, then access in the first cycle after
      if (phase == 1) begin
        @(negedge clk);
        rst_n = 1'b0;
        deep_model.delete();
        one_model.delete();
        odd_model.delete();
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        $display("reset in mid-traffic");
      end
    end

    if (errors != 0 || deep_pops < 1000 || one_pops < 1000 || odd_pops < 1000) begin
      $display("FAIL tb_clm_fifo: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_fifo: %0d deep, %0d single and %0d three-entry pops", deep_pops,
             one_pops, odd_pops);
    $finish;
  end

endmodule
