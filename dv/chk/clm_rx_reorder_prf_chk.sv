// Receive reorder proof properties in simulation

module clm_rx_reorder_prf_chk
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
    input logic                             dma_ror_result_valid,
    input ror_result_t                      dma_ror_result,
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
  localparam int unsigned COUNT_W = 2;

  logic           [SESSIONS-1:0][   COUNT_W-1:0]           setups_q;
  logic           [SESSIONS-1:0][SESS_GEN_W-1:0]           gen_q;
  logic           [SESSIONS-1:0][    WINDOW-1:0]           held_q;
  logic           [SESSIONS-1:0][    WINDOW-1:0]           drained_q;
  logic           [SESSIONS-1:0][    WINDOW-1:0][SN_W-1:0] held_sn_q;
  logic           [SESSIONS-1:0][      SN_W-1:0]           next_q;
  logic           [SESSIONS-1:0][      SN_W-1:0]           allow_q;
  logic           [SESSIONS-1:0]                           allow_valid_q;
  logic           [  SESS_W-1:0]                           release_session_q;
  logic                                                    expect_held_q;
  logic                                                    expect_drained_q;
  logic           [    SN_W-1:0]                           expect_sn_q;

  logic                                                    setup_take;
  logic           [  SESS_W-1:0]                           setup_session;
  rx_sess_entry_t                                          setup_entry;
  logic                                                    result_take;
  logic           [  SLOT_W-1:0]                           result_slot;
  logic                                                    store_now;
  logic           [  SLOT_W-1:0]                           store_slot;
  logic                                                    move_now;
  logic                                                    write_once;
  logic                                                    release_once;
  logic           [    SN_W-1:0]                           skipped;
  logic           [    SN_W-1:0]                           allowed;

  assign setup_take = reg_ror_tbl_wr_valid && ror_reg_tbl_wr_ready &&
                      (reg_ror_tbl_wr.table_id == TBL_RX_SESS) &&
                      (32'(reg_ror_tbl_wr.index) < SESSIONS);
  assign setup_session = SESS_W'(reg_ror_tbl_wr.index);
  assign setup_entry = rx_sess_entry_t'(reg_ror_tbl_wr.data[$bits(rx_sess_entry_t)-1:0]);
  assign result_take = dma_ror_result_valid &&
                       (32'(dma_ror_result.session) < SESSIONS) &&
                       (dma_ror_result.session_gen == gen_q[dma_ror_result.session]);
  assign result_slot = dma_ror_result.sn[SLOT_W-1:0];
  assign store_now = write_valid && (write_kind == KIND_COMMIT) && (write_answer == ROR_STORE);
  assign store_slot = write_sn[SLOT_W-1:0];
  assign move_now = write_valid && write_state_write &&
                    ((write_kind == KIND_BAR) || (write_kind == KIND_COMMIT) ||
                     ((write_kind == KIND_SWEEP) && write_flushed));

  // Check only sessions set up once since reset, where no orphan of an earlier setup is released
  assign write_once = (setups_q[write_session] == COUNT_W'(1));
  assign release_once = (setups_q[release_session_q] == COUNT_W'(1));

  // Follow setups, stores, drain results and releases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setups_q <= '0;
      gen_q <= '0;
      held_q <= '0;
      drained_q <= '0;
      held_sn_q <= '0;
      next_q <= '0;
      allow_q <= '0;
      allow_valid_q <= '0;
    end else begin
      if (setup_take) begin
        if (setups_q[setup_session] != '1) begin
          setups_q[setup_session] <= setups_q[setup_session] + 1'b1;
        end
        gen_q[setup_session] <= gen_q[setup_session] + 1'b1;
        held_q[setup_session] <= '0;
        allow_valid_q[setup_session] <= 1'b0;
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

  assign skipped = release_sn - next_q[release_session_q];
  assign allowed = allow_q[release_session_q] - next_q[release_session_q];

  // Every stored SN is released once, and no slot is stored over an unreleased one
  a_store_over_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_now && write_once |-> !held_q[write_session][store_slot]);

  a_release_of_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_push && release_once |->
      expect_held_q && expect_drained_q && (expect_sn_q == release_sn));

  // Releases follow SN order modulo 4,096
  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_push && release_once |-> (skipped < SN_W'(HALF)));

  // A release skips SNs only when WinStartR has moved past them
  a_release_past_hole :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_push && release_once |->
      (skipped == '0) ||
      (allow_valid_q[release_session_q] && (skipped <= allowed) && (allowed < SN_W'(HALF))));

  c_release_skips :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_push && release_once && (skipped != '0));

  c_release_wraps :
  cover property (@(posedge clk) disable iff (!rst_n)
    release_push && release_once && (release_sn == '0));

endmodule

bind clm_rx_reorder clm_rx_reorder_prf_chk #(
    .SESSIONS(SESSIONS),
    .WINDOW  (WINDOW)
) u_prf_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .reg_ror_tbl_wr_valid(reg_ror_tbl_wr_valid),
    .reg_ror_tbl_wr      (reg_ror_tbl_wr),
    .ror_reg_tbl_wr_ready(ror_reg_tbl_wr_ready),
    .dma_ror_result_valid(dma_ror_result_valid),
    .dma_ror_result      (dma_ror_result),
    .write_valid         (write_valid_q),
    .write_session       (SESS_W'(write_session_q)),
    .write_kind          (write_event_q.kind),
    .write_sn            (write_event_q.sn),
    .write_answer        (write_step_q.answer),
    .write_state_write   (write_step_q.write),
    .write_start         (write_step_q.state.word.start),
    .write_flushed       (write_step_q.flushed),
    .slot_read           (slot_rd_en),
    .slot_session        (SESS_W'(write_session_q)),
    .slot_index          (write_step_q.slot),
    .release_push        (release_push),
    .release_sn          (slot_record.sn)
);
