// Transmit aggregator unit testbench

module tb_tx_agg;

  import clm_pkg::*;
  import clm_tx_agg_pkg::*;

  localparam int unsigned STG_BLOCKS = 512;
  localparam int unsigned STG_WORDS = STG_BLOCKS * 32;
  localparam int unsigned STG_RD_LATENCY = 2;
  localparam int unsigned AT_LATENCY = 6;
  localparam int unsigned DATA_LATENCY = 24;
  localparam int unsigned SLOW_DATA_LATENCY = 8000;
  // Stop a hung run at about one and a half times the length of a passing one, which ends near
  // cycle 1,157,000, because a mutant that hangs in a wait without a case limit runs to this limit
  localparam int unsigned WATCHDOG_CYCLES = 1_700_000;
  localparam int unsigned CASE_CYCLES = 1_000_000;
  localparam int unsigned AWAIT_CYCLES = 300;
  localparam int unsigned STATION = 3;
  localparam int unsigned VHT_PREAMBLE_CYC = 40 * CYC_PER_US;

  logic                              clk;
  logic                              rst_n;
  longint unsigned                   cycle;

  // Unit ports
  cfg_t                              reg_all_cfg;
  logic                              reg_agg_tbl_wr_valid;
  logic                              agg_reg_tbl_wr_ready;
  tbl_wr_t                           reg_agg_tbl_wr;
  sess_hold_t                        reg_agg_sess_hold = '0;
  logic                              reg_agg_tbl_rd_valid;
  logic            [TBL_INDEX_W-1:0] reg_agg_tbl_rd_index;
  logic                              agg_reg_tbl_rd_ready;
  logic                              agg_reg_tbl_rd_valid;
  logic            [ TBL_DATA_W-1:0] agg_reg_tbl_rd_data;
  logic                              ca_agg_plan_req_valid;
  logic                              agg_ca_plan_req_ready;
  plan_req_t                         ca_agg_plan_req;
  logic            [     AC_NUM-1:0] agg_ca_plan_valid;
  plan_info_t      [     AC_NUM-1:0] agg_ca_plan_info;
  logic                              agg_ca_plan_empty_valid;
  ac_e                               agg_ca_plan_empty;
  logic                              ca_agg_start_valid;
  plan_start_t                       ca_agg_start;
  logic                              ca_agg_ctrl_valid;
  logic                              agg_ca_ctrl_ready;
  ctrl_frame_t                       ca_agg_ctrl;
  logic                              ca_agg_sifs_late = 1'b0;
  logic                              ca_agg_slot_late = 1'b0;
  logic                              agg_ca_txend_valid;
  tx_end_t                           agg_ca_txend;
  logic                              rsp_agg_ctrl_valid;
  logic                              agg_rsp_ctrl_ready;
  ctrl_frame_t                       rsp_agg_ctrl;
  logic                              agg_tba_plan_req_valid;
  logic                              tba_agg_plan_req_ready;
  queue_t                            agg_tba_plan_req;
  logic                              tba_agg_retry_valid;
  logic                              agg_tba_retry_ready;
  tba_retry_t                        tba_agg_retry;
  tba_room_t                         tba_agg_room;
  logic                              agg_tba_new_valid;
  tba_new_t                          agg_tba_new;
  logic                              agg_tba_event_valid;
  tba_event_t                        agg_tba_event;
  logic                              tba_agg_merge_valid;
  logic                              tba_agg_merge_failed;
  logic                              tba_agg_merge_answer;
  logic            [           15:0] ca_agg_tsf_us;
  queue_t                            tba_agg_merge;
  logic                              dma_agg_ring_restart_valid = 1'b0;
  logic                        [1:0] dma_agg_ring_restart_ring = '0;
  logic                              tba_agg_event_ready;
  logic                              tba_agg_event_idle;
  logic                              agg_tba_air_valid;
  queue_t                            agg_tba_air_txq;
  logic            [   WIN_SIZE-1:0] agg_tba_air_mask;
  logic            [     AC_NUM-1:0] agg_ca_plan_hold;
  logic                              agg_dma_desc_req_valid;
  logic                              dma_agg_desc_req_ready;
  desc_req_t                         agg_dma_desc_req;
  logic                              dma_agg_desc_valid;
  logic                              agg_dma_desc_ready;
  desc_rsp_t                         dma_agg_desc;
  logic                              agg_dma_data_req_valid;
  logic                              dma_agg_data_req_ready;
  data_req_t                         agg_dma_data_req;
  logic                              dma_agg_data_valid;
  logic                              agg_dma_data_ready;
  data_rsp_t                         dma_agg_data;
  logic                              agg_at_req_valid;
  logic                              at_agg_req_ready;
  at_req_t                           agg_at_req;
  logic                              at_agg_rsp_valid;
  at_rsp_t                           at_agg_rsp;
  logic                              agg_stg_alloc_valid;
  logic                              stg_agg_alloc_ready;
  ac_e                               agg_stg_alloc_ac;
  logic            [STG_BLOCK_W-1:0] stg_agg_alloc_block;
  logic                              agg_stg_wr_valid;
  stg_tx_addr_t                      agg_stg_wr_addr;
  logic            [           63:0] agg_stg_wr_data;
  logic                              stg_agg_wr_ready;
  logic                              agg_stg_rd_valid;
  stg_tx_addr_t                      agg_stg_rd_addr;
  logic                              stg_agg_rd_valid;
  stg_rd_t                           stg_agg_rd_data;
  logic                              agg_stg_free_valid;
  logic            [STG_BLOCK_W-1:0] agg_stg_free_block;
  ac_e                               agg_stg_free_ac;
  logic                              mac_phy_txstart_valid;
  txvector_t                         mac_phy_txvector;
  logic                              phy_mac_txstart_ready;
  logic                              mac_phy_tx_valid;
  logic            [           63:0] mac_phy_tx_data;
  logic                              mac_phy_tx_last;
  logic                              phy_mac_tx_ready;
  logic                              phy_mac_txend;
  logic                              agg_tba_key_valid;
  logic                              tba_agg_key_ready;
  tba_key_t                          agg_tba_key;
  logic                              agg_cry_pn_req_valid;
  logic                              cry_agg_pn_req_ready;
  logic            [ KEY_SLOT_W-1:0] agg_cry_pn_req_slot;
  logic                              cry_agg_pn_valid;
  clm_crypto_pkg::pn_rsp_t           cry_agg_pn;
  logic            [ KEY_SLOT_W-1:0] agg_cry_key_slot;
  key_state_t                        cry_agg_key_state;
  logic            [ KEY_SLOT_W-1:0] agg_cry_bld_slot;
  key_state_t                        cry_agg_bld_state;
  logic            [ KEY_SLOT_W-1:0] agg_cry_frm_slot;
  key_state_t                        cry_agg_frm_state;
  logic                              cry_agg_key_write_valid;
  logic            [ KEY_SLOT_W-1:0] cry_agg_key_write_slot;
  logic                              agg_cry_tx_valid;
  logic                              cry_agg_tx_ready;
  clm_crypto_pkg::cry_in_t           agg_cry_tx;
  logic                              cry_agg_out_valid;
  logic                              agg_cry_out_ready;
  clm_crypto_pkg::cry_out_t          cry_agg_out;
  logic                              cry_reg_tbl_wr_valid;
  tbl_wr_t                           cry_reg_tbl_wr;
  logic                              cry_reg_tbl_wr_ready;

  assign tba_agg_key_ready = 1'b1;

  clm_tx_agg u_dut (.*);

  // Crypto unit, keyed only by the protected cases
  clm_crypto u_crypto (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .reg_cry_tbl_wr_valid       (cry_reg_tbl_wr_valid),
      .reg_cry_tbl_wr             (cry_reg_tbl_wr),
      .cry_reg_tbl_wr_ready       (cry_reg_tbl_wr_ready),
      .reg_cry_tbl_rd_valid       (1'b0),
      .reg_cry_tbl_rd_index       ('0),
      .cry_reg_tbl_rd_ready       (),
      .cry_reg_tbl_rd_valid       (),
      .cry_reg_tbl_rd_data        (),
      .agg_cry_tx_valid           (agg_cry_tx_valid),
      .cry_agg_tx_ready           (cry_agg_tx_ready),
      .agg_cry_tx                 (agg_cry_tx),
      .cry_stg_tx_valid           (cry_agg_out_valid),
      .stg_cry_tx_ready           (agg_cry_out_ready),
      .cry_stg_tx                 (cry_agg_out),
      .dma_cry_rx_valid           (1'b0),
      .cry_dma_rx_ready           (),
      .dma_cry_rx                 ('0),
      .cry_dma_rx_valid           (),
      .dma_cry_rx_ready           (1'b1),
      .cry_dma_rx                 (),
      .agg_cry_pn_req_valid       (agg_cry_pn_req_valid),
      .cry_agg_pn_req_ready       (cry_agg_pn_req_ready),
      .agg_cry_pn_req_slot        (agg_cry_pn_req_slot),
      .cry_agg_pn_valid           (cry_agg_pn_valid),
      .cry_agg_pn                 (cry_agg_pn),
      .agg_cry_key_slot           (agg_cry_key_slot),
      .cry_agg_key_state          (cry_agg_key_state),
      .agg_cry_bld_slot           (agg_cry_bld_slot),
      .cry_agg_bld_state          (cry_agg_bld_state),
      .agg_cry_frm_slot           (agg_cry_frm_slot),
      .cry_agg_frm_state          (cry_agg_frm_state),
      .cry_agg_key_write_valid    (cry_agg_key_write_valid),
      .cry_agg_key_write_slot     (cry_agg_key_write_slot),
      .ror_cry_replay_valid       (1'b0),
      .cry_ror_replay_ready       (),
      .ror_cry_replay             ('0),
      .cry_ror_replay_answer_valid(),
      .cry_ror_replay_answer      (),
      .cry_reg_event              ()
  );

  // Small build, table ports only
  logic                           small_reg_agg_tbl_wr_valid;
  logic                           small_agg_reg_tbl_wr_ready;
  tbl_wr_t                        small_reg_agg_tbl_wr;
  logic                           small_reg_agg_tbl_rd_valid;
  logic         [TBL_INDEX_W-1:0] small_reg_agg_tbl_rd_index;
  logic                           small_agg_reg_tbl_rd_ready;
  logic                           small_agg_reg_tbl_rd_valid;
  logic         [ TBL_DATA_W-1:0] small_agg_reg_tbl_rd_data;
  logic                           small_agg_ca_plan_req_ready;
  logic         [     AC_NUM-1:0] small_agg_ca_plan_valid;
  plan_info_t   [     AC_NUM-1:0] small_agg_ca_plan_info;
  logic                           small_agg_ca_plan_empty_valid;
  ac_e                            small_agg_ca_plan_empty;
  logic                           small_agg_ca_ctrl_ready;
  logic                           small_agg_ca_txend_valid;
  tx_end_t                        small_agg_ca_txend;
  logic                           small_agg_rsp_ctrl_ready;
  logic                           small_agg_tba_plan_req_valid;
  queue_t                         small_agg_tba_plan_req;
  logic                           small_agg_tba_retry_ready;
  logic                           small_agg_tba_new_valid;
  tba_new_t                       small_agg_tba_new;
  logic                           small_agg_tba_event_valid;
  tba_event_t                     small_agg_tba_event;
  logic                           small_agg_dma_desc_req_valid;
  desc_req_t                      small_agg_dma_desc_req;
  logic                           small_agg_dma_desc_ready;
  logic                           small_agg_dma_data_req_valid;
  data_req_t                      small_agg_dma_data_req;
  logic                           small_agg_dma_data_ready;
  logic                           small_agg_at_req_valid;
  at_req_t                        small_agg_at_req;
  logic                           small_agg_stg_alloc_valid;
  ac_e                            small_agg_stg_alloc_ac;
  logic                           small_agg_stg_wr_valid;
  stg_tx_addr_t                   small_agg_stg_wr_addr;
  logic         [           63:0] small_agg_stg_wr_data;
  logic                           small_agg_stg_rd_valid;
  stg_tx_addr_t                   small_agg_stg_rd_addr;
  logic                           small_agg_stg_free_valid;
  logic         [STG_BLOCK_W-1:0] small_agg_stg_free_block;
  ac_e                            small_agg_stg_free_ac;
  logic                           small_mac_phy_txstart_valid;
  txvector_t                      small_mac_phy_txvector;
  logic                           small_mac_phy_tx_valid;
  logic         [           63:0] small_mac_phy_tx_data;
  logic                           small_mac_phy_tx_last;

  clm_tx_agg #(
      .SMALL_BUILD(1'b1)
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .reg_all_cfg(reg_all_cfg),
      .ca_agg_tsf_us(16'd0),
      .reg_agg_tbl_wr_valid(small_reg_agg_tbl_wr_valid),
      .agg_reg_tbl_wr_ready(small_agg_reg_tbl_wr_ready),
      .reg_agg_tbl_wr(small_reg_agg_tbl_wr),
      .reg_agg_sess_hold('0),
      .reg_agg_tbl_rd_valid(small_reg_agg_tbl_rd_valid),
      .reg_agg_tbl_rd_index(small_reg_agg_tbl_rd_index),
      .agg_reg_tbl_rd_ready(small_agg_reg_tbl_rd_ready),
      .agg_reg_tbl_rd_valid(small_agg_reg_tbl_rd_valid),
      .agg_reg_tbl_rd_data(small_agg_reg_tbl_rd_data),
      .ca_agg_plan_req_valid('0),
      .agg_ca_plan_req_ready(small_agg_ca_plan_req_ready),
      .ca_agg_plan_req('0),
      .agg_ca_plan_valid(small_agg_ca_plan_valid),
      .agg_ca_plan_info(small_agg_ca_plan_info),
      .agg_ca_plan_empty_valid(small_agg_ca_plan_empty_valid),
      .agg_ca_plan_empty(small_agg_ca_plan_empty),
      .ca_agg_start_valid('0),
      .ca_agg_start('0),
      .ca_agg_ctrl_valid('0),
      .agg_ca_ctrl_ready(small_agg_ca_ctrl_ready),
      .ca_agg_ctrl('0),
      .ca_agg_sifs_late(1'b0),
      .ca_agg_slot_late(1'b0),
      .agg_ca_txend_valid(small_agg_ca_txend_valid),
      .agg_ca_txend(small_agg_ca_txend),
      .rsp_agg_ctrl_valid('0),
      .agg_rsp_ctrl_ready(small_agg_rsp_ctrl_ready),
      .rsp_agg_ctrl('0),
      .agg_tba_plan_req_valid(small_agg_tba_plan_req_valid),
      .tba_agg_plan_req_ready('0),
      .agg_tba_plan_req(small_agg_tba_plan_req),
      .tba_agg_retry_valid('0),
      .agg_tba_retry_ready(small_agg_tba_retry_ready),
      .tba_agg_retry('0),
      .tba_agg_room('0),
      .agg_tba_new_valid(small_agg_tba_new_valid),
      .agg_tba_new(small_agg_tba_new),
      .agg_tba_event_valid(small_agg_tba_event_valid),
      .agg_tba_event(small_agg_tba_event),
      .tba_agg_event_ready(1'b1),
      .tba_agg_event_idle(1'b1),
      .agg_tba_air_valid(),
      .agg_tba_air_txq(),
      .agg_tba_air_mask(),
      .tba_agg_merge_valid(1'b0),
      .tba_agg_merge_failed(1'b0),
      .tba_agg_merge_answer(1'b0),
      .tba_agg_merge('0),
      .dma_agg_ring_restart_valid(1'b0),
      .dma_agg_ring_restart_ring('0),
      .agg_ca_plan_hold(),
      .agg_dma_desc_req_valid(small_agg_dma_desc_req_valid),
      .dma_agg_desc_req_ready('0),
      .agg_dma_desc_req(small_agg_dma_desc_req),
      .dma_agg_desc_valid('0),
      .agg_dma_desc_ready(small_agg_dma_desc_ready),
      .dma_agg_desc('0),
      .agg_dma_data_req_valid(small_agg_dma_data_req_valid),
      .dma_agg_data_req_ready('0),
      .agg_dma_data_req(small_agg_dma_data_req),
      .dma_agg_data_valid('0),
      .agg_dma_data_ready(small_agg_dma_data_ready),
      .dma_agg_data('0),
      .agg_at_req_valid(small_agg_at_req_valid),
      .at_agg_req_ready('0),
      .agg_at_req(small_agg_at_req),
      .at_agg_rsp_valid('0),
      .at_agg_rsp('0),
      .agg_stg_alloc_valid(small_agg_stg_alloc_valid),
      .stg_agg_alloc_ready('0),
      .agg_stg_alloc_ac(small_agg_stg_alloc_ac),
      .stg_agg_alloc_block('0),
      .agg_stg_wr_valid(small_agg_stg_wr_valid),
      .agg_stg_wr_addr(small_agg_stg_wr_addr),
      .agg_stg_wr_data(small_agg_stg_wr_data),
      .stg_agg_wr_ready('0),
      .agg_stg_rd_valid(small_agg_stg_rd_valid),
      .agg_stg_rd_addr(small_agg_stg_rd_addr),
      .stg_agg_rd_valid('0),
      .stg_agg_rd_data('0),
      .agg_stg_free_valid(small_agg_stg_free_valid),
      .agg_stg_free_block(small_agg_stg_free_block),
      .agg_stg_free_ac(small_agg_stg_free_ac),
      .mac_phy_txstart_valid(small_mac_phy_txstart_valid),
      .mac_phy_txvector(small_mac_phy_txvector),
      .phy_mac_txstart_ready('0),
      .mac_phy_tx_valid(small_mac_phy_tx_valid),
      .mac_phy_tx_data(small_mac_phy_tx_data),
      .mac_phy_tx_last(small_mac_phy_tx_last),
      .phy_mac_tx_ready('0),
      .phy_mac_txend('0),
      .agg_tba_key_valid(),
      .tba_agg_key_ready(1'b0),
      .agg_tba_key(),
      .agg_cry_pn_req_valid(),
      .cry_agg_pn_req_ready(1'b0),
      .agg_cry_pn_req_slot(),
      .cry_agg_pn_valid(1'b0),
      .cry_agg_pn('0),
      .agg_cry_key_slot(),
      .cry_agg_key_state('0),
      .agg_cry_bld_slot(),
      .cry_agg_bld_state('0),
      .agg_cry_frm_slot(),
      .cry_agg_frm_state('0),
      .cry_agg_key_write_valid(1'b0),
      .cry_agg_key_write_slot('0),
      .agg_cry_tx_valid(),
      .cry_agg_tx_ready(1'b0),
      .agg_cry_tx(),
      .cry_agg_out_valid(1'b0),
      .agg_cry_out_ready(),
      .cry_agg_out('0)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Scoreboard queue short of room one cycle in four, which only the framer may ignore
  assign tba_agg_event_ready = (cycle % 4) != 1;

  // Hold every ring drop unmerged for a while, as a scoreboard does whose completion ring is
  // full, and fail a ring record that arrives before the drop has merged
  localparam int unsigned DROP_HOLD_CYCLES = 3000;
  int unsigned drop_hold_left;

  assign tba_agg_event_idle = (drop_hold_left == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_hold_left <= 0;
    end else if (agg_tba_event_valid && tba_agg_event_ready && !agg_tba_event.txq.is_session &&
                 (agg_tba_event.kind == TBA_EV_ERROR) &&
                 (agg_tba_event.status inside {TXS_TOO_LONG, TXS_FETCH_ERROR})) begin
      drop_hold_left <= DROP_HOLD_CYCLES;
      $display("tb: ring drop at SN %0d held unmerged for %0d cycles", agg_tba_event.ssn,
               DROP_HOLD_CYCLES);
    end else if (drop_hold_left != 0) begin
      drop_hold_left <= drop_hold_left - 1;
    end
    if (rst_n && agg_tba_new_valid && !agg_tba_new.txq.is_session && (drop_hold_left != 0)) begin
      $display("FAIL tb_tx_agg: ring record SN %0d taken before the drop ahead of it merged",
               agg_tba_new.sn);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_tx_agg: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  int           fout;

  // Host memory and descriptor rings
  byte unsigned host_mem   [longint unsigned];
  tx_desc_t     ring       [int unsigned]     [int unsigned];
  int unsigned  ring_fetch [int unsigned];
  int unsigned  ring_posted[int unsigned];

  function automatic int unsigned queue_number(queue_t txq);
    return txq.is_session ? AC_NUM + int'(txq.session) : int'(txq.session[1:0]);
  endfunction

  // Descriptor model: answers each request in order, one beat a cycle with random gaps
  bit          desc_req_hold;
  bit          plan_req_hold;
  desc_rsp_t   desc_beats       [$];
  bit          desc_error_on;
  int unsigned desc_error_index;

  // Every model drives its outputs from flops so the design samples settled values
  always @(posedge clk) begin
    if (dma_agg_desc_valid && agg_dma_desc_ready) begin
      void'(desc_beats.pop_front());
    end
    if (agg_dma_desc_req_valid && dma_agg_desc_req_ready) begin
      automatic int unsigned q = queue_number(agg_dma_desc_req.txq);
      automatic
      int unsigned
      start = agg_dma_desc_req.refetch ? agg_dma_desc_req.index : ring_fetch[q];
      automatic int unsigned n = agg_dma_desc_req.count;
      automatic desc_rsp_t beat;
      if (!agg_dma_desc_req.refetch && (ring_posted[q] - ring_fetch[q] < n)) begin
        n = ring_posted[q] - ring_fetch[q];
      end
      if (!agg_dma_desc_req.refetch) begin
        ring_fetch[q] = ring_fetch[q] + n;
      end
      $fdisplay(fout, "DREQ %0d %0d %0d %0d", q, agg_dma_desc_req.refetch, start, n);
      if (n == 0) begin
        beat = '0;
        beat.txq = agg_dma_desc_req.txq;
        beat.error = 1'b1;
        beat.empty = 1'b1;
        beat.last = 1'b1;
        desc_beats.push_back(beat);
      end
      for (int unsigned i = 0; i < n; i++) begin
        beat = '0;
        beat.txq = agg_dma_desc_req.txq;
        beat.index = 16'(start + i);
        beat.desc = ring[q][start+i];
        beat.error = desc_error_on && (start + i == desc_error_index);
        beat.last = (i == n - 1);
        desc_beats.push_back(beat);
      end
    end
    dma_agg_desc_req_ready <= rst_n && ($urandom_range(0, 3) != 0) && !desc_req_hold;
    dma_agg_desc_valid <= (desc_beats.size() != 0);
    dma_agg_desc <= (desc_beats.size() != 0) ? desc_beats[0] : '0;
  end

  // Buffer data model: 16 octets a beat after a fixed latency. The last beat of a buffer carries
  // the host octets behind it, as an AXI beat does.
  data_rsp_t       data_beats     [$];
  longint unsigned error_addr;
  int unsigned     slow_after;
  int unsigned     data_reqs_seen;
  int unsigned     slow_base;
  int unsigned     reads_max;
  longint unsigned data_due       [$];

  always @(posedge clk) begin
    if (dma_agg_data_valid && agg_dma_data_ready) begin
      void'(data_beats.pop_front());
      void'(data_due.pop_front());
    end
    if (agg_dma_data_req_valid && dma_agg_data_req_ready) begin
      automatic data_rsp_t beat;
      automatic int unsigned left = agg_dma_data_req.len;
      automatic longint unsigned addr = agg_dma_data_req.addr;
      data_reqs_seen <= data_reqs_seen + 1;
      while (left != 0) begin
        automatic int unsigned take = (left > 16) ? 16 : left;
        beat = '0;
        beat.tag = agg_dma_data_req.tag;
        beat.bytes = 5'(take);
        for (int unsigned b = 0; b < 16; b++) begin
          beat.data[8*b+:8] = host_mem.exists(addr + b) ? host_mem[addr+b] : 8'h00;
        end
        left -= take;
        addr += take;
        beat.last  = (left == 0);
        beat.error = (agg_dma_data_req.addr == error_addr);
        data_beats.push_back(beat);
        data_due.push_back(
            cycle + ((data_reqs_seen - slow_base >= slow_after) ? SLOW_DATA_LATENCY :
                                                                     DATA_LATENCY));
      end
    end
    dma_agg_data_req_ready <= rst_n && (data_beats.size() < 256);
    dma_agg_data_valid <= (data_beats.size() != 0) && (cycle + 1 >= data_due[0]);
    dma_agg_data <= (data_beats.size() != 0) ? data_beats[0] : '0;
  end

  // Scoreboard model: retries in order, then the window room. After a merge, an MPDU reported
  // unsent comes back as a retry that has not been on air, as the scoreboard would return it.
  tba_retry_t retry_beats[$];
  tba_room_t  room;
  tba_room_t  room_of    [int unsigned];
  tba_retry_t retries_of [int unsigned] [$];
  tba_retry_t new_of     [int unsigned] [int unsigned];
  bit         merged_of  [int unsigned];
  tba_retry_t ring_new   [int unsigned];
  tba_retry_t ring_offered[$];
  int unsigned counted_of [int unsigned];
  logic [SESS_GEN_W-1:0] setup_gen_of[int unsigned];

  // Take plan requests only when idle, as the scoreboard does
  assign tba_agg_plan_req_ready = rst_n && tba_agg_event_idle && !plan_req_hold;
  assign tba_agg_room = room;

  always @(posedge clk) begin
    if (tba_agg_retry_valid && agg_tba_retry_ready) begin
      void'(retry_beats.pop_front());
    end
    if (agg_tba_plan_req_valid && tba_agg_plan_req_ready) begin
      automatic tba_retry_t last_beat = '0;
      // Answer a category ring with the retries given as session 0, once
      if (agg_tba_plan_req.is_session) begin
        // Give the session's setup count with every beat
        if (setup_gen_of.exists(agg_tba_plan_req.session)) begin
          last_beat.gen = setup_gen_of[agg_tba_plan_req.session];
        end
        foreach (retries_of[agg_tba_plan_req.session][i]) begin
          automatic tba_retry_t beat = retries_of[agg_tba_plan_req.session][i];
          beat.gen = last_beat.gen;
          retry_beats.push_back(beat);
        end
        room = room_of[agg_tba_plan_req.session];

        // A session planned again within its case finds the window past the MPDUs it recorded
        begin
          automatic int unsigned s = agg_tba_plan_req.session;
          automatic int unsigned extra = (new_of.exists(s) ? new_of[s].size() : 0) -
              (counted_of.exists(s) ? counted_of[s] : 0);
          room.next_sn = room.next_sn + SN_W'(extra);
          room.count = room.count - (WIN_W + 1)'(extra);
        end
      end else begin
        // A ring numbers its frames in its window as a session does
        if (room_of.exists(0)) room = room_of[0];
        if (retries_of.exists(0)) begin
          foreach (retries_of[0][i]) begin
            retry_beats.push_back(retries_of[0][i]);
          end
          ring_offered = retries_of[0];
          retries_of.delete(0);
        end
      end
      last_beat.last = 1'b1;
      retry_beats.push_back(last_beat);
    end
    tba_agg_retry_valid <= (retry_beats.size() != 0);
    tba_agg_retry <= (retry_beats.size() != 0) ? retry_beats[0] : '0;
    if (rst_n && agg_tba_new_valid && agg_tba_new.txq.is_session) begin
      automatic tba_retry_t rec = '0;
      rec.sn = agg_tba_new.sn;
      rec.air_sn = agg_tba_new.air_sn;
      rec.rec = agg_tba_new.rec;
      new_of[agg_tba_new.txq.session][agg_tba_new.sn] = rec;
    end
    if (rst_n && agg_tba_new_valid && !agg_tba_new.txq.is_session) begin
      automatic tba_retry_t rec = '0;
      rec.sn = agg_tba_new.sn;
      rec.air_sn = agg_tba_new.air_sn;
      rec.rec = agg_tba_new.rec;
      ring_new[agg_tba_new.sn] = rec;
    end
    if (rst_n && agg_tba_event_valid && (agg_tba_event.kind == TBA_EV_UNSENT) &&
        agg_tba_event.txq.is_session && merged_of.exists(
            agg_tba_event.txq.session
        ) && new_of[agg_tba_event.txq.session].exists(
            agg_tba_event.ssn
        )) begin
      retries_of[agg_tba_event.txq.session].push_back(
          new_of[agg_tba_event.txq.session][agg_tba_event.ssn]);
    end
    if (rst_n && agg_tba_event_valid && (agg_tba_event.kind == TBA_EV_UNSENT) &&
        !agg_tba_event.txq.is_session && ring_new.exists(agg_tba_event.ssn)) begin
      retries_of[0].push_back(ring_new[agg_tba_event.ssn]);
    end
    if (rst_n && agg_tba_new_valid) begin
      $fdisplay(fout, "NEW %0d %0d %0d %0d %0d", queue_number(agg_tba_new.txq), agg_tba_new.sn,
                agg_tba_new.rec.desc_index, agg_tba_new.rec.msdus, agg_tba_new.rec.mpdu_len);
    end
    if (rst_n && agg_tba_new_valid && !agg_tba_new.txq.is_session) begin
      $fdisplay(fout, "NEWSTA %0d %0d %0d", agg_tba_new.sn, agg_tba_new.station_known,
                agg_tba_new.station);
    end
    // Keep each PN the builder records, as the scoreboard does
    if (rst_n && agg_tba_key_valid && tba_agg_key_ready) begin
      $fdisplay(fout, "KEYREC %0d %0d %0d %0d %0d", queue_number(agg_tba_key.txq),
                agg_tba_key.sn, agg_tba_key.key.key_slot, agg_tba_key.key.key_gen,
                agg_tba_key.key.pn);
      if (agg_tba_key.txq.is_session && new_of.exists(agg_tba_key.txq.session) &&
          new_of[agg_tba_key.txq.session].exists(agg_tba_key.sn)) begin
        new_of[agg_tba_key.txq.session][agg_tba_key.sn].rec.key = agg_tba_key.key;
      end
      if (!agg_tba_key.txq.is_session && ring_new.exists(agg_tba_key.sn)) begin
        ring_new[agg_tba_key.sn].rec.key = agg_tba_key.key;
      end
    end
    if (rst_n && agg_tba_event_valid) begin
      $fdisplay(fout, "EV %0d %0d %0d", agg_tba_event.kind, agg_tba_event.ssn,
                agg_tba_event.status);
    end

    // Forget a session retry dropped as key replaced, as the scoreboard does, so a plan made
    // again within the case is not offered it
    if (rst_n && agg_tba_event_valid && agg_tba_event.txq.is_session &&
        (agg_tba_event.kind == TBA_EV_ERROR) && (agg_tba_event.status == TXS_KEY_REPLACED) &&
        retries_of.exists(agg_tba_event.txq.session)) begin
      automatic int unsigned s = agg_tba_event.txq.session;
      foreach (retries_of[s][i]) begin
        if (retries_of[s][i].sn == agg_tba_event.ssn) begin
          retries_of[s].delete(i);
          break;
        end
      end
    end
  end

  // Air-time model with VHT at 80 MHz and non-HT rates
  at_rsp_t         at_rsps[$];
  longint unsigned at_due [$];

  function automatic longint unsigned vht_bits(input phy_rate_t rate);
    int unsigned table80[10] = '{117, 234, 351, 468, 702, 936, 1053, 1170, 1404, 1560};
    return longint'(table80[rate.mcs]) * (rate.nss_m1 + 1);
  endfunction

  function automatic longint unsigned nonht_bits(input logic [3:0] mcs);
    int unsigned table_bits[8] = '{24, 36, 48, 72, 96, 144, 192, 216};
    return table_bits[mcs[2:0]];
  endfunction

  function automatic at_rsp_t air_time(input at_req_t req);
    at_rsp_t rsp;
    longint unsigned ndbps;
    longint unsigned pre;
    longint unsigned sym;
    longint unsigned nsym;
    longint unsigned ppdu;
    longint unsigned fit;
    rsp = '0;
    rsp.tag = req.tag;
    if (req.rate.format == FMT_VHT) begin
      ndbps = vht_bits(req.rate);
      pre   = VHT_PREAMBLE_CYC;
      sym   = req.rate.sgi ? SYM_SGI_CYC : SYM_LGI_CYC;
    end else begin
      ndbps = nonht_bits(req.rate.mcs);
      pre   = NONHT_PREAMBLE_CYC;
      sym   = 4 * CYC_PER_US;
    end
    nsym = (16 + 8 * longint'(req.length) + 6 + ndbps - 1) / ndbps;
    ppdu = pre + nsym * sym;
    rsp.nsym = 16'(nsym);
    rsp.ppdu_cycles = CYC_W'(ppdu);
    rsp.psdu_padded = (req.rate.format == FMT_VHT) ? PSDU_LEN_W'((nsym * ndbps - 22) / 8) :
                                                      req.length;
    fit = 0;
    if (req.cycles > pre) begin
      nsym = (req.cycles - pre) / sym;
      fit  = (nsym * ndbps > 22) ? (nsym * ndbps - 22) / 8 : 0;
    end
    rsp.fit_length  = PSDU_LEN_W'(fit);
    rsp.duration_us = 16'((longint'(req.cycles) + ppdu + CYC_PER_US - 1) / CYC_PER_US);
    return rsp;
  endfunction

  assign at_agg_req_ready = rst_n;

  always @(posedge clk) begin
    if (at_agg_rsp_valid) begin
      void'(at_rsps.pop_front());
      void'(at_due.pop_front());
    end
    if (agg_at_req_valid && at_agg_req_ready) begin
      at_rsps.push_back(air_time(agg_at_req));
      at_due.push_back(cycle + AT_LATENCY);
    end
    at_agg_rsp_valid <= (at_rsps.size() != 0) && (cycle + 1 >= at_due[0]);
    at_agg_rsp <= (at_rsps.size() != 0) ? at_rsps[0] : '0;
  end

  // Staging model: block pool, random write waits, fixed read latency
  logic        [           63:0] stg_mem         [     STG_WORDS];
  bit                            block_used      [    STG_BLOCKS];
  int unsigned                   blocks_used;
  logic                          rd_valid_pipe   [STG_RD_LATENCY];
  stg_rd_t                       rd_data_pipe    [STG_RD_LATENCY];
  logic        [STG_BLOCK_W-1:0] alloc_pick;
  int unsigned                   pool_blocks;

  logic                          wr_ready_random;

  assign stg_agg_wr_ready = !agg_stg_rd_valid && wr_ready_random;

  always @(posedge clk) begin
    if (rst_n) begin
      if (agg_stg_alloc_valid && stg_agg_alloc_ready) begin
        block_used[stg_agg_alloc_block] = 1'b1;
        blocks_used++;
        $fdisplay(fout, "ALLOC %0d", stg_agg_alloc_block);
      end
      if (agg_stg_free_valid) begin
        if (!block_used[agg_stg_free_block]) begin
          $fflush(fout);
          $display("FAIL tb_tx_agg: block %0d freed twice", agg_stg_free_block);
          $fatal(1);
        end
        block_used[agg_stg_free_block] = 1'b0;
        blocks_used--;
        $fdisplay(fout, "FREE %0d %0d", agg_stg_free_block, u_dut.frm_bld_free_valid);
      end
      if (agg_stg_wr_valid && stg_agg_wr_ready) begin
        if (!block_used[agg_stg_wr_addr.block]) begin
          $display("FAIL tb_tx_agg: write to free block %0d", agg_stg_wr_addr.block);
          $fatal(1);
        end
        stg_mem[{agg_stg_wr_addr.block, agg_stg_wr_addr.word}] = agg_stg_wr_data;
      end
    end
    wr_ready_random <= ($urandom_range(0, 7) != 0);

    // Offer a random free block, chosen after this cycle's allocations and returns
    begin
      automatic int unsigned start = $urandom_range(0, STG_BLOCKS - 1);
      alloc_pick = '0;
      for (int unsigned i = 0; i < STG_BLOCKS; i++) begin
        if (!block_used[(start+i)%STG_BLOCKS]) begin
          alloc_pick = STG_BLOCK_W'((start + i) % STG_BLOCKS);
          break;
        end
      end
      stg_agg_alloc_block <= alloc_pick;
      stg_agg_alloc_ready <= rst_n && (blocks_used < pool_blocks) && ($urandom_range(0, 4) != 0);
    end
    rd_valid_pipe[0] <= rst_n && agg_stg_rd_valid;
    rd_data_pipe[0].data <= stg_mem[{agg_stg_rd_addr.block, agg_stg_rd_addr.word}];
    rd_data_pipe[0].uncorrectable <= 1'b0;
    for (int i = 1; i < STG_RD_LATENCY; i++) begin
      rd_valid_pipe[i] <= rd_valid_pipe[i-1];
      rd_data_pipe[i]  <= rd_data_pipe[i-1];
    end
  end

  assign stg_agg_rd_valid = rd_valid_pipe[STG_RD_LATENCY-1];
  assign stg_agg_rd_data  = rd_data_pipe[STG_RD_LATENCY-1];

  // PHY model: pulls in symbol bursts and ends a few cycles after the last word
  bit          ppdu_open;
  int unsigned burst_left;
  int unsigned gap_left;
  int unsigned end_wait;
  int unsigned txends;

  always @(posedge clk) begin
    phy_mac_txend <= 1'b0;
    phy_mac_txstart_ready <= 1'b0;
    if (!rst_n) begin
      ppdu_open <= 1'b0;
      phy_mac_tx_ready <= 1'b0;
      burst_left <= 0;
      gap_left <= 0;
      end_wait <= 0;
    end else begin
      if (mac_phy_txstart_valid && !phy_mac_txstart_ready) begin
        phy_mac_txstart_ready <= ($urandom_range(0, 2) == 0);
      end
      if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
        ppdu_open <= 1'b1;
        $fdisplay(fout, "PPDU %0d %0d %0d %0d", mac_phy_txvector.rate.format,
                  mac_phy_txvector.psdu_length, mac_phy_txvector.apep_length,
                  mac_phy_txvector.rate.mcs);
      end
      if (mac_phy_tx_valid && phy_mac_tx_ready) begin
        $fdisplay(fout, "W %016x %0d", mac_phy_tx_data, mac_phy_tx_last);
        if (mac_phy_tx_last) begin
          ppdu_open <= 1'b0;
          end_wait  <= $urandom_range(2, 12);
        end
      end
      if (end_wait != 0) begin
        end_wait <= end_wait - 1;
        if (end_wait == 1) begin
          phy_mac_txend <= 1'b1;
        end
      end
      if (burst_left != 0) begin
        burst_left <= burst_left - 1;
        phy_mac_tx_ready <= (burst_left != 1);
      end else if (gap_left != 0) begin
        gap_left <= gap_left - 1;
        phy_mac_tx_ready <= 1'b0;
      end else begin
        burst_left <= $urandom_range(1, 48);
        gap_left <= $urandom_range(8, 160);
        phy_mac_tx_ready <= 1'b1;
      end
    end
  end

  // Measure the builder: staged octets over the cycles it is busy
  longint unsigned build_busy_cycles;
  longint unsigned build_words;

  always @(posedge clk) begin
    if (agg_ca_txend_valid) begin
      txends <= txends + 1;
    end
    if (rst_n && u_dut.bld_str_busy) begin
      build_busy_cycles <= build_busy_cycles + 1;
    end
    if (rst_n && agg_stg_wr_valid && stg_agg_wr_ready) begin
      build_words <= build_words + 1;
    end
  end

  // Log station reads as they are answered, in request order
  int unsigned tbl_rd_indices [$];
  int unsigned tbl_rd_answers;

  always @(posedge clk) begin
    if (rst_n && reg_agg_tbl_rd_valid && agg_reg_tbl_rd_ready) begin
      tbl_rd_indices.push_back(int'(reg_agg_tbl_rd_index));
    end
    if (rst_n && agg_reg_tbl_rd_valid) begin
      if (tbl_rd_indices.size() == 0) begin
        $display("FAIL tb_tx_agg: station read answer without a request");
        $fatal(1);
      end
      $fdisplay(fout, "TBLRD %0d %032x", tbl_rd_indices.pop_front(), agg_reg_tbl_rd_data);
      tbl_rd_answers <= tbl_rd_answers + 1;
    end
  end

  // Read station entries back to back and wait for every answer
  task automatic table_reads(input int unsigned indices[$]);
    int unsigned expected = tbl_rd_answers + indices.size();
    longint unsigned start = cycle;
    foreach (indices[i]) begin
      @(negedge clk);
      reg_agg_tbl_rd_valid = 1'b1;
      reg_agg_tbl_rd_index = TBL_INDEX_W'(indices[i]);
      do @(posedge clk); while (!agg_reg_tbl_rd_ready);
    end
    @(negedge clk);
    reg_agg_tbl_rd_valid = 1'b0;
    while (tbl_rd_answers != expected) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        $display("FAIL tb_tx_agg: station reads not answered");
        $fatal(1);
      end
    end
    $display("tb: %0d station reads answered at cycle %0d", indices.size(), cycle);
  endtask

  // Write a station entry and read the same entry in the same cycle
  task automatic table_write_read(input int unsigned index, input logic [TBL_DATA_W-1:0] data);
    int unsigned expected = tbl_rd_answers + 1;
    @(negedge clk);
    while (!(agg_reg_tbl_wr_ready && agg_reg_tbl_rd_ready)) @(negedge clk);
    reg_agg_tbl_wr_valid = 1'b1;
    reg_agg_tbl_wr.table_id = TBL_STATION;
    reg_agg_tbl_wr.index = TBL_INDEX_W'(index);
    reg_agg_tbl_wr.data = data;
    reg_agg_tbl_rd_valid = 1'b1;
    reg_agg_tbl_rd_index = TBL_INDEX_W'(index);
    @(posedge clk);
    if (!agg_reg_tbl_wr_ready || !agg_reg_tbl_rd_ready) begin
      $display("FAIL tb_tx_agg: station write and read not taken together");
      $fatal(1);
    end
    @(negedge clk);
    reg_agg_tbl_wr_valid = 1'b0;
    reg_agg_tbl_rd_valid = 1'b0;
    while (tbl_rd_answers != expected) @(posedge clk);
  endtask

  // Read and write the small build's station table
  int unsigned small_rd_indices[$];

  always @(posedge clk) begin
    if (rst_n && small_reg_agg_tbl_rd_valid && small_agg_reg_tbl_rd_ready) begin
      small_rd_indices.push_back(int'(small_reg_agg_tbl_rd_index));
    end
    if (rst_n && small_agg_reg_tbl_rd_valid) begin
      $fdisplay(fout, "TBLRDSMALL %0d %032x", small_rd_indices.pop_front(),
                small_agg_reg_tbl_rd_data);
    end
  end

  task automatic small_table_write(input int unsigned index, input logic [TBL_DATA_W-1:0] data);
    @(negedge clk);
    small_reg_agg_tbl_wr_valid = 1'b1;
    small_reg_agg_tbl_wr.table_id = TBL_STATION;
    small_reg_agg_tbl_wr.index = TBL_INDEX_W'(index);
    small_reg_agg_tbl_wr.data = data;
    do @(posedge clk); while (!small_agg_reg_tbl_wr_ready);
    @(negedge clk);
    small_reg_agg_tbl_wr_valid = 1'b0;
  endtask

  task automatic small_table_reads(input int unsigned indices[$]);
    foreach (indices[i]) begin
      @(negedge clk);
      small_reg_agg_tbl_rd_valid = 1'b1;
      small_reg_agg_tbl_rd_index = TBL_INDEX_W'(indices[i]);
      do @(posedge clk); while (!small_agg_reg_tbl_rd_ready);
    end
    @(negedge clk);
    small_reg_agg_tbl_rd_valid = 1'b0;
    while (small_rd_indices.size() != 0) @(posedge clk);
    $display("tb: %0d small-build station reads answered at cycle %0d", indices.size(), cycle);
  endtask

  // Write one table entry
  task automatic table_write(input table_e table_id, input int unsigned index,
                             input logic [TBL_DATA_W-1:0] data);
    @(negedge clk);
    reg_agg_tbl_wr_valid = 1'b1;
    reg_agg_tbl_wr.table_id = table_id;
    reg_agg_tbl_wr.index = TBL_INDEX_W'(index);
    reg_agg_tbl_wr.data = data;
    do @(posedge clk); while (!agg_reg_tbl_wr_ready);
    @(negedge clk);
    reg_agg_tbl_wr_valid = 1'b0;
  endtask

  // Write a key slot of the crypto unit: two key halves, then the control word
  task automatic key_write(input int unsigned slot, input logic gcmp, input logic [PN_W-1:0] pn,
                           input logic [255:0] key, input logic valid = 1'b1);
    for (int unsigned step = 0; step < 3; step++) begin
      @(negedge clk);
      cry_reg_tbl_wr_valid = 1'b1;
      cry_reg_tbl_wr.table_id = (step < 2) ? TBL_KEY : TBL_KEY_CTRL;
      cry_reg_tbl_wr.index = (step < 2) ? TBL_INDEX_W'((step << 9) | slot) : TBL_INDEX_W'(slot);
      unique case (step)
        0: cry_reg_tbl_wr.data = key[127:0];
        1: cry_reg_tbl_wr.data = key[255:128];
        default: cry_reg_tbl_wr.data = TBL_DATA_W'({valid, 1'b0, gcmp, pn});
      endcase
      do @(posedge clk); while (!cry_reg_tbl_wr_ready);
      @(negedge clk);
      cry_reg_tbl_wr_valid = 1'b0;
    end
  endtask

  // Ask for two plans of different categories back to back, then wait for both
  task automatic plan_pair(input plan_req_t first, input plan_req_t second);
    longint unsigned start = cycle;
    plan_req_t reqs[2];
    reqs[0] = first;
    reqs[1] = second;
    foreach (reqs[i]) begin
      @(negedge clk);
      ca_agg_plan_req = reqs[i];
      ca_agg_plan_req_valid = 1'b1;
      do @(posedge clk); while (!agg_ca_plan_req_ready);
      @(negedge clk);
      ca_agg_plan_req_valid = 1'b0;
    end
    while (!(agg_ca_plan_valid[first.ac] && agg_ca_plan_valid[second.ac])) begin
      @(posedge clk);
      if (cycle - start > CASE_CYCLES) begin
        $display("FAIL tb_tx_agg: paired plans never ready");
        $fatal(1);
      end
    end
  endtask

  // Merge the answer to a ring frame, as the scoreboard does after its ACK
  task automatic answer_ring(input queue_t q);
    if (!q.is_session) begin
      @(negedge clk);
      tba_agg_merge_valid = 1'b1;
      tba_agg_merge_failed = 1'b0;
      tba_agg_merge_answer = 1'b1;
      tba_agg_merge = q;
      @(negedge clk);
      tba_agg_merge_valid = 1'b0;
      tba_agg_merge_answer = 1'b0;
    end
  endtask

  // Hold back the answer to a ring PPDU and check that the ring waits for it. A merge of the
  // ring that answers nothing and the answer to another ring do not end the wait.
  task automatic check_ring_wait(input queue_t q, input ac_e ac);
    for (int unsigned n = 0; n < AWAIT_CYCLES; n++) begin
      @(negedge clk);
      if (!agg_ca_plan_hold[ac] || !u_dut.u_store.ring_wait_q[q.session[1:0]]) begin
        $display("FAIL tb_tx_agg: ring %0d stopped waiting for its answer after %0d cycles",
                 q.session, n);
        $fatal(1);
      end
      tba_agg_merge_valid = (n == AWAIT_CYCLES / 3) || (n == 2 * AWAIT_CYCLES / 3);
      tba_agg_merge_failed = (n == AWAIT_CYCLES / 3);
      tba_agg_merge_answer = (n == 2 * AWAIT_CYCLES / 3);
      tba_agg_merge = q;
      if (n == 2 * AWAIT_CYCLES / 3) begin
        tba_agg_merge.session = q.session ^ SESS_W'(1);
      end
    end
    @(negedge clk);
    tba_agg_merge_valid  = 1'b0;
    tba_agg_merge_failed = 1'b0;
    tba_agg_merge_answer = 1'b0;
    answer_ring(q);
    @(negedge clk);
    if (u_dut.u_store.ring_wait_q[q.session[1:0]]) begin
      $display("FAIL tb_tx_agg: ring %0d still waits after its answer", q.session);
      $fatal(1);
    end
    $display("tb: ring %0d waited %0d cycles for its answer", q.session, AWAIT_CYCLES);
  endtask

  // Start a ready plan and wait for its transmit end
  task automatic send_plan(input ac_e ac, input int unsigned index);
    int unsigned ends_at_start = txends;
    $fdisplay(fout, "CASE %0d", index);
    $fdisplay(fout, "INFO %0d %0d %0d %0d", agg_ca_plan_info[ac].duration_us,
              agg_ca_plan_info[ac].mpdus, agg_ca_plan_info[ac].needs_rts,
              agg_ca_plan_info[ac].txvector.psdu_length);
    @(negedge clk);
    ca_agg_start_valid = 1'b1;
    ca_agg_start.ac = ac;
    @(negedge clk);
    ca_agg_start_valid = 1'b0;
    while (txends == ends_at_start) @(posedge clk);
    $fdisplay(fout, "RATE 1 1");
  endtask

  // Reset the block in mid-PPDU and clear every model with it
  task automatic pulse_reset(input int unsigned after_start);
    while (!ppdu_open) @(posedge clk);
    repeat (after_start) @(posedge clk);
    @(negedge clk);
    $display("tb: reset in mid-PPDU at cycle %0d", cycle);
    $fdisplay(fout, "RESET");
    rst_n = 1'b0;
    desc_beats.delete();
    data_beats.delete();
    data_due.delete();
    retry_beats.delete();
    at_rsps.delete();
    at_due.delete();
    foreach (block_used[i]) block_used[i] = 1'b0;
    blocks_used = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Report a block ack merged for a session: the given retries fail, the window moves past the
  // MPDUs already recorded, and those reported late come back as retries
  tba_retry_t rebuild_retries[$];

  task automatic merge_now(input int unsigned session);
    int unsigned recorded;
    recorded = new_of.exists(session) ? new_of[session].size() : 0;
    @(negedge clk);
    retries_of[session] = rebuild_retries;
    merged_of[session] = 1'b1;
    room_of[session].next_sn = room_of[session].next_sn + SN_W'(recorded);
    room_of[session].count = room_of[session].count - (WIN_W + 1)'(recorded);
    counted_of[session] = recorded;
    $fdisplay(fout, "MERGE %0d", recorded);
    tba_agg_merge_valid = 1'b1;
    tba_agg_merge_failed = 1'b1;
    tba_agg_merge_answer = 1'b1;
    tba_agg_merge = '{is_session: 1'b1, session: SESS_W'(session)};
    @(negedge clk);
    tba_agg_merge_valid  = 1'b0;
    tba_agg_merge_failed = 1'b0;
    tba_agg_merge_answer = 1'b0;
  endtask

  // Watch the planner for the hazard cases: the plan header it writes, the records of the ring
  // under test, and when a control-frame lookup takes the station port
  pln_hdr_t        hazard_hdr;
  int unsigned     hazard_ring;
  int unsigned     hazard_records  [$];
  int unsigned     hazard_sns      [$];
  int unsigned     hazard_lens     [$];
  logic [15:0]     hazard_ages     [$];
  bit              hazard_timed    [$];
  int unsigned     hazard_unsent;
  int unsigned     hazard_expiries [$];
  bit              hazard_drop_room;
  int unsigned     hazard_errors;
  longint unsigned ring_read_cycle;
  longint unsigned lookup_cycle;
  longint unsigned station_cycle;

  always @(posedge clk) begin
    if (rst_n && u_dut.pln_str_hdr_valid) begin
      hazard_hdr <= u_dut.pln_str_hdr;
    end
    if (rst_n && agg_tba_new_valid && !agg_tba_new.txq.is_session &&
        (int'(agg_tba_new.txq.session[1:0]) == hazard_ring)) begin
      hazard_records.push_back(int'(agg_tba_new.rec.desc_index));
      hazard_sns.push_back(int'(agg_tba_new.sn));
      hazard_lens.push_back(int'(agg_tba_new.rec.mpdu_len));
      hazard_ages.push_back(ca_agg_tsf_us - agg_tba_new.rec.expiry_us);
      hazard_timed.push_back(!agg_tba_new.rec.no_expiry);
      hazard_expiries.push_back(int'(agg_tba_new.rec.expiry_us));
    end
    if (rst_n && agg_tba_event_valid && tba_agg_event_ready && !agg_tba_event.txq.is_session &&
        (agg_tba_event.kind == TBA_EV_UNSENT) &&
        (int'(agg_tba_event.txq.session[1:0]) == hazard_ring)) begin
      hazard_unsent = hazard_unsent + 1;
    end

    // Spend a window place on each drop of the ring under test, as the scoreboard does
    if (rst_n && hazard_drop_room && agg_tba_event_valid && tba_agg_event_ready &&
        !agg_tba_event.txq.is_session && (agg_tba_event.kind == TBA_EV_ERROR) &&
        (int'(agg_tba_event.txq.session[1:0]) == hazard_ring)) begin
      room_of[0].next_sn = room_of[0].next_sn + 1'b1;
      room_of[0].count = room_of[0].count - 1'b1;
    end
    if (rst_n && u_dut.u_plan.sta_rd_en && (u_dut.u_plan.state_q == PL_NEW)) begin
      ring_read_cycle <= cycle;
    end
    if (rst_n && u_dut.u_lookup.lookup_issue) begin
      lookup_cycle <= cycle;
    end
    if (rst_n && (u_dut.u_plan.state_q == PL_STATION)) begin
      station_cycle <= cycle;
    end
  end

  // Watch the records and reports of the session under test for their setup count
  int unsigned     setup_session;
  int unsigned     setup_unsent;
  int unsigned     setup_new;
  int unsigned     setup_gen_errors;
  logic [SESS_GEN_W-1:0] setup_gen_expect;

  always @(posedge clk) begin
    if (rst_n && agg_tba_new_valid && agg_tba_new.txq.is_session &&
        (int'(agg_tba_new.txq.session) == setup_session)) begin
      setup_new <= setup_new + 1;
      if (agg_tba_new.gen != setup_gen_expect) setup_gen_errors <= setup_gen_errors + 1;
    end
    if (rst_n && agg_tba_event_valid && tba_agg_event_ready && agg_tba_event.txq.is_session &&
        (int'(agg_tba_event.txq.session) == setup_session)) begin
      if (agg_tba_event.kind == TBA_EV_UNSENT) setup_unsent <= setup_unsent + 1;
      if (agg_tba_event.gen != setup_gen_expect) setup_gen_errors <= setup_gen_errors + 1;
    end
  end

  task automatic hazard_check(input bit ok, input string what);
    if (ok) begin
      $display("tb: hazard case passed: %s", what);
    end else begin
      hazard_errors++;
      $display("tb: hazard case failed: %s", what);
      $fdisplay(fout, "HAZARD %s", what);
    end
  endtask

  // A station entry of its own per hazard station, addressed by its index
  function automatic sta_entry_t hazard_station(input int unsigned index, input bit vht);
    sta_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.addr = 48'h42_00_00_00_00_00 | 48'(index);
    entry.max_mpdu = MAX_MPDU_11454;
    entry.max_ampdu_exp = 3'd7;
    entry.rate.format = vht ? FMT_VHT : FMT_NON_HT;
    entry.rate.mcs = vht ? 4'd3 : 4'd7;
    entry.rate.bw = BW_80;
    entry.qos = 1'b1;
    return entry;
  endfunction

  // A one-descriptor MSDU of a category ring
  function automatic tx_desc_t hazard_desc(input int unsigned station, input frame_kind_e kind,
                                           input bit group, input int unsigned len,
                                           input int unsigned key_id);
    tx_desc_t d;
    d = '0;
    d.first = 1'b1;
    d.last = 1'b1;
    d.kind = kind;
    d.mgmt_subtype = (kind == KIND_MGMT) ? 4'd13 : 4'd0;
    d.station = STA_W'(station);
    d.buf_len = 16'(len);
    d.buf_addr = AXI_ADDR_W'(32'h0080_0000);
    d.da = group ? 48'h01_00_5E_00_00_01 : 48'h42_00_00_00_00_00 | 48'(station);
    d.sa = 48'h02_20_00_00_00_01;
    d.group = group;
    d.no_ack = group;
    d.key_id = 2'(key_id);
    d.cookie = 32'hC0DE_0000 | 32'(len);
    return d;
  endfunction

  // Restart a category ring with new descriptors posted, as a write of its ring entry and a
  // doorbell do at the DMA
  task automatic ring_restart(input int unsigned q, input tx_desc_t descs[$]);
    @(negedge clk);
    dma_agg_ring_restart_valid = 1'b1;
    dma_agg_ring_restart_ring = 2'(q);
    ring_fetch[q] = 0;
    ring_posted[q] = descs.size();
    foreach (descs[i]) ring[q][i] = descs[i];
    @(negedge clk);
    dma_agg_ring_restart_valid = 1'b0;
    $display("tb: ring %0d restarted with %0d descriptors at cycle %0d", q, descs.size(), cycle);
  endtask

  // Ask for a plan of a category ring and wait until it is ready or reported empty
  // Empty a ring, hold the descriptor request of its next plan, and restart the ring with three
  // frames while that request waits
  task automatic restart_under_request(input int unsigned q);
    tx_desc_t descs[$];
    ring_restart(q, descs);
    desc_req_hold = 1'b1;
    repeat (2) @(posedge clk);
    hazard_request(q);
    while (u_dut.u_plan.state_q != PL_NEW_REQ) @(posedge clk);
    repeat (10) @(posedge clk);
    descs = {
      hazard_desc(5, KIND_QOS_DATA, 0, 400, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 500, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 600, 0)
    };
    ring_restart(q, descs);
  endtask

  task automatic hazard_request(input int unsigned q);
    @(negedge clk);
    hazard_ring = q;
    hazard_records.delete();
    hazard_sns.delete();
    hazard_lens.delete();
    hazard_ages.delete();
    hazard_timed.delete();
    hazard_expiries.delete();
    hazard_unsent = 0;
    ca_agg_plan_req = '0;
    ca_agg_plan_req.ac = ac_e'(q);
    ca_agg_plan_req.txq.session = SESS_W'(q);
    ca_agg_plan_req_valid = 1'b1;
    do @(posedge clk); while (!agg_ca_plan_req_ready);
    @(negedge clk);
    ca_agg_plan_req_valid = 1'b0;
  endtask

  task automatic hazard_wait(input int unsigned q, output bit ready);
    longint unsigned start = cycle;
    ready = 1'b0;
    while (!ready) begin
      @(posedge clk);
      if (agg_ca_plan_empty_valid && (agg_ca_plan_empty == ac_e'(q))) begin
        break;
      end
      ready = agg_ca_plan_valid[q];
      if (cycle - start > CASE_CYCLES) begin
        $display("FAIL tb_tx_agg: hazard plan of ring %0d never ready", q);
        $fatal(1);
      end
    end
  endtask

  // Send the ready plan of a ring, answer it when it solicits an ACK, and let the builder finish
  task automatic hazard_send(input int unsigned q, input bit answer);
    int unsigned ends_at_start = txends;
    longint unsigned start = cycle;
    queue_t txq;
    txq = '0;
    txq.session = SESS_W'(q);
    @(negedge clk);
    ca_agg_start_valid = 1'b1;
    ca_agg_start.ac = ac_e'(q);
    @(negedge clk);
    ca_agg_start_valid = 1'b0;
    while (txends == ends_at_start || blocks_used != 0 || u_dut.bld_str_busy) begin
      @(posedge clk);
      if (cycle - start > CASE_CYCLES) begin
        $display("FAIL tb_tx_agg: hazard plan of ring %0d never sent", q);
        $fatal(1);
      end
    end
    if (answer) begin
      answer_ring(txq);
    end
  endtask

  // Step the TSF by one microsecond a cycle
  task automatic tsf_advance(input int unsigned us);
    repeat (us) begin
      @(negedge clk);
      ca_agg_tsf_us = ca_agg_tsf_us + 16'd1;
    end
  endtask

  // Ask for a ring plan whose frame is past its lifetime, and wait until the plan is offered, or
  // withdrawn and discarded
  task automatic hazard_expire(input int unsigned q, output bit offered);
    longint unsigned start;
    hazard_request(q);
    start = cycle;
    offered = 1'b0;
    forever begin
      @(posedge clk);
      if (agg_ca_plan_valid[q]) begin
        offered = 1'b1;
        break;
      end
      if (agg_ca_plan_empty_valid && (agg_ca_plan_empty == ac_e'(q))) begin
        break;
      end
      if ((hazard_unsent != 0) && !u_dut.u_store.built_q[q] && (blocks_used == 0) &&
          !u_dut.bld_str_busy && (u_dut.u_plan.state_q == PL_IDLE)) begin
        break;
      end
      if (cycle - start > CASE_CYCLES) begin
        $display("FAIL tb_tx_agg: expired plan of ring %0d neither offered nor discarded", q);
        $fatal(1);
      end
    end
  endtask

  // Planner hazards on category rings, each checked against the entries and keys written here
  task automatic planner_hazards();
    sta_entry_t near;
    sta_entry_t far;
    tx_desc_t descs[$];
    bit ready;
    bit ok;
    string seen;
    int unsigned pairwise_slot;
    int unsigned group_slot;
    tba_room_t saved_room;
    sta_entry_t old_station;
    sta_entry_t new_station;
    tx_sess_entry_t sess;
    queue_t txq;
    $fdisplay(fout, "DIRECTED");
    pairwise_slot = 2 * 5;
    group_slot = 2 * build_stations(1'b0) + 1;
    near = hazard_station(5, 1'b1);
    far = hazard_station(6, 1'b0);
    table_write(TBL_STATION, 5, TBL_DATA_W'(near));
    table_write(TBL_STATION, 6, TBL_DATA_W'(far));

    // Look station 6 up for a control frame between the ring frame's station read and its use
    descs = {
      hazard_desc(5, KIND_QOS_DATA, 0, 300, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 200, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 100, 0)
    };
    ring_restart(1, descs);
    fork
      hazard_request(1);
      begin
        @(negedge clk);
        while (!(u_dut.u_plan.sta_rd_en && (u_dut.u_plan.state_q == PL_NEW))) @(negedge clk);
        ca_agg_ctrl = '0;
        ca_agg_ctrl.kind = CTRL_RTS;
        ca_agg_ctrl.station = STA_W'(6);
        ca_agg_ctrl_valid = 1'b1;
        @(negedge clk);
        ca_agg_ctrl_valid = 1'b0;
      end
    join
    hazard_wait(1, ready);
    hazard_check(ready && (lookup_cycle > ring_read_cycle) && (lookup_cycle < station_cycle),
                 "lookup between a ring station read and its use");
    ok   = ready && (hazard_hdr.ra == near.addr) && (hazard_hdr.info.txvector.rate == near.rate);
    seen = $sformatf("RA %012x", hazard_hdr.ra);
    hazard_check(ok, {"ring frame keeps its station entry over a lookup, ", seen});
    if (ready) hazard_send(1, 1'b1);

    // The frame behind a dropped management frame is data under its pairwise key
    key_write(pairwise_slot, 1'b0, PN_W'(48'h10), 256'h5A5A_0123_4567_89AB_CDEF_0011_2233);
    descs = {hazard_desc(5, KIND_MGMT, 0, 11500, 0), hazard_desc(5, KIND_QOS_DATA, 0, 300, 0)};
    ring_restart(2, descs);
    hazard_request(2);
    hazard_wait(2, ready);
    ok = ready && hazard_hdr.key_protect && hazard_hdr.key_data &&
         (hazard_hdr.key_slot == KEY_SLOT_W'(pairwise_slot));
    seen = $sformatf(
        "protect %0d data %0d slot %0d",
        hazard_hdr.key_protect,
        hazard_hdr.key_data,
        hazard_hdr.key_slot
    );
    hazard_check(ok, {"data behind a dropped management frame is protected, ", seen});
    if (ready) hazard_send(2, 1'b1);

    // The group frame behind a dropped unicast frame takes the group key of its descriptor
    key_write(group_slot, 1'b0, PN_W'(48'h20), 256'hA5A5_0123_4567_89AB_CDEF_0011_2233);
    descs = {hazard_desc(5, KIND_QOS_DATA, 0, 11500, 0), hazard_desc(5, KIND_QOS_DATA, 1, 300, 1)};
    ring_restart(3, descs);
    hazard_request(3);
    hazard_wait(3, ready);
    ok = ready && hazard_hdr.key_protect && (hazard_hdr.key_id == 2'd1) &&
         (hazard_hdr.key_slot == KEY_SLOT_W'(group_slot));
    seen = $sformatf("slot %0d key ID %0d", hazard_hdr.key_slot, hazard_hdr.key_id);
    hazard_check(ok, {"group frame behind a dropped unicast frame uses its group key, ", seen});
    if (ready) hazard_send(3, 1'b0);

    // The unicast frame behind a dropped group frame takes its station's pairwise key
    descs = {hazard_desc(5, KIND_QOS_DATA, 1, 11500, 1), hazard_desc(5, KIND_QOS_DATA, 0, 400, 0)};
    ring_restart(2, descs);
    hazard_request(2);
    hazard_wait(2, ready);
    ok = ready && hazard_hdr.key_protect && (hazard_hdr.key_id == 2'd0) &&
         (hazard_hdr.key_slot == KEY_SLOT_W'(pairwise_slot));
    seen = $sformatf("slot %0d key ID %0d", hazard_hdr.key_slot, hazard_hdr.key_id);
    hazard_check(ok, {"unicast frame behind a dropped group frame uses its pairwise key, ", seen});
    if (ready) hazard_send(2, 1'b1);

    // Restart a ring while its plan waits for the scoreboard: the new ring starts at slot 0
    descs.delete();
    ring_restart(0, descs);
    plan_req_hold = 1'b1;
    hazard_request(0);
    while (u_dut.u_plan.state_q != PL_RETRY_REQ) @(posedge clk);
    repeat (10) @(posedge clk);
    descs = {
      hazard_desc(5, KIND_QOS_DATA, 0, 400, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 500, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 600, 0)
    };
    ring_restart(0, descs);
    repeat (2) @(posedge clk);
    hazard_check(u_dut.u_plan.restart_hit_q, "plan waiting for the scoreboard marked at restart");
    @(negedge clk);
    plan_req_hold = 1'b0;
    hazard_wait(0, ready);
    ok   = ready && (hazard_records.size() != 0) && (hazard_records[0] == 0);
    seen = $sformatf("ready %0d slots %p", ready, hazard_records);
    hazard_check(ok, {"restart while a plan waits: new ring planned from slot 0, ", seen});
    if (ready) hazard_send(0, 1'b1);

    // Restart a ring while its plan's descriptor request waits for the DMA
    restart_under_request(1);
    repeat (2) @(posedge clk);
    hazard_check(u_dut.u_plan.restart_hit_q && (u_dut.u_plan.state_q == PL_NEW_REQ),
                 "plan with a waiting descriptor request marked at restart");
    @(negedge clk);
    desc_req_hold = 1'b0;
    hazard_wait(1, ready);
    ok   = ready && (hazard_records.size() != 0) && (hazard_records[0] == 0);
    seen = $sformatf("ready %0d slots %p", ready, hazard_records);
    hazard_check(ok, {"restart while a request waits: new ring planned from slot 0, ", seen});
    if (ready) hazard_send(1, 1'b1);

    // Restart a ring after its plan has taken carried descriptors of the old ring and before the
    // scoreboard serves the plan: the plan is given up, and the new ring is planned from slot 0
    descs = {
      hazard_desc(5, KIND_QOS_DATA, 0, 300, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 200, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 100, 0)
    };
    ring_restart(1, descs);
    hazard_request(1);
    hazard_wait(1, ready);
    ok   = ready && (hazard_records.size() == 1) && (hazard_records[0] == 0);
    seen = $sformatf("ready %0d slots %p", ready, hazard_records);
    hazard_check(ok, {"old ring frame planned from slot 0 with the rest carried, ", seen});
    if (ready) hazard_send(1, 1'b1);
    plan_req_hold = 1'b1;
    hazard_request(1);
    while (u_dut.u_plan.state_q != PL_RETRY_REQ) @(posedge clk);
    repeat (10) @(posedge clk);
    descs = {hazard_desc(5, KIND_QOS_DATA, 0, 700, 0), hazard_desc(5, KIND_QOS_DATA, 0, 800, 0)};
    ring_restart(1, descs);
    @(negedge clk);
    plan_req_hold = 1'b0;
    hazard_wait(1, ready);
    ok = ready && (hazard_records.size() == 1) && (hazard_records[0] == 0) &&
         (hazard_lens[0] > 700) && (hazard_lens[0] < 800);
    seen = $sformatf("ready %0d slots %p MPDU lengths %p", ready, hazard_records, hazard_lens);
    hazard_check(ok, {"restart after the carry read: new ring planned from slot 0, ", seen});
    if (ready) hazard_send(1, 1'b1);

    // Fill the window with three drops behind a frame that waits for its ACK, and check that
    // the frame behind them is not opened until the window moves
    saved_room = room_of[0];
    room_of[0] = '{next_sn: SN_W'(11), count: (WIN_W + 1)'(RING_WIN - 1)};
    hazard_drop_room = 1'b1;
    descs = {
      hazard_desc(5, KIND_QOS_DATA, 0, 11500, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 11600, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 11700, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 500, 0)
    };
    ring_restart(2, descs);
    hazard_request(2);
    hazard_wait(2, ready);
    ok   = !ready && (hazard_records.size() == RING_WIN - 1) && (room_of[0].count == 0);
    seen = $sformatf("ready %0d slots %p SNs %p room %0d", ready, hazard_records, hazard_sns,
                     room_of[0].count);
    hazard_check(ok, {"no ring frame opened in a window filled by drops, ", seen});
    hazard_drop_room = 1'b0;

    // Move the window past the answered frame and the drops, and plan the frame behind them
    room_of[0] = '{next_sn: SN_W'(11 + RING_WIN - 1), count: (WIN_W + 1)'(RING_WIN)};
    if (ready) hazard_send(2, 1'b1);
    hazard_request(2);
    hazard_wait(2, ready);
    ok = ready && (hazard_records.size() == 1) && (hazard_records[0] == 3) &&
         (hazard_sns[0] == 11 + RING_WIN - 1);
    seen = $sformatf("ready %0d slots %p SNs %p", ready, hazard_records, hazard_sns);
    hazard_check(ok, {"frame behind the drops planned once the window moved, ", seen});
    if (ready) hazard_send(2, 1'b1);
    room_of[0] = saved_room;

    // Carry a ring frame with a 20 ms lifetime for 70 ms, past the wrap of its 16-bit read stamp
    reg_all_cfg.ring_lifetime_us[0] = 16'd20000;
    ca_agg_tsf_us = 16'd1000;
    descs = {
      hazard_desc(5, KIND_QOS_DATA, 0, 300, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 200, 0),
      hazard_desc(5, KIND_QOS_DATA, 0, 100, 0)
    };
    ring_restart(0, descs);
    hazard_request(0);
    hazard_wait(0, ready);
    ok = ready && (hazard_records.size() == 1) && (hazard_records[0] == 0) && hazard_timed[0] &&
         hazard_ages[0][15];
    seen = $sformatf("ready %0d slots %p expiry ages %p", ready, hazard_records, hazard_ages);
    hazard_check(ok, {"ring frame in its lifetime planned with the rest carried, ", seen});
    if (ready) hazard_send(0, 1'b1);
    tsf_advance(70000);
    hazard_expire(0, ready);
    ok = !ready && (hazard_records.size() != 0) && (hazard_records[0] == 1) &&
         (hazard_unsent != 0);
    foreach (hazard_ages[i]) ok = ok && hazard_timed[i] && !hazard_ages[i][15];
    seen = $sformatf("offered %0d slots %p expiry ages %p unsent %0d", ready, hazard_records,
                     hazard_ages, hazard_unsent);
    hazard_check(ok, {"ring frame carried 70 ms past a 20 ms lifetime expires unsent, ", seen});
    if (ready) hazard_send(0, 1'b1);
    retries_of.delete(0);
    reg_all_cfg.ring_lifetime_us[0] = '0;

    // Restart a ring while its plan's descriptor request waits, and check that the frames of the
    // burst then read from the new ring keep the time of that read
    reg_all_cfg.ring_lifetime_us[1] = 16'd20000;
    ca_agg_tsf_us = 16'd40000;
    restart_under_request(1);
    @(negedge clk);
    desc_req_hold = 1'b0;
    hazard_wait(1, ready);
    ok = ready && (hazard_records.size() == 1) && (hazard_records[0] == 0) && hazard_timed[0] &&
         (hazard_expiries[0] == 40000 + 20000);
    seen = $sformatf("ready %0d slots %p expiries %p", ready, hazard_records, hazard_expiries);
    hazard_check(ok, {"frame read across a ring restart timed from its read, expiry 60000, ", seen});
    if (ready) hazard_send(1, 1'b1);
    reg_all_cfg.ring_lifetime_us[1] = '0;

    // Write a session entry between the planner's table read and its retry read. The scoreboard
    // takes the write first and gives the new setup count with the retries, while the planner's
    // copy still names the earlier station, so the plan must be discarded and made again.
    setup_session = 9;
    setup_new = 0;
    setup_unsent = 0;
    setup_gen_errors = 0;
    setup_gen_expect = 4'd1;
    setup_gen_of[setup_session] = '0;
    old_station = hazard_station(8, 1'b1);
    new_station = hazard_station(9, 1'b1);
    table_write(TBL_STATION, 8, TBL_DATA_W'(old_station));
    table_write(TBL_STATION, 9, TBL_DATA_W'(new_station));
    sess = '0;
    sess.valid = 1'b1;
    sess.station = STA_W'(8);
    sess.win_size = 7'd16;
    table_write(TBL_TX_SESS, setup_session, TBL_DATA_W'(sess));
    txq = '0;
    txq.is_session = 1'b1;
    txq.session = SESS_W'(setup_session);
    room_of[setup_session] = '{next_sn: SN_W'(0), count: (WIN_W + 1)'(16)};
    retries_of[setup_session] = {};
    merged_of[setup_session] = 1'b1;
    counted_of[setup_session] = 0;
    ring[queue_number(txq)][0] = hazard_desc(8, KIND_QOS_DATA, 0, 600, 0);
    ring[queue_number(txq)][1] = hazard_desc(8, KIND_QOS_DATA, 0, 700, 0);
    ring_posted[queue_number(txq)] = 2;
    ring_fetch[queue_number(txq)] = 0;
    plan_req_hold = 1'b1;
    @(negedge clk);
    ca_agg_plan_req = '0;
    ca_agg_plan_req.ac = AC_BE;
    ca_agg_plan_req.txq = txq;
    ca_agg_plan_req.budget_cycles = CYC_W'(5484 * CYC_PER_US);
    ca_agg_plan_req_valid = 1'b1;
    do @(posedge clk); while (!agg_ca_plan_req_ready);
    @(negedge clk);
    ca_agg_plan_req_valid = 1'b0;
    while (u_dut.u_plan.state_q != PL_RETRY_REQ) @(posedge clk);

    // Raise the write for the planner, which it can take only once idle
    @(negedge clk);
    sess.station = STA_W'(9);
    setup_gen_of[setup_session] = 4'd1;
    reg_agg_tbl_wr_valid = 1'b1;
    reg_agg_tbl_wr.table_id = TBL_TX_SESS;
    reg_agg_tbl_wr.index = TBL_INDEX_W'(setup_session);
    reg_agg_tbl_wr.data = TBL_DATA_W'(sess);
    repeat (4) @(negedge clk);
    plan_req_hold = 1'b0;
    fork
      begin
        do @(posedge clk); while (!agg_reg_tbl_wr_ready);
        @(negedge clk);
        reg_agg_tbl_wr_valid = 1'b0;
      end
      hazard_wait(AC_BE, ready);
    join
    ok = ready && (hazard_hdr.ra == new_station.addr) && (hazard_hdr.setup_gen == 4'd1);
    seen = $sformatf("ready %0d RA %012x count %0d", ready, hazard_hdr.ra, hazard_hdr.setup_gen);
    hazard_check(ok, {"plan under a session write made again for the new entry, ", seen});
    ok   = (setup_unsent == 2) && (setup_new == 2) && (setup_gen_errors == 0);
    seen = $sformatf("%0d records, %0d unsent, %0d with another count", setup_new, setup_unsent,
                     setup_gen_errors);
    hazard_check(ok, {"discarded plan's MPDUs returned under the new count, ", seen});

    // Send the session's plan, so its staged MPDUs do not hold blocks in the cases after it
    if (ready) hazard_send(AC_BE, 1'b0);
    session_holds();
    bar_holds();
    $display("tb: planner hazard cases done at cycle %0d, %0d failed", cycle, hazard_errors);
  endtask

  // Watch the PHY start and the reports of the session whose entry write is held
  int unsigned hold_session;
  int unsigned hold_station;
  int unsigned hold_rises;
  int unsigned hold_sent;
  int unsigned hold_withdrawn;
  int unsigned hold_rts_withdrawn;
  int unsigned hold_requeues;
  int unsigned hold_requests;
  logic        hold_txstart_q;

  always @(posedge clk) begin
    hold_txstart_q <= mac_phy_txstart_valid;
    if (rst_n && reg_agg_sess_hold.valid && mac_phy_txstart_valid && !hold_txstart_q) begin
      hold_rises <= hold_rises + 1;
    end
    if (rst_n && mac_phy_txstart_valid && !hold_txstart_q) begin
      hold_requests <= hold_requests + 1;
    end
    if (rst_n && agg_tba_event_valid && tba_agg_event_ready && agg_tba_event.txq.is_session &&
        (int'(agg_tba_event.txq.session) == hold_session) && (agg_tba_event.kind == TBA_EV_SENT)) begin
      hold_sent <= hold_sent + 1;
    end
    if (rst_n && agg_ca_txend_valid && agg_ca_txend.withdrawn && !agg_ca_txend.ctrl) begin
      hold_withdrawn <= hold_withdrawn + 1;
    end
    if (rst_n && u_dut.frm_pln_requeue_valid) begin
      hold_requeues <= hold_requeues + 1;
    end
    if (rst_n && agg_ca_txend_valid && agg_ca_txend.withdrawn && agg_ca_txend.ctrl &&
        (agg_ca_txend.ctrl_kind == CTRL_RTS)) begin
      hold_rts_withdrawn <= hold_rts_withdrawn + 1;
    end
  end

  // Post two MSDUs on a session and wait until its plan is offered
  task automatic hold_plan(input ac_e ac, output bit ready);
    queue_t txq;
    txq = '0;
    txq.is_session = 1'b1;
    txq.session = SESS_W'(hold_session);
    ring[queue_number(txq)][ring_posted[queue_number(txq)]] =
        hazard_desc(hold_station, KIND_QOS_DATA, 0, 500, 0);
    ring[queue_number(txq)][ring_posted[queue_number(txq)]+1] =
        hazard_desc(hold_station, KIND_QOS_DATA, 0, 900, 0);
    ring_posted[queue_number(txq)] += 2;
    @(negedge clk);
    ca_agg_plan_req = '0;
    ca_agg_plan_req.ac = ac;
    ca_agg_plan_req.txq = txq;
    ca_agg_plan_req.budget_cycles = CYC_W'(5484 * CYC_PER_US);
    ca_agg_plan_req_valid = 1'b1;
    do @(posedge clk); while (!agg_ca_plan_req_ready);
    @(negedge clk);
    ca_agg_plan_req_valid = 1'b0;
    hazard_wait(ac, ready);
  endtask

  // Raise the hold of the session, as the register port does in the cycle after it takes the
  // write command, and drop it after the given cycles
  task automatic hold_pulse(input int unsigned cycles);
    reg_agg_sess_hold.valid = 1'b1;
    reg_agg_sess_hold.all = 1'b0;
    reg_agg_sess_hold.session = SESS_W'(hold_session);
    repeat (cycles) @(negedge clk);
    reg_agg_sess_hold = '0;
  endtask

  // Set up the session whose entry write is held, for the given station
  task automatic hold_setup(input int unsigned session, input int unsigned station);
    tx_sess_entry_t sess;
    hold_session = session;
    hold_station = station;
    sess = '0;
    sess.valid = 1'b1;
    sess.station = STA_W'(station);
    sess.win_size = 7'd16;
    table_write(TBL_TX_SESS, hold_session, TBL_DATA_W'(sess));
    room_of[hold_session] = '{next_sn: SN_W'(0), count: (WIN_W + 1)'(16)};
    retries_of[hold_session] = {};
    merged_of[hold_session] = 1'b1;
    counted_of[hold_session] = 0;
    ring_posted[AC_NUM+hold_session] = 0;
    ring_fetch[AC_NUM+hold_session] = 0;
  endtask

  // Hold a session entry write against a waiting plan, and against a start that channel access
  // gives in the cycle of the register port's take, opening a TXOP or SIFS after a block ack.
  // No request may rise for the earlier plan, the start is given back without a report, and the
  // plan is discarded and made again.
  task automatic session_holds();
    bit ready;
    bit ok;
    string seen;
    int unsigned withdrawn_before;
    int unsigned requests_before;
    int unsigned requeues_before;
    hold_setup(10, 9);

    // Hold against a plan waiting to be offered
    hold_plan(AC_VI, ready);
    @(negedge clk);
    hold_rises = 0;
    hold_sent = 0;
    requests_before = hold_requests;
    fork
      hold_pulse(6);
      begin
        @(negedge clk);
        ok = ready && !agg_ca_plan_valid[AC_VI] && u_dut.u_store.stale_q[AC_VI];
      end
    join
    seen = $sformatf("ready %0d offered %0d stale %0d", ready, agg_ca_plan_valid[AC_VI],
                     u_dut.u_store.stale_q[AC_VI]);
    hazard_check(ok, {"waiting plan of a held session neither offered nor kept, ", seen});
    hazard_wait(AC_VI, ready);
    ok = ready && (hold_rises == 0) && (hold_requests == requests_before) && (hold_sent == 0);
    seen = $sformatf("ready %0d requests %0d sent %0d", ready, hold_requests - requests_before,
                     hold_sent);
    hazard_check(ok, {"held session's plan made again before any request, ", seen});
    if (ready) hazard_send(AC_VI, 1'b0);

    // Start the plan in the cycle of the take, as a TXOP start and as a SIFS start
    for (int unsigned sifs = 0; sifs < 2; sifs++) begin
      hold_plan(AC_VI, ready);
      @(negedge clk);
      hold_rises = 0;
      hold_sent = 0;
      withdrawn_before = hold_withdrawn;
      requests_before = hold_requests;
      ca_agg_start_valid = 1'b1;
      ca_agg_start.ac = AC_VI;
      ca_agg_start.sifs_start = sifs[0];
      @(negedge clk);
      ca_agg_start_valid = 1'b0;
      ca_agg_start.sifs_start = 1'b0;
      hold_pulse(6);
      repeat (4) @(negedge clk);
      ok = ready && (hold_rises == 0) && (hold_requests == requests_before) &&
           (hold_withdrawn == withdrawn_before + 1) && (hold_sent == 0);
      seen = $sformatf("sifs %0d requests %0d withdrawn %0d sent %0d", sifs,
                       hold_requests - requests_before, hold_withdrawn - withdrawn_before,
                       hold_sent);
      hazard_check(ok, {"start taken with the write given back unreported, ", seen});
      hazard_wait(AC_VI, ready);
      hazard_check(ready, "held session's started plan made again");
      if (ready) hazard_send(AC_VI, 1'b0);
    end

    // Hand over the RTS of the session's plan with the take in its cycle, and with a one-cycle
    // hold that ends before its request would rise
    for (int unsigned early = 0; early < 2; early++) begin
      @(negedge clk);
      withdrawn_before = hold_rts_withdrawn;
      requests_before = hold_requests;
      requeues_before = hold_requeues;
      ca_agg_ctrl = '0;
      ca_agg_ctrl.kind = CTRL_RTS;
      ca_agg_ctrl.station = STA_W'(9);
      ca_agg_ctrl.txvector.rate.format = FMT_NON_HT;
      ca_agg_ctrl.txvector.psdu_length = PSDU_LEN_W'(20);
      ca_agg_ctrl.txq.is_session = 1'b1;
      ca_agg_ctrl.txq.session = SESS_W'(hold_session);
      ca_agg_ctrl_valid = 1'b1;
      if (early) begin
        reg_agg_sess_hold.valid = 1'b1;
        reg_agg_sess_hold.session = SESS_W'(hold_session);
      end
      do @(posedge clk); while (!agg_ca_ctrl_ready);
      @(negedge clk);
      ca_agg_ctrl_valid = 1'b0;
      reg_agg_sess_hold = '0;
      if (!early) hold_pulse(6);
      repeat (8) @(negedge clk);
      ok = (hold_requests == requests_before) && (hold_rts_withdrawn == withdrawn_before + 1) &&
           !mac_phy_txstart_valid && (hold_requeues == requeues_before);
      seen = $sformatf("early %0d requests %0d withdrawn %0d requeues %0d", early,
                       hold_requests - requests_before, hold_rts_withdrawn - withdrawn_before,
                       hold_requeues - requeues_before);
      hazard_check(ok, {"RTS of a held session's plan withdrawn before its request, ", seen});
    end
    ca_agg_ctrl = '0;

    // Start a non-HT plan of a session with the take in its cycle, so the hold meets the MPDU
    // check before the request. The plan is given back once, with one requeue and no request.
    hold_setup(11, 6);
    hold_plan(AC_VI, ready);
    @(negedge clk);
    hold_rises = 0;
    hold_sent = 0;
    withdrawn_before = hold_withdrawn;
    requests_before = hold_requests;
    requeues_before = hold_requeues;
    ca_agg_start_valid = 1'b1;
    ca_agg_start.ac = AC_VI;
    @(negedge clk);
    ca_agg_start_valid = 1'b0;
    hold_pulse(6);
    repeat (8) @(negedge clk);
    ok = ready && (hold_rises == 0) && (hold_requests == requests_before) &&
         (hold_withdrawn == withdrawn_before + 1) && (hold_requeues == requeues_before + 1) &&
         (hold_sent == 0);
    seen = $sformatf("ready %0d requests %0d withdrawn %0d requeues %0d sent %0d", ready,
                     hold_requests - requests_before, hold_withdrawn - withdrawn_before,
                     hold_requeues - requeues_before, hold_sent);
    hazard_check(ok, {"non-HT start held at its MPDU check given back once, ", seen});
    hazard_wait(AC_VI, ready);
    hazard_check(ready, "held session's non-HT plan made again");
    if (ready) hazard_send(AC_VI, 1'b0);
  endtask

  // Watch the BlockAckReqs the framer ends
  int unsigned bar_ends_sent;
  int unsigned bar_ends_withdrawn;

  always @(posedge clk) begin
    if (rst_n && agg_ca_txend_valid && agg_ca_txend.ctrl &&
        (agg_ca_txend.ctrl_kind == CTRL_BAR)) begin
      if (agg_ca_txend.withdrawn) begin
        bar_ends_withdrawn <= bar_ends_withdrawn + 1;
      end else begin
        bar_ends_sent <= bar_ends_sent + 1;
      end
    end
  end

  // Hand over a BlockAckReq of the held session and wait for the framer to take it. With early
  // set the hold is up while the station lookup runs and ends at the hand-over.
  task automatic bar_handover(input bit early);
    ca_agg_ctrl = '0;
    ca_agg_ctrl.kind = CTRL_BAR;
    ca_agg_ctrl.station = STA_W'(hold_station);
    ca_agg_ctrl.txvector.rate.format = FMT_NON_HT;
    ca_agg_ctrl.txvector.psdu_length = PSDU_LEN_W'(BAR_LEN);
    ca_agg_ctrl.tid = TID_W'(6);
    ca_agg_ctrl.ssn = SN_W'(4);
    ca_agg_ctrl.txq.is_session = 1'b1;
    ca_agg_ctrl.txq.session = SESS_W'(hold_session);
    ca_agg_ctrl_valid = 1'b1;
    if (early) begin
      reg_agg_sess_hold.valid = 1'b1;
      reg_agg_sess_hold.session = SESS_W'(hold_session);
    end
    do @(posedge clk); while (!agg_ca_ctrl_ready);
    @(negedge clk);
    ca_agg_ctrl_valid = 1'b0;
    reg_agg_sess_hold = '0;
  endtask

  // A BlockAckReq carries its session, so a write of the session entry taken before its request
  // rises withdraws it with no request, as for an RTS. A request shown before the hold goes on.
  task automatic bar_holds();
    bit ok;
    string seen;
    int unsigned requests_before;
    int unsigned sent_before;
    int unsigned withdrawn_before;
    int unsigned waited;
    hold_setup(12, 9);

    // Hold during the lookup, and from the cycle after the hand-over
    for (int unsigned early = 0; early < 2; early++) begin
      @(negedge clk);
      requests_before = hold_requests;
      sent_before = bar_ends_sent;
      withdrawn_before = bar_ends_withdrawn;
      bar_handover(early[0]);
      if (!early) hold_pulse(6);
      repeat (8) @(negedge clk);
      ok = (hold_requests == requests_before) && (bar_ends_withdrawn == withdrawn_before + 1) &&
           (bar_ends_sent == sent_before) && !mac_phy_txstart_valid;
      seen = $sformatf("early %0d requests %0d withdrawn %0d sent %0d", early,
                       hold_requests - requests_before, bar_ends_withdrawn - withdrawn_before,
                       bar_ends_sent - sent_before);
      hazard_check(ok, {"BlockAckReq of a held session withdrawn before its request, ", seen});
    end

    // Raise the hold once the request is shown
    @(negedge clk);
    requests_before = hold_requests;
    sent_before = bar_ends_sent;
    withdrawn_before = bar_ends_withdrawn;
    bar_handover(1'b0);
    do @(posedge clk); while (!mac_phy_txstart_valid);
    @(negedge clk);
    hold_pulse(6);
    waited = 0;
    while ((bar_ends_sent == sent_before) && (bar_ends_withdrawn == withdrawn_before) &&
           (waited < 4000)) begin
      @(negedge clk);
      waited++;
    end
    ok = (hold_requests == requests_before + 1) && (bar_ends_sent == sent_before + 1) &&
         (bar_ends_withdrawn == withdrawn_before);
    seen = $sformatf("requests %0d sent %0d withdrawn %0d", hold_requests - requests_before,
                     bar_ends_sent - sent_before, bar_ends_withdrawn - withdrawn_before);
    hazard_check(ok, {"BlockAckReq shown before the hold goes on air, ", seen});
    ca_agg_ctrl = '0;
  endtask

  // Watch the records and drop reports of the queue under the long-chain cases
  int unsigned chain_queue = '1;
  int unsigned chain_indices[$];
  int unsigned chain_counts [$];
  logic [31:0] chain_cookies[$];
  int unsigned chain_status [$];

  always @(posedge clk) begin
    if (rst_n && agg_tba_new_valid && (queue_number(agg_tba_new.txq) == chain_queue)) begin
      chain_indices.push_back(int'(agg_tba_new.rec.desc_index));
      chain_counts.push_back(int'(agg_tba_new.rec.msdus));
      chain_cookies.push_back(agg_tba_new.rec.cookie);
    end
    if (rst_n && agg_tba_event_valid && tba_agg_event_ready &&
        (agg_tba_event.kind == TBA_EV_ERROR) &&
        (queue_number(agg_tba_event.txq) == chain_queue)) begin
      chain_status.push_back(int'(agg_tba_event.status));
    end
  end

  // One descriptor of a chain, cookie taken from its index
  function automatic tx_desc_t chain_desc(input int unsigned index, input bit first,
                                          input bit last);
    tx_desc_t d;
    d = hazard_desc(5, KIND_QOS_DATA, 0, 100 + index, 0);
    d.first = first;
    d.last = last;
    d.cookie = 32'hC4A1_0000 | 32'(index);
    return d;
  endfunction

  // Post normal MSDUs around chains of 9 and 17 descriptors on one queue, plan it until every
  // slot has a record, and compare the records and drops with the MSDU descriptor limit. The
  // first eight descriptors of a chain are dropped as too long, and the rest are dropped as
  // orphans in pieces of at most eight with a fetch error.
  task automatic chain_run(input queue_t txq, input ac_e ac, input string label);
    int unsigned lengths[$];
    int unsigned want_indices[$];
    int unsigned want_counts[$];
    logic [31:0] want_cookies[$];
    int unsigned want_status[$];
    int unsigned index;
    int unsigned plans;
    bit ready;
    bit ok;
    string seen;
    lengths = {1, 1, 9, 1, 1, 17, 1, 1};
    index = 0;
    foreach (lengths[m]) begin
      for (int unsigned k = 0; k < lengths[m]; k++) begin
        ring[queue_number(txq)][index+k] =
            chain_desc(index + k, k == 0, k == lengths[m] - 1);
        if (k % MPDU_DESC_MAX == 0) begin
          want_indices.push_back(index + k);
          want_counts.push_back(((lengths[m] - k) > MPDU_DESC_MAX) ? MPDU_DESC_MAX :
                                lengths[m] - k);
          want_cookies.push_back((k == 0) ? (32'hC4A1_0000 | 32'(index)) : '0);
          if (lengths[m] > MPDU_DESC_MAX) begin
            want_status.push_back(int'((k == 0) ? TXS_TOO_LONG : TXS_FETCH_ERROR));
          end
        end
      end
      index += lengths[m];
    end

    // Plan the queue until the last slot has its record
    @(negedge clk);
    chain_queue = queue_number(txq);
    chain_indices.delete();
    chain_counts.delete();
    chain_cookies.delete();
    chain_status.delete();
    ring_fetch[queue_number(txq)] = 0;
    ring_posted[queue_number(txq)] = index;
    if (!txq.is_session) begin
      tx_desc_t none[$];
      ring_restart(int'(txq.session[1:0]), none);
      ring_posted[queue_number(txq)] = index;
    end
    plans = 0;
    while (plans < 24 && !(chain_indices.size() != 0 && chain_indices[$] == index - 1)) begin
      @(negedge clk);
      ca_agg_plan_req = '0;
      ca_agg_plan_req.ac = ac;
      ca_agg_plan_req.txq = txq;
      ca_agg_plan_req.budget_cycles = CYC_W'(5484 * CYC_PER_US);
      ca_agg_plan_req_valid = 1'b1;
      do @(posedge clk); while (!agg_ca_plan_req_ready);
      @(negedge clk);
      ca_agg_plan_req_valid = 1'b0;
      hazard_wait(int'(ac), ready);
      if (ready) hazard_send(int'(ac), !txq.is_session);
      while (u_dut.u_plan.state_q != PL_IDLE || !tba_agg_event_idle) @(posedge clk);
      repeat (20) @(posedge clk);
      plans++;
      $display("tb: %s plan %0d, %0d records", label, plans, chain_indices.size());
    end

    ok = (chain_indices == want_indices) && (chain_counts == want_counts) &&
         (chain_cookies == want_cookies) && (chain_status == want_status);
    seen = $sformatf("%0d plans, slots %p counts %p drops %p", plans, chain_indices,
                     chain_counts, chain_status);
    hazard_check(ok, {label, " chains of 9 and 17 dropped in pieces of eight, ", seen});
    chain_queue = '1;
  endtask

  // Long chains on a session ring and on a category ring
  task automatic long_chains();
    tx_sess_entry_t sess;
    queue_t txq;
    tba_room_t saved_room;
    $fdisplay(fout, "DIRECTED");
    sess = '0;
    sess.valid = 1'b1;
    sess.station = STA_W'(5);
    sess.tid = 4'd5;
    sess.win_size = 7'd64;
    table_write(TBL_STATION, 5, TBL_DATA_W'(hazard_station(5, 1'b1)));
    table_write(TBL_TX_SESS, 240, TBL_DATA_W'(sess));
    txq = '0;
    txq.is_session = 1'b1;
    txq.session = SESS_W'(240);
    room_of[240] = '{next_sn: SN_W'(4090), count: (WIN_W + 1)'(64)};
    retries_of[240] = {};
    counted_of[240] = 0;
    chain_run(txq, AC_VI, "session");

    // Give the ring a window of four places
    txq = '0;
    txq.session = SESS_W'(1);
    saved_room = room_of[0];
    room_of[0] = '{next_sn: SN_W'(300), count: (WIN_W + 1)'(RING_WIN)};
    chain_run(txq, AC_BE, "ring");
    room_of[0] = saved_room;
    $display("tb: long-chain cases done at cycle %0d, %0d failed", cycle, hazard_errors);
  endtask

  // Plan one MPDU of a session for a station at a VHT or a non-HT rate, and compare the response
  // it solicits with the rule: a block ack for a VHT PPDU of a session and an ACK otherwise, each
  // timed at 24 Mb/s, the highest basic rate. After the PPDU the category must wait for the merge
  // of the answer, and a merge of the session that answers nothing must not end the wait.
  task automatic response_case(input int unsigned session, input int unsigned station,
                               input bit vht);
    localparam int unsigned ACK_DURATION_US = 44;
    localparam int unsigned BLOCK_ACK_DURATION_US = 48;
    tx_sess_entry_t sess;
    queue_t txq;
    plan_info_t info;
    bit ready;
    bit ok;
    bit waited;
    string label;
    string seen;
    label = vht ? "VHT" : "non-HT";

    // Set up the station, its session and one MSDU
    table_write(TBL_STATION, station, TBL_DATA_W'(hazard_station(station, vht)));
    sess = '0;
    sess.valid = 1'b1;
    sess.station = STA_W'(station);
    sess.win_size = 7'd16;
    table_write(TBL_TX_SESS, session, TBL_DATA_W'(sess));
    room_of[session] = '{next_sn: SN_W'(0), count: (WIN_W + 1)'(16)};
    retries_of[session] = {};
    merged_of[session] = 1'b1;
    counted_of[session] = 0;
    txq = '0;
    txq.is_session = 1'b1;
    txq.session = SESS_W'(session);
    ring[queue_number(txq)][0] = hazard_desc(station, KIND_QOS_DATA, 0, 600, 0);
    ring_posted[queue_number(txq)] = 1;
    ring_fetch[queue_number(txq)] = 0;

    // Ask for the plan and read its summary
    @(negedge clk);
    ca_agg_plan_req = '0;
    ca_agg_plan_req.ac = AC_VI;
    ca_agg_plan_req.txq = txq;
    ca_agg_plan_req.budget_cycles = CYC_W'(5484 * CYC_PER_US);
    ca_agg_plan_req_valid = 1'b1;
    do @(posedge clk); while (!agg_ca_plan_req_ready);
    @(negedge clk);
    ca_agg_plan_req_valid = 1'b0;
    hazard_wait(int'(AC_VI), ready);
    info = agg_ca_plan_info[AC_VI];
    ok = ready && (info.needs_ack == !vht) && (info.needs_ba == vht) && (info.mpdus == 7'd1) &&
         (info.txvector.rate.format == (vht ? FMT_VHT : FMT_NON_HT)) &&
         (32'(info.duration_us) == (vht ? BLOCK_ACK_DURATION_US : ACK_DURATION_US));
    seen = $sformatf("ready %0d needs_ack %0d needs_ba %0d MPDUs %0d Duration %0d us", ready,
                     info.needs_ack, info.needs_ba, info.mpdus, info.duration_us);
    hazard_check(ok, {label, " session plan solicits ", vht ? "a block ack, " : "an ACK, ", seen});
    if (!ready) return;

    // Send the PPDU, then hold back its answer
    hazard_send(int'(AC_VI), 1'b0);
    waited = 1'b1;
    for (int unsigned n = 0; n < AWAIT_CYCLES; n++) begin
      @(negedge clk);
      waited = waited && agg_ca_plan_hold[AC_VI] && u_dut.u_store.await_q &&
               (u_dut.u_store.await_txq_q == txq);
      tba_agg_merge_valid = (n == AWAIT_CYCLES / 2);
      tba_agg_merge_failed = 1'b0;
      tba_agg_merge_answer = 1'b0;
      tba_agg_merge = txq;
    end

    // Merge the answer
    @(negedge clk);
    tba_agg_merge_valid  = 1'b1;
    tba_agg_merge_answer = 1'b1;
    @(negedge clk);
    tba_agg_merge_valid  = 1'b0;
    tba_agg_merge_answer = 1'b0;
    @(negedge clk);
    ok = waited && !u_dut.u_store.await_q;
    seen = $sformatf("waited %0d, waiting after the answer %0d", waited, u_dut.u_store.await_q);
    hazard_check(ok, {label, " session PPDU waits for the merge of its answer, ", seen});
  endtask

  // Responses solicited by a non-HT and a VHT session plan
  task automatic session_responses();
    $fdisplay(fout, "DIRECTED");
    response_case(20, 20, 1'b0);
    response_case(21, 21, 1'b1);
    $display("tb: response cases done at cycle %0d, %0d failed", cycle, hazard_errors);
  endtask

  // Read the command file and run each case
  initial begin
    string outdir;
    string line;
    string cmd;
    int fin;
    int n;
    int unsigned cases_done;
    longint unsigned a[20];
    longint unsigned case_start;
    sta_entry_t sta;
    tx_sess_entry_t sess;
    tba_retry_t retry;
    tx_desc_t desc;
    ac_e plan_ac;
    ac_e prev_ac;
    plan_req_t prev_req;
    int unsigned case_session;
    queue_t txq;
    bit empty_seen;
    int unsigned ends_before;
    int unsigned reset_after;
    bit did_reset;
    int unsigned rebuild_mode;
    int unsigned wake_count;
    bit await_check;
    bit sifs_start;
    bit rekey_due;
    int unsigned rekey_mode;
    int unsigned rekey_slot;
    logic rekey_gcmp;
    logic [PN_W-1:0] rekey_pn;
    logic [255:0] rekey_key;

    if (!$value$plusargs("out=%s", outdir)) begin
      outdir = ".";
    end
    fin  = $fopen({outdir, "/cmds.txt"}, "r");
    fout = $fopen({outdir, "/capture.txt"}, "w");
    if (fin == 0 || fout == 0) begin
      $display("FAIL tb_tx_agg: cannot open files in %s", outdir);
      $fatal(1);
    end

    cycle = 0;
    reset_after = 0;
    data_reqs_seen = 0;
    slow_base = 0;
    error_addr = '0;
    slow_after = '1;
    txends = 0;
    blocks_used = 0;
    pool_blocks = STG_BLOCKS;
    cases_done = 0;
    reg_all_cfg = '0;
    reg_all_cfg.own_addr = 48'h01_00_00_00_00_02;
    reg_all_cfg.bssid = 48'h01_00_00_00_00_02;
    reg_all_cfg.basic_rates = 8'h15;
    reg_all_cfg.tx_enable = 1'b1;
    reg_agg_tbl_wr_valid = 1'b0;
    reg_agg_tbl_wr = '0;
    reg_agg_tbl_rd_valid = 1'b0;
    reg_agg_tbl_rd_index = '0;
    small_reg_agg_tbl_wr_valid = 1'b0;
    small_reg_agg_tbl_wr = '0;
    small_reg_agg_tbl_rd_valid = 1'b0;
    small_reg_agg_tbl_rd_index = '0;
    tbl_rd_answers = 0;
    ca_agg_plan_req_valid = 1'b0;
    ca_agg_plan_req = '0;
    ca_agg_start_valid = 1'b0;
    ca_agg_start = '0;
    ca_agg_ctrl_valid = 1'b0;
    ca_agg_ctrl = '0;
    rsp_agg_ctrl_valid = 1'b0;
    rsp_agg_ctrl = '0;
    room = '0;
    tba_agg_merge_valid = 1'b0;
    tba_agg_merge_failed = 1'b0;
    tba_agg_merge_answer = 1'b0;
    tba_agg_merge = '0;
    ca_agg_tsf_us = '0;
    rebuild_mode = 0;
    await_check = 1'b0;
    sifs_start = 1'b0;
    rekey_due = 1'b0;
    desc_error_on = 1'b0;
    desc_error_index = 0;
    desc_req_hold = 1'b0;
    plan_req_hold = 1'b0;
    hazard_ring = AC_NUM;
    hazard_drop_room = 1'b0;
    hazard_errors = 0;
    hazard_unsent = 0;
    cry_reg_tbl_wr_valid = 1'b0;
    cry_reg_tbl_wr = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("tb: reset released, reading %s/cmds.txt", outdir);

    while ($fgets(
        line, fin
    )) begin
      n = $sscanf(line, "%s", cmd);
      if (n != 1) begin
        continue;
      end
      if (cmd == "MEM") begin
        string hex;
        n = $sscanf(line, "MEM %d %s", a[0], hex);
        for (int i = 0; i < hex.len() / 2; i++) begin
          host_mem[a[0]+i] = byte'(hex.substr(2 * i, 2 * i + 1).atohex());
        end
      end else if (cmd == "DESC") begin
        n = $sscanf(
            line,
            "DESC %d %d %d %d %d %d %d %d %d %d %h %h %d %d",
            a[0],
            a[1],
            a[2],
            a[3],
            a[4],
            a[5],
            a[6],
            a[7],
            a[8],
            a[9],
            a[10],
            a[11],
            a[12],
            a[13]
        );
        desc = '0;
        desc.first = a[2][0];
        desc.last = a[3][0];
        desc.kind = frame_kind_e'(a[4]);
        desc.ht_control = a[5][0];
        desc.tid = TID_W'(a[6]);
        desc.station = STA_W'(a[7]);
        desc.buf_len = 16'(a[8]);
        desc.buf_addr = AXI_ADDR_W'(a[9]);
        desc.da = a[10][47:0];
        desc.sa = a[11][47:0];
        desc.group = a[12][0];
        desc.no_ack = a[13][0];
        ring[a[0]][a[1]] = desc;
      end else if (cmd == "CASE") begin
        n = $sscanf(
            line,
            "CASE %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
            a[0],
            a[1],
            a[2],
            a[3],
            a[4],
            a[5],
            a[6],
            a[7],
            a[8],
            a[9],
            a[10],
            a[11],
            a[12],
            a[13],
            a[14],
            a[15],
            a[16],
            a[17],
            a[18]
        );
        case_session = 32'(a[0]);
        prev_req = ca_agg_plan_req;
        prev_ac = plan_ac;
        error_addr = '0;
        slow_after = '1;
        desc_error_on = 1'b0;
        pool_blocks = STG_BLOCKS;
        reg_all_cfg.max_mpdus = 7'(a[6]);
        reg_all_cfg.rts_threshold = 16'(a[7]);
        room_of[a[0]] = '{next_sn: SN_W'(a[4]), count: (WIN_W + 1)'(a[5])};
        retries_of[a[0]] = {};
        ring_new.delete();
        ring_offered = {};
        txq = '0;
        txq.is_session = (a[1] == 0);
        txq.session = (a[1] == 0) ? SESS_W'(a[0]) : SESS_W'(a[2]);
        plan_ac = (a[1] == 0) ? ac_e'(a[17]) : ac_e'(a[2]);
        ring_posted[queue_number(txq)] = 32'(a[15]) + 32'(a[16]);
        ring_posted[queue_number(txq)] = 32'(a[15]);
        ring_fetch[queue_number(txq)] = 32'(a[16]);
        sta = '0;
        sta.valid = 1'b1;
        sta.addr = 48'h42_00_00_00_00_02;
        sta.max_mpdu = max_mpdu_e'(a[8]);
        sta.max_ampdu_exp = 3'(a[9]);
        sta.amsdu_ok = a[10][0];
        sta.rate.format = phy_format_e'(a[11]);
        sta.rate.mcs = 4'(a[12]);
        sta.rate.nss_m1 = 3'(a[13]);
        sta.rate.bw = BW_80;
        sta.rate.sgi = a[14][0];
        sta.qos = 1'b1;
        table_write(TBL_STATION, 32'(a[18]), TBL_DATA_W'(sta));
        if (a[1] == 0) begin
          sess = '0;
          sess.valid = 1'b1;
          sess.station = STA_W'(STATION);
          sess.tid = 4'd5;
          sess.win_size = 7'd64;
          table_write(TBL_TX_SESS, a[0], TBL_DATA_W'(sess));
        end
        ca_agg_plan_req.ac = plan_ac;
        ca_agg_plan_req.txq = txq;
        ca_agg_plan_req.budget_cycles = CYC_W'(a[3]);
        ca_agg_plan_req.continuation = 1'b0;
      end else if (cmd == "TBLWR" || cmd == "TBLBOTH" || cmd == "SMALLWR") begin
        logic [TBL_DATA_W-1:0] value;
        n = $sscanf(line, "%s %d %h", cmd, a[0], value);
        if (cmd == "SMALLWR") begin
          small_table_write(32'(a[0]), value);
        end else if (cmd == "TBLWR") begin
          table_write(TBL_STATION, 32'(a[0]), value);
        end else begin
          table_write_read(32'(a[0]), value);
        end
      end else if (cmd == "TBLRD") begin
        string label;
        int unsigned indices[$];
        int pos;
        n = $sscanf(line, "TBLRD %s", label);
        indices.delete();
        pos = 6 + label.len();
        while (pos < line.len()) begin
          while (pos < line.len() && (line[pos] == " " || line[pos] == "\n")) pos++;
          if (pos >= line.len()) break;
          n = $sscanf(line.substr(pos, line.len() - 1), "%d", a[0]);
          indices.push_back(32'(a[0]));
          while (pos < line.len() && line[pos] != " " && line[pos] != "\n") pos++;
        end
        $display("tb: station reads %s", label);
        if (label == "small") begin
          small_table_reads(indices);
        end else begin
          table_reads(indices);
        end
      end else if (cmd == "RESET") begin
        n = $sscanf(line, "RESET %d", a[0]);
        reset_after = 32'(a[0]);
      end else if (cmd == "FAULT") begin
        n = $sscanf(line, "FAULT %d %d", a[0], a[1]);
        error_addr = a[0];
        slow_after = 32'(a[1]);
      end else if (cmd == "REKEY") begin
        n = $sscanf(line, "REKEY %d %d %d %d %h", a[0], a[1], a[2], a[3], rekey_key);
        rekey_due = 1'b1;
        rekey_mode = 32'(a[0]);
        rekey_slot = 32'(a[1]);
        rekey_gcmp = a[2][0];
        rekey_pn = PN_W'(a[3]);
      end else if (cmd == "POOL") begin
        n = $sscanf(line, "POOL %d", a[0]);
        pool_blocks = 32'(a[0]);
        $display("tb: staging pool cut to %0d blocks", pool_blocks);
      end else if (cmd == "DERR") begin
        n = $sscanf(line, "DERR %d", a[0]);
        desc_error_on = 1'b1;
        desc_error_index = 32'(a[0]);
      end else if (cmd == "REBUILD") begin
        n = $sscanf(line, "REBUILD %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4]);
        rebuild_mode = 32'(a[0]);
        retry = '0;
        retry.sn = SN_W'(a[1]);
        retry.air_sn = SN_W'(a[1]);
        retry.rec.desc_index = 16'(a[2]);
        retry.rec.msdus = 6'(a[3]);
        retry.rec.mpdu_len = MPDU_LEN_W'(a[4]);
        retry.rec.on_air = 1'b1;
        retry.rec.no_expiry = 1'b1;
        rebuild_retries = {retry};
      end else if (cmd == "SIFS") begin
        sifs_start = 1'b1;
      end else if (cmd == "READS") begin
        n = $sscanf(line, "READS %d", a[0]);
        reads_max = 32'(a[0]);
      end else if (cmd == "AWAIT") begin
        await_check = 1'b1;
      end else if (cmd == "WAKE") begin
        n = $sscanf(line, "WAKE %d", a[0]);
        rebuild_mode = 3;
        wake_count = 32'(a[0]);
      end else if (cmd == "RETRY") begin
        n = $sscanf(line, "RETRY %d %d %d %d %d %d %d %d %d %d", a[0], a[1], a[2], a[3], a[4],
                    a[5], a[6], a[7], a[8], a[9]);
        retry = '0;
        retry.sn = SN_W'(a[0]);
        retry.air_sn = SN_W'(a[0]);
        retry.rec.desc_index = 16'(a[1]);
        retry.rec.msdus = 6'(a[2]);
        retry.rec.mpdu_len = MPDU_LEN_W'(a[3]);
        retry.rec.on_air = 1'b1;
        retry.rec.no_expiry = 1'b1;
        // A retry may carry the PN of its first build and its security octets
        if (n == 10) begin
          retry.rec.on_air = a[4][0];
          retry.rec.key.pn_valid = a[5][0];
          retry.rec.key.key_slot = KEY_SLOT_W'(a[6]);
          retry.rec.key.key_gen = KEY_GEN_W'(a[7]);
          retry.rec.key.pn = PN_W'(a[8]);
          retry.rec.sec_words = 2'(a[9]);
        end
        retries_of[case_session].push_back(retry);
      end else if (cmd == "KEY") begin
        logic [255:0] key;
        n = $sscanf(line, "KEY %d %d %d %h %d", a[0], a[1], a[2], key, a[3]);
        // Write the slot with valid clear when the line says so
        if (n < 5) begin
          a[3] = 1;
        end
        $display("tb: key slot %0d written, cipher %0d, PN %0d, valid %0d", a[0], a[1], a[2],
                 a[3]);
        key_write(32'(a[0]), a[1][0], PN_W'(a[2]), key, a[3][0]);
      end else if (cmd == "RUN2") begin
        case_start = cycle;
        slow_base  = data_reqs_seen;
        plan_pair(prev_req, ca_agg_plan_req);
        send_plan(prev_ac, cases_done);
        answer_ring(prev_req.txq);
        cases_done++;
        send_plan(plan_ac, cases_done);
        answer_ring(ca_agg_plan_req.txq);
        cases_done++;
        while (blocks_used != 0 || u_dut.bld_str_busy) @(posedge clk);
        $display("tb: cases %0d and %0d planned together, done at cycle %0d", cases_done - 1,
                 cases_done, cycle);
      end else if (cmd == "RUN") begin
        case_start = cycle;
        slow_base = data_reqs_seen;
        build_busy_cycles = 0;
        build_words = 0;
        ends_before = txends;
        empty_seen = 1'b0;
        $fdisplay(fout, "CASE %0d", cases_done);
        @(negedge clk);
        ca_agg_plan_req_valid = 1'b1;
        do @(posedge clk); while (!agg_ca_plan_req_ready);
        @(negedge clk);
        ca_agg_plan_req_valid = 1'b0;
        // Merge while the plan is written, before channel access has seen it ready
        if (rebuild_mode == 2) begin
          do @(posedge clk); while (!u_dut.pln_str_hdr_valid);
          merge_now(case_session);
        end
        // Open the full window once the planner has read the room
        if (rebuild_mode == 3) begin
          do @(posedge clk); while (!u_dut.pln_str_busy);
          @(negedge clk);
          room_of[case_session].count = (WIN_W + 1)'(wake_count);
          tba_agg_merge_valid = 1'b1;
          tba_agg_merge = '{is_session: 1'b1, session: SESS_W'(case_session)};
          @(negedge clk);
          tba_agg_merge_valid = 1'b0;
        end
        // Wait for the plan and its first MPDU, then start it
        while (!agg_ca_plan_valid[plan_ac] && !empty_seen) begin
          @(posedge clk);
          if (agg_ca_plan_empty_valid) begin
            empty_seen = 1'b1;
          end
          if (cycle - case_start > CASE_CYCLES) begin
            $display("FAIL tb_tx_agg: case %0d never ready", cases_done);
            $fatal(1);
          end
        end
        // Merge once the plan is ready, then wait for the plan rebuilt
        if (rebuild_mode == 1 && !empty_seen) begin
          merge_now(case_session);
          while (agg_ca_plan_valid[plan_ac]) @(posedge clk);
          while (!agg_ca_plan_valid[plan_ac]) begin
            if (!agg_ca_plan_hold[plan_ac]) begin
              $display("FAIL tb_tx_agg: case %0d withdrawn without a hold", cases_done);
              $fatal(1);
            end
            @(posedge clk);
            if (cycle - case_start > CASE_CYCLES) begin
              $display("FAIL tb_tx_agg: case %0d never rebuilt", cases_done);
              $fatal(1);
            end
          end
        end
        rebuild_mode = 0;
        // Replace the plan's key while it waits, or once its PPDU is on air with every MPDU
        // staged before the write
        if (rekey_due && rekey_mode == 0) begin
          $display("tb: key slot %0d written before the start", rekey_slot);
          $fdisplay(fout, "REKEY");

          // Keep a ring's retries failed for the plan built again, as the scoreboard does
          if (!txq.is_session) begin
            retries_of[0] = ring_offered;
          end
          key_write(rekey_slot, rekey_gcmp, rekey_pn, rekey_key);
          rekey_due = 1'b0;

          // Wait for the stale plan to be withdrawn and offered again under the new key
          while (agg_ca_plan_valid[plan_ac]) begin
            @(posedge clk);
            if (cycle - case_start > CASE_CYCLES) begin
              $display("FAIL tb_tx_agg: case %0d never withdrawn after the key write", cases_done);
              $fatal(1);
            end
          end
          while (!agg_ca_plan_valid[plan_ac] && !empty_seen) begin
            if (!agg_ca_plan_hold[plan_ac]) begin
              $display("FAIL tb_tx_agg: case %0d withdrawn without a hold", cases_done);
              $fatal(1);
            end
            @(posedge clk);
            if (agg_ca_plan_empty_valid) begin
              empty_seen = 1'b1;
            end
            if (cycle - case_start > CASE_CYCLES) begin
              $display("FAIL tb_tx_agg: case %0d never rebuilt after the key write", cases_done);
              $fatal(1);
            end
          end
          $display("tb: case %0d planned again after the key write at cycle %0d", cases_done,
                   cycle);
        end
        if (rekey_due && rekey_mode == 1) begin
          while (u_dut.bld_str_busy || u_dut.u_store.job_valid_q ||
                 (u_dut.u_store.build_next_q[plan_ac] < u_dut.u_store.hdr_q[plan_ac].info.mpdus))
          @(posedge clk);
          fork
            begin
              do @(posedge clk); while (!(mac_phy_tx_valid && phy_mac_tx_ready));
              $display("tb: key slot %0d written on air at cycle %0d", rekey_slot, cycle);
              key_write(rekey_slot, rekey_gcmp, rekey_pn, rekey_key);
            end
          join_none
          rekey_due = 1'b0;
        end
        if (!empty_seen) begin
          $fdisplay(fout, "INFO %0d %0d %0d %0d", agg_ca_plan_info[plan_ac].duration_us,
                    agg_ca_plan_info[plan_ac].mpdus, agg_ca_plan_info[plan_ac].needs_rts,
                    agg_ca_plan_info[plan_ac].txvector.psdu_length);
          @(negedge clk);
          ca_agg_start_valid = 1'b1;
          ca_agg_start.ac = plan_ac;
          ca_agg_start.sifs_start = sifs_start;
          @(negedge clk);
          ca_agg_start_valid = 1'b0;
          ca_agg_start.sifs_start = 1'b0;
          sifs_start = 1'b0;
          did_reset = (reset_after != 0);
          if (did_reset) begin
            pulse_reset(reset_after);
            reset_after = 0;
          end
          while (txends == ends_before && !did_reset) begin
            @(posedge clk);
            if (cycle - case_start > CASE_CYCLES) begin
              $display("FAIL tb_tx_agg: case %0d never ended", cases_done);
              $fatal(1);
            end
          end
        end
        // The ring's next plan waits for the answer to this one
        if (!empty_seen && !did_reset && await_check) begin
          check_ring_wait(txq, plan_ac);
        end else if (!empty_seen && !did_reset) begin
          answer_ring(txq);
        end
        await_check = 1'b0;

        // Let the builder finish and return every block
        while (blocks_used != 0 || u_dut.bld_str_busy) begin
          @(posedge clk);
          if (cycle - case_start > CASE_CYCLES) begin
            $display("FAIL tb_tx_agg: case %0d holds %0d blocks", cases_done, blocks_used);
            $fatal(1);
          end
        end

        // Check that passed MPDUs left their buffers unread
        if (reads_max != 0) begin
          $display("tb: case %0d read %0d buffers, at most %0d expected", cases_done,
                   data_reqs_seen - slow_base, reads_max);
          if (data_reqs_seen - slow_base > reads_max) begin
            $display("FAIL tb_tx_agg: case %0d read the buffers of passed MPDUs", cases_done);
            $fatal(1);
          end
          reads_max = 0;
        end
        $fdisplay(fout, "RATE %0d %0d", build_words * 8, build_busy_cycles);
        cases_done++;
        $display("tb: case %0d done at cycle %0d, builder %0d octets in %0d busy cycles",
                 cases_done, cycle, build_words * 8, build_busy_cycles);
      end else if (cmd == "HAZARDS") begin
        planner_hazards();
      end else if (cmd == "LONGCHAINS") begin
        long_chains();
      end else if (cmd == "RESPONSES") begin
        session_responses();
      end else if (cmd == "END") begin
        break;
      end
    end
    repeat (20) @(posedge clk);
    $fclose(fout);
    $display("tb: simulation done, %0d cases, %0d cycles", cases_done, cycle);
    $finish;
  end

endmodule
