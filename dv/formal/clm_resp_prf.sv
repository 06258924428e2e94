// Response generator proofs

module clm_resp_prf
  import clm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        rsp_at_req_valid,
    input logic        at_rsp_req_ready,
    input logic        at_rsp_rsp_valid,
    input at_rsp_t     at_rsp_rsp,
    input logic        rsp_ror_ba_req_valid,
    input logic        ror_rsp_ba_valid,
    input logic        rsp_agg_ctrl_valid,
    input ctrl_frame_t rsp_agg_ctrl,
    input logic        agg_rsp_ctrl_ready,
    input logic        rsp_ca_nav_busy,
    input logic        rsp_ca_resp_busy,
    input logic        response_start
);

  // Neighbour latencies taken as given. The bitmap answer may come in any cycle after its
  // request, before or after the air-time request is taken.
  localparam int unsigned AT_READY_MAX = 16;
  localparam int unsigned AT_ANSWER_MAX = 40;
  localparam int unsigned BA_ANSWER_MAX = 8;
  localparam int unsigned CTRL_READY_MAX = 64;
  localparam int unsigned RESPONSE_BOUND = AT_READY_MAX + AT_ANSWER_MAX + CTRL_READY_MAX + 2;
  localparam int unsigned WAIT_W = 8;

  logic              started_q;
  logic              at_open_q;
  logic [WAIT_W-1:0] at_answer_wait_q;
  logic [WAIT_W-1:0] at_ready_wait_q;
  logic              ba_open_q;
  logic [WAIT_W-1:0] ba_wait_q;
  logic [WAIT_W-1:0] ctrl_wait_q;
  logic              waiting_q;
  logic [WAIT_W-1:0] wait_q;
  logic              at_answer;

  // Hold reset in the first cycle only
  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  assign at_answer = at_rsp_rsp_valid && (at_rsp_rsp.tag == '0);

  // Track the air-time request and its answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_open_q <= 1'b0;
      at_answer_wait_q <= '0;
    end else begin
      if (rsp_at_req_valid && at_rsp_req_ready) begin
        at_open_q <= 1'b1;
        at_answer_wait_q <= '0;
      end else if (at_answer) begin
        at_open_q <= 1'b0;
      end else if (at_open_q) begin
        at_answer_wait_q <= at_answer_wait_q + 1'b1;
      end
    end
  end

  // Count cycles of an air-time request not yet taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_ready_wait_q <= '0;
    end else begin
      at_ready_wait_q <= (rsp_at_req_valid && !at_rsp_req_ready) ? at_ready_wait_q + 1'b1 : '0;
    end
  end

  // Track the bitmap read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ba_open_q <= 1'b0;
      ba_wait_q <= '0;
    end else begin
      if (rsp_ror_ba_req_valid) begin
        ba_open_q <= 1'b1;
        ba_wait_q <= '0;
      end else if (ror_rsp_ba_valid) begin
        ba_open_q <= 1'b0;
      end else if (ba_open_q) begin
        ba_wait_q <= ba_wait_q + 1'b1;
      end
    end
  end

  // Track the framer hand-over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_wait_q <= '0;
    end else begin
      ctrl_wait_q <= (rsp_agg_ctrl_valid && !agg_rsp_ctrl_ready) ? ctrl_wait_q + 1'b1 : '0;
    end
  end

  // Constrain the neighbours to their stated latencies
  always_comb begin
    if (rst_n) begin
      if (at_ready_wait_q >= WAIT_W'(AT_READY_MAX - 1)) begin
        assume (!rsp_at_req_valid || at_rsp_req_ready);
      end
      if (at_answer) begin
        assume (at_open_q);
      end
      if (at_open_q && (at_answer_wait_q >= WAIT_W'(AT_ANSWER_MAX - 1))) begin
        assume (at_answer);
      end
      if (ror_rsp_ba_valid) begin
        assume (ba_open_q && !rsp_ror_ba_req_valid);
      end
      if (ba_open_q && (ba_wait_q >= WAIT_W'(BA_ANSWER_MAX - 1))) begin
        assume (ror_rsp_ba_valid);
      end
      if (ctrl_wait_q >= WAIT_W'(CTRL_READY_MAX - 1)) begin
        assume (!rsp_agg_ctrl_valid || agg_rsp_ctrl_ready);
      end
    end
  end

  // Count cycles from the receive end to the hand-over or the CTS drop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (response_start) begin
        waiting_q <= 1'b1;
        wait_q <= '0;
      end else if (waiting_q && (!rsp_ca_resp_busy || (rsp_agg_ctrl_valid && agg_rsp_ctrl_ready))) begin
        waiting_q <= 1'b0;
      end else if (waiting_q) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Check both properties
  always_comb begin
    if (rst_n) begin
      response_bound : assert (!waiting_q || (wait_q < WAIT_W'(RESPONSE_BOUND)));
      cts_nav_idle :
      assert (!(rsp_agg_ctrl_valid && (rsp_agg_ctrl.kind == CTRL_CTS)) || !rsp_ca_nav_busy);
    end
  end

endmodule

bind clm_resp clm_resp_prf u_prf (
    .clk                 (clk),
    .rst_n               (rst_n),
    .rsp_at_req_valid    (rsp_at_req_valid),
    .at_rsp_req_ready    (at_rsp_req_ready),
    .at_rsp_rsp_valid    (at_rsp_rsp_valid),
    .at_rsp_rsp          (at_rsp_rsp),
    .rsp_ror_ba_req_valid(rsp_ror_ba_req_valid),
    .ror_rsp_ba_valid    (ror_rsp_ba_valid),
    .rsp_agg_ctrl_valid  (rsp_agg_ctrl_valid),
    .rsp_agg_ctrl        (rsp_agg_ctrl),
    .agg_rsp_ctrl_ready  (agg_rsp_ctrl_ready),
    .rsp_ca_nav_busy     (rsp_ca_nav_busy),
    .rsp_ca_resp_busy    (rsp_ca_resp_busy),
    .response_start      (start)
);
