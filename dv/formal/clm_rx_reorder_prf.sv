// Receive reorder proofs

module clm_rx_reorder_prf
  import clm_pkg::*;
#(
    parameter int unsigned SESSIONS = 2,
    parameter int unsigned WINDOW   = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             reg_ror_tbl_wr_valid,
    input tbl_wr_t                          reg_ror_tbl_wr,
    input logic                             ror_reg_tbl_wr_ready,
    input logic                             dag_ror_req_valid,
    input ror_req_t                         dag_ror_req,
    input logic                             rsp_ror_ba_req_valid,
    input logic        [        SESS_W-1:0] rsp_ror_ba_req_session,
    input logic                             ba_waiting,
    input logic                             dma_ror_result_valid,
    input logic                             ror_dma_result_ready,
    input ror_result_t                      dma_ror_result,
    input ror_key_t                         dma_ror_result_key,
    input logic                             reg_ror_tbl_rd_valid,
    input logic                             write_valid,
    input logic        [        SESS_W-1:0] write_session,
    input logic        [               3:0] write_kind,
    input logic        [          SN_W-1:0] write_sn,
    input ror_answer_e                      write_answer,
    input logic                             write_state_write,
    input logic        [          SN_W-1:0] write_start,
    input logic                             write_flushed,
    input logic                             slot_read,
    input logic        [        SESS_W-1:0] slot_session,
    input logic        [$clog2(WINDOW)-1:0] slot_index,
    input logic                             release_push,
    input logic        [          SN_W-1:0] release_sn
);

  localparam int unsigned SLOT_W = $clog2(WINDOW);
  localparam int unsigned HALF = SN_MOD / 2;
  localparam logic [3:0] KIND_COMMIT = 4'd1;
  localparam logic [3:0] KIND_BAR = 4'd2;
  localparam logic [3:0] KIND_SWEEP = 4'd8;
  localparam logic [SESS_GEN_W-1:0] FIRST_GEN = SESS_GEN_W'(1);
  localparam logic [SN_W-1:0] FIRST_SN = SN_W'(4092);
  localparam logic [SN_W-1:0] LOW_SN = FIRST_SN - SN_W'(8);
  localparam logic [SN_W-1:0] SN_SPAN = SN_W'(32);

  logic                                                started_q;
  logic           [SESSIONS-1:0]                       setup_q;
  logic           [SESSIONS-1:0][WINDOW-1:0]           held_q;
  logic           [SESSIONS-1:0][WINDOW-1:0]           drained_q;
  logic           [SESSIONS-1:0][WINDOW-1:0][SN_W-1:0] held_sn_q;
  logic           [SESSIONS-1:0]                       next_valid_q;
  logic           [SESSIONS-1:0][  SN_W-1:0]           next_q;
  logic           [SESSIONS-1:0][  SN_W-1:0]           allow_q;
  logic           [SESSIONS-1:0]                       allow_valid_q;
  logic           [  SESS_W-1:0]                       release_session_q;
  logic                                                expect_held_q;
  logic                                                expect_drained_q;
  logic           [    SN_W-1:0]                       expect_sn_q;
  logic                                                result_room_q;

  logic                                                setup_take;
  logic           [  SESS_W-1:0]                       setup_session;
  rx_sess_entry_t                                      setup_entry;
  logic                                                result_take;
  logic           [  SLOT_W-1:0]                       result_slot;
  logic                                                store_now;
  logic           [  SLOT_W-1:0]                       store_slot;
  logic                                                move_now;
  logic           [    SN_W-1:0]                       skipped;
  logic           [    SN_W-1:0]                       allowed;
  logic           [    SN_W-1:0]                       step;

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

  assign setup_take = reg_ror_tbl_wr_valid && ror_reg_tbl_wr_ready;
  assign setup_session = SESS_W'(reg_ror_tbl_wr.index);
  assign setup_entry = rx_sess_entry_t'(reg_ror_tbl_wr.data[$bits(rx_sess_entry_t)-1:0]);
  assign result_take = dma_ror_result_valid;
  assign result_slot = dma_ror_result.sn[SLOT_W-1:0];
  assign store_now = write_valid && (write_kind == KIND_COMMIT) && (write_answer == ROR_STORE);
  assign store_slot = write_sn[SLOT_W-1:0];
  assign move_now = write_valid && write_state_write &&
                    ((write_kind == KIND_BAR) || (write_kind == KIND_COMMIT) ||
                     ((write_kind == KIND_SWEEP) && write_flushed));

  // Constrain the neighbours as the specification states
  always_comb begin
    if (rst_n) begin
      // One setup of each session, to a valid receive session entry
      if (reg_ror_tbl_wr_valid) begin
        assume (reg_ror_tbl_wr.table_id == TBL_RX_SESS);
        assume (32'(reg_ror_tbl_wr.index) < SESSIONS);
        assume (setup_entry.valid);
        assume (!setup_q[setup_session]);
        assume (setup_entry.ssn == FIRST_SN);
      end

      // Requests name a session of the build
      if (dag_ror_req_valid) begin
        assume (32'(dag_ror_req.session) < SESSIONS);
        assume ((dag_ror_req.sn - LOW_SN) < SN_SPAN);
      end
      if (rsp_ror_ba_req_valid) begin
        assume (32'(rsp_ror_ba_req_session) < SESSIONS);
        assume (!ba_waiting);
      end

      // A drain result reports a stored MPDU once, in the cycle after room was offered
      if (dma_ror_result_valid) begin
        assume (result_room_q);
        assume (32'(dma_ror_result.session) < SESSIONS);
        assume (dma_ror_result.session_gen == FIRST_GEN);
        assume (held_q[dma_ror_result.session][result_slot]);
        assume (!drained_q[dma_ror_result.session][result_slot]);
        assume (held_sn_q[dma_ror_result.session][result_slot] == dma_ror_result.sn);
      end

      // Fix the payload fields that no property reads, which keeps the solver fast
      assume (dma_ror_result.buf_index == '0);
      assume (dma_ror_result.length == '0);
      assume (dma_ror_result.status == RXS_OK);
      assume (dma_ror_result.rate == '0);
      assume (dma_ror_result.rssi == '0);
      assume (dma_ror_result.tsf_low == '0);
      assume (dma_ror_result.station == '0);
      assume (dma_ror_result.tid == '0);
      assume (dma_ror_result_key == '0);
      assume (!reg_ror_tbl_rd_valid);
      if (reg_ror_tbl_wr_valid) begin
        assume (setup_entry.station == '0);
        assume (setup_entry.tid == '0);
      end
    end
  end

  // Follow setups, stores, drain results and releases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= '0;
      held_q <= '0;
      drained_q <= '0;
      next_valid_q <= '0;
      allow_valid_q <= '0;
    end else begin
      if (setup_take) begin
        setup_q[setup_session] <= 1'b1;
        next_valid_q[setup_session] <= 1'b1;
        next_q[setup_session] <= setup_entry.ssn;
      end
      if (store_now) begin
        held_q[write_session][store_slot] <= 1'b1;
        drained_q[write_session][store_slot] <= 1'b0;
        held_sn_q[write_session][store_slot] <= write_sn;
      end
      if (result_take) begin
        drained_q[dma_ror_result.session][result_slot] <= 1'b1;
      end
      if (move_now) begin
        allow_valid_q[write_session] <= 1'b1;
        allow_q[write_session] <= write_start;
      end
      if (slot_read) begin
        held_q[slot_session][slot_index] <= 1'b0;
      end
      if (release_push) begin
        next_q[release_session_q] <= release_sn + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_read) begin
      release_session_q <= slot_session;
      expect_held_q <= held_q[slot_session][slot_index];
      expect_drained_q <= drained_q[slot_session][slot_index] ||
                          (result_take && (dma_ror_result.session == slot_session) &&
                           (result_slot == slot_index));
      expect_sn_q <= held_sn_q[slot_session][slot_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_room_q <= 1'b0;
    end else begin
      result_room_q <= ror_dma_result_ready;
    end
  end

  // Measure how far a release skips, and how far a window move allows
  assign skipped = release_sn - next_q[release_session_q];
  assign allowed = allow_q[release_session_q] - next_q[release_session_q];
  assign step = release_sn - next_q[release_session_q];

  // Property 1: every stored SN is released once, and no slot is stored over an unreleased one
  always_comb begin
    if (rst_n) begin
      if (store_now) begin
        store_over_free_slot : assert (!held_q[write_session][store_slot]);
      end
      if (release_push) begin
        release_of_stored :
        assert (expect_held_q && expect_drained_q && (expect_sn_q == release_sn));
      end
    end
  end

  // Property 2: releases follow SN order modulo 4,096
  always_comb begin
    if (rst_n && release_push) begin
      release_in_order : assert (next_valid_q[release_session_q] && (step < SN_W'(HALF)));
    end
  end

  // Property 3: a release skips SNs only when WinStartR has moved past them
  always_comb begin
    if (rst_n && release_push) begin
      release_past_hole :
      assert ((skipped == '0) ||
                                  (allow_valid_q[release_session_q] && (skipped <= allowed) &&
                                   (allowed < SN_W'(HALF))));
    end
  end

endmodule

bind clm_rx_reorder clm_rx_reorder_prf #(
    .SESSIONS(SESSIONS),
    .WINDOW  (WINDOW)
) u_prf (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .reg_ror_tbl_wr_valid  (reg_ror_tbl_wr_valid),
    .reg_ror_tbl_wr        (reg_ror_tbl_wr),
    .ror_reg_tbl_wr_ready  (ror_reg_tbl_wr_ready),
    .dag_ror_req_valid     (dag_ror_req_valid),
    .dag_ror_req           (dag_ror_req),
    .rsp_ror_ba_req_valid  (rsp_ror_ba_req_valid),
    .rsp_ror_ba_req_session(rsp_ror_ba_req_session),
    .ba_waiting            (ba_wait_q),
    .dma_ror_result_valid  (dma_ror_result_valid),
    .ror_dma_result_ready  (ror_dma_result_ready),
    .dma_ror_result        (dma_ror_result),
    .dma_ror_result_key    (dma_ror_result_key),
    .reg_ror_tbl_rd_valid  (reg_ror_tbl_rd_valid),
    .write_valid           (write_valid_q),
    .write_session         (SESS_W'(write_session_q)),
    .write_kind            (write_event_q.kind),
    .write_sn              (write_event_q.sn),
    .write_answer          (write_step_q.answer),
    .write_state_write     (write_step_q.write),
    .write_start           (write_step_q.state.word.start),
    .write_flushed         (write_step_q.flushed),
    .slot_read             (slot_rd_en),
    .slot_session          (SESS_W'(write_session_q)),
    .slot_index            (write_step_q.slot),
    .release_push          (release_push),
    .release_sn            (slot_record.sn)
);
