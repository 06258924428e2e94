// A-MPDU framer

module clm_tx_framer
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter bit          SMALL_BUILD = 1'b0,
    parameter int unsigned DATA_DEPTH  = 8,
    parameter int unsigned TOKEN_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    // Plans
    input  logic       pln_frm_start_valid,
    output logic       frm_pln_start_ready,
    input  frm_start_t pln_frm_start,
    input  logic       pln_frm_mpdu_valid,
    output logic       frm_pln_mpdu_ready,
    input  frm_mpdu_t  pln_frm_mpdu,
    output logic       frm_pln_done_valid,
    output logic       frm_pln_requeue_valid,
    output logic       frm_pln_requeue_stale,
    output logic       frm_pln_fill_hold,

    // Transmit session write taken by the register port
    input sess_hold_t reg_frm_sess_hold,

    // Control frames
    input  logic        rsp_agg_ctrl_valid,
    output logic        agg_rsp_ctrl_ready,
    input  ctrl_frame_t rsp_agg_ctrl,
    input  logic        ca_agg_ctrl_valid,
    output logic        agg_ca_ctrl_ready,
    input  ctrl_frame_t ca_agg_ctrl,
    input  logic        ca_agg_sifs_late,
    input  logic        ca_agg_slot_late,

    // Transmit staging
    output logic                           agg_stg_rd_valid,
    output stg_tx_addr_t                   agg_stg_rd_addr,
    input  logic                           stg_agg_rd_valid,
    input  stg_rd_t                        stg_agg_rd_data,
    output logic                           frm_bld_link_rd_valid,
    output logic         [STG_BLOCK_W-1:0] frm_bld_link_rd_block,
    input  logic         [STG_BLOCK_W-1:0] bld_frm_link_next,
    output logic                           frm_bld_free_valid,
    output logic         [STG_BLOCK_W-1:0] frm_bld_free_block,

    // Reports
    output logic       agg_tba_event_valid,
    output tba_event_t agg_tba_event,
    output logic       agg_ca_txend_valid,
    output tx_end_t    agg_ca_txend,

    // PHY transmit
    output logic             mac_phy_txstart_valid,
    output txvector_t        mac_phy_txvector,
    input  logic             phy_mac_txstart_ready,
    output logic             mac_phy_tx_valid,
    output logic      [63:0] mac_phy_tx_data,
    output logic             mac_phy_tx_last,
    input  logic             phy_mac_tx_ready,
    input  logic             phy_mac_txend
);

  // Hold more than one symbol at the build's peak rate (195 words large, 49 small)
  localparam int unsigned OUT_DEPTH = SMALL_BUILD ? 64 : 256;
  localparam int unsigned TOKEN_W = $bits(frm_token_t);
  localparam int unsigned DATA_W = $bits(stg_rd_t);

  logic                                     seq_fifo_token_valid;
  logic                                     fifo_seq_token_ready;
  frm_token_t                               seq_fifo_token;
  logic                                     fifo_asm_token_valid;
  logic                                     asm_fifo_token_ready;
  logic       [          TOKEN_W-1:0]       fifo_asm_token;
  logic       [       CTRL_WORDS-1:0][63:0] seq_asm_ctrl_words;
  logic                                     seq_asm_fill_hold;
  logic                                     data_asm_valid;
  logic                                     asm_data_ready;
  logic       [           DATA_W-1:0]       data_asm_word;
  logic                                     asm_seq_credit_return;
  logic                                     asm_seq_mpdu_bad;
  logic                                     data_fifo_in_ready;
  logic       [$clog2(TOKEN_DEPTH):0]       token_fifo_count;
  logic       [ $clog2(DATA_DEPTH):0]       data_fifo_count;

  clm_tx_framer_seq #(
      .DATA_DEPTH(DATA_DEPTH)
  ) u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pln_frm_start_valid  (pln_frm_start_valid),
      .frm_pln_start_ready  (frm_pln_start_ready),
      .pln_frm_start        (pln_frm_start),
      .pln_frm_mpdu_valid   (pln_frm_mpdu_valid),
      .frm_pln_mpdu_ready   (frm_pln_mpdu_ready),
      .pln_frm_mpdu         (pln_frm_mpdu),
      .frm_pln_done_valid   (frm_pln_done_valid),
      .frm_pln_requeue_valid(frm_pln_requeue_valid),
      .frm_pln_requeue_stale(frm_pln_requeue_stale),
      .reg_frm_sess_hold    (reg_frm_sess_hold),
      .rsp_agg_ctrl_valid   (rsp_agg_ctrl_valid),
      .agg_rsp_ctrl_ready   (agg_rsp_ctrl_ready),
      .rsp_agg_ctrl         (rsp_agg_ctrl),
      .ca_agg_ctrl_valid    (ca_agg_ctrl_valid),
      .agg_ca_ctrl_ready    (agg_ca_ctrl_ready),
      .ca_agg_ctrl          (ca_agg_ctrl),
      .ca_agg_sifs_late     (ca_agg_sifs_late),
      .ca_agg_slot_late     (ca_agg_slot_late),
      .agg_stg_rd_valid     (agg_stg_rd_valid),
      .agg_stg_rd_addr      (agg_stg_rd_addr),
      .asm_seq_credit_return(asm_seq_credit_return),
      .asm_seq_mpdu_bad     (asm_seq_mpdu_bad),
      .frm_bld_link_rd_valid(frm_bld_link_rd_valid),
      .frm_bld_link_rd_block(frm_bld_link_rd_block),
      .bld_frm_link_next    (bld_frm_link_next),
      .seq_asm_token_valid  (seq_fifo_token_valid),
      .asm_seq_token_ready  (fifo_seq_token_ready),
      .seq_asm_token        (seq_fifo_token),
      .seq_asm_ctrl_words   (seq_asm_ctrl_words),
      .seq_asm_fill_hold    (seq_asm_fill_hold),
      .agg_tba_event_valid  (agg_tba_event_valid),
      .agg_tba_event        (agg_tba_event),
      .agg_ca_txend_valid   (agg_ca_txend_valid),
      .agg_ca_txend         (agg_ca_txend),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .mac_phy_txvector     (mac_phy_txvector),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .phy_mac_txend        (phy_mac_txend)
  );

  // Queue tokens in PSDU order
  clm_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_fifo_token_valid),
      .in_ready (fifo_seq_token_ready),
      .in_data  (seq_fifo_token),
      .out_valid(fifo_asm_token_valid),
      .out_ready(asm_fifo_token_ready),
      .out_data (fifo_asm_token),
      .count    (token_fifo_count)
  );

  // Land staging reads. Credits keep every read in flight within the free space.
  clm_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stg_agg_rd_valid),
      .in_ready (data_fifo_in_ready),
      .in_data  (stg_agg_rd_data),
      .out_valid(data_asm_valid),
      .out_ready(asm_data_ready),
      .out_data (data_asm_word),
      .count    (data_fifo_count)
  );

  clm_tx_framer_asm #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_asm (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_asm_token_valid  (fifo_asm_token_valid),
      .asm_seq_token_ready  (asm_fifo_token_ready),
      .seq_asm_token        (fifo_asm_token),
      .seq_asm_ctrl_words   (seq_asm_ctrl_words),
      .seq_asm_fill_hold    (seq_asm_fill_hold),
      .data_asm_valid       (data_asm_valid),
      .asm_data_ready       (asm_data_ready),
      .data_asm_word        (data_asm_word),
      .asm_seq_credit_return(asm_seq_credit_return),
      .asm_seq_mpdu_bad     (asm_seq_mpdu_bad),
      .frm_bld_free_valid   (frm_bld_free_valid),
      .frm_bld_free_block   (frm_bld_free_block),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .mac_phy_tx_valid     (mac_phy_tx_valid),
      .mac_phy_tx_data      (mac_phy_tx_data),
      .mac_phy_tx_last      (mac_phy_tx_last),
      .phy_mac_tx_ready     (phy_mac_tx_ready)
  );

  assign frm_pln_fill_hold = seq_asm_fill_hold;

endmodule
