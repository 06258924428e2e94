// SRAM macro models for gate-level simulation

module clm_gates_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] storage_q[DEPTH];

  // Hold read data until the next read, as the RAM wrapper expects
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      storage_q[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= storage_q[addr_in];
    end else if (ce_in !== 1'b0) begin
      // An unknown enable or address may have hit any word
      if (we_in !== 1'b0) begin
        for (int i = 0; i < DEPTH; i++) storage_q[i] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule

module clm_gates_regfile #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     rclk,
    input  logic                     wclk,
    input  logic                     ren_in,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] storage_q[DEPTH];

  // Write the masked bits
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      storage_q[waddr_in] <= (wdata_in & wmask_in) | (storage_q[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int i = 0; i < DEPTH; i++) storage_q[i] <= 'x;
    end
  end

  // Read the old word, unknown when the same word is written
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || ^waddr_in === 1'bx)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= storage_q[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule

module fakeram7_2048x39 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [ 10:0] addr_in,
    input  logic [ 38:0] wd_in,
    output logic [ 38:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(2048), .WIDTH(39)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(256), .WIDTH(256)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(64), .WIDTH(256)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(256), .WIDTH(128)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram_256x64 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [ 63:0] wd_in,
    output logic [ 63:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(256), .WIDTH(64)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_128x64 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  6:0] addr_in,
    input  logic [ 63:0] wd_in,
    output logic [ 63:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(128), .WIDTH(64)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [ 31:0] wd_in,
    output logic [ 31:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(256), .WIDTH(32)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeram7_256x34 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [ 33:0] wd_in,
    output logic [ 33:0] rd_out
);
  clm_gates_ram_sp #(.DEPTH(256), .WIDTH(34)) u_ram (
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in), .rd_out(rd_out)
  );
endmodule

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  clm_gates_regfile #(.DEPTH(128), .WIDTH(64)) u_regfile (
      .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .wen_in(wen_in), .raddr_in(raddr_in),
      .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in), .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  clm_gates_regfile #(.DEPTH(64), .WIDTH(64)) u_regfile (
      .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .wen_in(wen_in), .raddr_in(raddr_in),
      .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in), .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);
  clm_gates_regfile #(.DEPTH(32), .WIDTH(46)) u_regfile (
      .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .wen_in(wen_in), .raddr_in(raddr_in),
      .waddr_in(waddr_in), .wdata_in(wdata_in), .wmask_in(wmask_in), .rdata_out(rdata_out)
  );
endmodule
