// Retry stream toward the planner

module clm_tba_retry
  import clm_pkg::*;
#(
    parameter int unsigned QUEUE_ID_W = 9
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] tsf_us,

    // Job from a plan request
    input  logic                  load_valid,
    input  logic [QUEUE_ID_W-1:0] load_session,
    input  logic [      SN_W-1:0] load_base,
    input  logic [  WIN_SIZE-1:0] load_failed,
    input  logic [  WIN_SIZE-1:0] load_fresh,
    input  logic [      SN_W-1:0] load_room_sn,
    input  logic [       WIN_W:0] load_room_count,
    output logic                  idle,

    // Record reads
    output logic                             rec_rd_req,
    output logic      [QUEUE_ID_W+WIN_W-1:0] rec_rd_addr,
    input  logic                             rec_rd_grant,
    input  mpdu_rec_t                        rec_rd_data,
    input  logic      [            SN_W-1:0] rec_rd_key_sn,

    // Lifetime drops back into the pipeline
    output logic                  drop_valid,
    output logic [QUEUE_ID_W-1:0] drop_session,
    output logic [      SN_W-1:0] drop_sn,
    input  logic                  drop_ready,

    // Retry stream
    output logic                 tba_agg_retry_valid,
    output logic      [SN_W-1:0] tba_agg_retry_sn,
    output logic [QUEUE_ID_W-1:0] retry_session,
    output mpdu_rec_t            tba_agg_retry_rec,
    output logic                 tba_agg_retry_last,
    input  logic                 agg_tba_retry_ready,
    output logic      [SN_W-1:0] tba_agg_room_sn,
    output logic      [ WIN_W:0] tba_agg_room_count
);

  typedef enum logic [2:0] {
    RETRY_IDLE,
    RETRY_PICK,
    RETRY_WAIT,
    RETRY_READ,
    RETRY_CHECK,
    RETRY_OUT,
    RETRY_DROP,
    RETRY_LAST
  } retry_state_e;

  retry_state_e                  state_q;
  logic         [QUEUE_ID_W-1:0] session_q;
  logic         [      SN_W-1:0] base_q;
  logic         [  WIN_SIZE-1:0] pending_q;
  logic         [  WIN_SIZE-1:0] fresh_q;
  logic                          sent_before_q;
  logic         [      SN_W-1:0] room_sn_q;
  logic         [       WIN_W:0] room_count_q;
  logic         [  WIN_SIZE-1:0] pending_offset;
  logic         [     WIN_W-1:0] first;
  logic         [      SN_W-1:0] sn_q;
  mpdu_rec_t                     rec_q;
  logic         [      SN_W-1:0] key_sn_q;
  logic                          expired;
  logic         [          15:0] age;
  logic                          unused_age;

  // Find the lowest failed SN
  always_comb begin
    pending_offset = (pending_q >> base_q[WIN_W-1:0]) |
        (pending_q << (WIN_W'(WIN_SIZE) - base_q[WIN_W-1:0]));
    first = '0;
    for (int k = WIN_SIZE - 1; k >= 0; k--) begin
      if (pending_offset[k]) begin
        first = WIN_W'(k);
      end
    end
  end

  assign rec_rd_req = (state_q == RETRY_PICK) && (pending_q != '0);
  assign rec_rd_addr = {session_q, base_q[WIN_W-1:0] + first};
  assign idle = (state_q == RETRY_IDLE);

  // Drop a record past its lifetime instead of offering it
  assign age = tsf_us - rec_q.expiry_us;
  assign expired = !rec_q.no_expiry && !age[15];
  assign unused_age = ^age[14:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= RETRY_IDLE;
      session_q    <= '0;
      base_q       <= '0;
      pending_q    <= '0;
      fresh_q      <= '0;
      sent_before_q <= 1'b0;
      room_sn_q    <= '0;
      room_count_q <= '0;
      sn_q         <= '0;
    end else begin
      case (state_q)
        RETRY_IDLE: begin
          if (load_valid) begin
            session_q    <= load_session;
            base_q       <= load_base;
            pending_q    <= load_failed;
            fresh_q      <= load_fresh;
            room_sn_q    <= load_room_sn;
            room_count_q <= load_room_count;
            state_q      <= RETRY_PICK;
          end
        end
        RETRY_PICK: begin
          if (pending_q == '0) begin
            state_q <= RETRY_LAST;
          end else if (rec_rd_grant) begin
            sn_q <= base_q + SN_W'(first);
            sent_before_q <= !fresh_q[base_q[WIN_W-1:0]+first];
            pending_q[base_q[WIN_W-1:0]+first] <= 1'b0;
            state_q <= RETRY_WAIT;
          end
        end

        // Wait out the registered RAM address
        RETRY_WAIT: begin
          state_q <= RETRY_READ;
        end
        RETRY_READ: begin
          state_q <= RETRY_CHECK;
        end
        RETRY_CHECK: begin
          state_q <= expired ? RETRY_DROP : RETRY_OUT;
        end
        RETRY_OUT: begin
          if (agg_tba_retry_ready) begin
            state_q <= RETRY_PICK;
          end
        end
        RETRY_DROP: begin
          if (drop_ready) begin
            state_q <= RETRY_PICK;
          end
        end
        default: begin
          if (agg_tba_retry_ready) begin
            state_q <= RETRY_IDLE;
          end
        end
      endcase
    end
  end

  // Capture the record
  always_ff @(posedge clk) begin
    if (state_q == RETRY_READ) begin
      rec_q <= rec_rd_data;
      key_sn_q <= rec_rd_key_sn;
    end
  end

  assign drop_valid = (state_q == RETRY_DROP);
  assign drop_session = session_q;
  assign drop_sn = sn_q;

  assign tba_agg_retry_valid = (state_q == RETRY_OUT) || (state_q == RETRY_LAST);
  assign tba_agg_retry_last = (state_q == RETRY_LAST);
  assign tba_agg_retry_sn = sn_q;
  assign retry_session = session_q;

  // Mark whether the MPDU has been on air, which sets its Retry bit, and offer only a PN
  // taken for this SN
  always_comb begin
    tba_agg_retry_rec = rec_q;
    tba_agg_retry_rec.on_air = sent_before_q;
    tba_agg_retry_rec.key.pn_valid = rec_q.key.pn_valid && (key_sn_q == sn_q);
  end

  assign tba_agg_room_sn = room_sn_q;
  assign tba_agg_room_count = room_count_q;

endmodule
