// Builder RAM queue

module clm_tx_build_queue #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Entries in
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic [      WIDTH-1:0] in_data,
    output logic [$clog2(DEPTH)+1:0] count,

    // Entries out, from a register loaded one cycle after the RAM read
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 2;

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic               read_pending_q;
  logic               out_valid_q;
  logic [  WIDTH-1:0] out_q;
  logic [  WIDTH-1:0] rd_data;
  logic               push;
  logic               rd_en;
  logic               pop;

  // Handshakes
  assign in_ready = (stored_q < COUNT_W'(DEPTH));
  assign push = in_valid && in_ready;
  assign pop = out_valid_q && out_ready;
  assign out_valid = out_valid_q;
  assign out_data = out_q;
  assign count = stored_q + COUNT_W'(read_pending_q) + COUNT_W'(out_valid_q);

  // Read the next entry once the output register will be free
  assign rd_en = (stored_q != '0) && !read_pending_q && (!out_valid_q || pop);

  clm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(read_ptr_q),
      .rd_data(rd_data),
      .wr_en  (push),
      .wr_addr(write_ptr_q),
      .wr_data(in_data)
  );

  // Advance pointers and the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (rd_en) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push != rd_en) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
      read_pending_q <= rd_en;
      if (read_pending_q) begin
        out_valid_q <= 1'b1;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending_q) begin
      out_q <= rd_data;
    end
  end

endmodule
