// Transmit scoreboard counter events

module clm_tba_count
  import clm_pkg::*;
#(
    parameter int unsigned PENDING_W = 12
) (
    input logic clk,
    input logic rst_n,

    // MPDUs of one written event
    input logic                retry_valid,
    input logic [WIN_SIZE-1:0] retry_mask,
    input logic                drop_valid,
    input logic [WIN_SIZE-1:0] drop_mask,

    // One pulse per MPDU toward the counters
    output logic [TBA_REG_EV_W-1:0] tba_reg_event,
    output logic                    pending_full
);

  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  logic [   WIN_W:0] retry_added_q;
  logic [   WIN_W:0] drop_added_q;
  logic [PENDING_W-1:0] retry_pending_q;
  logic [PENDING_W-1:0] drop_pending_q;

  function automatic logic [WIN_W:0] ones(input logic [WIN_SIZE-1:0] mask);
    logic [WIN_W:0] total;
    total = '0;
    for (int i = 0; i < WIN_SIZE; i++) begin
      total = total + (WIN_W + 1)'(mask[i]);
    end
    return total;
  endfunction

  // Add one emitted pulse less, and hold at the top rather than wrap
  function automatic logic [PENDING_W-1:0] step(input logic [PENDING_W-1:0] pending,
                                                input logic [WIN_W:0] added);
    logic [PENDING_W:0] total;
    total = {1'b0, pending} + (PENDING_W + 1)'(added) - (PENDING_W + 1)'(pending != '0);
    return total[PENDING_W] ? PENDING_MAX : total[PENDING_W-1:0];
  endfunction

  // Count the MPDUs of each event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_added_q <= '0;
      drop_added_q  <= '0;
    end else begin
      retry_added_q <= retry_valid ? ones(retry_mask) : '0;
      drop_added_q  <= drop_valid ? ones(drop_mask) : '0;
    end
  end

  // Emit the counts one pulse per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_pending_q <= '0;
      drop_pending_q  <= '0;
      tba_reg_event   <= '0;
    end else begin
      retry_pending_q <= step(retry_pending_q, retry_added_q);
      drop_pending_q <= step(drop_pending_q, drop_added_q);
      tba_reg_event[TBA_REG_EV_RETRY] <= (retry_pending_q != '0);
      tba_reg_event[TBA_REG_EV_DROP] <= (drop_pending_q != '0);
    end
  end

  assign pending_full = (retry_pending_q == PENDING_MAX) || (drop_pending_q == PENDING_MAX);

endmodule
