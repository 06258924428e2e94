// Receive header parse and FCS check

module clm_rx_deagg_parse
  import clm_pkg::*;
  import clm_rx_deagg_pkg::*;
#(
    parameter int unsigned STATIONS = 128,
    parameter int unsigned SESSIONS = 256
) (
    input logic        clk,
    input logic        rst_n,
    input logic [47:0] cfg_own_addr,
    input logic [47:0] cfg_bssid,

    input  logic    reg_dag_tbl_wr_valid,
    input  tbl_wr_t reg_dag_tbl_wr,
    output logic    dag_reg_tbl_wr_ready,
    input  logic    tables_write_allowed,

    input dag_word_t scan_parse_word,

    output logic     parse_offer_valid,
    output ror_req_t parse_offer,

    output logic                  parse_scan_peer_valid,
    output logic [MPDU_LEN_W-1:0] parse_scan_peer_limit,

    output logic         parse_commit_valid,
    output logic         parse_commit_ppdu_end,
    output rxend_error_e parse_commit_error,
    output dag_mpdu_t    parse_commit_mpdu
);

  localparam int unsigned END_STAGES = 4;
  localparam int unsigned OFFER_STAGES = 3;
  localparam int unsigned MAC_HDR_BASE = 24;
  localparam int unsigned SEC_WORD_FIRST = 3;
  localparam int unsigned SEC_WORDS = 3;
  localparam int unsigned GROUP_SLOT_BASE = 2 * STATIONS;

  // Header fields gathered word by word
  typedef struct packed {
    logic [15:0] frame_control;
    logic [15:0] duration;
    logic [47:0] ra;
    logic [47:0] ta;
    logic [47:0] addr3;
    logic [15:0] sequence_control;
    logic [15:0] ctrl_control;
    logic [15:0] ctrl_ssc;
    logic [15:0] qos_control;
    logic [63:0] bitmap;
  } fields_t;

  typedef struct packed {
    logic         mpdu;
    logic         ppdu_end;
    rxend_error_e error;
    logic [1:0]   key_id;
    dag_mpdu_t    info;
  } end_stage_t;

  typedef struct packed {
    logic            valid;
    logic [SN_W-1:0] sn;
  } offer_stage_t;

  dag_word_t                       word;
  logic         [WORD_INDEX_W-1:0] index_q;
  logic         [WORD_INDEX_W-1:0] index;
  logic                            typed_q;
  fields_t                         fields_q;
  fields_t                         fields_next;
  logic         [       TID_W-1:0] tid_q;
  logic         [       TID_W-1:0] tid_next;
  logic         [             1:0] frame_type;
  logic         [             3:0] subtype;
  rx_frame_e                       frame;
  logic                            qos;
  logic                            ctrl_block;
  logic         [            47:0] bssid;
  rx_hdr_t                         hdr_e0;
  dag_mpdu_t                       info_e0;

  logic         [SEC_WORDS-1:0][63:0] sec_words_q;
  logic         [SEC_WORDS-1:0][63:0] sec_words_next;
  logic                            four_addr;
  logic         [             5:0] header_octets;
  logic         [            63:0] sec_header;
  logic         [             1:0] key_id;
  logic                            group_key;

  logic         [             7:0] crc_mask;
  logic                            crc_valid;
  logic         [            31:0] crc_fcs;

  max_mpdu_e                       max_mpdu_s2;
  logic                            fcs_good;
  logic                            peer_valid_q;
  logic         [  MPDU_LEN_W-1:0] peer_limit_q;
  logic                            sta_hit_s2;
  logic         [       STA_W-1:0] station_s2;
  logic                            sess_hit_s2;
  logic         [      SESS_W-1:0] session_s2;

  end_stage_t                      end_q         [  END_STAGES];
  end_stage_t                      end_e0;
  offer_stage_t                    offer_q       [OFFER_STAGES];
  offer_stage_t                    offer_e0;
  logic                            offer_valid_q;
  ror_req_t                        offer_q_req;

  assign word  = scan_parse_word;

  // Count words within the MPDU
  assign index = word.first ? '0 : index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else begin
      if (word.valid) begin
        index_q <= (index == '1) ? index : index + 1'b1;
      end
    end
  end

  // Note whether the MPDU has delivered its Frame Control. An MPDU cut before
  // its first word reaches here without one, with the previous MPDU's fields.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      typed_q <= 1'b0;
    end else if (word.valid) begin
      typed_q <= !word.last && (typed_q || word.first);
    end
  end

  // Gather header fields from the first four words
  always_comb begin
    fields_next = fields_q;
    tid_next = tid_q;
    if (word.valid) begin
      case (index)
        WORD_INDEX_W'(0): begin
          fields_next = '0;
          fields_next.frame_control = word.data[15:0];
          fields_next.duration = word.data[31:16];
          fields_next.ra[31:0] = word.data[63:32];
          tid_next = NON_QOS_TID;
        end
        WORD_INDEX_W'(1): begin
          fields_next.ra[47:32] = word.data[15:0];
          fields_next.ta = word.data[63:16];
        end
        WORD_INDEX_W'(2): begin
          fields_next.ctrl_control = word.data[15:0];
          fields_next.ctrl_ssc = word.data[31:16];
          fields_next.bitmap[31:0] = word.data[63:32];
          fields_next.addr3 = word.data[47:0];
          fields_next.sequence_control = word.data[63:48];
          if (fields_q.frame_control[3:2] == FC_TYPE_CTRL) begin
            tid_next = word.data[15:12];
          end
        end
        WORD_INDEX_W'(3): begin
          fields_next.bitmap[63:32] = word.data[31:0];
          fields_next.qos_control = (fields_q.frame_control[9:8] == 2'b11) ?
                                    word.data[63:48] : word.data[15:0];
          if ((fields_q.frame_control[3:2] == FC_TYPE_DATA) && fields_q.frame_control[7]) begin
            tid_next = fields_next.qos_control[3:0];
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields_q <= '0;
      tid_q <= NON_QOS_TID;
    end else begin
      if (word.valid) begin
        fields_q <= fields_next;
        tid_q <= tid_next;
      end
    end
  end

  // Decode the frame kind
  assign frame_type = fields_next.frame_control[3:2];
  assign subtype = fields_next.frame_control[7:4];
  assign qos = (frame_type == FC_TYPE_DATA) && subtype[3];

  always_comb begin
    frame = RXF_OTHER;
    case (frame_type)
      FC_TYPE_DATA: frame = subtype[3] ? RXF_QOS_DATA : RXF_DATA;
      FC_TYPE_MGMT: frame = RXF_MGMT;
      FC_TYPE_CTRL: begin
        case (subtype)
          SUBTYPE_RTS: frame = RXF_RTS;
          SUBTYPE_CTS: frame = RXF_CTS;
          SUBTYPE_ACK: frame = RXF_ACK;
          SUBTYPE_BA: frame = RXF_BA;
          SUBTYPE_BAR: frame = RXF_BAR;
          SUBTYPE_CF_END, SUBTYPE_CF_END_ACK: frame = RXF_CF_END;
          default: frame = RXF_OTHER;
        endcase
      end
      default: frame = RXF_OTHER;
    endcase
  end

  assign ctrl_block = (frame == RXF_BA) || (frame == RXF_BAR);

  // Keep words 3 to 5, which hold the security header
  always_comb begin
    sec_words_next = sec_words_q;
    if (word.valid && (index >= WORD_INDEX_W'(SEC_WORD_FIRST)) &&
        (index < WORD_INDEX_W'(SEC_WORD_FIRST + SEC_WORDS))) begin
      sec_words_next[2'(index-WORD_INDEX_W'(SEC_WORD_FIRST))] = word.data;
    end
  end

  always_ff @(posedge clk) begin
    if (word.valid) begin
      sec_words_q <= sec_words_next;
    end
  end

  // Find the security header behind the MAC header
  assign four_addr = (fields_next.frame_control[9:8] == 2'b11);
  assign header_octets = 6'(MAC_HDR_BASE) + (four_addr ? 6'd6 : 6'd0) + (qos ? 6'd2 : 6'd0) +
                         ((qos && fields_next.frame_control[15]) ? 6'd4 : 6'd0);

  always_comb begin
    case (header_octets)
      6'd26:   sec_header = {sec_words_next[1][15:0], sec_words_next[0][63:16]};
      6'd30:   sec_header = {sec_words_next[1][47:0], sec_words_next[0][63:48]};
      6'd32:   sec_header = sec_words_next[1];
      6'd36:   sec_header = {sec_words_next[2][31:0], sec_words_next[1][63:32]};
      default: sec_header = sec_words_next[0];
    endcase
  end

  assign key_id = sec_header[31:30];

  // A frame to the own address takes a pairwise key even if that address has
  // its group bit set, as a testbench address may
  assign group_key = end_q[2].info.hdr.group && !end_q[2].info.hdr.to_us;

  // Pick the BSSID field by the To DS and From DS bits. A frame with both
  // set carries no BSSID, so it never matches.
  always_comb begin
    case (fields_next.frame_control[9:8])
      2'b00:   bssid = fields_next.addr3;
      2'b01:   bssid = fields_next.ra;
      2'b10:   bssid = fields_next.ta;
      default: bssid = ~cfg_bssid;
    endcase
  end

  // Summarize the header at the last word
  always_comb begin
    hdr_e0 = '0;
    hdr_e0.frame = frame;
    hdr_e0.duration = fields_next.duration;
    hdr_e0.ra = fields_next.ra;
    hdr_e0.ta = ((frame == RXF_CTS) || (frame == RXF_ACK)) ? NO_ADDR : fields_next.ta;
    hdr_e0.to_us = (fields_next.ra == cfg_own_addr);
    hdr_e0.group = fields_next.ra[0];
    hdr_e0.tid = tid_next;
    hdr_e0.sn = ctrl_block ? fields_next.ctrl_ssc[15:4] : fields_next.sequence_control[15:4];
    hdr_e0.retry = fields_next.frame_control[11];
    hdr_e0.protected_frame = fields_next.frame_control[14];
    hdr_e0.ack_policy = qos ? fields_next.qos_control[6:5] : 2'b00;
  end

  always_comb begin
    info_e0 = '0;
    info_e0.hdr = hdr_e0;
    info_e0.cut = word.cut;
    info_e0.typed = typed_q || word.first;
    info_e0.staged = word.staged;
    info_e0.single = word.single;
    info_e0.qos = qos;
    info_e0.length = word.length;
    info_e0.fragment = fields_next.sequence_control[3:0];
    info_e0.bitmap = fields_next.bitmap;
    info_e0.bss_match = (bssid == cfg_bssid);
    info_e0.security.data_frame = (frame_type == FC_TYPE_DATA);
    info_e0.security.decrypt = (frame_type == FC_TYPE_DATA) && fields_next.frame_control[14];
    info_e0.security.pn = {sec_header[63:32], sec_header[15:0]};
    info_e0.security.header_octets = header_octets;
  end

  // Check the FCS over the MPDU and its own FCS
  always_comb begin
    crc_mask = '0;
    for (int i = 0; i < 8; i++) begin
      crc_mask[i] = (BYTE_COUNT_W'(i) < word.bytes);
    end
  end

  clm_crc32_64 u_fcs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (word.valid && !word.cut),
      .in_start (word.first),
      .in_mask  (crc_mask),
      .in_data  (word.data),
      .out_valid(crc_valid),
      .out_fcs  (crc_fcs)
  );

  // Match TA and then station and TID
  clm_rx_deagg_tables #(
      .STATIONS(STATIONS),
      .SESSIONS(SESSIONS)
  ) u_tables (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_dag_tbl_wr_valid(reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr      (reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready(dag_reg_tbl_wr_ready),
      .tables_write_allowed(tables_write_allowed),
      .lookup_ta           (fields_next.ta),
      .lookup_sta_hit_s2   (sta_hit_s2),
      .lookup_station_s2   (station_s2),
      .lookup_max_mpdu_s2  (max_mpdu_s2),
      .lookup_sess_station (station_s2),
      .lookup_sess_tid     (tid_q),
      .lookup_sess_hit_s2  (sess_hit_s2),
      .lookup_session_s2   (session_s2)
  );

  // Carry the MPDU end through the lookup latency. Station and session are
  // sampled at fixed offsets from the last word, which holds because the next
  // MPDU's first word comes at least one cycle after it.
  always_comb begin
    end_e0 = '0;
    end_e0.mpdu = word.valid && word.last;
    end_e0.ppdu_end = word.ppdu_end;
    end_e0.error = word.error;
    end_e0.key_id = key_id;
    end_e0.info = info_e0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < END_STAGES; s++) begin
        end_q[s] <= '0;
      end
    end else begin
      end_q[0] <= end_e0;
      for (int s = 1; s < END_STAGES; s++) begin
        end_q[s] <= end_q[s-1];
      end
      if (end_q[1].mpdu) begin
        end_q[2].info.fcs_ok <= fcs_good;
        end_q[2].info.hdr.sta_hit <= sta_hit_s2;
        end_q[2].info.hdr.station <= station_s2;
      end
      if (end_q[2].mpdu) begin
        end_q[3].info.hdr.sess_hit <= sess_hit_s2 &&
                                      (end_q[2].info.qos || (end_q[2].info.hdr.frame == RXF_BAR));
        end_q[3].info.hdr.session <= session_s2;
        end_q[3].info.security.key_found <= group_key ||
                                            (end_q[2].info.hdr.sta_hit && !end_q[2].key_id[1]);
        end_q[3].info.security.key_slot <= group_key ?
            KEY_SLOT_W'(GROUP_SLOT_BASE) + KEY_SLOT_W'(end_q[2].key_id) :
            KEY_SLOT_W'({end_q[2].info.hdr.station, end_q[2].key_id[0]});
      end
    end
  end

  // Tell the scan the largest MPDU of the peer once a good MPDU names it
  assign fcs_good = crc_valid && (crc_fcs == FCS_RESIDUE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_valid_q <= 1'b0;
      peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
    end else begin
      peer_valid_q <= end_q[1].mpdu && !end_q[1].info.cut && fcs_good && sta_hit_s2;
      case (max_mpdu_s2)
        MAX_MPDU_3895: peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_3895);
        MAX_MPDU_7991: peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_7991);
        default: peer_limit_q <= MPDU_LEN_W'(MPDU_MAX_11454);
      endcase
    end
  end

  assign parse_scan_peer_valid = peer_valid_q;
  assign parse_scan_peer_limit = peer_limit_q;

  assign parse_commit_valid = end_q[END_STAGES-1].mpdu;
  assign parse_commit_ppdu_end = end_q[END_STAGES-1].ppdu_end;
  assign parse_commit_error = end_q[END_STAGES-1].error;
  assign parse_commit_mpdu = end_q[END_STAGES-1].info;

  // Offer a session MPDU once its TID and session are known
  assign offer_e0.valid = word.valid && !word.cut && (index == WORD_INDEX_W'(3)) && qos &&
                          hdr_e0.to_us;
  assign offer_e0.sn = hdr_e0.sn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < OFFER_STAGES; s++) begin
        offer_q[s] <= '0;
      end
      offer_valid_q <= 1'b0;
      offer_q_req   <= '0;
    end else begin
      offer_q[0] <= offer_e0;
      for (int s = 1; s < OFFER_STAGES; s++) begin
        offer_q[s] <= offer_q[s-1];
      end
      offer_valid_q <= offer_q[OFFER_STAGES-1].valid && sess_hit_s2;
      if (offer_q[OFFER_STAGES-1].valid) begin
        offer_q_req.kind <= ROR_REQ_OFFER;
        offer_q_req.session <= session_s2;
        offer_q_req.sn <= offer_q[OFFER_STAGES-1].sn;
      end
    end
  end

  assign parse_offer_valid = offer_valid_q;
  assign parse_offer = offer_q_req;

endmodule
