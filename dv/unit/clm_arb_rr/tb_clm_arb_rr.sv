// Round-robin arbiter unit test

module tb_clm_arb_rr;

  localparam int unsigned N = 5;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned WATCHDOG = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic         accept;

  clm_arb_rr #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .grant(grant),
      .accept(accept)
  );

  // Reference pointer: the requester after the last accepted one goes first
  int unsigned next_first = 0;
  int unsigned wins[N];
  int unsigned waited[N];
  int unsigned longest_wait = 0;

  function automatic logic [N-1:0] expected_grant(logic [N-1:0] requests, int unsigned first);
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned i;
      i = (first + k) % N;
      if (requests[i]) begin
        return N'(1) << i;
      end
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_arb_rr watchdog");
      $fatal(1);
    end
    if (rst_n) begin
      if (grant != expected_grant(req, next_first)) begin
        errors++;
        $display("error: req %b grant %b, expected %b", req, grant, expected_grant(req, next_first
                 ));
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (req[i] && !(grant[i] && accept)) begin
          waited[i]++;
          if (waited[i] > longest_wait) begin
            longest_wait = waited[i];
          end
        end else begin
          waited[i] = 0;
        end
        if (grant[i] && accept) begin
          wins[i]++;
          next_first = (i + 1) % N;
        end
      end
    end
  end

  initial begin
    req = '0;
    accept = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Random requests with held requests in half the phases
    for (int phase = 0; phase < 4; phase++) begin
      for (int i = 0; i < CYCLES / 4; i++) begin
        @(posedge clk);
        if (phase % 2 == 0) begin
          req <= N'($urandom);
        end else begin
          req <= req | N'($urandom) & N'($urandom);
          if (grant != '0 && accept) begin
            req <= (req & ~grant) | (N'($urandom) & N'($urandom));
          end
        end
        accept <= ($urandom_range(99) < 70);
      end
      $display("phase %0d: longest wait %0d cycles, %0d errors", phase, longest_wait, errors);

      // Reset in mid-traffic, then a request in the first cycle after
      if (phase == 1) begin
        @(negedge clk);
        rst_n = 1'b0;
        next_first = 0;
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        $display("reset in mid-traffic");
      end
    end

    for (int unsigned i = 0; i < N; i++) begin
      if (wins[i] < CYCLES / (4 * N)) begin
        errors++;
        $display("error: requester %0d won %0d times", i, wins[i]);
      end
    end
    if (errors != 0) begin
      $display("FAIL tb_clm_arb_rr: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_arb_rr: longest wait %0d cycles", longest_wait);
    $finish;
  end

endmodule
