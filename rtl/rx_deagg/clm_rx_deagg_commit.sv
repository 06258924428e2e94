// Receive commit, staging and receive-end summary

module clm_rx_deagg_commit
  import clm_pkg::*;
  import clm_rx_deagg_pkg::*;
#(
    parameter int unsigned STATIONS = 128,
    parameter int unsigned ROR_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_accept_group,

    input dag_word_t        scan_parse_word,
    input rxvector_t        scan_all_rxvector,
    input logic      [31:0] start_tsf_low,
    input logic             scan_all_busy,

    input logic         parse_offer_valid,
    input ror_req_t     parse_offer,
    input logic         parse_commit_valid,
    input logic         parse_commit_ppdu_end,
    input rxend_error_e parse_commit_error,
    input dag_mpdu_t    parse_commit_mpdu,

    input logic                  parse_peer_valid,
    input logic [MPDU_LEN_W-1:0] parse_peer_limit,

    output logic                         dag_ror_req_valid,
    output ror_req_t                     dag_ror_req,
    input  logic                         ror_dag_answer_valid,
    input  ror_answer_e                  ror_dag_answer,
    input  logic        [SESS_GEN_W-1:0] ror_dag_answer_gen,

    output logic                  dag_stg_wr_valid,
    output logic           [63:0] dag_stg_wr_data,
    output logic                  dag_stg_close_valid,
    output rx_stage_hdr_t         dag_stg_close_hdr,
    output rx_stage_info_t        dag_stg_close_info,
    output logic                  dag_dma_buf_return,

    output logic         dag_ca_ctrl_valid,
    output rx_ctrl_t     dag_ca_ctrl,
    output logic         dag_rsp_nav_valid,
    output nav_update_t  dag_rsp_nav,
    output logic         dag_rsp_rxend_valid,
    output rx_end_info_t dag_rsp_rxend,
    output logic         dag_ca_rxend_valid,
    output logic         dag_ca_rxend_error,
    output logic         dag_ca_rx_busy,

    output logic                  commit_event_bad_fcs,
    output logic                  commit_event_too_long,
    output logic                  commit_event_cut,
    output logic                  commit_event_no_space,
    output logic                  commit_event_duplicate,
    output logic                  commit_event_refused,
    output logic                  commit_event_stored,
    output logic                  commit_event_other_bss,
    output logic                  commit_event_mpdu_valid,
    output logic [     STA_W-1:0] commit_event_station,
    output logic [MPDU_LEN_W-1:0] commit_event_octets
);

  localparam int unsigned DELAY = ROR_LATENCY + 6;
  localparam int unsigned DECISION_DEPTH = 16;
  localparam int unsigned DUP_SLOT_W = TID_W + 1;
  localparam int unsigned DUP_DEPTH = STATIONS * (1 << DUP_SLOT_W);
  localparam int unsigned DUP_INDEX_W = $clog2(DUP_DEPTH);
  localparam int unsigned QOS_SLOTS = 1 << TID_W;
  localparam int unsigned USED_SLOTS = QOS_SLOTS + 2;
  localparam int unsigned USED_SLOT_W = $clog2(USED_SLOTS);
  localparam int unsigned STATION_INDEX_W = DUP_INDEX_W - DUP_SLOT_W;

  // MPDU or PPDU end waiting for its reorder answer
  typedef struct packed {
    logic                   mpdu;
    logic                   ppdu_end;
    rxend_error_e           error;
    logic                   good;
    logic                   commit;
    logic                   bar;
    logic                   plain;
    logic                   duplicate;
    logic                   too_long;
    dag_mpdu_t              info;
  } pending_t;

  typedef struct packed {
    logic           staged;
    rx_stage_hdr_t  hdr;
    rx_stage_info_t info;
  } decision_t;

  dag_mpdu_t                                 mpdu;
  logic                                      peer_valid_q;
  logic           [          MPDU_LEN_W-1:0] peer_limit_q;
  logic                                      too_long;
  logic                                      good;
  logic                                      to_us;
  logic                                      group_ok;
  logic                                      storable;
  logic                                      session_mpdu;
  logic                                      need_commit;
  logic                                      need_bar;
  logic                                      plain;
  logic                                      dup_lookup;
  logic           [         DUP_INDEX_W-1:0] dup_index;

  logic                                      req_valid_q;
  ror_req_t                                  req_q;

  pending_t                                  pending_q         [ROR_LATENCY+1];
  pending_t                                  pending_e0;
  pending_t                                  done;

  logic           [          USED_SLOTS-1:0] dup_valid_q       [  STATIONS];
  logic                                      dup_entry_valid;
  dag_mpdu_t                                 dup_mpdu;
  logic           [         DUP_INDEX_W-1:0] dup_wr_index_q;
  logic           [     STATION_INDEX_W-1:0] dup_station;
  logic           [          DUP_SLOT_W-1:0] dup_wr_slot;
  logic           [         USED_SLOT_W-1:0] dup_valid_bit;
  logic           [                    15:0] dup_rd_data;
  logic                                      dup_kept;
  logic                                      dup_hit;
  logic                                      dup_write;

  logic                                      answer_acked;
  logic                                      store;
  logic                                      acked;
  decision_t                                 decision;
  decision_t                                 decision_head;
  logic                                      decision_push;
  logic                                      decision_pop;
  logic                                      decision_ready;
  logic                                      decision_valid;
  logic           [$clog2(DECISION_DEPTH):0] decision_count;

  dag_word_t                                 delay_q           [        DELAY];
  dag_word_t                                 stage_word;

  logic                                      wr_valid_q;
  logic           [                    63:0] wr_data_q;
  logic                                      close_valid_q;
  rx_stage_hdr_t                             close_hdr_q;
  rx_stage_info_t                            close_info_q;
  logic                                      buf_return_q;

  logic                                      ctrl_valid_q;
  rx_ctrl_t                                  ctrl_q;
  logic                                      nav_valid_q;
  nav_update_t                               nav_q;

  rx_end_info_t                              summary_q;
  rx_end_info_t                              summary_next;
  logic                                      any_good_q;
  logic                                      any_good_next;
  logic                                      rxend_valid_q;
  rx_end_info_t                              rxend_q;
  logic                                      end_busy_q;

  logic                                      bad_fcs_q;
  logic                                      too_long_q;
  logic                                      cut_q;
  logic                                      no_space_q;
  logic                                      duplicate_q;
  logic                                      refused_q;
  logic                                      stored_q;
  logic                                      other_bss_q;
  logic                                      mpdu_valid_q;
  logic           [               STA_W-1:0] station_q;
  logic           [          MPDU_LEN_W-1:0] octets_q;

  // Duplicate cache slot: QoS data by TID, then data without QoS and
  // management frames in slots of their own
  function automatic logic [DUP_SLOT_W-1:0] dup_slot(input logic qos, input logic [TID_W-1:0] tid,
                                                     input rx_frame_e frame);
    if (qos) begin
      return {1'b0, tid};
    end
    return {1'b1, (TID_W - 1)'(0), frame == RXF_MGMT};
  endfunction

  // Data and management frames take a buffer, control frames never do
  function automatic logic buffer_frame(input rx_frame_e frame);
    return (frame == RXF_DATA) || (frame == RXF_QOS_DATA) || (frame == RXF_MGMT);
  endfunction

  // Line up the peer limit with the MPDU that named it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_valid_q <= 1'b0;
      peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
    end else begin
      peer_valid_q <= parse_peer_valid;
      if (parse_peer_valid) begin
        peer_limit_q <= parse_peer_limit;
      end
    end
  end

  // Drop an aggregated MPDU longer than its peer allows. The first delimiter
  // of a PPDU is scanned before its station is known, so this catches it at
  // the FCS, which has also confirmed the delimiter length.
  assign mpdu = parse_commit_mpdu;
  assign too_long = parse_commit_valid && peer_valid_q && (mpdu.length > peer_limit_q) &&
                    (scan_all_rxvector.rate.format != FMT_NON_HT);

  // Classify the MPDU at its end
  assign good = parse_commit_valid && mpdu.fcs_ok && !mpdu.cut && !too_long;
  assign to_us = mpdu.hdr.to_us;
  assign group_ok = mpdu.hdr.group && cfg_accept_group &&
                    ((mpdu.hdr.frame == RXF_MGMT) || mpdu.bss_match);
  assign storable = ((mpdu.hdr.frame == RXF_DATA) || (mpdu.hdr.frame == RXF_QOS_DATA) ||
                     (mpdu.hdr.frame == RXF_MGMT)) &&
                    (to_us || group_ok);
  // A session MPDU without staging space or a host buffer is not committed,
  // so the reorder engine neither acknowledges nor holds it
  assign session_mpdu = good && storable && to_us && mpdu.qos && mpdu.hdr.sess_hit;
  assign need_commit = session_mpdu && mpdu.staged;
  assign need_bar = good && to_us && (mpdu.hdr.frame == RXF_BAR) && mpdu.hdr.sess_hit;
  assign plain = good && storable && !session_mpdu;
  assign dup_lookup = plain && to_us && mpdu.hdr.sta_hit;
  assign dup_index = DUP_INDEX_W'({
    mpdu.hdr.station, dup_slot(mpdu.qos, mpdu.hdr.tid, mpdu.hdr.frame)
  });

  // Send commit and BlockAckReq requests, offers in between
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= need_commit || need_bar;
      if (need_commit || need_bar) begin
        req_q.kind <= need_bar ? ROR_REQ_BAR : ROR_REQ_COMMIT;
        req_q.session <= mpdu.hdr.session;
        req_q.sn <= mpdu.hdr.sn;
      end
    end
  end

  assign dag_ror_req_valid = req_valid_q || parse_offer_valid;
  assign dag_ror_req = req_valid_q ? req_q : parse_offer;

  // Look up the duplicate cache of frames outside sessions. The write lands
  // one cycle after the read, and the next read is at least two cycles later,
  // so the RAM never sees a read and a write of one word together.
  clm_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(DUP_DEPTH)
  ) u_dup_cache (
      .clk    (clk),
      .rd_en  (dup_lookup),
      .rd_addr(dup_index),
      .rd_data(dup_rd_data),
      .wr_en  (dup_write),
      .wr_addr(dup_wr_index_q),
      .wr_data({pending_q[0].info.hdr.sn, pending_q[0].info.fragment})
  );

  // Reuse the read index for the write and the valid bit
  always_ff @(posedge clk) begin
    if (dup_lookup) begin
      dup_wr_index_q <= dup_index;
    end
  end

  assign dup_mpdu = pending_q[0].info;
  assign {dup_station, dup_wr_slot} = dup_wr_index_q;
  assign dup_valid_bit = dup_wr_slot[DUP_SLOT_W-1] ?
      USED_SLOT_W'(QOS_SLOTS) + USED_SLOT_W'(dup_wr_slot[0]) :
      USED_SLOT_W'(dup_wr_slot[TID_W-1:0]);
  assign dup_entry_valid = dup_valid_q[dup_station][dup_valid_bit];
  // Match and record only a staged MPDU. One dropped for want of space is
  // not kept, so its retry must be taken as new.
  assign dup_kept = pending_q[0].plain && dup_mpdu.hdr.to_us && dup_mpdu.hdr.sta_hit &&
                    dup_mpdu.staged;
  assign dup_hit = dup_kept && dup_mpdu.hdr.retry && dup_entry_valid &&
                   (dup_rd_data == {dup_mpdu.hdr.sn, dup_mpdu.fragment});
  assign dup_write = dup_kept && !dup_hit;

  // Keep the entry valid bits in flops, one per QoS TID and two per station
  // for data without QoS and for management frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STATIONS; s++) begin
        dup_valid_q[s] <= '0;
      end
    end else if (dup_write) begin
      dup_valid_q[dup_station][dup_valid_bit] <= 1'b1;
    end
  end

  // Hold each end until its answer is due
  always_comb begin
    pending_e0 = '0;
    pending_e0.mpdu = parse_commit_valid;
    pending_e0.ppdu_end = parse_commit_ppdu_end;
    pending_e0.error = parse_commit_error;
    pending_e0.good = good;
    pending_e0.commit = need_commit;
    pending_e0.bar = need_bar;
    pending_e0.plain = plain;
    pending_e0.too_long = too_long;
    pending_e0.info = mpdu;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s <= ROR_LATENCY; s++) begin
        pending_q[s] <= '0;
      end
    end else begin
      pending_q[0] <= pending_e0;
      for (int s = 1; s <= ROR_LATENCY; s++) begin
        pending_q[s] <= pending_q[s-1];
      end
      pending_q[1].duplicate <= dup_hit;
    end
  end

  assign done = pending_q[ROR_LATENCY];

  // Decide whether the staged MPDU is kept. A session MPDU is acknowledged
  // only when stored or held already, because an old SN was flushed or passed
  // by a BlockAckReq and its originator must report it dropped.
  assign answer_acked = ror_dag_answer_valid &&
                        ((ror_dag_answer == ROR_STORE) || (ror_dag_answer == ROR_DUPLICATE));
  assign store = done.info.staged &&
                 ((done.commit && ror_dag_answer_valid && (ror_dag_answer == ROR_STORE)) ||
                  (done.plain && !done.duplicate));
  assign acked = done.info.staged && ((done.commit && answer_acked) || done.plain);

  always_comb begin
    decision = '0;
    decision.staged = done.info.staged;
    decision.hdr.length = done.info.length;
    decision.hdr.skip = !store;
    decision.hdr.in_session = done.commit;
    decision.hdr.session = done.info.hdr.session;
    decision.hdr.station = done.info.hdr.station;
    decision.hdr.station_known = done.info.hdr.sta_hit;
    decision.hdr.tid = done.info.hdr.tid;
    decision.hdr.sn = done.info.hdr.sn;
    decision.hdr.session_gen = done.commit ? ror_dag_answer_gen : '0;
    decision.hdr.protected_frame = done.info.hdr.protected_frame;
    decision.hdr.rssi = scan_all_rxvector.rssi;
    decision.info.rate = scan_all_rxvector.rate;
    decision.info.tsf_low = start_tsf_low;
    decision.info.security = done.info.security;
  end

  assign decision_push = done.mpdu;

  clm_fifo #(
      .WIDTH($bits(decision_t)),
      .DEPTH(DECISION_DEPTH)
  ) u_decisions (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decision_push),
      .in_ready (decision_ready),
      .in_data  (decision),
      .out_valid(decision_valid),
      .out_ready(decision_pop),
      .out_data (decision_head),
      .count    (decision_count)
  );

  // Delay the words so each close follows its answer. The delay covers the
  // lookup stages and the reorder latency, so one entry is open at a time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < DELAY; s++) begin
        delay_q[s] <= '0;
      end
    end else begin
      delay_q[0] <= scan_parse_word;
      for (int s = 1; s < DELAY; s++) begin
        delay_q[s] <= delay_q[s-1];
      end
    end
  end

  assign stage_word   = delay_q[DELAY-1];
  assign decision_pop = stage_word.valid && stage_word.last;

  // Write staged words and close the entry with its last word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      close_valid_q <= 1'b0;
      buf_return_q <= 1'b0;
    end else begin
      wr_valid_q <= stage_word.valid && stage_word.staged && !stage_word.cut;
      close_valid_q <= decision_pop && decision_head.staged;
      buf_return_q <= decision_pop && decision_head.staged && decision_head.hdr.skip;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_word.valid) begin
      wr_data_q <= stage_word.data;
    end
    if (decision_pop) begin
      close_hdr_q  <= decision_head.hdr;
      close_info_q <= decision_head.info;
    end
  end

  assign dag_stg_wr_valid = wr_valid_q;
  assign dag_stg_wr_data = wr_data_q;
  assign dag_stg_close_valid = close_valid_q;
  assign dag_stg_close_hdr = close_hdr_q;
  assign dag_stg_close_info = close_info_q;
  assign dag_dma_buf_return = buf_return_q;

  // Pass control frames and foreign Durations on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_valid_q <= 1'b0;
      ctrl_q <= '0;
      nav_valid_q <= 1'b0;
      nav_q <= '0;
    end else begin
      ctrl_valid_q <= good && to_us &&
                      ((mpdu.hdr.frame == RXF_CTS) || (mpdu.hdr.frame == RXF_ACK) ||
                       (mpdu.hdr.frame == RXF_BA));
      if (good) begin
        ctrl_q.frame <= mpdu.hdr.frame;
        ctrl_q.ta <= mpdu.hdr.ta;
        ctrl_q.sta_hit <= mpdu.hdr.sta_hit;
        ctrl_q.station <= mpdu.hdr.station;
        ctrl_q.tid <= mpdu.hdr.tid;
        ctrl_q.ssn <= mpdu.hdr.sn;
        ctrl_q.bitmap <= mpdu.bitmap;
      end
      nav_valid_q <= good && ((!to_us && !mpdu.hdr.duration[15]) || (mpdu.hdr.frame == RXF_CF_END));
      if (good) begin
        nav_q.duration_us <= mpdu.hdr.duration[15] ? 16'h0 : mpdu.hdr.duration;
        nav_q.rts <= (mpdu.hdr.frame == RXF_RTS);
        nav_q.cf_end <= (mpdu.hdr.frame == RXF_CF_END);
      end
    end
  end

  assign dag_ca_ctrl_valid = ctrl_valid_q;
  assign dag_ca_ctrl = ctrl_q;
  assign dag_rsp_nav_valid = nav_valid_q;
  assign dag_rsp_nav = nav_q;

  // Collect the receive-end summary
  always_comb begin
    summary_next  = summary_q;
    any_good_next = any_good_q;
    if (done.mpdu && done.good) begin
      any_good_next = 1'b1;
      if (done.info.hdr.to_us && done.info.single && (done.info.hdr.ack_policy == 2'b00) &&
          acked) begin
        summary_next.ack_needed = 1'b1;
        summary_next.duration = done.info.hdr.duration;
        summary_next.ta = done.info.hdr.ta;
      end
      if (done.commit && !done.info.single && (done.info.hdr.ack_policy == 2'b00)) begin
        summary_next.ba_needed = 1'b1;
        summary_next.duration = done.info.hdr.duration;
        summary_next.ta = done.info.hdr.ta;
        summary_next.sess_hit = 1'b1;
        summary_next.session = done.info.hdr.session;
        summary_next.tid = done.info.hdr.tid;
      end
      if (done.info.hdr.to_us && (done.info.hdr.frame == RXF_RTS)) begin
        summary_next.rts_to_us = 1'b1;
        summary_next.duration = done.info.hdr.duration;
        summary_next.ta = done.info.hdr.ta;
      end
      if (done.bar) begin
        summary_next.bar_to_us = 1'b1;
        summary_next.duration = done.info.hdr.duration;
        summary_next.ta = done.info.hdr.ta;
        summary_next.sess_hit = 1'b1;
        summary_next.session = done.info.hdr.session;
        summary_next.tid = done.info.hdr.tid;
        summary_next.bar_ssn = done.info.hdr.sn;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_q <= '0;
      any_good_q <= 1'b0;
      rxend_valid_q <= 1'b0;
      rxend_q <= '0;
    end else begin
      rxend_valid_q <= done.ppdu_end;
      if (done.ppdu_end) begin
        summary_q <= '0;
        any_good_q <= 1'b0;
        rxend_q <= summary_next;
        rxend_q.rxvector <= scan_all_rxvector;
        rxend_q.vht <= (scan_all_rxvector.rate.format == FMT_VHT);
        rxend_q.any_good <= any_good_next;
        rxend_q.error <= (done.error != RXEND_OK) || !any_good_next;
      end else begin
        summary_q  <= summary_next;
        any_good_q <= any_good_next;
      end
    end
  end

  assign dag_rsp_rxend_valid = rxend_valid_q;
  assign dag_rsp_rxend = rxend_q;
  assign dag_ca_rxend_valid = rxend_valid_q;
  assign dag_ca_rxend_error = rxend_q.error;

  // Stay busy from receive start until the summary leaves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_busy_q <= 1'b0;
    end else begin
      if (scan_parse_word.ppdu_end) begin
        end_busy_q <= 1'b1;
      end else if (rxend_valid_q) begin
        end_busy_q <= 1'b0;
      end
    end
  end

  assign dag_ca_rx_busy = scan_all_busy || end_busy_q;

  // Count MPDU outcomes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_fcs_q <= 1'b0;
      too_long_q <= 1'b0;
      cut_q <= 1'b0;
      no_space_q <= 1'b0;
      duplicate_q <= 1'b0;
      refused_q <= 1'b0;
      stored_q <= 1'b0;
    end else begin
      bad_fcs_q <= done.mpdu && !done.info.cut && !done.info.fcs_ok;
      too_long_q <= done.mpdu && done.too_long;
      cut_q <= done.mpdu && done.info.cut;
      no_space_q <= done.mpdu && !done.info.staged && done.info.typed &&
                    buffer_frame(done.info.hdr.frame);
      duplicate_q <= done.mpdu && ((done.plain && done.duplicate) ||
                                   (done.commit && ror_dag_answer_valid &&
                                    ((ror_dag_answer == ROR_DUPLICATE) ||
                                     (ror_dag_answer == ROR_OLD))));
      refused_q <= done.mpdu && done.commit && ror_dag_answer_valid &&
                   (ror_dag_answer == ROR_REFUSE);
      stored_q <= done.mpdu && store;
    end
  end

  assign commit_event_bad_fcs = bad_fcs_q;
  assign commit_event_too_long = too_long_q;
  assign commit_event_cut = cut_q;
  assign commit_event_no_space = no_space_q;
  assign commit_event_duplicate = duplicate_q;
  assign commit_event_refused = refused_q;
  assign commit_event_stored = stored_q;

  // Count group data of another BSS and good MPDUs of known stations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_bss_q  <= 1'b0;
      mpdu_valid_q <= 1'b0;
    end else begin
      other_bss_q <= good && mpdu.hdr.group && cfg_accept_group && !mpdu.bss_match &&
                     ((mpdu.hdr.frame == RXF_DATA) || (mpdu.hdr.frame == RXF_QOS_DATA));
      mpdu_valid_q <= good && mpdu.hdr.sta_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (good) begin
      station_q <= mpdu.hdr.station;
      octets_q  <= mpdu.length;
    end
  end

  assign commit_event_other_bss = other_bss_q;
  assign commit_event_mpdu_valid = mpdu_valid_q;
  assign commit_event_station = station_q;
  assign commit_event_octets = octets_q;

endmodule
