// Host DMA receive drain

module clm_dma_rx_drain
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic [15:0] cfg_rx_buf_size,

    // Committed and skipped entries from receive staging
    input  logic                  stg_dma_rx_valid,
    output logic                  dma_stg_rx_ready,
    input  logic           [63:0] stg_dma_rx_data,
    input  rx_stage_info_t        stg_dma_rx_info,
    input  logic                  stg_dma_rx_last,
    input  logic                  stg_dma_rx_error,

    // Free host buffers
    input  logic                  rxbuf_drain_valid,
    output logic                  drain_rxbuf_ready,
    input  logic [AXI_ADDR_W-1:0] rxbuf_drain_addr,
    input  logic [          15:0] rxbuf_drain_index,

    // Receive engine of the crypto unit
    output logic     dma_cry_rx_valid,
    input  logic     cry_dma_rx_ready,
    output cry_in_t  dma_cry_rx,
    input  logic     cry_dma_rx_valid,
    output logic     dma_cry_rx_ready,
    input  cry_out_t cry_dma_rx,

    // Pairwise slot valid bits of the station in the header at hand
    output logic [STA_W-1:0] dma_cry_key_station,
    input  logic [      1:0] cry_dma_key_valid,
    input  logic             cry_dma_group_key_valid,

    // Replay checks of MPDUs outside sessions
    output logic           dma_cry_replay_valid,
    input  logic           cry_dma_replay_ready,
    output replay_req_t    dma_cry_replay,
    input  logic           cry_dma_replay_answer_valid,
    input  replay_answer_e cry_dma_replay_answer,

    // Write address and data toward the AXI port
    output logic                    drain_axi_aw_valid,
    input  logic                    axi_drain_aw_ready,
    output logic   [AXI_ADDR_W-1:0] drain_axi_aw_addr,
    output logic   [           7:0] drain_axi_aw_len,
    output logic                    drain_axi_w_valid,
    input  logic                    axi_drain_w_ready,
    output axi_w_t                  drain_axi_w,

    // Write responses of this client
    input logic axi_drain_b_valid,
    input logic axi_drain_b_error,

    // Results toward the reorder engine and the completion ring
    output logic        dma_ror_result_valid,
    input  logic        ror_dma_result_ready,
    output ror_result_t dma_ror_result,
    output ror_key_t    dma_ror_result_key,
    output logic        drain_rxcpl_valid,
    input  logic        rxcpl_drain_ready,
    output rx_cpl_t     drain_rxcpl,

    // Error event
    output logic drain_top_error,
    output logic drain_top_mic_short
);

  localparam int unsigned PEND_DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(PEND_DEPTH);
  localparam int unsigned W_DEPTH = 4;
  localparam int unsigned B_DEPTH = 16;
  localparam int unsigned BURST_W = 7;
  localparam int unsigned SEC_HDR_LEN = 8;
  localparam int unsigned WORD_BYTES = 8;

  typedef enum logic [1:0] {
    READ_HEADER  = 2'd0,
    READ_DATA    = 2'd1,
    READ_CRYPTO  = 2'd2,
    READ_DISCARD = 2'd3
  } read_state_e;

  // One MPDU between its header and its result
  typedef struct packed {
    rx_stage_hdr_t         hdr;
    logic [AXI_ADDR_W-1:0] addr;
    logic [15:0]           buf_index;
    logic [BURST_W-1:0]    bursts;
    rx_stage_info_t        info;
    logic                  too_long;
    logic                  crypto;    // data passes the receive engine
    logic                  no_key;    // protected, no slot for its key ID
    logic                  too_short; // protected, shorter than its headers and FCS
    logic                  plain;     // unprotected data from a station with a pairwise key
  } pend_t;

  // Decrypted MPDU facts, written when its last word leaves the engine
  typedef struct packed {
    cry_status_e           status;
    logic [KEY_GEN_W-1:0]  key_gen;
    logic [MPDU_LEN_W-1:0] octets;
  } cry_result_t;

  read_state_e                    read_state_q;
  rx_stage_hdr_t                  hdr;
  rx_security_t                   security;
  logic                           take_header;
  logic                           skip_header;
  logic                           too_long;
  logic                           protected_data;
  logic                           short_frame;
  logic                           no_key;
  logic                           plain_data;
  logic                           group_frame;
  logic                           writes;
  logic          [MPDU_LEN_W-1:0] body_octets;
  logic          [   BURST_W-1:0] header_bursts;
  logic          [     PTR_W-1:0] read_slot_q;
  logic                           read_ecc_q;
  logic                           read_data_take;
  logic                           read_word_take;
  logic                           read_end;

  pend_t                          pend_q          [PEND_DEPTH];
  cry_result_t                    cry_result_q    [PEND_DEPTH];
  logic          [PEND_DEPTH-1:0] ecc_q;
  logic          [PEND_DEPTH-1:0] write_error_q;
  logic          [       PTR_W:0] wr_ptr_q;
  logic          [       PTR_W:0] aw_ptr;
  logic          [       PTR_W:0] bd_ptr;
  logic          [       PTR_W:0] rd_ptr_q;
  logic                           pend_full;

  logic                           split_start;
  logic                           split_word_ready;
  logic                           split_done;
  logic                           split_done_last;
  logic                           pack_valid;
  logic                           pack_ready;
  logic          [          63:0] pack_data;
  logic          [           3:0] pack_bytes;
  logic                           pack_last;
  cry_status_e                    pack_status;
  logic          [ KEY_GEN_W-1:0] pack_key_gen;
  logic          [MPDU_LEN_W-1:0] pack_octets;

  logic                           write_active_q;
  logic          [       PTR_W:0] wd_ptr_q;
  logic                           write_crypto_q;
  logic                           write_cry_done_q;
  pend_t                          wd_entry;
  logic                           wd_skip;
  logic                           wd_load;
  logic          [          10:0] words_left_q;
  logic          [MPDU_LEN_W-1:0] bytes_left_q;
  logic          [           4:0] burst_left_q;
  logic          [          10:0] beats_left_q;
  logic                           half_q;
  logic          [          63:0] low_q;
  logic          [           3:0] low_bytes_q;
  logic                           word_valid;
  logic          [          63:0] word_data;
  logic          [           3:0] word_bytes;
  logic                           word_ready;
  logic                           word_take;
  logic                           final_word;
  logic                           beat_push;
  logic                           w_in_ready;
  axi_w_t                         w_in;
  logic                           burst_end;
  logic          [           2:0] w_count;

  pend_t                          aw_entry;
  pend_t                          bd_entry;
  logic                           bd_done;
  logic                           bd_error;
  logic                           b_in_ready;

  pend_t                          rd_entry;
  cry_result_t                    rd_cry;
  logic          [     PTR_W-1:0] rd_slot;
  logic                           rd_ready;
  rx_status_e                     rd_status;
  logic          [MPDU_LEN_W-1:0] rd_length;
  logic                           rd_checked;
  rx_cpl_t                        rd_cpl;
  replay_req_t                    rd_replay;
  logic                           lane_ready;
  logic                           retire;

  // Count the MPDU without its FCS, which is written to the buffer too
  function automatic logic [MPDU_LEN_W-1:0] body_length(input logic [MPDU_LEN_W-1:0] length);
    return (length > MPDU_LEN_W'(FCS_LEN)) ? length - MPDU_LEN_W'(FCS_LEN) : '0;
  endfunction

  function automatic logic [15:0] byte_mask(input logic [3:0] bytes);
    return 16'((32'd1 << bytes) - 1);
  endfunction

  // Decide at the header what the MPDU needs
  assign hdr = rx_stage_hdr_t'(stg_dma_rx_data);
  assign security = stg_dma_rx_info.security;
  assign skip_header = hdr.skip;
  assign too_long = (32'(hdr.length) > 32'(cfg_rx_buf_size));
  assign protected_data = security.decrypt;
  assign body_octets = hdr.length - MPDU_LEN_W'(security.header_octets) -
                       MPDU_LEN_W'(SEC_HDR_LEN + FCS_LEN);
  assign short_frame = protected_data &&
                       (32'(hdr.length) <= 32'(security.header_octets) + SEC_HDR_LEN + FCS_LEN);
  assign no_key = protected_data && !security.key_found;
  assign dma_cry_key_station = hdr.station;
  // Drop unprotected data while its key is installed: a pairwise key of the sending station,
  // or any group key for a group-addressed frame, whose slot lies past the pairwise slots
  assign group_frame = (32'(security.key_slot) >= 2 * build_stations(SMALL_BUILD));
  assign plain_data = security.data_frame && !protected_data &&
                      (group_frame ? cry_dma_group_key_valid :
                                     (hdr.station_known && (cry_dma_key_valid != '0)));
  assign writes = !too_long && !stg_dma_rx_error && !short_frame && !no_key && !plain_data;
  assign pend_full = (wr_ptr_q[PTR_W] != rd_ptr_q[PTR_W]) && (wr_ptr_q[PTR_W-1:0] == rd_ptr_q[PTR_W-1:0]);
  assign header_bursts = !writes ? '0
      : BURST_W'(((32'(rxbuf_drain_addr[7:0]) + 32'(hdr.length) - 1) >> 8) + 1);

  // Accept a header once a buffer and a pending slot are free
  assign take_header = (read_state_q == READ_HEADER) && stg_dma_rx_valid
                       && (skip_header || (rxbuf_drain_valid && !pend_full));
  assign drain_rxbuf_ready = take_header && !skip_header;
  assign split_start = drain_rxbuf_ready && !stg_dma_rx_last && writes && protected_data;

  // Plain data goes straight to the writer once it works on this MPDU
  assign read_data_take = (read_state_q == READ_DATA) && stg_dma_rx_valid && word_take;
  assign read_word_take = read_data_take ||
                          ((read_state_q == READ_CRYPTO) && split_word_ready) ||
                          ((read_state_q == READ_DISCARD) && stg_dma_rx_valid);
  assign dma_stg_rx_ready = take_header || read_word_take;
  assign read_end = (read_data_take && final_word) || ((read_state_q == READ_CRYPTO) && split_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= READ_HEADER;
    end else begin
      case (read_state_q)
        READ_HEADER: begin
          if (take_header && !stg_dma_rx_last) begin
            if (skip_header || !writes) begin
              read_state_q <= READ_DISCARD;
            end else begin
              read_state_q <= protected_data ? READ_CRYPTO : READ_DATA;
            end
          end
        end
        READ_DATA: begin
          if (read_end) begin
            read_state_q <= stg_dma_rx_last ? READ_HEADER : READ_DISCARD;
          end
        end
        READ_CRYPTO: begin
          if (read_end) begin
            read_state_q <= split_done_last ? READ_HEADER : READ_DISCARD;
          end
        end
        default: begin
          if (stg_dma_rx_valid && stg_dma_rx_last) begin
            read_state_q <= READ_HEADER;
          end
        end
      endcase
    end
  end

  // Record the MPDU
  always_ff @(posedge clk) begin
    if (drain_rxbuf_ready) begin
      pend_q[wr_ptr_q[PTR_W-1:0]] <= '{
          hdr: hdr,
          addr: rxbuf_drain_addr,
          buf_index: rxbuf_drain_index,
          bursts: header_bursts,
          info: stg_dma_rx_info,
          too_long: too_long,
          crypto: writes && protected_data,
          no_key: no_key,
          too_short: short_frame,
          plain: plain_data
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      read_slot_q <= '0;
      read_ecc_q <= 1'b0;
    end else if (drain_rxbuf_ready) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
      read_slot_q <= wr_ptr_q[PTR_W-1:0];
      read_ecc_q <= 1'b0;
    end else if (read_word_take && (read_state_q != READ_DISCARD)) begin
      read_ecc_q <= read_ecc_q || stg_dma_rx_error;
    end
  end

  // Cut protected MPDUs into header and body beats for the engine
  clm_dma_rx_split u_split (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .drain_split_start      (split_start),
      .drain_split_security   (security),
      .drain_split_body_octets(body_octets),
      .drain_split_word_valid (stg_dma_rx_valid && (read_state_q == READ_CRYPTO)),
      .split_drain_word_ready (split_word_ready),
      .drain_split_word       (stg_dma_rx_data),
      .drain_split_word_last  (stg_dma_rx_last),
      .split_cry_valid        (dma_cry_rx_valid),
      .cry_split_ready        (cry_dma_rx_ready),
      .split_cry              (dma_cry_rx),
      .split_drain_done       (split_done),
      .split_drain_done_last  (split_done_last)
  );

  // Close the plaintext up behind the MAC header
  clm_dma_rx_pack u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .cry_pack_valid    (cry_dma_rx_valid),
      .pack_cry_ready    (dma_cry_rx_ready),
      .cry_pack          (cry_dma_rx),
      .pack_drain_valid  (pack_valid),
      .drain_pack_ready  (pack_ready),
      .pack_drain_data   (pack_data),
      .pack_drain_bytes  (pack_bytes),
      .pack_drain_last   (pack_last),
      .pack_drain_status (pack_status),
      .pack_drain_key_gen(pack_key_gen),
      .pack_drain_octets (pack_octets)
  );

  // Start the writer on each MPDU with data, in order
  assign wd_entry = pend_q[wd_ptr_q[PTR_W-1:0]];
  assign wd_skip = !write_active_q && (wd_ptr_q != wr_ptr_q) && (wd_entry.bursts == '0);
  assign wd_load = !write_active_q && (wd_ptr_q != wr_ptr_q) && (wd_entry.bursts != '0);

  // Words come from staging, from the engine, or pad a decrypted MPDU to
  // the bursts issued for its received length with strobes low
  always_comb begin
    word_valid = 1'b0;
    word_data  = stg_dma_rx_data;
    word_bytes = (bytes_left_q < MPDU_LEN_W'(WORD_BYTES)) ? 4'(bytes_left_q) : 4'(WORD_BYTES);
    if (write_active_q && !write_crypto_q) begin
      word_valid = (read_state_q == READ_DATA) && stg_dma_rx_valid;
    end else if (write_active_q && !write_cry_done_q) begin
      word_valid = pack_valid;
      word_data  = pack_data;
      word_bytes = pack_bytes;
    end else if (write_active_q) begin
      word_valid = 1'b1;
      word_data  = '0;
      word_bytes = '0;
    end
  end

  assign final_word = (words_left_q == 11'd1);
  assign word_ready = write_active_q && ((half_q || final_word) ? w_in_ready : 1'b1);
  assign word_take = word_valid && word_ready;
  assign pack_ready = write_active_q && write_crypto_q && !write_cry_done_q && word_ready;

  // Pair words into beats with burst boundaries
  assign burst_end = (burst_left_q == 5'd1);
  assign beat_push = word_take && (half_q || final_word);

  assign w_in.data = half_q ? {word_data, low_q} : {64'd0, word_data};
  assign w_in.strb = AXI_STRB_W'(half_q ? (byte_mask(low_bytes_q) | (byte_mask(word_bytes) << 8))
                                        : byte_mask(word_bytes));
  assign w_in.last = burst_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_active_q <= 1'b0;
      write_crypto_q <= 1'b0;
      write_cry_done_q <= 1'b0;
      wd_ptr_q <= '0;
      words_left_q <= '0;
      bytes_left_q <= '0;
      burst_left_q <= '0;
      beats_left_q <= '0;
      half_q <= 1'b0;
    end else if (wd_skip) begin
      wd_ptr_q <= wd_ptr_q + 1'b1;
    end else if (wd_load) begin
      write_active_q <= 1'b1;
      write_crypto_q <= wd_entry.crypto;
      write_cry_done_q <= 1'b0;
      words_left_q <= 11'((32'(wd_entry.hdr.length) + 7) >> 3);
      bytes_left_q <= wd_entry.hdr.length;
      beats_left_q <= 11'((32'(wd_entry.hdr.length) + 15) >> 4);
      burst_left_q <= ((32'(wd_entry.hdr.length) + 15) >> 4) < (16 - 32'(wd_entry.addr[7:4]))
                      ? 5'((32'(wd_entry.hdr.length) + 15) >> 4) : 5'(16 - 32'(wd_entry.addr[7:4]));
      half_q <= 1'b0;
    end else if (word_take) begin
      words_left_q <= words_left_q - 1'b1;
      bytes_left_q <= (bytes_left_q > MPDU_LEN_W'(WORD_BYTES)) ? bytes_left_q - MPDU_LEN_W'(WORD_BYTES) : '0;
      half_q <= !half_q;
      if (pack_ready && pack_last) begin
        write_cry_done_q <= 1'b1;
      end
      if (beat_push) begin
        half_q <= 1'b0;
        beats_left_q <= beats_left_q - 1'b1;
        burst_left_q <= burst_end ? ((beats_left_q - 1'b1 < 11'd16) ? 5'(beats_left_q - 1'b1) : 5'd16)
                                  : burst_left_q - 1'b1;
      end
      if (final_word) begin
        write_active_q <= 1'b0;
        wd_ptr_q <= wd_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_take && !half_q) begin
      low_q <= word_data;
      low_bytes_q <= word_bytes;
    end
    if (pack_ready && pack_valid && pack_last) begin
      cry_result_q[wd_ptr_q[PTR_W-1:0]] <= '{
          status: pack_status,
          key_gen: pack_key_gen,
          octets: pack_octets
      };
    end
  end

  clm_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(beat_push),
      .in_ready(w_in_ready),
      .in_data(w_in),
      .out_valid(drain_axi_w_valid),
      .out_ready(axi_drain_w_ready),
      .out_data(drain_axi_w),
      .count(w_count)
  );

  // Issue write bursts and match their responses
  assign aw_entry = pend_q[aw_ptr[PTR_W-1:0]];
  assign bd_entry = pend_q[bd_ptr[PTR_W-1:0]];

  clm_dma_rx_burst #(
      .PTR_W  (PTR_W),
      .BURST_W(BURST_W),
      .B_DEPTH(B_DEPTH)
  ) u_burst (
      .clk                  (clk),
      .rst_n                (rst_n),
      .drain_burst_wr_ptr   (wr_ptr_q),
      .burst_drain_aw_ptr   (aw_ptr),
      .drain_burst_aw_addr  (aw_entry.addr),
      .drain_burst_aw_length(aw_entry.hdr.length),
      .drain_burst_aw_bursts(aw_entry.bursts),
      .burst_drain_bd_ptr   (bd_ptr),
      .drain_burst_bd_bursts(bd_entry.bursts),
      .burst_drain_bd_done  (bd_done),
      .burst_drain_bd_error (bd_error),
      .burst_drain_b_room   (b_in_ready),
      .burst_axi_aw_valid   (drain_axi_aw_valid),
      .axi_burst_aw_ready   (axi_drain_aw_ready),
      .burst_axi_aw_addr    (drain_axi_aw_addr),
      .burst_axi_aw_len     (drain_axi_aw_len),
      .axi_burst_b_valid    (axi_drain_b_valid),
      .axi_burst_b_error    (axi_drain_b_error)
  );

  // Flags written after the header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_q <= '0;
      write_error_q <= '0;
    end else begin
      if (read_end) begin
        ecc_q[read_slot_q] <= read_ecc_q || (read_word_take && stg_dma_rx_error);
      end else if (drain_rxbuf_ready) begin
        ecc_q[wr_ptr_q[PTR_W-1:0]] <= stg_dma_rx_error;
      end
      if (bd_done) begin
        write_error_q[bd_ptr[PTR_W-1:0]] <= bd_error;
      end
    end
  end

  // Retire finished MPDUs in order
  assign rd_slot  = rd_ptr_q[PTR_W-1:0];
  assign rd_entry = pend_q[rd_slot];
  assign rd_cry   = cry_result_q[rd_slot];
  assign rd_ready = (rd_ptr_q != bd_ptr);

  always_comb begin
    if (rd_entry.too_long) begin
      rd_status = RXS_TOO_LONG;
    end else if (rd_entry.no_key) begin
      rd_status = RXS_NO_KEY;
    end else if (rd_entry.plain) begin
      rd_status = RXS_UNPROTECTED;
    end else if (rd_entry.too_short) begin
      rd_status = RXS_MIC;
    end else if (write_error_q[rd_slot]) begin
      rd_status = RXS_WRITE_ERR;
    end else if (ecc_q[rd_slot]) begin
      rd_status = RXS_ECC;
    end else if (rd_entry.crypto && (rd_cry.status == CRY_MIC_FAIL)) begin
      rd_status = RXS_MIC;
    end else if (rd_entry.crypto && (rd_cry.status != CRY_OK)) begin
      rd_status = RXS_NO_KEY;
    end else begin
      rd_status = RXS_OK;
    end
  end

  assign rd_length = rd_entry.crypto ? rd_cry.octets : body_length(rd_entry.hdr.length);
  assign rd_checked = rd_entry.crypto && (rd_status == RXS_OK);

  always_comb begin
    rd_cpl = '0;
    rd_cpl.tsf_low = rd_entry.info.tsf_low;
    rd_cpl.rate = rd_entry.info.rate;
    rd_cpl.rssi = rd_entry.hdr.rssi;
    rd_cpl.sn = rd_entry.hdr.sn;
    rd_cpl.tid = rd_entry.hdr.tid;
    rd_cpl.station_known = rd_entry.hdr.station_known;
    rd_cpl.station = rd_entry.hdr.station;
    rd_cpl.status = rd_status;
    rd_cpl.length = rd_length;
    rd_cpl.buf_index = rd_entry.buf_index;
  end

  assign rd_replay = '{
          key_slot: rd_entry.info.security.key_slot,
          tid: rd_entry.hdr.tid,
          key_gen: rd_cry.key_gen,
          pn: rd_entry.info.security.pn
      };

  // Check MPDUs outside sessions for replays as they drain
  clm_rx_replay_lane u_replay (
      .clk                  (clk),
      .rst_n                (rst_n),
      .in_valid             (rd_ready && !rd_entry.hdr.in_session),
      .in_ready             (lane_ready),
      .in_cpl               (rd_cpl),
      .in_check             (rd_checked),
      .in_req               (rd_replay),
      .lane_cry_replay_valid(dma_cry_replay_valid),
      .cry_lane_replay_ready(cry_dma_replay_ready),
      .lane_cry_replay      (dma_cry_replay),
      .cry_lane_answer_valid(cry_dma_replay_answer_valid),
      .cry_lane_answer      (cry_dma_replay_answer),
      .out_valid            (drain_rxcpl_valid),
      .out_ready            (rxcpl_drain_ready),
      .out_cpl              (drain_rxcpl)
  );

  // Retire a session MPDU only when the reorder engine has room for its
  // result, because the result cannot wait once it is issued.
  assign retire = rd_ready && (rd_entry.hdr.in_session ? ror_dma_result_ready : lane_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      dma_ror_result_valid <= 1'b0;
      drain_top_error <= 1'b0;
      drain_top_mic_short <= 1'b0;
    end else begin
      if (retire) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      dma_ror_result_valid <= retire && rd_entry.hdr.in_session;
      drain_top_error <= retire && write_error_q[rd_slot];
      // Count a frame too short for its MIC with the engine's MIC failures
      drain_top_mic_short <= retire && rd_entry.too_short && (rd_status == RXS_MIC);
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      dma_ror_result.session <= rd_entry.hdr.session;
      dma_ror_result.sn <= rd_entry.hdr.sn;
      dma_ror_result.buf_index <= rd_entry.buf_index;
      dma_ror_result.length <= rd_length;
      dma_ror_result.status <= rd_status;
      dma_ror_result.session_gen <= rd_entry.hdr.session_gen;
      dma_ror_result.station <= rd_entry.hdr.station;
      dma_ror_result.tid <= rd_entry.hdr.tid;
      dma_ror_result.rate <= rd_entry.info.rate;
      dma_ror_result.rssi <= rd_entry.hdr.rssi;
      dma_ror_result.tsf_low <= rd_entry.info.tsf_low;
      dma_ror_result_key <= '{
          checked: rd_checked,
          key_id: rd_entry.info.security.key_slot[0],
          pn: rd_entry.info.security.pn,
          key_gen: rd_cry.key_gen
      };
    end
  end

endmodule
