// Receive reorder unit test

module tb_clm_rx_reorder #(
    parameter bit SMALL_BUILD = 1'b1
);

  import clm_pkg::*;
  import clm_crypto_pkg::*;
  import clm_rx_reorder_pkg::*;
  import ror_model_pkg::*;

  localparam int SESSIONS = build_sessions(SMALL_BUILD);
  localparam int ANSWER_LATENCY = 4;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int HOLE_TIMEOUT_US = 20;
  localparam string BUILD_NAME = SMALL_BUILD ? "small build" : "large build";
  localparam int RANDOM_SESSIONS = SMALL_BUILD ? SESSIONS : 32;
  localparam int SEEDS[3] = '{11, 2026, 90210};

  logic                          clk;
  logic                          rst_n;

  logic                          reg_ror_tbl_wr_valid;
  tbl_wr_t                       reg_ror_tbl_wr;
  logic                          ror_reg_tbl_wr_ready;
  logic                          reg_ror_tbl_rd_valid;
  logic        [TBL_INDEX_W-1:0] reg_ror_tbl_rd_index;
  logic                          ror_reg_tbl_rd_ready;
  logic                          ror_reg_tbl_rd_valid;
  logic        [ TBL_DATA_W-1:0] ror_reg_tbl_rd_data;
  logic                          dag_ror_req_valid;
  ror_req_t                      dag_ror_req;
  logic                          ror_dag_answer_valid;
  ror_answer_e                   ror_dag_answer;
  logic        [ SESS_GEN_W-1:0] ror_dag_answer_gen;
  ror_event_t                    ror_reg_event;
  logic                          rsp_ror_ba_req_valid;
  logic        [     SESS_W-1:0] rsp_ror_ba_req_session;
  logic                          ror_rsp_ba_valid;
  logic        [       SN_W-1:0] ror_rsp_ba_ssn;
  logic        [           63:0] ror_rsp_ba_bitmap;
  logic                          dag_ror_rx_busy;
  int                            rx_busy_tail;
  logic                          dma_ror_result_valid;
  logic                          ror_dma_result_ready;
  ror_result_t                   dma_ror_result;
  ror_key_t                      dma_ror_result_key;
  logic                          ror_dma_release_valid;
  logic                          dma_ror_release_ready;
  rx_cpl_t                       ror_dma_release;
  logic                          ror_cry_replay_valid;
  logic                          cry_ror_replay_ready;
  replay_req_t                   ror_cry_replay;
  logic                          cry_ror_replay_answer_valid;
  replay_answer_e                cry_ror_replay_answer;

  clm_rx_reorder #(
      .SMALL_BUILD   (SMALL_BUILD),
      .ANSWER_LATENCY(ANSWER_LATENCY)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reg_ror_tbl_wr_valid  (reg_ror_tbl_wr_valid),
      .reg_ror_tbl_wr        (reg_ror_tbl_wr),
      .ror_reg_tbl_wr_ready  (ror_reg_tbl_wr_ready),
      .reg_ror_tbl_rd_valid  (reg_ror_tbl_rd_valid),
      .reg_ror_tbl_rd_index  (reg_ror_tbl_rd_index),
      .ror_reg_tbl_rd_ready  (ror_reg_tbl_rd_ready),
      .ror_reg_tbl_rd_valid  (ror_reg_tbl_rd_valid),
      .ror_reg_tbl_rd_data   (ror_reg_tbl_rd_data),
      .dag_ror_req_valid     (dag_ror_req_valid),
      .dag_ror_req           (dag_ror_req),
      .ror_dag_answer_valid  (ror_dag_answer_valid),
      .ror_dag_answer        (ror_dag_answer),
      .ror_dag_answer_gen    (ror_dag_answer_gen),
      .rsp_ror_ba_req_valid  (rsp_ror_ba_req_valid),
      .rsp_ror_ba_req_session(rsp_ror_ba_req_session),
      .ror_rsp_ba_valid      (ror_rsp_ba_valid),
      .ror_rsp_ba_ssn        (ror_rsp_ba_ssn),
      .ror_rsp_ba_bitmap     (ror_rsp_ba_bitmap),
      .dag_ror_rx_busy       (dag_ror_rx_busy),
      .dma_ror_result_valid  (dma_ror_result_valid),
      .ror_dma_result_ready  (ror_dma_result_ready),
      .dma_ror_result        (dma_ror_result),
      .dma_ror_result_key    (dma_ror_result_key),
      .ror_dma_release_valid (ror_dma_release_valid),
      .dma_ror_release_ready (dma_ror_release_ready),
      .ror_dma_release       (ror_dma_release),
      .ror_cry_replay_valid       (ror_cry_replay_valid),
      .cry_ror_replay_ready       (cry_ror_replay_ready),
      .ror_cry_replay             (ror_cry_replay),
      .cry_ror_replay_answer_valid(cry_ror_replay_answer_valid),
      .cry_ror_replay_answer      (cry_ror_replay_answer),
      .ror_reg_event         (ror_reg_event)
  );

  // Expected outputs in order
  typedef struct {
    int          session;
    int          sn;
    bit          commit;
    ror_answer_e answer;
    int          gen;
  } answer_t;

  typedef struct {
    int          ssn;
    logic [63:0] bitmap;
  } ba_t;

  typedef struct {
    int      due;
    int      session;
    int      gen;
    record_t record;
  } drain_t;

  ror_model       model;
  answer_t        expect_answers   [$];
  answer_t        last_answer;
  bit             last_answer_seen;
  ba_t            expect_bas       [$];
  rx_sess_entry_t expect_reads     [$];
  int             reads_taken;
  int             reads_seen;
  release_t       expect_releases  [$];
  record_t        expect_stale     [int];
  int             stale_count;
  int             stale_events;
  int             release_events;
  drain_t         drains           [$];
  drain_t         sent_drains      [int];
  int             result_waits;
  bit             hold_drain       [int];
  int             cycle;
  int             open_cycles;
  int             now_us;
  int             errors;
  int             released_count;
  int             answered_count;
  int             next_buffer;
  int             drain_next_cycle;
  int             ready_percent;
  int             setup_wait_max;
  int             setup_wait;

  // Replay counters of the crypto unit, one copy answering the port and one
  // checking releases, both keyed by slot x 16 + TID
  logic    [47:0] answer_counter   [int];
  logic    [47:0] expect_counter   [int];
  logic    [47:0] drain_pn         [int];
  replay_req_t    replay_seen      [$];
  logic           replay_stage_valid;
  replay_answer_e replay_stage;
  int             replay_checks;
  int             replay_counts    [3];

  // Clock, watchdog
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_clm_rx_reorder, %s: watchdog at cycle %0d", BUILD_NAME, cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && (errors != 0 || (model != null && model.error_count != 0)))
      $fatal(1, "stopped at the first error");
  end

  function automatic void check(bit condition, string text);
    if (!condition) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, text);
    end
  endfunction

  // Microsecond time seen by the compute stage, counted from reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_cycles <= 0;
    end else begin
      open_cycles <= open_cycles + 1;
    end
  end

  assign now_us = ((open_cycles + 2) / CYC_PER_US) % 65536;

  // Apply every granted event to the model in the order the pipeline takes them
  always @(negedge clk) begin
    int       s;
    release_t out;
    record_t  record;
    if (rst_n && dut.grant_valid) begin
      s = int'(dut.grant_session);
      case (dut.grant_event.kind)
        EV_OFFER, EV_COMMIT: begin
          answer_t a;
          a.session = s;
          a.sn = dag_ror_req.sn;
          a.commit = (dut.grant_event.kind == EV_COMMIT);
          a.answer = model.classify(s, a.sn, a.commit, now_us);
          a.gen = model.sessions[s].gen;
          expect_answers.push_back(a);
        end
        EV_BAR: begin
          answer_t a;
          a.session = s;
          a.sn = dag_ror_req.sn;
          a.commit = 0;
          a.answer = model.bar(s, a.sn);
          a.gen = model.sessions[s].gen;
          expect_answers.push_back(a);
        end
        EV_BA_READ: begin
          ba_t b;
          b.ssn = model.sessions[s].valid ? model.sessions[s].start : 0;
          b.bitmap = model.bitmap(s);
          expect_bas.push_back(b);
        end
        EV_TBL_READ: begin
          reads_taken++;
          expect_reads.push_back(
              model.entry(
              int'(reg_ror_tbl_rd_index) % SESSIONS, int'(reg_ror_tbl_rd_index) < SESSIONS));
        end
        EV_SETUP: begin
          model.setup(s, rx_sess_entry_t'(reg_ror_tbl_wr.data[$bits(rx_sess_entry_t)-1:0]), now_us);
        end
        EV_DRAIN: begin
          // Take the result as the drain model sent it
          record = sent_drains[int'(dut.grant_event.record.buf_index)].record;
          sent_drains.delete(int'(dut.grant_event.record.buf_index));
          if (model.drain(s, record, int'(dut.grant_event.gen))) begin
            record.status = RXS_FLUSHED;
            expect_stale[record.buf_index] = record;
          end
        end
        EV_RELEASE: begin
          if (model.release_step(s, now_us, out)) begin
            expect_releases.push_back(out);
          end
        end
        default: begin
          // No hole is flushed during a reception or in the four cycles after it
          if (!dag_ror_rx_busy && (rx_busy_tail == 0)) model.sweep(s, now_us);
        end
      endcase
    end
  end

  // Count the cycles since the last reception ended
  always @(posedge clk) begin
    if (dag_ror_rx_busy) rx_busy_tail <= 4;
    else if (rx_busy_tail != 0) rx_busy_tail <= rx_busy_tail - 1;
  end

  // Check the arbiter order against the sources the testbench knows of
  always @(negedge clk) begin
    if (rst_n && dut.open_q) begin
      if (dag_ror_req_valid) check(dut.grant_dag, "deaggregator request not taken");
      if (reg_ror_tbl_wr_valid && !ror_reg_tbl_wr_ready) begin
        check(dag_ror_req_valid || dut.ba_wait_q, "session setup passed over");
        setup_wait++;
        if (setup_wait > setup_wait_max) setup_wait_max = setup_wait;
      end else begin
        setup_wait = 0;
      end
      if (reg_ror_tbl_rd_valid && !ror_reg_tbl_rd_ready) begin
        check(dag_ror_req_valid || dut.ba_wait_q || reg_ror_tbl_wr_valid, "table read passed over");
      end
      check(int'(dut.now_us_q) == (open_cycles / CYC_PER_US) % 65536, "microsecond count");
    end
  end

  // Compare answers, bitmaps and releases with the model
  always @(negedge clk) begin
    answer_t  a;
    ba_t      b;
    release_t r;
    rx_status_e status;
    if (rst_n) begin
      if (ror_dag_answer_valid) begin
        if (expect_answers.size() == 0) begin
          check(0, "answer without a request");
        end else begin
          a = expect_answers.pop_front();
          check(int'(ror_dag_answer_gen) == a.gen, $sformatf(
                "session %0d SN %0d answered for setup %0d, model %0d", a.session, a.sn,
                ror_dag_answer_gen, a.gen));
          check(ror_dag_answer == a.answer, $sformatf(
                "session %0d SN %0d answered %s, model %s",
                a.session,
                a.sn,
                ror_dag_answer.name(),
                a.answer.name()
                ));
          answered_count++;
          last_answer = a;
          last_answer_seen = 1;
          if (a.commit && (a.answer == ROR_STORE)) begin
            schedule_drain(a.session, a.sn, a.gen);
          end
        end
      end
      if (ror_rsp_ba_valid) begin
        if (expect_bas.size() == 0) begin
          check(0, "block ack without a read");
        end else begin
          b = expect_bas.pop_front();
          check((int'(ror_rsp_ba_ssn) == b.ssn) && (ror_rsp_ba_bitmap == b.bitmap), $sformatf(
                "block ack SSN %0d bitmap %h, model SSN %0d bitmap %h",
                ror_rsp_ba_ssn,
                ror_rsp_ba_bitmap,
                b.ssn,
                b.bitmap
                ));
        end
      end
      if (ror_reg_tbl_rd_valid) begin
        if (expect_reads.size() == 0) begin
          check(0, "table read answered without a request");
        end else begin
          rx_sess_entry_t e;
          e = expect_reads.pop_front();
          reads_seen++;
          check(ror_reg_tbl_rd_data == TBL_DATA_W'(e), $sformatf(
                "table read %h, model %h", ror_reg_tbl_rd_data, TBL_DATA_W'(e)));
        end
      end
      if (ror_reg_event.released) release_events++;
      if (ror_reg_event.stale_result) stale_events++;
      if (ror_dma_release_valid && dma_ror_release_ready &&
          (ror_dma_release.status == RXS_FLUSHED)) begin
        // A drain result of an earlier setup, in no fixed order
        if (!expect_stale.exists(int'(ror_dma_release.buf_index))) begin
          check(0, $sformatf("flushed buffer %0d the model did not expect",
                             ror_dma_release.buf_index));
        end else begin
          r.record = expect_stale[int'(ror_dma_release.buf_index)];
          check((int'(ror_dma_release.sn) == r.record.sn) &&
                  (int'(ror_dma_release.station) == r.record.station) &&
                  (int'(ror_dma_release.tid) == r.record.tid) &&
                  (ror_dma_release.rate == r.record.rate) &&
                  (ror_dma_release.rssi == r.record.rssi) &&
                  (ror_dma_release.tsf_low == r.record.tsf_low),
                $sformatf("flushed buffer %0d with SN %0d station %0d TID %0d, model SN %0d station %0d TID %0d",
                          ror_dma_release.buf_index, ror_dma_release.sn, ror_dma_release.station,
                          ror_dma_release.tid, r.record.sn, r.record.station, r.record.tid));
          expect_stale.delete(int'(ror_dma_release.buf_index));
          stale_count++;
        end
      end else if (ror_dma_release_valid && dma_ror_release_ready) begin
        if (expect_releases.size() == 0) begin
          check(0, "release the model did not make");
        end else begin
          r = expect_releases.pop_front();
          status = r.record.status;
          if (r.record.checked && (r.record.status == RXS_OK)) begin
            status = expect_replay(r);
          end
          check(
              (int'(ror_dma_release.sn) == r.record.sn) &&
                (int'(ror_dma_release.buf_index) == r.record.buf_index) &&
                (int'(ror_dma_release.length) == r.record.length) &&
                (ror_dma_release.status == status) &&
                (int'(ror_dma_release.station) == r.station) &&
                (int'(ror_dma_release.tid) == r.tid) && ror_dma_release.in_session &&
                (ror_dma_release.rate == r.record.rate) && (ror_dma_release.rssi == r.record.rssi) &&
                (ror_dma_release.tsf_low == r.record.tsf_low),
              $sformatf(
              "release SN %0d buffer %0d, model session %0d SN %0d buffer %0d",
              ror_dma_release.sn,
              ror_dma_release.buf_index,
              r.session,
              r.record.sn,
              r.record.buf_index
              ));
          released_count++;
        end
      end
    end
  end

  // Generation of a key slot as the crypto model holds it
  function automatic logic [3:0] slot_gen(int slot);
    return 4'((slot * 7 + 3) % 16);
  endfunction

  function automatic int counter_key(int slot, int tid);
    return slot * 16 + tid;
  endfunction

  // Answer a replay check as the crypto unit does
  function automatic replay_answer_e replay_answer(ref logic [47:0] counter[int], input int slot,
                                                   input int tid, input logic [3:0] gen,
                                                   input logic [47:0] pn);
    int key;
    key = counter_key(slot, tid);
    if (!counter.exists(key)) counter[key] = '0;
    if (gen != slot_gen(slot)) return REPLAY_KEY_OLD;
    if (pn <= counter[key]) return REPLAY_REPLAY;
    counter[key] = pn;
    return REPLAY_PASS;
  endfunction

  // Expected status of a decrypted release, and the check the engine asked for it
  function automatic rx_status_e expect_replay(release_t r);
    replay_req_t    req;
    replay_answer_e answer;
    int             slot;
    slot = 2 * r.station + int'(r.record.key_id);
    if (replay_seen.size() == 0) begin
      check(0, $sformatf("SN %0d released without a replay check", r.record.sn));
      return r.record.status;
    end
    req = replay_seen.pop_front();
    check((int'(req.key_slot) == slot) && (int'(req.tid) == r.tid) && (req.pn == r.record.pn) &&
            (req.key_gen == r.record.key_gen),
          $sformatf("replay check slot %0d TID %0d PN %h for SN %0d, model slot %0d PN %h",
                    req.key_slot, req.tid, req.pn, r.record.sn, slot, r.record.pn));
    answer = replay_answer(expect_counter, slot, r.tid, r.record.key_gen, r.record.pn);
    replay_counts[int'(answer)]++;
    case (answer)
      REPLAY_REPLAY:  return RXS_REPLAY;
      REPLAY_KEY_OLD: return RXS_KEY_OLD;
      default:        return r.record.status;
    endcase
  endfunction

  // Crypto model of the replay port, answering two cycles after each check
  always @(posedge clk) begin
    cry_ror_replay_answer_valid <= replay_stage_valid;
    cry_ror_replay_answer <= replay_stage;
    replay_stage_valid <= 1'b0;
    if (rst_n && ror_cry_replay_valid && cry_ror_replay_ready) begin
      replay_seen.push_back(ror_cry_replay);
      replay_checks++;
      replay_stage_valid <= 1'b1;
      replay_stage <= replay_answer(answer_counter, int'(ror_cry_replay.key_slot),
                                    int'(ror_cry_replay.tid), ror_cry_replay.key_gen,
                                    ror_cry_replay.pn);
    end
    cry_ror_replay_ready <= ($urandom_range(0, 99) < 80);
  end

  // Drain model: report each stored MPDU after a delay, in commit order. Most
  // good MPDUs are decrypted; their PNs rise per slot and TID, with some
  // replayed and some under an old generation.
  function automatic void schedule_drain(int s, int sn, int gen);
    drain_t d;
    int     slot;
    int     key;
    d.due = cycle + 4 + $urandom_range(0, 60);
    if (drains.size() != 0 && drains[$].due > d.due) d.due = drains[$].due;
    d.session = s;
    d.gen = gen;
    d.record.sn = sn;
    d.record.buf_index = next_buffer;
    d.record.length = 40 + $urandom_range(0, 1400);
    d.record.status = ($urandom_range(0, 19) == 0) ? RXS_MIC : RXS_OK;
    d.record.checked = (d.record.status == RXS_OK) && ($urandom_range(0, 4) != 0);
    d.record.key_id = 1'($urandom());
    slot = 2 * model.sessions[s].station + int'(d.record.key_id);
    key = counter_key(slot, model.sessions[s].tid);
    if (!drain_pn.exists(key)) drain_pn[key] = 48'd1000;
    drain_pn[key] = drain_pn[key] + 48'($urandom_range(1, 3));
    d.record.pn = ($urandom_range(0, 11) == 0) ? drain_pn[key] - 48'($urandom_range(0, 6)) :
        drain_pn[key];
    d.record.key_gen = ($urandom_range(0, 15) == 0) ? slot_gen(slot) + 4'd1 : slot_gen(slot);
    d.record.rate = phy_rate_t'($urandom());
    d.record.rssi = 8'($urandom());
    d.record.tsf_low = $urandom();
    d.record.station = model.sessions[s].station;
    d.record.tid = model.sessions[s].tid;
    next_buffer = (next_buffer + 1) % 65536;
    drains.push_back(d);
  endfunction

  // The drain writes at least one host burst per MPDU, so results come at
  // most every fourth cycle, and each only when the engine has shown room
  always @(posedge clk) begin
    dma_ror_result_valid <= 1'b0;
    if (rst_n && (drains.size() != 0) && (drains[0].due <= cycle) && (cycle >= drain_next_cycle) &&
        !hold_drain.exists(
            drains[0].session * 4096 + drains[0].record.sn
        ) && !ror_dma_result_ready) begin
      result_waits++;
    end
    if (rst_n && (drains.size() != 0) && (drains[0].due <= cycle) && (cycle >= drain_next_cycle) &&
        !hold_drain.exists(
            drains[0].session * 4096 + drains[0].record.sn
        ) && ror_dma_result_ready) begin
      drain_t d;
      d = drains.pop_front();
      sent_drains[d.record.buf_index] = d;
      drain_next_cycle <= cycle + 4;
      dma_ror_result_valid <= 1'b1;
      dma_ror_result.session <= SESS_W'(d.session);
      dma_ror_result.sn <= SN_W'(d.record.sn);
      dma_ror_result.buf_index <= 16'(d.record.buf_index);
      dma_ror_result.length <= MPDU_LEN_W'(d.record.length);
      dma_ror_result.status <= d.record.status;
      dma_ror_result.session_gen <= SESS_GEN_W'(d.gen);
      dma_ror_result.station <= STA_W'(d.record.station);
      dma_ror_result.tid <= TID_W'(d.record.tid);
      dma_ror_result.rate <= d.record.rate;
      dma_ror_result.rssi <= d.record.rssi;
      dma_ror_result.tsf_low <= d.record.tsf_low;
      dma_ror_result_key.checked <= d.record.checked;
      dma_ror_result_key.key_id <= d.record.key_id;
      dma_ror_result_key.pn <= d.record.pn;
      dma_ror_result_key.key_gen <= d.record.key_gen;
    end
    dma_ror_release_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Deaggregator, response generator and table requests
  task automatic request(ror_req_e kind, int s, int sn);
    @(posedge clk);
    dag_ror_req_valid <= 1'b1;
    dag_ror_req.kind <= kind;
    dag_ror_req.session <= SESS_W'(s);
    dag_ror_req.sn <= SN_W'(sn % 4096);
    @(posedge clk);
    dag_ror_req_valid <= 1'b0;
  endtask

  // Two requests in consecutive cycles
  task automatic request_pair(ror_req_e first_kind, int first_session, int first_sn,
                              ror_req_e second_kind, int second_session, int second_sn);
    @(posedge clk);
    dag_ror_req_valid <= 1'b1;
    dag_ror_req.kind <= first_kind;
    dag_ror_req.session <= SESS_W'(first_session);
    dag_ror_req.sn <= SN_W'(first_sn % 4096);
    @(posedge clk);
    dag_ror_req.kind <= second_kind;
    dag_ror_req.session <= SESS_W'(second_session);
    dag_ror_req.sn <= SN_W'(second_sn % 4096);
    @(posedge clk);
    dag_ror_req_valid <= 1'b0;
  endtask

  task automatic offer(int s, int sn);
    request(ROR_REQ_OFFER, s, sn);
  endtask

  task automatic commit(int s, int sn);
    request(ROR_REQ_COMMIT, s, sn);
  endtask

  task automatic bar(int s, int ssn);
    request(ROR_REQ_BAR, s, ssn);
  endtask

  // Issue a request and wait for its answer
  task automatic ask(ror_req_e kind, int s, int sn, output ror_answer_e answer);
    while (expect_answers.size() != 0) @(negedge clk);
    last_answer_seen = 0;
    request(kind, s, sn);
    while (!last_answer_seen) @(negedge clk);
    answer = last_answer.answer;
  endtask

  task automatic expect_answer(ror_req_e kind, int s, int sn, ror_answer_e expected, string step);
    ror_answer_e answer;
    ask(kind, s, sn, answer);
    check(answer == expected, $sformatf(
          "%s: SN %0d answered %s, expected %s", step, sn % 4096, answer.name(), expected.name()));
  endtask

  task automatic ba_read(int s);
    @(posedge clk);
    rsp_ror_ba_req_valid   <= 1'b1;
    rsp_ror_ba_req_session <= SESS_W'(s);
    @(posedge clk);
    rsp_ror_ba_req_valid <= 1'b0;
  endtask

  task automatic setup(int s, int ssn, int timeout_us, bit valid = 1, int win = WIN_SIZE,
                       int station = -1, int tid = -1);
    rx_sess_entry_t entry;
    entry = '0;
    entry.valid = valid;
    entry.station = STA_W'((station < 0) ? s : station);
    entry.tid = TID_W'((tid < 0) ? s : tid);
    entry.win_size = 7'(win);
    entry.ssn = SN_W'(ssn % 4096);
    entry.hole_timeout_us = 16'(timeout_us);
    @(posedge clk);
    reg_ror_tbl_wr_valid <= 1'b1;
    reg_ror_tbl_wr.table_id <= TBL_RX_SESS;
    reg_ror_tbl_wr.index <= TBL_INDEX_W'(s);
    reg_ror_tbl_wr.data <= TBL_DATA_W'(entry);
    do @(negedge clk); while (!ror_reg_tbl_wr_ready);
    @(posedge clk);
    reg_ror_tbl_wr_valid <= 1'b0;
  endtask

  // Table read, held until the engine takes it
  task automatic table_read(int index);
    @(posedge clk);
    reg_ror_tbl_rd_valid <= 1'b1;
    reg_ror_tbl_rd_index <= TBL_INDEX_W'(index);
    do @(negedge clk); while (!ror_reg_tbl_rd_ready);
    @(posedge clk);
    reg_ror_tbl_rd_valid <= 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit drains_held();
    foreach (drains[i]) begin
      if (!hold_drain.exists(drains[i].session * 4096 + drains[i].record.sn)) return 0;
    end
    return 1;
  endfunction

  // Wait until nothing is in flight and the model has nothing left to release
  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      if ((expect_answers.size() == 0) && (expect_bas.size() == 0) && (expect_reads.size() == 0) &&
          (expect_releases.size() == 0) && (expect_stale.size() == 0) && drains_held() &&
          !ror_dma_release_valid &&
          (dut.release_due_q == '0)) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic expect_window(int s, int ssn, string step);
    ba_read(s);
    settle();
    check(model.sessions[s].start == ssn % 4096, $sformatf(
          "%s: WinStartR %0d, expected %0d", step, model.sessions[s].start, ssn % 4096));
  endtask

  task automatic expect_released(int count, string step);
    check(released_count == count, $sformatf(
          "%s: %0d released, expected %0d", step, released_count, count));
  endtask

  task automatic apply_reset();
    @(posedge clk);
    rst_n <= 1'b0;
    dag_ror_req_valid <= 1'b0;
    rsp_ror_ba_req_valid <= 1'b0;
    reg_ror_tbl_wr_valid <= 1'b0;
    reg_ror_tbl_rd_valid <= 1'b0;
    repeat (3) @(posedge clk);
    expect_answers.delete();
    expect_bas.delete();
    expect_reads.delete();
    expect_releases.delete();
    expect_stale.delete();
    drains.delete();
    sent_drains.delete();
    hold_drain.delete();
    replay_checks -= replay_seen.size();
    replay_seen.delete();
    answer_counter.delete();
    expect_counter.delete();
    drain_pn.delete();
    model.reset();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Random traffic: per session an originator with losses, retries and BlockAckReqs
  // Spread the random sessions over the whole table
  function automatic int session_of(int index);
    return index * (SESSIONS / RANDOM_SESSIONS);
  endfunction

  task automatic random_traffic(int seed, int frames, int sessions_used, bit reset_midway);
    int ssn[];
    int win[];
    int pending_commit[$];
    int s;
    int sn;
    int choice;
    void'($urandom(seed));
    ssn = new[sessions_used];
    win = new[sessions_used];
    foreach (ssn[i]) begin
      ssn[i] = $urandom_range(0, 4095);
      win[i] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 64) : WIN_SIZE;
      setup(session_of(i), ssn[i], HOLE_TIMEOUT_US, 1, win[i]);
    end
    for (int f = 0; f < frames; f++) begin
      if (reset_midway && (f == frames / 2)) begin
        $display("random seed %0d: reset in mid-traffic at frame %0d", seed, f);
        apply_reset();
        foreach (ssn[i]) setup(session_of(i), ssn[i], HOLE_TIMEOUT_US, 1, win[i]);
      end
      s = $urandom_range(0, sessions_used - 1);
      choice = $urandom_range(0, 99);
      if (choice < 3) begin
        // BlockAckReq after drops
        ssn[s] = (ssn[s] + $urandom_range(0, 70)) % 4096;
        bar(session_of(s), ssn[s]);
      end else if (choice < 6) begin
        ba_read(session_of(s));
      end else if (choice < 7) begin
        table_read($urandom_range(0, SESSIONS));
      end else if (choice < 8) begin
        // Stale frame from an earlier lap
        offer(session_of(s), ssn[s] + 2048 + $urandom_range(0, 2000));
      end else begin
        sn = (ssn[s] + $urandom_range(0, 63)) % 4096;
        if ($urandom_range(0, 3) == 0) begin
          request_pair(ROR_REQ_OFFER, session_of(s), sn, ROR_REQ_COMMIT, session_of(s), sn);
        end else begin
          offer(session_of(s), sn);
          if ($urandom_range(0, 2) == 0) idle($urandom_range(0, 3));
          // Bad FCS: an offer without a commit
          if ($urandom_range(0, 19) != 0) commit(session_of(s), sn);
        end
        if ($urandom_range(0, 9) == 0) ssn[s] = (ssn[s] + $urandom_range(1, 8)) % 4096;
      end
      if ($urandom_range(0, 3) == 0) idle($urandom_range(0, 6));
    end
    // Flush every session with a BlockAckReq past its window
    foreach (ssn[i]) bar(session_of(i), ssn[i] + 100);
    settle();
    foreach (ssn[i]) begin
      bar(session_of(i), ssn[i] + 200);
      settle();
      check(model.held_count(session_of(i)) == 0, $sformatf(
            "seed %0d session %0d still holds %0d slots", seed, i, model.held_count(session_of(i))
            ));
    end
  endtask

  // Directed cases
  task automatic test_wrap();
    int start_released;
    $display("test: window straddling 4095");
    setup(1, 4064, 0);
    settle();
    start_released = released_count;
    for (int i = 0; i < 64; i += 2) commit(1, 4064 + i);
    for (int i = 1; i < 64; i += 2) commit(1, 4064 + i);
    ba_read(1);
    settle();
    expect_released(start_released + 64, "wrap");
    expect_answer(ROR_REQ_COMMIT, 1, 4095, ROR_DUPLICATE, "wrap duplicate");
    expect_answer(ROR_REQ_COMMIT, 1, 30, ROR_DUPLICATE, "wrap duplicate");
    expect_answer(ROR_REQ_COMMIT, 1, 32, ROR_STORE, "wrap move");
    expect_window(1, 4065, "wrap move");
  endtask

  task automatic test_bar_past_buffered();
    int start_released;
    $display("test: BlockAckReq moving SSN past buffered MPDUs");
    setup(2, 10, 0);
    settle();
    start_released = released_count;
    for (int sn = 11; sn <= 20; sn++) commit(2, sn);
    settle();
    expect_released(start_released, "BlockAckReq hold");
    bar(2, 30);
    settle();
    expect_released(start_released + 10, "BlockAckReq release");
    expect_window(2, 30, "BlockAckReq window");
    expect_answer(ROR_REQ_COMMIT, 2, 15, ROR_OLD, "BlockAckReq old");
    expect_answer(ROR_REQ_COMMIT, 2, 30, ROR_STORE, "BlockAckReq next");
    settle();
  endtask

  task automatic test_slot_conflict();
    $display("test: slot conflict behind a pending slot");
    setup(3, 100, 0);
    for (int sn = 100; sn <= 110; sn++) commit(3, sn);
    hold_drain[3*4096+111] = 1;
    commit(3, 111);
    settle();
    bar(3, 120);
    expect_answer(ROR_REQ_COMMIT, 3, 175, ROR_REFUSE, "slot conflict");
    hold_drain.delete(3 * 4096 + 111);
    settle();
    expect_answer(ROR_REQ_COMMIT, 3, 175, ROR_STORE, "slot conflict retry");
    settle();
  endtask

  task automatic test_dr3_wrap();
    $display("test: hole timeout across the wrap");
    setup(4, 4064, 5);
    for (int i = 0; i < 64; i++) begin
      if (i == 6) offer(4, 4070);
      else commit(4, 4064 + i);
    end
    idle(CYC_PER_US * 8);
    settle();
    check(model.sessions[4].head != 4070, "hole at 4070 not flushed");
    expect_answer(ROR_REQ_COMMIT, 4, 4070, ROR_OLD, "flushed SN resent");
    expect_answer(ROR_REQ_COMMIT, 4, 38, ROR_STORE, "SN 38 in the slot of 4070");
    idle(CYC_PER_US * 8);
    settle();
  endtask

  task automatic test_lost_block_ack();
    $display("test: duplicates after a lost block ack");
    setup(5, 200, 0);
    for (int sn = 200; sn < 210; sn++) commit(5, sn);
    settle();
    for (int sn = 200; sn < 210; sn++)
      expect_answer(ROR_REQ_COMMIT, 5, sn, ROR_DUPLICATE, "resent");
    settle();
  endtask

  task automatic test_hole_timeout();
    int start_released;
    $display("test: hole timeout");
    setup(6, 300, 10);
    settle();
    start_released = released_count;
    commit(6, 300);
    for (int sn = 302; sn < 310; sn++) commit(6, sn);
    settle();
    expect_released(start_released + 1, "hole holds");
    idle(CYC_PER_US * 14);
    settle();
    expect_released(start_released + 9, "hole flushed");
    expect_window(6, 302, "hole timeout window");
    expect_answer(ROR_REQ_COMMIT, 6, 301, ROR_OLD, "flushed SN");
  endtask

  task automatic test_setup_under_traffic();
    $display("test: session setup under full traffic");
    setup_wait_max = 0;
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          request((i % 2) ? ROR_REQ_COMMIT : ROR_REQ_OFFER, 7, 400 + i / 2);
        end
      end
      begin
        idle(50);
        for (int k = 8; k < 12; k++) begin
          setup(k, 1000 * (k - 7), 0);
          idle(20);
        end
        setup(7, 400, 0);
      end
    join
    settle();
    check(setup_wait_max <= 4, $sformatf("setup waited %0d cycles", setup_wait_max));
  endtask

  task automatic test_bad_fcs();
    $display("test: offer without commit changes nothing");
    setup(8, 100, 0);
    expect_answer(ROR_REQ_OFFER, 8, 1124, ROR_REFUSE, "corrupt SN offered");
    expect_window(8, 100, "bad FCS window");
    for (int sn = 100; sn <= 110; sn++) expect_answer(ROR_REQ_COMMIT, 8, sn, ROR_STORE, "real SNs");
    settle();
  endtask

  task automatic test_stale_answer();
    $display("test: offer answer gone stale before the commit");
    setup(9, 0, 4);
    commit(9, 6);
    expect_answer(ROR_REQ_OFFER, 9, 5, ROR_STORE, "early answer");
    idle(CYC_PER_US * 8);
    settle();
    expect_answer(ROR_REQ_COMMIT, 9, 5, ROR_OLD, "commit after the flush");
    expect_answer(ROR_REQ_COMMIT, 9, 69, ROR_STORE, "SN 69");
    settle();
  endtask

  task automatic test_window_size();
    $display("test: window of 8 and of 1 from the session entry");
    setup(14, 100, 0, 1, 8);
    for (int sn = 100; sn < 108; sn++) expect_answer(ROR_REQ_COMMIT, 14, sn, ROR_STORE, "window 8");
    expect_answer(ROR_REQ_OFFER, 14, 107, ROR_DUPLICATE, "window 8 last entry");
    expect_answer(ROR_REQ_COMMIT, 14, 108, ROR_STORE, "window 8 move by one");
    expect_window(14, 101, "window 8 after SN 108");
    expect_answer(ROR_REQ_COMMIT, 14, 100, ROR_OLD, "window 8 below");
    expect_answer(ROR_REQ_COMMIT, 14, 120, ROR_STORE, "window 8 jump");
    expect_window(14, 113, "window 8 after SN 120");
    check(model.bitmap(14) == 64'h80, "window 8 bitmap holds SN 120 only");
    setup(15, 4095, 0, 1, 1);
    expect_answer(ROR_REQ_COMMIT, 15, 4095, ROR_STORE, "window 1");
    expect_answer(ROR_REQ_OFFER, 15, 4095, ROR_DUPLICATE, "window 1 duplicate");
    expect_answer(ROR_REQ_COMMIT, 15, 0, ROR_STORE, "window 1 across the wrap");
    expect_window(15, 0, "window 1 after SN 0");
    expect_answer(ROR_REQ_COMMIT, 15, 4095, ROR_OLD, "window 1 below");
    setup(15, 10, 0, 1, 0);
    expect_answer(ROR_REQ_COMMIT, 15, 11, ROR_STORE, "window 0 taken as 1");
    expect_window(15, 11, "window 0 after SN 11");
    setup(15, 10, 0, 1, 100);
    expect_answer(ROR_REQ_COMMIT, 15, 73, ROR_STORE, "window above 64 taken as 64");
    expect_window(15, 10, "window 100 after SN 73");
    expect_answer(ROR_REQ_COMMIT, 15, 74, ROR_REFUSE, "SN 64 ahead of the head");
    expect_window(15, 11, "window 100 after SN 74");
    settle();
  endtask

  task automatic test_table_read();
    int reads_before;
    $display("test: table read of the session entry");
    reads_before = reads_seen;
    setup(14, 3000, 77, 1, 24);
    table_read(14);
    table_read(SESSIONS);
    table_read(1023);
    commit(14, 3030);
    table_read(14);
    settle();
    check(model.sessions[14].start == 3007, "WinStartR after SN 3030");
    // Read in the cycle behind a commit and behind a BlockAckReq
    fork
      request_pair(ROR_REQ_COMMIT, 14, 3040, ROR_REQ_BAR, 14, 3050);
      begin
        idle(1);
        table_read(14);
      end
    join
    settle();
    setup(14, 0, 0, 0);
    table_read(14);
    settle();
    check(reads_seen == reads_before + 6, $sformatf(
          "%0d table reads answered", reads_seen - reads_before));
  endtask

  task automatic test_read_after_reset();
    $display("test: table read in the first cycle after reset");
    apply_reset();
    table_read(0);
    setup(0, 5, 9, 1, 64);
    table_read(0);
    settle();
  endtask

  // Drain results that come back after their session was set up again
  task automatic test_teardown_inflight();
    int start_released;
    int start_stale;
    $display("test: teardown and setup with drain results in flight");
    setup(2, 100, 0);
    settle();
    start_released = released_count;
    start_stale = stale_count;
    for (int sn = 100; sn < 110; sn++) hold_drain[2*4096+sn] = 1;
    for (int sn = 100; sn < 110; sn++) commit(2, sn);
    settle();
    // Set up again at the same SSN, then end the session, then set it up again
    setup(2, 100, 0);
    for (int sn = 100; sn < 105; sn++) hold_drain.delete(2 * 4096 + sn);
    idle(30);
    setup(2, 100, 0, 0);
    setup(2, 100, 0);
    for (int sn = 105; sn < 110; sn++) hold_drain.delete(2 * 4096 + sn);
    settle();
    check(stale_count == start_stale + 10, $sformatf(
          "%0d stale results flushed, expected 10", stale_count - start_stale));
    check(released_count == start_released, "a stale result was released in order");
    check(model.held_count(2) == 0, "a stale result completed a slot");
    // The new session stores and releases the same SNs
    for (int sn = 100; sn < 110; sn++) expect_answer(ROR_REQ_COMMIT, 2, sn, ROR_STORE, "new setup");
    settle();
    expect_released(start_released + 10, "new setup");
    // Drain results racing the setup in the pipeline
    for (int sn = 110; sn < 114; sn++) commit(2, sn);
    fork
      setup(2, 110, 0);
      idle(3);
    join
    settle();
    expect_window(2, 110, "setup racing drains");
  endtask

  // MPDUs of an earlier setup held behind a hole when the entry is set up
  // for another station and TID. They are completed ahead of the new setup
  // with the station and TID they were received with.
  task automatic test_orphan_station();
    int start_released;
    $display("test: held MPDUs of an earlier setup for another station");
    setup(3, 200, 0, 1, WIN_SIZE, 1, 2);
    settle();
    start_released = released_count;
    for (int sn = 201; sn < 206; sn++) commit(3, sn);
    settle();
    check(model.held_count(3) == 5, "MPDUs behind the hole not held");
    setup(3, 400, 0, 1, WIN_SIZE, 5, 6);
    for (int sn = 400; sn < 404; sn++) commit(3, sn);
    settle();
    expect_released(start_released + 9, "earlier setup, then the new one");
  endtask

  // Twenty drain results of an earlier setup while the host takes no
  // completion. Each must be held back in the drain, never dropped, and
  // leave with the station and TID of its own setup.
  task automatic test_stale_backpressure();
    int start_stale;
    int start_released;
    int start_waits;
    $display("test: drain results of an earlier setup with completions held");
    setup(5, 300, 0);
    settle();
    start_stale = stale_count;
    start_released = released_count;
    for (int sn = 300; sn < 320; sn++) hold_drain[5*4096+sn] = 1;
    for (int sn = 300; sn < 320; sn++) commit(5, sn);
    settle();
    setup(5, 300, 0, 1, WIN_SIZE, 2, 7);
    ready_percent = 0;
    idle(4);
    start_waits = result_waits;
    for (int sn = 300; sn < 320; sn++) hold_drain.delete(5 * 4096 + sn);
    idle(800);
    check(result_waits > start_waits, "drain results never held back");
    check(stale_count == start_stale, "a flushed completion left with the host ready low");
    ready_percent = 100;
    settle();
    check(stale_count == start_stale + 20, $sformatf(
          "%0d flushed completions, expected 20", stale_count - start_stale));
    check(released_count == start_released, "a result of the earlier setup was released in order");
    $display("stale results held back in the drain for %0d cycles", result_waits - start_waits);
  endtask

  // A hole timeout shorter than a reception keeps the hole until the block ack
  task automatic test_hole_during_rx();
    int start_released;
    $display("test: hole timeout shorter than a reception");
    setup(3, 300, 5);
    settle();
    start_released = released_count;
    @(posedge clk);
    dag_ror_rx_busy <= 1'b1;
    commit(3, 300);
    for (int sn = 302; sn < 306; sn++) commit(3, sn);
    idle(CYC_PER_US * 12);
    ba_read(3);
    settle();
    expect_released(start_released + 1, "hole kept during the reception");
    check(model.bitmap(3) == 64'h3D, $sformatf("bitmap %h during the reception", model.bitmap(3)));
    @(posedge clk);
    dag_ror_rx_busy <= 1'b0;
    ba_read(3);
    idle(CYC_PER_US * 2);
    settle();
    expect_released(start_released + 5, "hole flushed after the reception");
    expect_window(3, 302, "window after the late flush");
  endtask

  // Murphi counterexamples
  task automatic test_head_lag();
    $display("test: head held by a pending slot while the window runs ahead");
    setup(10, 0, 0);
    hold_drain[10*4096+0] = 1;
    commit(10, 0);
    settle();
    bar(10, 1000);
    bar(10, 2100);
    expect_window(10, 1000, "second move refused");
    expect_answer(ROR_REQ_COMMIT, 10, 2100, ROR_REFUSE, "far SN refused");
    hold_drain.delete(10 * 4096 + 0);
    settle();
    expect_answer(ROR_REQ_COMMIT, 10, 2100, ROR_STORE, "far SN after release");
    settle();
  endtask

  task automatic test_slot_lap();
    $display("test: slot reused before the head passed its last lap");
    setup(11, 0, 0);
    commit(11, 0);
    commit(11, 1);
    hold_drain[11*4096+3] = 1;
    commit(11, 3);
    settle();
    bar(11, 4);
    commit(11, 66);
    settle();
    check(model.sessions[11].slot_state[2] == SLOT_EMPTY || model.sessions[11].slot_sn[2] == 66,
          "slot lap");
    hold_drain.delete(11 * 4096 + 3);
    settle();
  endtask

  task automatic test_forwarding();
    $display("test: events on one session in consecutive cycles");
    setup(12, 500, 0);
    request_pair(ROR_REQ_COMMIT, 12, 500, ROR_REQ_COMMIT, 12, 501);
    request_pair(ROR_REQ_BAR, 12, 510, ROR_REQ_COMMIT, 12, 511);
    request_pair(ROR_REQ_COMMIT, 12, 600, ROR_REQ_OFFER, 12, 540);
    request_pair(ROR_REQ_COMMIT, 12, 540, ROR_REQ_COMMIT, 12, 540);
    fork
      request_pair(ROR_REQ_COMMIT, 12, 541, ROR_REQ_COMMIT, 13, 0);
      ba_read(12);
    join
    idle(1);
    fork
      setup(13, 0, 0);
      ba_read(13);
    join
    request_pair(ROR_REQ_COMMIT, 13, 1, ROR_REQ_COMMIT, 13, 0);
    settle();
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    released_count = 0;
    stale_count = 0;
    stale_events = 0;
    release_events = 0;
    answered_count = 0;
    next_buffer = 0;
    drain_next_cycle = 0;
    result_waits = 0;
    ready_percent = 100;
    setup_wait = 0;
    setup_wait_max = 0;
    dag_ror_req_valid = 1'b0;
    dag_ror_req = '0;
    rsp_ror_ba_req_valid = 1'b0;
    rsp_ror_ba_req_session = '0;
    dag_ror_rx_busy = 1'b0;
    rx_busy_tail = 0;
    reg_ror_tbl_wr_valid = 1'b0;
    reg_ror_tbl_wr = '0;
    reg_ror_tbl_rd_valid = 1'b0;
    reg_ror_tbl_rd_index = '0;
    reads_taken = 0;
    reads_seen = 0;
    dma_ror_result_valid = 1'b0;
    dma_ror_result = '0;
    dma_ror_result_key = '0;
    dma_ror_release_ready = 1'b1;
    cry_ror_replay_ready = 1'b1;
    cry_ror_replay_answer_valid = 1'b0;
    cry_ror_replay_answer = REPLAY_PASS;
    replay_stage_valid = 1'b0;
    replay_stage = REPLAY_PASS;
    replay_checks = 0;
    replay_counts = '{0, 0, 0};
    model = new(SESSIONS);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Access in the first cycle after reset
    $display("test: setup in the first cycle after reset");
    setup(0, 0, 0);
    expect_answer(ROR_REQ_COMMIT, 0, 0, ROR_STORE, "first commit");

    test_wrap();
    test_bar_past_buffered();
    test_slot_conflict();
    test_dr3_wrap();
    test_lost_block_ack();
    test_hole_timeout();
    test_setup_under_traffic();
    test_bad_fcs();
    test_stale_answer();
    test_head_lag();
    test_slot_lap();
    test_forwarding();
    test_window_size();
    test_table_read();
    test_read_after_reset();
    test_teardown_inflight();
    test_orphan_station();
    test_hole_during_rx();
    test_stale_backpressure();
    check(release_events == released_count, $sformatf(
          "%0d release events for %0d releases", release_events, released_count));
    check(stale_events == stale_count, $sformatf(
          "%0d stale-result events for %0d flushed", stale_events, stale_count));
    $display("directed: %0d answers, %0d releases, %0d flushed, %0d errors", answered_count,
             released_count, stale_count, errors + model.error_count);

    foreach (SEEDS[i]) begin
      ready_percent = 40 + 20 * i;
      apply_reset();
      $display("random seed %0d: start", SEEDS[i]);
      random_traffic(SEEDS[i], 3000, RANDOM_SESSIONS, i == 1);
      $display("random seed %0d: %0d answers, %0d releases, %0d errors", SEEDS[i], answered_count,
               released_count, errors + model.error_count);
    end

    check(replay_checks == replay_counts[0] + replay_counts[1] + replay_counts[2], $sformatf(
          "%0d replay checks for %0d decrypted releases", replay_checks,
          replay_counts[0] + replay_counts[1] + replay_counts[2]));
    $display("replay checks: %0d passed, %0d replayed, %0d old key", replay_counts[0],
             replay_counts[1], replay_counts[2]);
    check((replay_counts[1] != 0) && (replay_counts[2] != 0), "no replay or no old key was seen");
    if (errors + model.error_count == 0) begin
      $display("PASS tb_clm_rx_reorder, %s: %0d answers, %0d releases, %0d flushed, %0d table reads",
               BUILD_NAME, answered_count, released_count, stale_count, reads_seen);
      $finish;
    end else begin
      $display("FAIL tb_clm_rx_reorder, %s: %0d errors", BUILD_NAME, errors + model.error_count);
      $fatal(1);
    end
  end

endmodule
