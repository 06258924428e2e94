// MPDU builder

module clm_tx_build
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t reg_all_cfg,

    // Jobs from the plan buffers
    input  logic                        str_bld_job_valid,
    output logic                        bld_str_job_ready,
    input  ac_e                         str_bld_job_ac,
    input  logic     [PLAN_INDEX_W-1:0] str_bld_job_index,
    input  pln_rec_t                    str_bld_job_rec,
    input  pln_hdr_t                    str_bld_job_hdr,
    input  logic                        str_bld_job_skip,
    output logic                        bld_str_busy,
    output ac_e                         bld_str_busy_ac,
    output logic                        bld_str_done_valid,
    output ac_e                         bld_str_done_ac,
    output logic     [PLAN_INDEX_W-1:0] bld_str_done_index,
    output logic                        bld_str_done_ok,
    output logic                        bld_str_done_key_lost,
    output logic                        bld_str_done_key_late,
    output logic     [ STG_BLOCK_W-1:0] bld_str_done_block,
    output logic                        bld_str_done_sealed,
    output logic     [   KEY_GEN_W-1:0] bld_str_done_key_gen,
    input  logic                        str_bld_done_keep,
    output logic     [PLAN_INDEX_W-1:0] bld_str_pass_index,
    input  logic                        str_bld_passed,

    // Staged MPDUs of a discarded plan
    input  logic                    str_bld_free_valid,
    output logic                    bld_str_free_ready,
    input  ac_e                     str_bld_free_ac,
    input  logic [ STG_BLOCK_W-1:0] str_bld_free_block,
    input  logic [MPDU_BLOCK_W-1:0] str_bld_free_count,

    // Descriptors and buffer data
    output logic      bld_dma_desc_req_valid,
    input  logic      dma_bld_desc_req_ready,
    output desc_req_t bld_dma_desc_req,
    input  logic      dma_bld_desc_valid,
    input  desc_rsp_t dma_bld_desc,
    output logic      bld_dma_desc_hold,
    output logic      agg_dma_data_req_valid,
    input  logic      dma_agg_data_req_ready,
    output data_req_t agg_dma_data_req,
    input  logic      dma_agg_data_valid,
    output logic      agg_dma_data_ready,
    input  data_rsp_t dma_agg_data,

    // Transmit staging
    output logic                           agg_stg_alloc_valid,
    input  logic                           stg_agg_alloc_ready,
    output ac_e                            agg_stg_alloc_ac,
    input  logic         [STG_BLOCK_W-1:0] stg_agg_alloc_block,
    output logic                           agg_stg_wr_valid,
    output stg_tx_addr_t                   agg_stg_wr_addr,
    output logic         [           63:0] agg_stg_wr_data,
    input  logic                           stg_agg_wr_ready,
    output logic                           bld_free_valid,
    input  logic                           free_bld_ready,
    output logic         [STG_BLOCK_W-1:0] bld_free_block,
    output ac_e                            bld_free_ac,

    // Block links
    input  logic                   frm_bld_link_rd_valid,
    input  logic [STG_BLOCK_W-1:0] frm_bld_link_rd_block,
    output logic [STG_BLOCK_W-1:0] bld_frm_link_next,

    // PN takes, slot state and the transmit engine
    output logic                                      agg_tba_key_valid,
    input  logic                                      tba_agg_key_ready,
    output tba_key_t                                  agg_tba_key,
    output logic                     [KEY_SLOT_W-1:0] agg_cry_bld_slot,
    input  key_state_t                                cry_agg_bld_state,
    output logic                                      agg_cry_pn_req_valid,
    input  logic                                      cry_agg_pn_req_ready,
    output logic                     [KEY_SLOT_W-1:0] agg_cry_pn_req_slot,
    input  logic                                      cry_agg_pn_valid,
    input  clm_crypto_pkg::pn_rsp_t                   cry_agg_pn,
    output logic                                      agg_cry_tx_valid,
    input  logic                                      cry_agg_tx_ready,
    output clm_crypto_pkg::cry_in_t                   agg_cry_tx,
    input  logic                                      cry_bld_tx_valid,
    output logic                                      bld_cry_tx_ready,
    input  clm_crypto_pkg::cry_out_t                  cry_bld_tx
);

  localparam int unsigned ACC_BYTES = 24;
  localparam int unsigned CHUNK_BYTES = 16;
  localparam int unsigned SUBFRAME_HDR = 14;
  localparam int unsigned DESC_W = $clog2(MPDU_DESC_MAX);

  typedef enum logic [4:0] {
    BD_IDLE     = 5'd0,
    BD_DESC     = 5'd2,
    BD_HDR0     = 5'd3,
    BD_HDR1     = 5'd4,
    BD_PAD      = 5'd5,
    BD_SUBHDR   = 5'd6,
    BD_DATA     = 5'd7,
    BD_FLUSH    = 5'd8,
    BD_DONE     = 5'd9,
    BD_FREE     = 5'd10,
    BD_PN_REQ   = 5'd13,
    BD_PN_WAIT  = 5'd14,
    BD_HDR_END  = 5'd15,
    BD_KEY_READ = 5'd16,
    BD_KEY_PICK = 5'd17
  } bd_state_e;

  bd_state_e                           state_q;
  bd_state_e                           state_next;

  // Fetch ahead
  logic                                fetch_busy;
  ac_e                                 fetch_ac;
  pln_hdr_t                            fetch_hdr;
  logic                                job_valid;
  logic                                job_take;
  bld_job_t                            job;
  logic                                desc_valid;
  logic                                desc_take;
  bld_desc_t                           desc;
  logic                                empty_q;
  logic                                fate_valid;
  logic                                fate_take;
  logic                                fate_dropped;

  // Buffer data, or zeros in place of a dropped buffer
  logic                                data_valid;
  logic                                data_last;
  logic                                data_error;
  logic      [             15:0]       drop_left;
  logic      [             15:0]       drop_done_q;

  // Job
  ac_e                                 ac_q;
  logic      [ PLAN_INDEX_W-1:0]       index_q;
  pln_rec_t                            rec_q;
  pln_hdr_t                            hdr_q;
  logic                                failed_q;

  // Descriptors of the MPDU
  tx_desc_t  [MPDU_DESC_MAX-1:0]       desc_q;
  logic      [MPDU_DESC_MAX-1:0][15:0] msdu_len_q;
  logic      [         DESC_W:0]       desc_got_q;
  logic      [         DESC_W:0]       desc_cur_q;
  logic      [       DESC_W-1:0]       chain_first_q;
  logic      [             15:0]       chain_len_q;
  logic      [       DESC_W-1:0]       msdu_first_q;
  logic      [              1:0]       pad_q;
  logic      [              1:0]       subframe_pad;

  // Byte packer
  logic      [  ACC_BYTES*8-1:0]       acc_q;
  logic      [              4:0]       acc_len_q;
  logic                                chunk_valid;
  logic      [CHUNK_BYTES*8-1:0]       chunk_data;
  logic      [              4:0]       chunk_bytes;
  logic                                chunk_take;
  logic                                word_ready;
  logic                                word_valid;
  logic                                word_emit;
  logic      [              4:0]       acc_len_left;
  logic                                flushing;
  logic                                word_last;
  logic                                word_header;

  // Protection
  logic                                protect_on;
  logic      [         PN_W-1:0]       pn;
  logic      [    KEY_GEN_W-1:0]       pn_gen;
  logic      [   MPDU_LEN_W-1:0]       frame_len;
  logic      [   MPDU_LEN_W-1:0]       body_q;
  logic      [              1:0]       last_pad_q;
  logic      [   MPDU_LEN_W-1:0]       msdu_total;
  logic      [              1:0]       msdu_pad;
  logic      [   MPDU_LEN_W-1:0]       chain_part;
  logic      [   MPDU_LEN_W-1:0]       msdu_head;
  logic                                key_fail;
  logic                                key_lost_q;
  logic                                key_late_q;
  logic                                skip_q;
  logic                                key_fresh;
  logic                                engine_error;

  // Staging word packer
  logic                                pack_in_valid;
  logic                                pack_in_ready;
  logic      [             63:0]       pack_in_data;
  logic      [              3:0]       pack_in_bytes;
  logic                                pack_in_last;
  logic                                pack_done;

  // Staged blocks
  logic      [  STG_BLOCK_W-1:0]       first_block;
  logic      [ MPDU_BLOCK_W-1:0]       blocks;
  logic                                chain_valid;
  logic                                chain_ready;

  // Header octets
  logic      [            255:0]       header;
  logic      [              5:0]       header_len;
  tx_desc_t                            lead;
  tx_desc_t                            cur_desc;

  assign lead = desc_q[0];

  // Pad each A-MSDU subframe but the last to 4 octets
  assign subframe_pad = 2'd0 - (msdu_len_q[msdu_first_q][1:0] + 2'd2);
  assign cur_desc = desc_q[desc_cur_q[DESC_W-1:0]];

  // Check the key and take the PN
  assign engine_error = cry_bld_tx_valid && bld_cry_tx_ready && cry_bld_tx.last &&
                        (cry_bld_tx.status != clm_crypto_pkg::CRY_OK);

  clm_tx_build_key u_key (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bld_key_clear       (job_take),
      .bld_key_protect     (fetch_hdr.key_protect),
      .bld_key_skip        (skip_q),
      .bld_key_rec         (rec_q),
      .bld_key_hdr         (hdr_q),
      .bld_key_body        (body_q),
      .bld_key_header_len  (header_len),
      .bld_key_read        (state_q == BD_KEY_READ),
      .bld_key_pick        (state_q == BD_KEY_PICK),
      .bld_key_pn_req      (state_q == BD_PN_REQ),
      .bld_key_pn_wait     (state_q == BD_PN_WAIT),
      .bld_key_engine_error(engine_error),
      .key_bld_fresh       (key_fresh),
      .key_bld_protect     (protect_on),
      .key_bld_fail        (key_fail),
      .key_bld_lost        (key_lost_q),
      .key_bld_late        (key_late_q),
      .key_bld_pn          (pn),
      .key_bld_pn_gen      (pn_gen),
      .key_bld_frame_len   (frame_len),
      .agg_cry_bld_slot    (agg_cry_bld_slot),
      .cry_agg_bld_state   (cry_agg_bld_state),
      .agg_cry_pn_req_valid(agg_cry_pn_req_valid),
      .agg_cry_pn_req_slot (agg_cry_pn_req_slot),
      .cry_agg_pn_valid    (cry_agg_pn_valid),
      .cry_agg_pn          (cry_agg_pn),
      .agg_tba_key_valid   (agg_tba_key_valid),
      .tba_agg_key_ready   (tba_agg_key_ready),
      .agg_tba_key         (agg_tba_key)
  );

  // Fetch descriptors and buffers ahead of the packer
  clm_tx_build_fetch u_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .str_bld_job_valid     (str_bld_job_valid),
      .bld_str_job_ready     (bld_str_job_ready),
      .str_bld_job_ac        (str_bld_job_ac),
      .str_bld_job_index     (str_bld_job_index),
      .str_bld_job_rec       (str_bld_job_rec),
      .str_bld_job_hdr       (str_bld_job_hdr),
      .str_bld_job_skip      (str_bld_job_skip),
      .bld_fetch_idle        (state_q == BD_IDLE),
      .fetch_bld_busy        (fetch_busy),
      .fetch_bld_ac          (fetch_ac),
      .fetch_bld_hdr         (fetch_hdr),
      .fetch_bld_job_valid   (job_valid),
      .bld_fetch_job_ready   (state_q == BD_IDLE),
      .fetch_bld_job         (job),
      .fetch_bld_desc_valid  (desc_valid),
      .bld_fetch_desc_ready  (desc_take),
      .fetch_bld_desc        (desc),
      .fetch_bld_fate_valid  (fate_valid),
      .bld_fetch_fate_ready  (fate_take),
      .fetch_bld_fate_dropped(fate_dropped),
      .fetch_bld_buf_index   (bld_str_pass_index),
      .bld_fetch_buf_passed  (str_bld_passed),
      .bld_dma_desc_req_valid(bld_dma_desc_req_valid),
      .dma_bld_desc_req_ready(dma_bld_desc_req_ready),
      .bld_dma_desc_req      (bld_dma_desc_req),
      .dma_bld_desc_valid    (dma_bld_desc_valid),
      .dma_bld_desc          (dma_bld_desc),
      .bld_dma_desc_hold     (bld_dma_desc_hold),
      .agg_dma_data_req_valid(agg_dma_data_req_valid),
      .dma_agg_data_req_ready(dma_agg_data_req_ready),
      .agg_dma_data_req      (agg_dma_data_req)
  );

  // Take a job when idle; the plan buffers see the category busy while any MPDU is held
  assign job_take = (state_q == BD_IDLE) && job_valid;
  assign bld_str_busy = (state_q != BD_IDLE) || fetch_busy;
  assign bld_str_busy_ac = fetch_ac;

  // Take the MPDU's descriptors, one a cycle
  assign desc_take = (state_q == BD_DESC) && desc_valid && (desc_got_q < (DESC_W + 1)'(rec_q.descs));

  // Build the MAC header
  clm_tx_build_hdr u_hdr (
      .cfg_own_addr  (reg_all_cfg.own_addr),
      .cfg_bssid     (reg_all_cfg.bssid),
      .bld_hdr_lead  (lead),
      .bld_hdr_ra    (hdr_q.ra),
      .bld_hdr_sn    (rec_q.air_sn),
      .bld_hdr_amsdu (rec_q.amsdu),
      .hdr_bld_header(header),
      .hdr_bld_length(header_len)
  );

  // Feed the packer
  always_comb begin
    chunk_valid = 1'b0;
    chunk_data  = '0;
    chunk_bytes = '0;
    unique case (state_q)
      BD_HDR0: begin
        chunk_valid = 1'b1;
        chunk_data  = header[127:0];
        chunk_bytes = 5'd16;
      end
      BD_HDR1: begin
        chunk_valid = 1'b1;
        chunk_data  = header[255:128];
        chunk_bytes = 5'(header_len) - 5'd16;
      end
      BD_PAD: begin
        chunk_valid = 1'b1;
        chunk_bytes = 5'(pad_q);
      end
      BD_SUBHDR: begin
        chunk_valid = 1'b1;
        chunk_data[47:0] = cur_desc.da;
        chunk_data[95:48] = cur_desc.sa;
        chunk_data[103:96] = msdu_len_q[desc_cur_q[DESC_W-1:0]][15:8];
        chunk_data[111:104] = msdu_len_q[desc_cur_q[DESC_W-1:0]][7:0];
        chunk_bytes = 5'(SUBFRAME_HDR);
      end
      BD_DATA: begin
        chunk_valid = data_valid;
        if (!fate_dropped) begin
          chunk_data  = dma_agg_data.data;
          chunk_bytes = dma_agg_data.bytes;
        end else begin
          chunk_bytes = (drop_left > 16'(CHUNK_BYTES)) ? 5'(CHUNK_BYTES) : 5'(drop_left);
        end
      end
      default: begin
        chunk_valid = 1'b0;
      end
    endcase

    // Zero the octets past the chunk's length, which the accumulator ORs in above its own
    for (int j = 0; j < CHUNK_BYTES; j++) begin
      if (5'(j) >= chunk_bytes) begin
        chunk_data[8*j+:8] = 8'h00;
      end
    end
  end

  // Stand zeros in for a buffer whose request was dropped, so the MPDU keeps its length
  assign drop_left = cur_desc.buf_len - drop_done_q;
  assign data_valid = fate_valid && (fate_dropped || dma_agg_data_valid);
  assign data_last = fate_dropped ? (drop_left <= 16'(CHUNK_BYTES)) : dma_agg_data.last;
  assign data_error = fate_dropped || dma_agg_data.error;
  assign fate_take = (state_q == BD_DATA) && chunk_take && data_last;
  assign agg_dma_data_ready = (state_q == BD_DATA) && chunk_take && !fate_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_done_q <= '0;
    end else if (fate_take) begin
      drop_done_q <= '0;
    end else if ((state_q == BD_DATA) && chunk_take && fate_dropped) begin
      drop_done_q <= drop_done_q + 16'(CHUNK_BYTES);
    end
  end

  // Pack chunks into beats; a protected header ends its own beat
  assign word_ready = protect_on ? cry_agg_tx_ready : pack_in_ready;
  assign flushing = (state_q == BD_FLUSH) || (state_q == BD_HDR_END);
  assign word_valid = (acc_len_q >= 5'd8) || (flushing && (acc_len_q != '0));
  assign word_emit = word_valid && word_ready;
  assign word_last = (state_q == BD_FLUSH) && (acc_len_q <= 5'd8);
  assign word_header = state_q inside {BD_HDR0, BD_HDR1, BD_HDR_END};
  assign acc_len_left = word_emit ? ((acc_len_q >= 5'd8) ? acc_len_q - 5'd8 : '0) : acc_len_q;
  assign chunk_take = chunk_valid && (({1'b0, acc_len_left} + {1'b0, chunk_bytes}) <= 6'(ACC_BYTES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      acc_len_q <= '0;
    end else if (word_emit || chunk_take) begin
      acc_q <= (word_emit ? (acc_q >> 64) : acc_q) |
               (chunk_take ? ((ACC_BYTES*8)'(chunk_data) << (8 * acc_len_left)) : '0);
      acc_len_q <= acc_len_left + (chunk_take ? chunk_bytes : 5'd0);
    end
  end

  // Send protected beats through the engine
  assign agg_cry_tx_valid = protect_on && word_valid;
  always_comb begin
    agg_cry_tx = '0;
    agg_cry_tx.data = acc_q[63:0];
    agg_cry_tx.bytes = (acc_len_q >= 5'd8) ? 4'd8 : 4'(acc_len_q);
    agg_cry_tx.header = word_header;
    agg_cry_tx.last = word_last;
    agg_cry_tx.frame.key_slot = hdr_q.key_slot;
    agg_cry_tx.frame.key_gen = pn_gen;
    agg_cry_tx.frame.key_id = hdr_q.key_id;
    agg_cry_tx.frame.pn = pn;
    agg_cry_tx.frame.length = frame_len;
  end

  // Pack engine output, or the plain beats, into staging words
  assign pack_in_valid = protect_on ? cry_bld_tx_valid : (word_valid && (state_q != BD_IDLE));
  assign pack_in_data = protect_on ? cry_bld_tx.data : acc_q[63:0];
  assign pack_in_bytes = protect_on ? cry_bld_tx.bytes :
                         ((acc_len_q >= 5'd8) ? 4'd8 : 4'(acc_len_q));
  assign pack_in_last = protect_on ? cry_bld_tx.last : word_last;
  assign bld_cry_tx_ready = protect_on && pack_in_ready;

  // Write staging words and return blocks
  assign chain_valid = (state_q == BD_FREE) && (blocks != '0);

  clm_tx_build_write u_write (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bld_write_clear      (job_take),
      .bld_write_busy       (state_q != BD_IDLE),
      .bld_write_ac         (ac_q),
      .bld_write_in_valid   (pack_in_valid),
      .write_bld_in_ready   (pack_in_ready),
      .bld_write_in_data    (pack_in_data),
      .bld_write_in_bytes   (pack_in_bytes),
      .bld_write_in_last    (pack_in_last),
      .write_bld_done       (pack_done),
      .write_bld_first_block(first_block),
      .write_bld_blocks     (blocks),
      .bld_write_chain_valid(chain_valid),
      .write_bld_chain_ready(chain_ready),
      .agg_stg_alloc_valid  (agg_stg_alloc_valid),
      .stg_agg_alloc_ready  (stg_agg_alloc_ready),
      .agg_stg_alloc_ac     (agg_stg_alloc_ac),
      .stg_agg_alloc_block  (stg_agg_alloc_block),
      .agg_stg_wr_valid     (agg_stg_wr_valid),
      .agg_stg_wr_addr      (agg_stg_wr_addr),
      .agg_stg_wr_data      (agg_stg_wr_data),
      .stg_agg_wr_ready     (stg_agg_wr_ready),
      .bld_free_valid       (bld_free_valid),
      .free_bld_ready       (free_bld_ready),
      .bld_free_block       (bld_free_block),
      .bld_free_ac          (bld_free_ac),
      .str_bld_free_valid   (str_bld_free_valid),
      .bld_str_free_ready   (bld_str_free_ready),
      .str_bld_free_ac      (str_bld_free_ac),
      .str_bld_free_block   (str_bld_free_block),
      .str_bld_free_count   (str_bld_free_count),
      .frm_bld_link_rd_valid(frm_bld_link_rd_valid),
      .frm_bld_link_rd_block(frm_bld_link_rd_block),
      .bld_frm_link_next    (bld_frm_link_next)
  );

  // Step the builder
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      BD_IDLE: begin
        if (job_valid) begin
          state_next = job.skip ? BD_KEY_READ : BD_DESC;
        end
      end
      BD_DESC: begin
        if (desc_got_q == (DESC_W + 1)'(rec_q.descs)) begin
          state_next = empty_q ? BD_DONE : BD_KEY_READ;
        end
      end
      BD_KEY_READ: begin
        state_next = BD_KEY_PICK;
      end
      BD_KEY_PICK: begin
        if (key_fresh) begin
          state_next = BD_PN_REQ;
        end else begin
          state_next = skip_q ? BD_DONE : BD_HDR0;
        end
      end
      BD_PN_REQ: begin
        if (agg_cry_pn_req_valid && cry_agg_pn_req_ready) begin
          state_next = BD_PN_WAIT;
        end
      end
      BD_PN_WAIT: begin
        if (cry_agg_pn_valid) begin
          state_next = skip_q ? BD_DONE : BD_HDR0;
        end
      end
      BD_HDR0: begin
        if (chunk_take) begin
          state_next = BD_HDR1;
        end
      end
      BD_HDR1: begin
        if (chunk_take) begin
          if (protect_on) begin
            state_next = BD_HDR_END;
          end else begin
            state_next = (rec_q.amsdu && cur_desc.first) ? BD_SUBHDR : BD_DATA;
          end
        end
      end
      BD_HDR_END: begin
        if ((acc_len_q == '0) || ((acc_len_q <= 5'd8) && word_emit)) begin
          state_next = (rec_q.amsdu && cur_desc.first) ? BD_SUBHDR : BD_DATA;
        end
      end
      BD_PAD: begin
        if (chunk_take) begin
          state_next = BD_SUBHDR;
        end
      end
      BD_SUBHDR: begin
        if (chunk_take) begin
          state_next = BD_DATA;
        end
      end
      BD_DATA: begin
        if (chunk_take && data_last) begin
          if (desc_cur_q + 1'b1 == (DESC_W + 1)'(rec_q.descs)) begin
            state_next = BD_FLUSH;
          end else if (rec_q.amsdu && desc_q[desc_cur_q[DESC_W-1:0]+1'b1].first) begin
            state_next = (subframe_pad != '0) ? BD_PAD : BD_SUBHDR;
          end
        end
      end
      BD_FLUSH: begin
        if (pack_done) begin
          state_next = BD_DONE;
        end
      end
      BD_DONE: begin
        state_next = str_bld_done_keep ? BD_IDLE : BD_FREE;
      end
      default: begin
        if (!chain_valid || chain_ready) begin
          state_next = BD_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BD_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // Latch the job and its descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ac_q <= AC_BK;
      index_q <= '0;
      rec_q <= '0;
      hdr_q <= '0;
      skip_q <= 1'b0;
      body_q <= '0;
      last_pad_q <= '0;
      failed_q <= 1'b0;
      desc_got_q <= '0;
      empty_q <= 1'b0;
      desc_cur_q <= '0;
      chain_first_q <= '0;
      chain_len_q <= '0;
      pad_q <= '0;
      msdu_first_q <= '0;
    end else begin
      if (job_take) begin
        ac_q <= job.ac;
        index_q <= job.index;
        rec_q <= job.rec;
        hdr_q <= fetch_hdr;
        skip_q <= job.skip;
        body_q <= '0;
        last_pad_q <= '0;
        failed_q <= 1'b0;
        desc_got_q <= '0;
        empty_q <= 1'b0;
        desc_cur_q <= '0;
        pad_q <= '0;
        msdu_first_q <= '0;
      end
      if (desc_take) begin
        desc_got_q <= desc_got_q + 1'b1;
        if (desc.error) begin
          failed_q <= 1'b1;
        end
        if (desc.empty) begin
          empty_q <= 1'b1;
        end
        if (desc.desc.first) begin
          chain_first_q <= desc_got_q[DESC_W-1:0];
          chain_len_q   <= desc.desc.buf_len;
        end else begin
          chain_len_q <= chain_len_q + desc.desc.buf_len;
        end
      end

      if (key_fail) begin
        failed_q <= 1'b1;
      end

      // Sum the body octets of the MPDU from its descriptors. The pad of an A-MSDU subframe
      // is added with the next subframe, so the last one is never counted.
      if (desc_take && desc.desc.last) begin
        body_q <= body_q + msdu_head + chain_part + MPDU_LEN_W'(desc.desc.buf_len);
        if (rec_q.amsdu) begin
          last_pad_q <= msdu_pad;
        end
      end
      if ((state_q == BD_DATA) && chunk_take) begin
        if (data_error) begin
          failed_q <= 1'b1;
        end
        if (data_last) begin
          desc_cur_q <= desc_cur_q + 1'b1;
          if (cur_desc.last) begin
            pad_q <= subframe_pad;
          end
        end
      end
      if ((state_q == BD_SUBHDR) && chunk_take) begin
        msdu_first_q <= desc_cur_q[DESC_W-1:0];
      end
    end
  end

  assign msdu_total = desc.desc.first ? MPDU_LEN_W'(desc.desc.buf_len) :
                       MPDU_LEN_W'(chain_len_q + desc.desc.buf_len);
  assign msdu_pad = 2'd0 - (msdu_total[1:0] + 2'd2);
  assign chain_part = desc.desc.first ? '0 : MPDU_LEN_W'(chain_len_q);
  assign msdu_head = rec_q.amsdu ? MPDU_LEN_W'(SUBFRAME_HDR) + MPDU_LEN_W'(last_pad_q) : '0;

  // Keep descriptors and the length of each MSDU at its first descriptor
  always_ff @(posedge clk) begin
    if (desc_take) begin
      desc_q[desc_got_q[DESC_W-1:0]] <= desc.desc;
      if (desc.desc.first && desc.desc.last) begin
        msdu_len_q[desc_got_q[DESC_W-1:0]] <= desc.desc.buf_len;
      end else if (desc.desc.last) begin
        msdu_len_q[chain_first_q] <= chain_len_q + desc.desc.buf_len;
      end
    end
  end

  // Report the MPDU
  assign bld_str_done_valid = (state_q == BD_DONE);
  assign bld_str_done_ac = ac_q;
  assign bld_str_done_index = index_q;
  assign bld_str_done_ok = !failed_q;
  assign bld_str_done_key_lost = key_lost_q;
  assign bld_str_done_key_late = key_late_q && !key_lost_q;
  assign bld_str_done_block = first_block;
  assign bld_str_done_sealed = protect_on;
  assign bld_str_done_key_gen = pn_gen;

endmodule
