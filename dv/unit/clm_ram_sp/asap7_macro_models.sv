// Simulation models of the ASAP7 SRAM macros

module fakeram7_2048x39 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] storage_q[2048];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] storage_q[256];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram7_64x256 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [5:0] addr_in,
    input logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] storage_q[64];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram_256x128 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] storage_q[256];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram_256x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] storage_q[256];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram7_128x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [6:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] storage_q[128];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram7_256x32 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] storage_q[256];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeram7_256x34 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  logic [33:0] storage_q[256];

  // Write or read one word
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      storage_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= storage_q[addr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic wen_in,
    input logic [6:0] raddr_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] storage_q[128];

  // Write under the bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_q[raddr_in];
    end
  end

endmodule

module fakeregfile_64x64 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic wen_in,
    input logic [5:0] raddr_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] storage_q[64];

  // Write under the bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_q[raddr_in];
    end
  end

endmodule

module fakeregfile_32x46 (
    input logic rclk,
    input logic wclk,
    input logic ren_in,
    input logic wen_in,
    input logic [4:0] raddr_in,
    input logic [4:0] waddr_in,
    input logic [45:0] wdata_in,
    input logic [45:0] wmask_in,
    output logic [45:0] rdata_out
);

  logic [45:0] storage_q[32];

  // Write under the bit mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage_q[waddr_in] <= (storage_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= storage_q[raddr_in];
    end
  end

endmodule
