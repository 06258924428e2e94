// Top-level checker

module clm_lmac_chk
  import clm_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic [AC_NUM-1:0] ring_wait,
    input logic              contending,
    input logic              tba_idle
);

  // Bound the wait of a category ring for the answer to its last PPDU. Once channel access
  // contends again, that answer is queued at the scoreboard, which takes it in an idle cycle
  // behind at most its other queued answers, table accesses, ring restarts and new records.
  // Only cycles in which both units are idle count, so completions held by a full completion
  // ring stretch the wait without limit.
  localparam int unsigned RING_WAIT_IDLE_MAX = 512;

  logic [AC_NUM-1:0][9:0] ring_wait_idle_q;

  // Count idle cycles of each wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wait_idle_q <= '0;
    end else begin
      for (int r = 0; r < AC_NUM; r++) begin
        if (!ring_wait[r]) begin
          ring_wait_idle_q[r] <= '0;
        end else if (contending && tba_idle && (ring_wait_idle_q[r] != '1)) begin
          ring_wait_idle_q[r] <= ring_wait_idle_q[r] + 10'd1;
        end
      end
    end
  end

  for (genvar r = 0; r < AC_NUM; r++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n)
                     32'(ring_wait_idle_q[r]) <= RING_WAIT_IDLE_MAX)
    else $error("category ring %0d waits past the answer to its PPDU", r);
  end

endmodule

bind clm_lmac clm_lmac_chk u_lmac_chk (
    .clk       (clk),
    .rst_n     (core_rst_n),
    .ring_wait (u_tx_agg.u_store.ring_wait_q),
    .contending(u_chan_access.u_txop.contending),
    .tba_idle  (tba_agg_event_idle)
);
