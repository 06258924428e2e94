// Staging scrub address walker

module clm_stage_scrub #(
    parameter int unsigned ADDR_W = 13
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic [      15:0] interval,
    input  logic              port_read,
    input  logic              grant,
    output logic              scrub_valid,
    output logic [ADDR_W-1:0] scrub_addr
);

  logic              due_q;
  logic [      15:0] timer_q;
  logic [ADDR_W-1:0] addr_q;

  // Count down between reads, then wait for a cycle without a port read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q   <= 1'b0;
      timer_q <= '0;
      addr_q  <= '0;
    end else begin
      if (!enable || (interval == '0)) begin
        due_q   <= 1'b0;
        timer_q <= interval;
      end else if (scrub_valid && grant) begin
        due_q   <= 1'b0;
        timer_q <= interval;
        addr_q  <= addr_q + 1'b1;
      end else if (!due_q) begin
        if (timer_q <= 16'd1) begin
          due_q <= 1'b1;
        end else begin
          timer_q <= timer_q - 1'b1;
        end
      end
    end
  end

  assign scrub_valid = due_q && !port_read;
  assign scrub_addr  = addr_q;

endmodule
