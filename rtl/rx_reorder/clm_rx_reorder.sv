// Receive reorder engine

module clm_rx_reorder
  import clm_pkg::*;
  import clm_crypto_pkg::*;
  import clm_rx_reorder_pkg::*;
#(
    parameter bit          SMALL_BUILD    = 1'b0,
    parameter int unsigned ANSWER_LATENCY = 4,
    parameter int unsigned SESSIONS       = build_sessions(SMALL_BUILD),
    parameter int unsigned WINDOW         = WIN_SIZE
) (
    input logic clk,
    input logic rst_n,

    // Session table
    input  logic    reg_ror_tbl_wr_valid,
    input  tbl_wr_t reg_ror_tbl_wr,
    output logic    ror_reg_tbl_wr_ready,

    // Session read-back
    input  logic                   reg_ror_tbl_rd_valid,
    input  logic [TBL_INDEX_W-1:0] reg_ror_tbl_rd_index,
    output logic                   ror_reg_tbl_rd_ready,
    output logic                   ror_reg_tbl_rd_valid,
    output logic [ TBL_DATA_W-1:0] ror_reg_tbl_rd_data,

    // Deaggregator offers, commits and BlockAckReqs
    input  logic                         dag_ror_req_valid,
    input  ror_req_t                     dag_ror_req,
    output logic                         ror_dag_answer_valid,
    output ror_answer_e                  ror_dag_answer,
    output logic        [SESS_GEN_W-1:0] ror_dag_answer_gen,

    // Block-ack bitmap read
    input  logic              rsp_ror_ba_req_valid,
    input  logic [SESS_W-1:0] rsp_ror_ba_req_session,
    output logic              ror_rsp_ba_valid,
    output logic [  SN_W-1:0] ror_rsp_ba_ssn,
    output logic [      63:0] ror_rsp_ba_bitmap,

    // A PPDU is being received
    input logic dag_ror_rx_busy,

    // Drain results and in-order release
    input  logic        dma_ror_result_valid,
    output logic        ror_dma_result_ready,
    input  ror_result_t dma_ror_result,
    input  ror_key_t    dma_ror_result_key,
    output logic        ror_dma_release_valid,
    input  logic        dma_ror_release_ready,
    output rx_cpl_t     ror_dma_release,

    // Replay checks in release order
    output logic           ror_cry_replay_valid,
    input  logic           cry_ror_replay_ready,
    output replay_req_t    ror_cry_replay,
    input  logic           cry_ror_replay_answer_valid,
    input  replay_answer_e cry_ror_replay_answer,

    // Counter events
    output ror_event_t ror_reg_event
);

  localparam int unsigned SESSION_W = $clog2(SESSIONS);
  localparam int unsigned SLOT_W = ror_types#(WINDOW)::SLOT_W;
  localparam int unsigned SLOT_ADDR_W = SESSION_W + SLOT_W;
  localparam int unsigned DRAIN_DEPTH = 4;
  localparam int unsigned RELEASE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(RELEASE_DEPTH) + 2;
  localparam int unsigned ANSWER_DELAY = ANSWER_LATENCY - 3;
  localparam int unsigned US_DIV_W = $clog2(CYC_PER_US);
  localparam int unsigned STALE_DEPTH = 4;
  localparam int unsigned HOLD_TAIL = 4;
  localparam int unsigned HOLD_W = $clog2(HOLD_TAIL + 1);

  typedef ror_types#(WINDOW)::session_word_t session_word_t;
  typedef ror_types#(WINDOW)::session_t session_t;
  typedef ror_types#(WINDOW)::step_t step_t;

  typedef struct packed {
    ror_result_t result;
    ror_key_t    key;
  } drain_entry_t;

  // Reset, microsecond time
  logic                                     open_q;
  logic           [           US_DIV_W-1:0] us_div_q;
  logic           [                   15:0] now_us_q;

  // Waiting sources
  logic                                     ba_wait_q;
  logic           [          SESSION_W-1:0] ba_session_q;
  logic                                     drain_out_valid;
  logic                                     drain_in_ready;
  drain_entry_t                             drain_in;
  drain_entry_t                             drain_out;
  logic                                     drain_pop;
  logic           [  $clog2(DRAIN_DEPTH):0] drain_count;
  logic           [            COUNT_W-1:0] drain_in_flight;
  logic                                     stale_room;
  logic                                     drain_go;
  logic           [           SESSIONS-1:0] release_due_q;
  logic           [           SESSIONS-1:0] release_grant;
  logic           [          SESSION_W-1:0] release_session;
  logic                                     release_credit;
  logic           [            COUNT_W-1:0] release_in_flight;
  logic           [          SESSION_W-1:0] sweep_session_q;
  logic           [           SESSIONS-1:0] valid_q;
  logic           [         SESS_GEN_W-1:0] gen_q                [    SESSIONS];
  logic           [           SESSIONS-1:0] orphans_q;

  // Arbiter
  logic                                     setup_in_range;
  logic                                     grant_dag;
  logic                                     grant_ba;
  logic                                     grant_setup;
  logic                                     grant_read;
  logic                                     read_in_range;
  logic                                     grant_drain;
  logic                                     grant_release;
  logic                                     grant_sweep;
  logic                                     sweep_hold;
  logic           [             HOLD_W-1:0] hold_tail_q;
  logic                                     grant_valid;
  logic           [          SESSION_W-1:0] grant_session;
  event_t                                   grant_event;

  // Read stage, RAM data registered before compute
  logic                                     read_valid_q;
  logic           [          SESSION_W-1:0] read_session_q;
  event_t                                   read_event_q;
  session_word_t                            session_rd_word;
  session_t                                 read_state;
  logic                                     read_forward_write;
  logic                                     read_forward_last;
  logic                                     read_forward_compute;

  // Compute stage
  logic                                     compute_valid_q;
  logic           [          SESSION_W-1:0] compute_session_q;
  event_t                                   compute_event_q;
  session_t                                 compute_read_state_q;
  logic                                     compute_forward_q;
  session_t                                 compute_state;
  step_t                                    compute_step;

  // Write stage, and the word written in the cycle before
  logic                                     write_valid_q;
  logic           [          SESSION_W-1:0] write_session_q;
  event_t                                   write_event_q;
  step_t                                    write_step_q;
  logic                                     write_releasable;
  logic                                     last_valid_q;
  logic           [          SESSION_W-1:0] last_session_q;
  session_t                                 last_state_q;

  // Release stage, behind the slot record read
  logic                                     release_valid_q;
  slot_record_t                             slot_record;
  logic                                     slot_rd_en;
  logic                                     slot_wr_en;
  logic           [        SLOT_ADDR_W-1:0] slot_addr;

  // Outputs
  logic                                     answer_valid_q       [ANSWER_DELAY];
  ror_answer_e                              answer_q             [ANSWER_DELAY];
  logic           [         SESS_GEN_W-1:0] answer_gen_q         [ANSWER_DELAY];
  logic                                     stale_push;
  logic                                     stale_in_ready;
  release_entry_t                           stale_in;
  logic           [  $clog2(STALE_DEPTH):0] stale_count;
  ror_event_t                               event_q;
  logic                                     release_push;
  release_entry_t                           release_in;
  logic                                     release_push_ready;
  logic           [$clog2(RELEASE_DEPTH):0] release_count;
  rx_sess_entry_t                           read_entry;

  // An orphan left, head slot done, or empty below WinStartR
  function automatic logic releasable(input session_t state);
    logic [SLOT_W-1:0] slot;
    logic [  SN_W-1:0] ahead;
    slot  = state.word.head[SLOT_W-1:0];
    ahead = state.word.head - state.word.start;
    return (state.orphans && (state.word.orphan != '0)) ||
           (state.valid && ((state.word.held[slot] && state.word.done[slot]) ||
                            (!state.word.held[slot] && (ahead > SN_W'(WINDOW)))));
  endfunction

  // Open the ports one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Count microseconds for the hole timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      us_div_q <= '0;
      now_us_q <= '0;
    end else if (us_div_q == US_DIV_W'(CYC_PER_US - 1)) begin
      us_div_q <= '0;
      now_us_q <= now_us_q + 1'b1;
    end else begin
      us_div_q <= us_div_q + 1'b1;
    end
  end

  // Hold the block-ack read until the arbiter takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ba_wait_q <= 1'b0;
      ba_session_q <= '0;
    end else begin
      if (rsp_ror_ba_req_valid && open_q) begin
        ba_wait_q <= 1'b1;
        ba_session_q <= SESSION_W'(rsp_ror_ba_req_session);
      end else if (grant_ba) begin
        ba_wait_q <= 1'b0;
      end
    end
  end

  // Queue drain results, which cannot wait. The drain issues one only
  // when this queue has room for it counting the one on its way in.
  assign ror_dma_result_ready = open_q &&
                                ((32'(drain_count) + 32'(dma_ror_result_valid)) < DRAIN_DEPTH);

  assign drain_in.result = dma_ror_result;
  assign drain_in.key = dma_ror_result_key;

  clm_fifo #(
      .WIDTH($bits(drain_entry_t)),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_ror_result_valid && open_q),
      .in_ready (drain_in_ready),
      .in_data  (drain_in),
      .out_valid(drain_out_valid),
      .out_ready(drain_pop),
      .out_data (drain_out),
      .count    (drain_count)
  );

  // Pick a session with a release step due
  clm_arb_rr #(
      .N(SESSIONS)
  ) u_release_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (release_due_q),
      .grant (release_grant),
      .accept(grant_release)
  );

  always_comb begin
    release_session = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      if (release_grant[s]) begin
        release_session = release_session | SESSION_W'(s);
      end
    end
  end

  // Count release steps that may still push a completion
  assign release_in_flight = COUNT_W'(read_valid_q && (read_event_q.kind == EV_RELEASE)) +
                             COUNT_W'(compute_valid_q && (compute_event_q.kind == EV_RELEASE)) +
                             COUNT_W'(write_valid_q && (write_event_q.kind == EV_RELEASE)) +
                             COUNT_W'(release_valid_q);
  assign release_credit = (COUNT_W'(release_count) + release_in_flight) < COUNT_W'(RELEASE_DEPTH);

  // Take a drain result only with room for it in the stale queue, counting
  // drain results still in the pipeline, so that none of an earlier setup
  // is lost while completions wait for the host.
  assign drain_in_flight = COUNT_W'(read_valid_q && (read_event_q.kind == EV_DRAIN)) +
                           COUNT_W'(compute_valid_q && (compute_event_q.kind == EV_DRAIN)) +
                           COUNT_W'(write_valid_q && (write_event_q.kind == EV_DRAIN));
  assign stale_room = (32'(stale_count) + 32'(drain_in_flight)) < STALE_DEPTH;
  assign drain_go = drain_out_valid && stale_room;

  // Arbitrate: deaggregator, block-ack read, setup, table read, drain, release, sweep
  assign setup_in_range = (32'(reg_ror_tbl_wr.index) < SESSIONS) &&
                          (reg_ror_tbl_wr.table_id == TBL_RX_SESS);
  assign read_in_range = (32'(reg_ror_tbl_rd_index) < SESSIONS);
  assign grant_dag = open_q && dag_ror_req_valid;
  assign grant_ba = open_q && !grant_dag && ba_wait_q;
  assign grant_setup = open_q && !grant_dag && !ba_wait_q && reg_ror_tbl_wr_valid;
  assign grant_read = open_q && !grant_dag && !ba_wait_q && !reg_ror_tbl_wr_valid &&
                      reg_ror_tbl_rd_valid;
  assign grant_drain = open_q && !grant_dag && !ba_wait_q && !reg_ror_tbl_wr_valid &&
                       !reg_ror_tbl_rd_valid && drain_go;
  assign grant_release = open_q && !grant_dag && !ba_wait_q && !reg_ror_tbl_wr_valid &&
                         !reg_ror_tbl_rd_valid && !drain_go && (release_due_q != '0) &&
                         release_credit;
  assign grant_sweep = open_q && !grant_dag && !ba_wait_q && !reg_ror_tbl_wr_valid &&
                       !reg_ror_tbl_rd_valid &&
                       !drain_out_valid && !grant_release;
  assign grant_valid = grant_dag || grant_ba || (grant_setup && setup_in_range) || grant_read ||
                       grant_drain || grant_release || grant_sweep;

  assign ror_reg_tbl_wr_ready = grant_setup;
  assign ror_reg_tbl_rd_ready = grant_read;
  assign drain_pop = grant_drain;

  always_comb begin
    grant_event   = '0;
    grant_session = '0;
    if (grant_dag) begin
      case (dag_ror_req.kind)
        ROR_REQ_COMMIT: grant_event.kind = EV_COMMIT;
        ROR_REQ_BAR: grant_event.kind = EV_BAR;
        default: grant_event.kind = EV_OFFER;
      endcase
      grant_event.sn = dag_ror_req.sn;
      grant_session  = SESSION_W'(dag_ror_req.session);
    end else if (grant_ba) begin
      grant_event.kind = EV_BA_READ;
      grant_session = ba_session_q;
    end else if (grant_setup) begin
      grant_event.kind = EV_SETUP;
      grant_event.setup = rx_sess_entry_t'(reg_ror_tbl_wr.data[$bits(rx_sess_entry_t)-1:0]);
      grant_session = SESSION_W'(reg_ror_tbl_wr.index);
    end else if (grant_read) begin
      // Read session 0 for an index outside the build and answer zeros
      grant_event.kind = EV_TBL_READ;
      grant_event.in_range = read_in_range;
      grant_session = read_in_range ? SESSION_W'(reg_ror_tbl_rd_index) : '0;
    end else if (grant_drain) begin
      grant_event.kind = EV_DRAIN;
      grant_event.sn = drain_out.result.sn;
      grant_event.record.sn = drain_out.result.sn;
      grant_event.record.station = drain_out.result.station;
      grant_event.record.tid = drain_out.result.tid;
      grant_event.record.buf_index = drain_out.result.buf_index;
      grant_event.record.length = drain_out.result.length;
      grant_event.record.status = drain_out.result.status;
      grant_event.record.key = drain_out.key;
      grant_event.record.rate = drain_out.result.rate;
      grant_event.record.rssi = drain_out.result.rssi;
      grant_event.record.tsf_low = drain_out.result.tsf_low;
      grant_event.station = drain_out.result.station;
      grant_event.tid = drain_out.result.tid;
      grant_event.gen = drain_out.result.session_gen;
      grant_session = SESSION_W'(drain_out.result.session);
    end else if (grant_release) begin
      grant_event.kind = EV_RELEASE;
      grant_session = release_session;
    end else begin
      grant_event.kind = EV_SWEEP;
      grant_event.hold = sweep_hold;
      grant_session = sweep_session_q;
    end
  end

  // Keep holes during a reception and a few cycles after it, until the
  // block-ack read that answers it has entered the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tail_q <= '0;
    end else if (dag_ror_rx_busy) begin
      hold_tail_q <= HOLD_W'(HOLD_TAIL);
    end else if (hold_tail_q != '0) begin
      hold_tail_q <= hold_tail_q - 1'b1;
    end
  end

  assign sweep_hold = dag_ror_rx_busy || (hold_tail_q != '0);

  // Step the sweep and the release flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_session_q <= '0;
    end else if (grant_sweep) begin
      sweep_session_q <= sweep_session_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_due_q <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        if (write_valid_q && (write_session_q == SESSION_W'(s)) && write_releasable) begin
          release_due_q[s] <= 1'b1;
        end else if (release_grant[s] && grant_release) begin
          release_due_q[s] <= 1'b0;
        end
      end
    end
  end

  // Keep session valid bits in flops, because RAM contents are not trusted after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (write_valid_q && write_step_q.write) begin
      valid_q[write_session_q] <= write_step_q.state.valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        gen_q[s] <= '0;
      end
    end else if (write_valid_q && write_step_q.write) begin
      gen_q[write_session_q] <= write_step_q.state.gen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphans_q <= '0;
    end else if (write_valid_q && write_step_q.write) begin
      orphans_q[write_session_q] <= write_step_q.state.orphans;
    end
  end

  // Session words
  clm_ram_1r1w #(
      .WIDTH($bits(session_word_t)),
      .DEPTH(SESSIONS)
  ) u_session_ram (
      .clk    (clk),
      .rd_en  (grant_valid),
      .rd_addr(grant_session),
      .rd_data(session_rd_word),
      .wr_en  (write_valid_q && write_step_q.write),
      .wr_addr(write_session_q),
      .wr_data(write_step_q.state.word)
  );

  // Register the event while the RAM is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (grant_valid) begin
      read_session_q <= grant_session;
      read_event_q   <= grant_event;
    end
  end

  // Take the word being written, or the one written last cycle, over the RAM
  // data. The RAM returns an unknown word when it is read and written in the
  // same cycle, which is the word now in the last-write register.
  assign read_forward_write = write_valid_q && (write_session_q == read_session_q);
  assign read_forward_last = last_valid_q && (last_session_q == read_session_q);
  assign read_forward_compute = compute_valid_q && (compute_session_q == read_session_q);

  always_comb begin
    read_state.valid   = valid_q[read_session_q];
    read_state.gen     = gen_q[read_session_q];
    read_state.orphans = orphans_q[read_session_q];
    read_state.word    = session_rd_word;
    if (read_forward_write) begin
      read_state = write_step_q.state;
    end else if (read_forward_last) begin
      read_state = last_state_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compute_valid_q <= 1'b0;
    end else begin
      compute_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      compute_session_q    <= read_session_q;
      compute_event_q      <= read_event_q;
      compute_read_state_q <= read_state;
      compute_forward_q    <= read_forward_compute;
    end
  end

  // Compute on the state of the event ahead, else on the registered read
  assign compute_state = compute_forward_q ? write_step_q.state : compute_read_state_q;

  clm_rx_reorder_step #(
      .WINDOW(WINDOW)
  ) u_step (
      .step_event (compute_event_q),
      .step_state (compute_state),
      .step_now_us(now_us_q),
      .step_result(compute_step)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      write_valid_q <= compute_valid_q;
      last_valid_q  <= write_valid_q && write_step_q.write;
    end
  end

  always_ff @(posedge clk) begin
    if (compute_valid_q) begin
      write_session_q <= compute_session_q;
      write_event_q <= compute_event_q;
      write_step_q <= compute_step;
    end
    if (write_valid_q && write_step_q.write) begin
      last_session_q <= write_session_q;
      last_state_q   <= write_step_q.state;
    end
  end

  // Flag the session when its head can move
  assign write_releasable = releasable(write_step_q.state);

  // Read the slot record of a release in the write stage, where a drain
  // result of the same slot is written one cycle earlier at the soonest. An
  // event either reads or writes its slot, so one port serves both.
  assign slot_rd_en = write_valid_q && write_step_q.release_valid;
  assign slot_wr_en = write_valid_q && write_step_q.slot_write;
  assign slot_addr = {write_session_q, write_step_q.slot};

  clm_ram_sp #(
      .WIDTH($bits(slot_record_t)),
      .DEPTH(SESSIONS * WINDOW)
  ) u_slot_ram (
      .clk  (clk),
      .req  (slot_rd_en || slot_wr_en),
      .we   (slot_wr_en),
      .addr (slot_addr),
      .wdata(write_event_q.record),
      .rdata(slot_record)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= slot_rd_en;
    end
  end

  // Answer the deaggregator at a fixed latency
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ANSWER_DELAY; i++) begin
        answer_valid_q[i] <= 1'b0;
        answer_q[i] <= ROR_OLD;
        answer_gen_q[i] <= '0;
      end
    end else begin
      answer_valid_q[0] <= write_valid_q && (write_event_q.kind inside {EV_OFFER, EV_COMMIT, EV_BAR});
      answer_q[0] <= write_step_q.answer;
      answer_gen_q[0] <= write_step_q.state.gen;
      for (int i = 1; i < ANSWER_DELAY; i++) begin
        answer_valid_q[i] <= answer_valid_q[i-1];
        answer_q[i] <= answer_q[i-1];
        answer_gen_q[i] <= answer_gen_q[i-1];
      end
    end
  end

  assign ror_dag_answer_valid = answer_valid_q[ANSWER_DELAY-1];
  assign ror_dag_answer = answer_q[ANSWER_DELAY-1];
  assign ror_dag_answer_gen = answer_gen_q[ANSWER_DELAY-1];

  // Return the bitmap from WinStartR
  assign ror_rsp_ba_valid = write_valid_q && (write_event_q.kind == EV_BA_READ);
  assign ror_rsp_ba_ssn = write_step_q.state.valid ? write_step_q.state.word.start : '0;
  assign ror_rsp_ba_bitmap = write_step_q.state.valid ? 64'(write_step_q.state.word.bitmap) : '0;

  // Return the session entry from WinStartR, zero when the session is not valid
  always_comb begin
    read_entry = '0;
    if (write_event_q.in_range && write_step_q.state.valid) begin
      read_entry.valid = 1'b1;
      read_entry.station = write_step_q.state.word.station;
      read_entry.tid = write_step_q.state.word.tid;
      read_entry.win_size = (WIN_W + 1)'(write_step_q.state.word.win_size);
      read_entry.ssn = write_step_q.state.word.start;
      read_entry.hole_timeout_us = write_step_q.state.word.timeout_us;
    end
  end

  assign ror_reg_tbl_rd_valid = write_valid_q && (write_event_q.kind == EV_TBL_READ);
  assign ror_reg_tbl_rd_data = TBL_DATA_W'(read_entry);

  // Keep drain results of an earlier setup, completed as flushed so that
  // their host buffers come back
  assign stale_push = write_valid_q && write_step_q.stale;

  always_comb begin
    stale_in = '0;
    stale_in.cpl.sn = write_event_q.record.sn;
    stale_in.cpl.tid = write_event_q.tid;
    stale_in.cpl.station = write_event_q.station;
    stale_in.cpl.station_known = 1'b1;
    stale_in.cpl.in_session = 1'b1;
    stale_in.cpl.rate = write_event_q.record.rate;
    stale_in.cpl.rssi = write_event_q.record.rssi;
    stale_in.cpl.tsf_low = write_event_q.record.tsf_low;
    stale_in.cpl.status = RXS_FLUSHED;
    stale_in.cpl.length = write_event_q.record.length;
    stale_in.cpl.buf_index = write_event_q.record.buf_index;
    stale_in.key = write_event_q.record.key;
  end

  // Queue released completions
  assign release_push = release_valid_q;

  always_comb begin
    release_in = '0;
    release_in.cpl.sn = slot_record.sn;
    release_in.cpl.tid = slot_record.tid;
    release_in.cpl.station = slot_record.station;
    release_in.cpl.station_known = 1'b1;
    release_in.cpl.in_session = 1'b1;
    release_in.cpl.rate = slot_record.rate;
    release_in.cpl.rssi = slot_record.rssi;
    release_in.cpl.tsf_low = slot_record.tsf_low;
    release_in.cpl.status = slot_record.status;
    release_in.cpl.length = slot_record.length;
    release_in.cpl.buf_index = slot_record.buf_index;
    release_in.key = slot_record.key;
  end

  clm_rx_reorder_out #(
      .STALE_DEPTH  (STALE_DEPTH),
      .RELEASE_DEPTH(RELEASE_DEPTH)
  ) u_out (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .ror_out_stale_valid        (stale_push),
      .ror_out_stale              (stale_in),
      .out_ror_stale_ready        (stale_in_ready),
      .out_ror_stale_count        (stale_count),
      .ror_out_release_valid      (release_push),
      .ror_out_release            (release_in),
      .out_ror_release_ready      (release_push_ready),
      .out_ror_release_count      (release_count),
      .ror_out_release_claim      (grant_release),
      .ror_out_release_credit     (release_credit),
      .ror_cry_replay_valid       (ror_cry_replay_valid),
      .cry_ror_replay_ready       (cry_ror_replay_ready),
      .ror_cry_replay             (ror_cry_replay),
      .cry_ror_replay_answer_valid(cry_ror_replay_answer_valid),
      .cry_ror_replay_answer      (cry_ror_replay_answer),
      .ror_dma_release_valid      (ror_dma_release_valid),
      .dma_ror_release_ready      (dma_ror_release_ready),
      .ror_dma_release            (ror_dma_release)
  );

  // Count releases, hole timeouts and stale drain results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.released <= release_push;
      event_q.hole_flushed <= write_valid_q && write_step_q.flushed;
      event_q.stale_result <= stale_push;
    end
  end

  assign ror_reg_event = event_q;

endmodule
