// RAM FIFO checker

module clm_fifo_ram_chk #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input logic [      WIDTH-1:0] in_data,
    input logic                   out_valid,
    input logic                   out_ready,
    input logic [      WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH):0] count,
    input logic [$clog2(DEPTH):0] stored_q,
    input logic                   inflight_q,
    input logic [            2:0] buffer_count,
    input logic                   buffer_in_ready
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;

  logic push;
  logic pop;
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Bounds
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);

  // Every word is in the RAM, in flight or in the output buffer
  a_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(count) == 32'(stored_q) + 32'(inflight_q) + 32'(buffer_count));

  // A word in flight always lands in a free buffer place
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> buffer_in_ready);

  // While the RAM holds words, two or more are in the buffer or in flight, so the output never
  // waits on a RAM read
  a_ram_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stored_q != '0 |-> (32'(buffer_count) + 32'(inflight_q)) >= 2);

  // Output holds until taken
  logic             hold_q;
  logic [WIDTH-1:0] held_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= out_data;
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_q |-> out_valid && (out_data == held_data_q));

  // Words leave in the order they came. The shadow starts at a reset, because an edge before
  // the first reset can pop a power-up word that was never pushed (a reset taken from a flop
  // can power up released). The check is an assertion, so it obeys $assertoff like the rest.
  logic [WIDTH-1:0] shadow[$];
  logic             shadow_valid_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
      shadow_valid_q <= 1'b1;
    end else if (shadow_valid_q) begin
      if (pop) begin
        a_order :
        assert (shadow.size() != 0 && shadow[0] === out_data)
        else $error("RAM FIFO word out of order");
        if (shadow.size() != 0) begin
          void'(shadow.pop_front());
        end
      end
      if (push) begin
        shadow.push_back(in_data);
      end
    end
  end

endmodule

bind clm_fifo_ram clm_fifo_ram_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_ram_chk (.*);
