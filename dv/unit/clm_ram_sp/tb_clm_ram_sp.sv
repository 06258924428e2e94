// Single-port RAM wrapper unit test

module tb_clm_ram_sp;

  localparam int unsigned OPS = 40000;
  localparam int unsigned SHAPES = 4;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned reads_checked = 0;

  always #5 clk = ~clk;

  // Flop storage, two macros side by side, four macros deep, and an odd tiling
  localparam int unsigned WIDTH[SHAPES] = '{32, 78, 39, 100};
  localparam int unsigned DEPTH[SHAPES] = '{64, 2048, 8192, 300};
  localparam int unsigned MAX_W = 100;

  logic             req  [SHAPES];
  logic             we   [SHAPES];
  logic [     12:0] addr [SHAPES];
  logic [MAX_W-1:0] wdata[SHAPES];
  logic [MAX_W-1:0] rdata[SHAPES];

  for (genvar s = 0; s < SHAPES; s++) begin : g_dut
    localparam int unsigned W = WIDTH[s];
    localparam int unsigned D = DEPTH[s];
    logic [W-1:0] rdata_narrow;

    clm_ram_sp #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_dut (
        .clk(clk),
        .req(req[s]),
        .we(we[s]),
        .addr(addr[s][$clog2(D)-1:0]),
        .wdata(wdata[s][W-1:0]),
        .rdata(rdata_narrow)
    );

    assign rdata[s] = MAX_W'(rdata_narrow);
  end

  // Reference contents per shape
  logic [MAX_W-1:0] model       [SHAPES] [int unsigned];
  logic             pending     [SHAPES];
  logic [     12:0] pending_addr[SHAPES];

  always @(posedge clk) begin
    for (int s = 0; s < SHAPES; s++) begin
      if (pending[s]) begin
        reads_checked++;
        if (rdata[s] !== model[s][pending_addr[s]]) begin
          errors++;
          if (errors < 10) begin
            $display("error: shape %0d address %0d read %h, expected %h", s, pending_addr[s],
                     rdata[s], model[s][pending_addr[s]]);
          end
        end
      end
      pending[s] = req[s] && !we[s] && model[s].exists(32'(addr[s]));
      pending_addr[s] = addr[s];
      if (req[s] && we[s]) begin
        model[s][32'(addr[s])] = wdata[s] & ((MAX_W'(1) << WIDTH[s]) - 1);
      end
    end
  end

  initial begin
    for (int s = 0; s < SHAPES; s++) begin
      req[s] = 1'b0;
      we[s] = 1'b0;
      addr[s] = '0;
      wdata[s] = '0;
      pending[s] = 1'b0;
    end

    // Random reads and writes, reads biased toward written words
    for (int i = 0; i < OPS; i++) begin
      @(negedge clk);
      for (int s = 0; s < SHAPES; s++) begin
        req[s] = ($urandom_range(9) != 0);
        we[s] = (i < OPS / 4) ? ($urandom_range(3) != 0) : ($urandom_range(3) == 0);
        addr[s] = 13'($urandom_range(DEPTH[s] - 1));
        wdata[s] = {$urandom, $urandom, $urandom, $urandom};
      end
      if (i % 10000 == 9999) begin
        $display("%0d operations, %0d reads checked, %0d errors", i + 1, reads_checked, errors);
      end
    end
    @(negedge clk);
    for (int s = 0; s < SHAPES; s++) begin
      req[s] = 1'b0;
    end
    @(negedge clk);

    if (errors != 0 || reads_checked < OPS) begin
      $display("FAIL tb_clm_ram_sp: %0d errors, %0d reads checked", errors, reads_checked);
      $fatal(1);
    end
    $display("PASS tb_clm_ram_sp: %0d reads checked", reads_checked);
    $finish;
  end

endmodule
