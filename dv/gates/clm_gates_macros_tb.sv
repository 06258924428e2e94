// RAM wrappers on the macro models

`timescale 1ns / 1ps

module clm_gates_macros_tb;

  localparam int SP_WIDTH = 72;
  localparam int SP_DEPTH = 4096;
  localparam int RF_WIDTH = 100;
  localparam int RF_DEPTH = 128;
  localparam int OPERATIONS = 20000;

  logic                        clk = 1'b0;
  always #1 clk = !clk;

  logic                        tb_sp_req;
  logic                        tb_sp_we;
  logic [$clog2(SP_DEPTH)-1:0] tb_sp_addr;
  logic [        SP_WIDTH-1:0] tb_sp_wdata;
  logic [        SP_WIDTH-1:0] sp_tb_rdata;

  logic                        tb_rf_rd_en;
  logic [$clog2(RF_DEPTH)-1:0] tb_rf_rd_addr;
  logic [        RF_WIDTH-1:0] rf_tb_rd_data;
  logic                        tb_rf_wr_en;
  logic [$clog2(RF_DEPTH)-1:0] tb_rf_wr_addr;
  logic [        RF_WIDTH-1:0] tb_rf_wr_data;

  clm_ram_sp #(
      .WIDTH(SP_WIDTH),
      .DEPTH(SP_DEPTH)
  ) u_sp (
      .clk  (clk),
      .req  (tb_sp_req),
      .we   (tb_sp_we),
      .addr (tb_sp_addr),
      .wdata(tb_sp_wdata),
      .rdata(sp_tb_rdata)
  );

  clm_ram_1r1w #(
      .WIDTH(RF_WIDTH),
      .DEPTH(RF_DEPTH)
  ) u_rf (
      .clk    (clk),
      .rd_en  (tb_rf_rd_en),
      .rd_addr(tb_rf_rd_addr),
      .rd_data(rf_tb_rd_data),
      .wr_en  (tb_rf_wr_en),
      .wr_addr(tb_rf_wr_addr),
      .wr_data(tb_rf_wr_data)
  );

  logic [SP_WIDTH-1:0] sp_expected[SP_DEPTH];
  logic [RF_WIDTH-1:0] rf_expected[RF_DEPTH];
  bit                  sp_written  [SP_DEPTH];
  bit                  rf_written  [RF_DEPTH];

  int                  errors = 0;
  int                  sp_reads = 0;
  int                  rf_reads = 0;

  function automatic logic [127:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  initial begin
    bit                  sp_check;
    bit                  rf_check;
    logic [SP_WIDTH-1:0] sp_want;
    logic [RF_WIDTH-1:0] rf_want;

    $display("macros: %0d random operations on a %0dx%0d single-port and a %0dx%0d 1R1W RAM",
             OPERATIONS, SP_DEPTH, SP_WIDTH, RF_DEPTH, RF_WIDTH);
    tb_sp_req   = 1'b0;
    tb_sp_we    = 1'b0;
    tb_sp_addr  = '0;
    tb_sp_wdata = '0;
    tb_rf_rd_en = 1'b0;
    tb_rf_wr_en = 1'b0;
    tb_rf_rd_addr = '0;
    tb_rf_wr_addr = '0;
    tb_rf_wr_data = '0;
    sp_check = 1'b0;
    rf_check = 1'b0;

    for (int n = 0; n < OPERATIONS; n++) begin
      @(negedge clk);

      // Check the reads issued on the last edge
      if (sp_check && sp_tb_rdata !== sp_want) begin
        if (errors < 10) $display("macros: single-port read 0x%h, expected 0x%h", sp_tb_rdata, sp_want);
        errors++;
      end
      if (rf_check && rf_tb_rd_data !== rf_want) begin
        if (errors < 10) $display("macros: 1R1W read 0x%h, expected 0x%h", rf_tb_rd_data, rf_want);
        errors++;
      end

      // Draw the next single-port operation
      tb_sp_req   = $urandom_range(3) != 0;
      tb_sp_we    = $urandom_range(1);
      tb_sp_addr  = $urandom_range(SP_DEPTH - 1);
      tb_sp_wdata = SP_WIDTH'(random_word());
      sp_check    = tb_sp_req && !tb_sp_we && sp_written[tb_sp_addr];
      if (sp_check) begin
        sp_want = sp_expected[tb_sp_addr];
        sp_reads++;
      end
      if (tb_sp_req && tb_sp_we) begin
        sp_expected[tb_sp_addr] = tb_sp_wdata;
        sp_written[tb_sp_addr]  = 1'b1;
      end

      // Draw the next 1R1W operation, reads never on the word being written
      tb_rf_wr_en   = $urandom_range(1);
      tb_rf_wr_addr = $urandom_range(RF_DEPTH - 1);
      tb_rf_wr_data = RF_WIDTH'(random_word());
      tb_rf_rd_en   = $urandom_range(1);
      tb_rf_rd_addr = $urandom_range(RF_DEPTH - 1);
      if (tb_rf_wr_en && tb_rf_rd_addr == tb_rf_wr_addr) tb_rf_rd_addr = tb_rf_rd_addr + 1'b1;
      rf_check = tb_rf_rd_en && rf_written[tb_rf_rd_addr];
      if (rf_check) begin
        rf_want = rf_expected[tb_rf_rd_addr];
        rf_reads++;
      end
      if (tb_rf_wr_en) begin
        rf_expected[tb_rf_wr_addr] = tb_rf_wr_data;
        rf_written[tb_rf_wr_addr]  = 1'b1;
      end

      if (n % 5000 == 4999) $display("macros: %0d operations, %0d errors", n + 1, errors);
    end

    $display("macros: %0d single-port and %0d 1R1W reads checked, %0d errors", sp_reads,
             rf_reads, errors);
    $display("macros: %s", errors == 0 && sp_reads > 0 && rf_reads > 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
