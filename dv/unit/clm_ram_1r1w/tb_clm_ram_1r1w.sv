// One-read one-write RAM wrapper unit test

module tb_clm_ram_1r1w;

  localparam int unsigned OPS = 40000;
  localparam int unsigned SHAPES = 4;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned reads_checked = 0;

  always #5 clk = ~clk;

  // Flop storage, two register files deep, one shallow file, and two side by side
  localparam int unsigned WIDTH[SHAPES] = '{46, 64, 50, 100};
  localparam int unsigned DEPTH[SHAPES] = '{40, 256, 100, 64};
  localparam int unsigned MAX_W = 100;

  logic             rd_en  [SHAPES];
  logic [      7:0] rd_addr[SHAPES];
  logic [MAX_W-1:0] rd_data[SHAPES];
  logic             wr_en  [SHAPES];
  logic [      7:0] wr_addr[SHAPES];
  logic [MAX_W-1:0] wr_data[SHAPES];

  for (genvar s = 0; s < SHAPES; s++) begin : g_dut
    localparam int unsigned W = WIDTH[s];
    localparam int unsigned D = DEPTH[s];
    logic [W-1:0] rd_data_narrow;

    clm_ram_1r1w #(
        .WIDTH(W),
        .DEPTH(D)
    ) u_dut (
        .clk(clk),
        .rd_en(rd_en[s]),
        .rd_addr(rd_addr[s][$clog2(D)-1:0]),
        .rd_data(rd_data_narrow),
        .wr_en(wr_en[s]),
        .wr_addr(wr_addr[s][$clog2(D)-1:0]),
        .wr_data(wr_data[s][W-1:0])
    );

    assign rd_data[s] = MAX_W'(rd_data_narrow);
  end

  // Reference contents per shape
  logic [MAX_W-1:0] model       [SHAPES] [int unsigned];
  logic             pending     [SHAPES];
  logic [MAX_W-1:0] pending_data[SHAPES];
  logic [      7:0] pending_addr[SHAPES];

  always @(posedge clk) begin
    for (int s = 0; s < SHAPES; s++) begin
      if (pending[s]) begin
        reads_checked++;
        if (rd_data[s] !== pending_data[s]) begin
          errors++;
          if (errors < 10) begin
            $display("error: shape %0d address %0d read %h, expected %h", s, pending_addr[s],
                     rd_data[s], pending_data[s]);
          end
        end
      end

      // A read of the word written in the same cycle is not defined
      pending[s] = rd_en[s] && model[s].exists(32'(rd_addr[s])) &&
          !(wr_en[s] && wr_addr[s] == rd_addr[s]);
      pending_addr[s] = rd_addr[s];
      if (pending[s]) begin
        pending_data[s] = model[s][32'(rd_addr[s])];
      end
      if (wr_en[s]) begin
        model[s][32'(wr_addr[s])] = wr_data[s] & ((MAX_W'(1) << WIDTH[s]) - 1);
      end
    end
  end

  initial begin
    for (int s = 0; s < SHAPES; s++) begin
      rd_en[s]   = 1'b0;
      wr_en[s]   = 1'b0;
      rd_addr[s] = '0;
      wr_addr[s] = '0;
      wr_data[s] = '0;
      pending[s] = 1'b0;
    end

    // Random reads and writes in the same cycles
    for (int i = 0; i < OPS; i++) begin
      @(negedge clk);
      for (int s = 0; s < SHAPES; s++) begin
        rd_en[s]   = ($urandom_range(3) != 0);
        wr_en[s]   = (i < OPS / 4) ? 1'b1 : ($urandom_range(1) == 0);
        rd_addr[s] = 8'($urandom_range(DEPTH[s] - 1));
        wr_addr[s] = 8'($urandom_range(DEPTH[s] - 1));
        wr_data[s] = {$urandom, $urandom, $urandom, $urandom};
      end
      if (i % 10000 == 9999) begin
        $display("%0d operations, %0d reads checked, %0d errors", i + 1, reads_checked, errors);
      end
    end
    @(negedge clk);
    for (int s = 0; s < SHAPES; s++) begin
      rd_en[s] = 1'b0;
      wr_en[s] = 1'b0;
    end
    @(negedge clk);

    if (errors != 0 || reads_checked < OPS) begin
      $display("FAIL tb_clm_ram_1r1w: %0d errors, %0d reads checked", errors, reads_checked);
      $fatal(1);
    end
    $display("PASS tb_clm_ram_1r1w: %0d reads checked", reads_checked);
    $finish;
  end

endmodule
