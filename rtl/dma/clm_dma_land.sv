// Host DMA landing FIFO with reserved space

module clm_dma_land #(
    parameter int unsigned WIDTH = 130,
    parameter int unsigned DEPTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Space taken when a read is issued
    input  logic                   reserve_valid,
    input  logic [            4:0] reserve_beats,
    output logic [$clog2(DEPTH):0] space,

    // Beats from the R channel, never refused
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,

    // Beats toward the client
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] used_q;
  logic               read_valid_q;
  logic               ram_read;
  logic [  WIDTH-1:0] ram_rd_data;
  logic               pop;
  logic [        1:0] out_count;
  logic               out_fifo_ready;

  // Count reserved and held beats
  assign pop   = out_valid && out_ready;
  assign space = COUNT_W'(DEPTH) - used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
    end else if (reserve_valid || pop) begin
      used_q <= used_q + (reserve_valid ? COUNT_W'(reserve_beats) : '0) - COUNT_W'(pop);
    end
  end

  // Read ahead while the output buffer has room
  assign ram_read = (stored_q != '0) && ((32'(out_count) + 32'(read_valid_q) - 32'(pop)) < 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= ram_read;
      if (push_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_valid != ram_read) begin
        stored_q <= push_valid ? stored_q + 1'b1 : stored_q - 1'b1;
      end
    end
  end

  // Landing storage
  clm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(push_valid),
      .wr_addr(write_ptr_q),
      .wr_data(push_data),
      .rd_en(ram_read),
      .rd_addr(read_ptr_q),
      .rd_data(ram_rd_data)
  );

  // Two-entry output buffer
  clm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid_q),
      .in_ready(out_fifo_ready),
      .in_data(ram_rd_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(out_count)
  );

endmodule
