// Synchronous FIFO in a RAM

module clm_fifo_ram #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [      WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH):0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned BUFFER_DEPTH = 3;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH) + 1;

  logic [         PTR_W-1:0] write_ptr_q;
  logic [         PTR_W-1:0] read_ptr_q;
  logic [       COUNT_W-1:0] stored_q;
  logic [       COUNT_W-1:0] count_q;
  logic                      inflight_q;
  logic                      bypass_q;
  logic [         WIDTH-1:0] bypass_data_q;
  logic                      buffer_room;
  logic                      ram_read;
  logic                      ram_write;
  logic                      bypass;
  logic [         WIDTH-1:0] ram_rd_data;
  logic                      push;
  logic                      pop;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  logic                      buffer_in_ready;
  logic [         WIDTH-1:0] buffer_in_data;

  // Handshakes over the RAM, the word in flight and the output buffer together
  assign in_ready = (count_q != COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count = count_q;

  // Move one word a cycle toward the output buffer from registered counts only, so out_ready
  // does not reach the RAM. A word pushed while the RAM is empty skips it and takes the place in
  // flight that a RAM read would take, so it reaches the output two cycles after its push.
  assign buffer_room = (BUFFER_COUNT_W'(buffer_count) + BUFFER_COUNT_W'(inflight_q)) <
                       BUFFER_COUNT_W'(BUFFER_DEPTH);
  assign ram_read = (stored_q != '0) && buffer_room;
  assign bypass = push && (stored_q == '0) && buffer_room;
  assign ram_write = push && !bypass;

  // Advance pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      count_q <= '0;
      inflight_q <= 1'b0;
      bypass_q <= 1'b0;
    end else begin
      inflight_q <= ram_read || bypass;
      bypass_q   <= bypass;
      if (ram_write) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (ram_write != ram_read) begin
        stored_q <= ram_write ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Hold a word that skips the RAM
  always_ff @(posedge clk) begin
    if (bypass) begin
      bypass_data_q <= in_data;
    end
  end

  // Storage
  clm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (ram_read),
      .rd_addr(read_ptr_q),
      .rd_data(ram_rd_data),
      .wr_en  (ram_write),
      .wr_addr(write_ptr_q),
      .wr_data(in_data)
  );

  // Output buffer
  assign buffer_in_data = bypass_q ? bypass_data_q : ram_rd_data;

  clm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BUFFER_DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight_q),
      .in_ready (buffer_in_ready),
      .in_data  (buffer_in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (buffer_count)
  );

endmodule
