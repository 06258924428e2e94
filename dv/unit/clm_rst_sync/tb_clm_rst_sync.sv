// Reset synchronizer unit test

module tb_clm_rst_sync;

  localparam int unsigned TRIALS = 200;

  logic clk = 1'b0;
  logic rst_n_async = 1'b1;
  logic rst_n_sync;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  clm_rst_sync u_dut (
      .clk(clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync(rst_n_sync)
  );

  initial begin
    #1;
    rst_n_async = 1'b0;
    repeat (2) @(posedge clk);

    // Release away from the clock edge, count edges to release, then assert mid-cycle
    for (int trial = 0; trial < TRIALS; trial++) begin
      int unsigned edges;
      @(negedge clk);
      #($urandom_range(3) + 1);
      rst_n_async = 1'b1;
      edges = 0;
      while (!rst_n_sync && edges < 10) begin
        @(posedge clk);
        #1;
        edges++;
      end
      if (edges != 2) begin
        errors++;
        $display("error: trial %0d released after %0d edges", trial, edges);
      end
      repeat ($urandom_range(5)) @(posedge clk);
      @(negedge clk);
      #($urandom_range(3) + 1);
      rst_n_async = 1'b0;
      #1;
      if (rst_n_sync) begin
        errors++;
        $display("error: trial %0d output stayed high", trial);
      end
      if (trial % 50 == 49) begin
        $display("trial %0d: %0d errors", trial + 1, errors);
      end
    end

    if (errors != 0) begin
      $display("FAIL tb_clm_rst_sync: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_rst_sync: %0d trials", TRIALS);
    $finish;
  end

endmodule
