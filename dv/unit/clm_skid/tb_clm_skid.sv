// Skid buffer unit test

module tb_clm_skid;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  clm_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  logic [WIDTH-1:0] model[$];
  int unsigned pops = 0;
  int unsigned full_rate_run = 0;
  int unsigned longest_run = 0;
  int unsigned ready_pct = 50;

  // Compare against the queue at each edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_skid watchdog");
      $fatal(1);
    end
    if (rst_n) begin
      if (model.size() > 2) begin
        errors++;
        $display("error: %0d words held", model.size());
      end
      if (out_valid && out_ready) begin
        if (out_data != model[0]) begin
          errors++;
          $display("error: data %h, model %h", out_data, model[0]);
        end
        void'(model.pop_front());
        pops++;
        full_rate_run <= full_rate_run + 1;
        if (full_rate_run + 1 > longest_run) begin
          longest_run <= full_rate_run + 1;
        end
      end else begin
        full_rate_run <= 0;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  end

  initial begin
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Run random traffic, then a streaming phase at full rate
    for (int phase = 0; phase < 3; phase++) begin
      ready_pct = (phase == 2) ? 100 : 50;
      for (int i = 0; i < CYCLES / 3; i++) begin
        @(posedge clk);
        in_valid  <= (phase == 2) ? 1'b1 : 1'(($urandom_range(99) < 60));
        in_data   <= WIDTH'($urandom);
        out_ready <= ($urandom_range(99) < ready_pct);
      end
      $display("phase %0d: %0d pops, %0d errors", phase, pops, errors);

      // Reset in mid-traffic, then access in the first cycle after
      if (phase == 0) begin
        @(negedge clk);
        rst_n = 1'b0;
        model.delete();
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        $display("reset in mid-traffic");
      end
    end

    if (errors != 0 || longest_run < CYCLES / 3 - 4) begin
      $display("FAIL tb_clm_skid: %0d errors, longest full-rate run %0d", errors, longest_run);
      $fatal(1);
    end
    $display("PASS tb_clm_skid: %0d pops, longest full-rate run %0d", pops, longest_run);
    $finish;
  end

endmodule
