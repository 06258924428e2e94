// RAM FIFO unit test

module tb_clm_fifo_ram;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = 100000;
  localparam int unsigned LATENCY = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  // A deep instance and one whose depth is not a power of two
  logic             deep_in_valid;
  logic             deep_in_ready;
  logic [WIDTH-1:0] deep_in_data;
  logic             deep_out_valid;
  logic             deep_out_ready;
  logic [WIDTH-1:0] deep_out_data;
  logic [      5:0] deep_count;

  logic             odd_in_valid;
  logic             odd_in_ready;
  logic [WIDTH-1:0] odd_in_data;
  logic             odd_out_valid;
  logic             odd_out_ready;
  logic [WIDTH-1:0] odd_out_data;
  logic [      3:0] odd_count;

  // An instance whose reset powers up released, as a reset taken from a flop can, so that its
  // first edge runs on power-up state
  logic             powered_q = 1'b0;
  logic             power_rst_n;
  logic             power_in_valid;
  logic             power_in_ready;
  logic [WIDTH-1:0] power_in_data;
  logic             power_out_valid;
  logic             power_out_ready;
  logic [WIDTH-1:0] power_out_data;
  logic [      3:0] power_count;
  int unsigned      power_up_pops = 0;

  always @(posedge clk) begin
    powered_q <= 1'b1;
  end

  assign power_rst_n = rst_n || !powered_q;

  clm_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(32)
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

  clm_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(6)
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

  clm_fifo_ram #(
      .WIDTH(WIDTH),
      .DEPTH(8)
  ) u_power (
      .clk(clk),
      .rst_n(power_rst_n),
      .in_valid(power_in_valid),
      .in_ready(power_in_ready),
      .in_data(power_in_data),
      .out_valid(power_out_valid),
      .out_ready(power_out_ready),
      .out_data(power_out_data),
      .count(power_count)
  );

  // Each model entry keeps its word and the cycle it was pushed in
  typedef struct {
    logic [WIDTH-1:0] data;
    int unsigned      cycle;
  } entry_t;

  entry_t deep_model[$];
  entry_t odd_model[$];
  entry_t power_model[$];
  int unsigned deep_pops = 0;
  int unsigned odd_pops = 0;
  int unsigned power_pops = 0;
  int unsigned deep_full = 0;
  int unsigned push_bias = 50;
  int unsigned pop_bias = 50;

  // Drive new stimulus after each edge
  task automatic drive();
    deep_in_valid <= ($urandom_range(99) < push_bias);
    deep_in_data <= WIDTH'($urandom);
    deep_out_ready <= ($urandom_range(99) < pop_bias);
    odd_in_valid <= ($urandom_range(99) < push_bias);
    odd_in_data <= WIDTH'($urandom);
    odd_out_ready <= ($urandom_range(99) < pop_bias);
    power_in_valid <= ($urandom_range(99) < push_bias);
    power_in_data <= WIDTH'($urandom);
    power_out_ready <= ($urandom_range(99) < pop_bias);
  endtask

  // Check one instance against its queue: count, order, and a word ready once it is two cycles
  // old
  task automatic compare(input string name, input int unsigned depth, input int unsigned count,
                         input logic in_valid, input logic in_ready,
                         input logic [WIDTH-1:0] in_data, input logic out_valid,
                         input logic out_ready, input logic [WIDTH-1:0] out_data,
                         ref entry_t model[$], ref int unsigned pops);
    if (count != model.size()) begin
      errors++;
      $display("error: %s count %0d, model %0d", name, count, model.size());
    end
    if (in_ready != (model.size() < depth)) begin
      errors++;
      $display("error: %s ready %0d with %0d words", name, in_ready, model.size());
    end
    if ((model.size() != 0) && (cycle >= model[0].cycle + LATENCY) && !out_valid) begin
      errors++;
      $display("error: %s word pushed in cycle %0d not ready in cycle %0d", name, model[0].cycle,
               cycle);
    end
    if (out_valid && out_ready) begin
      if ((model.size() == 0) || (out_data != model[0].data)) begin
        errors++;
        $display("error: %s data %h out of order", name, out_data);
      end
      if (model.size() != 0) void'(model.pop_front());
      pops++;
    end
    if (in_valid && in_ready) begin
      model.push_back('{data: in_data, cycle: cycle});
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_fifo_ram watchdog");
      $fatal(1);
    end
    if (!powered_q && power_out_valid && power_out_ready) power_up_pops++;
    if (rst_n) begin
      if (deep_count == 6'd32) deep_full++;
      compare("deep", 32, deep_count, deep_in_valid, deep_in_ready, deep_in_data, deep_out_valid,
              deep_out_ready, deep_out_data, deep_model, deep_pops);
      compare("six-entry", 6, odd_count, odd_in_valid, odd_in_ready, odd_in_data, odd_out_valid,
              odd_out_ready, odd_out_data, odd_model, odd_pops);
      compare("power-up", 8, power_count, power_in_valid, power_in_ready, power_in_data,
              power_out_valid, power_out_ready, power_out_data, power_model, power_pops);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  initial begin
    // Check from the first reset on, as the top-level bench does, because the power-up state
    // is random
    $assertoff;

    // Leave a word in the output buffer at power-up and take it on the first edge
    u_power.u_buffer.count_q = 3'd1;
    power_in_valid = 1'b0;
    power_in_data = '0;
    power_out_ready = 1'b1;
    deep_in_valid = 1'b0;
    deep_out_ready = 1'b0;
    odd_in_valid = 1'b0;
    odd_out_ready = 1'b0;
    deep_in_data = '0;
    odd_in_data = '0;
    repeat (3) @(posedge clk);
    $asserton;
    rst_n <= 1'b1;
    $display("tb: %0d pop on the power-up edge, reset released", power_up_pops);

    // Run random traffic in phases: balanced, filling, draining, then a full queue drained
    // every cycle
    for (int phase = 0; phase < 4; phase++) begin
      push_bias = (phase == 0) ? 50 : (phase == 1) ? 85 : (phase == 2) ? 15 : 100;
      pop_bias  = (phase == 0) ? 50 : (phase == 1) ? 15 : (phase == 2) ? 85 : 100;
      for (int i = 0; i < CYCLES / 4; i++) begin
        @(posedge clk);
        drive();
      end
      $display("tb: phase %0d, %0d deep, %0d six-entry and %0d power-up pops, %0d errors", phase,
               deep_pops, odd_pops, power_pops, errors);

      // Reset in mid-traffic, then access in the first cycle after
      if (phase == 1) begin
        @(negedge clk);
        rst_n = 1'b0;
        deep_model.delete();
        odd_model.delete();
        power_model.delete();
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        $display("tb: reset in mid-traffic");
      end
    end

    if (errors != 0 || deep_pops < 5000 || odd_pops < 5000 || power_pops < 5000 ||
        deep_full == 0 || power_up_pops != 1) begin
      $display("FAIL tb_clm_fifo_ram: %0d errors, deep queue full in %0d cycles, %0d power-up pops",
               errors, deep_full, power_up_pops);
      $fatal(1);
    end
    $display("PASS tb_clm_fifo_ram: %0d deep and %0d six-entry pops, deep queue full in %0d cycles",
             deep_pops, odd_pops, deep_full);
    $finish;
  end

endmodule
