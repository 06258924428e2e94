// Builder staging writes

module clm_tx_build_write
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // MPDU in progress
    input logic bld_write_clear,
    input logic bld_write_busy,
    input ac_e  bld_write_ac,

    // Beats of the MPDU
    input  logic        bld_write_in_valid,
    output logic        write_bld_in_ready,
    input  logic [63:0] bld_write_in_data,
    input  logic [ 3:0] bld_write_in_bytes,
    input  logic        bld_write_in_last,
    output logic        write_bld_done,

    // Blocks of the MPDU
    output logic [ STG_BLOCK_W-1:0] write_bld_first_block,
    output logic [MPDU_BLOCK_W-1:0] write_bld_blocks,
    input  logic                    bld_write_chain_valid,
    output logic                    write_bld_chain_ready,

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

    // Staged MPDUs of a discarded plan
    input  logic                    str_bld_free_valid,
    output logic                    bld_str_free_ready,
    input  ac_e                     str_bld_free_ac,
    input  logic [ STG_BLOCK_W-1:0] str_bld_free_block,
    input  logic [MPDU_BLOCK_W-1:0] str_bld_free_count,

    // Block links
    input  logic                   frm_bld_link_rd_valid,
    input  logic [STG_BLOCK_W-1:0] frm_bld_link_rd_block,
    output logic [STG_BLOCK_W-1:0] bld_frm_link_next
);

  localparam int unsigned BLOCKS = 1 << STG_BLOCK_W;

  // Staging word packer
  logic                    pack_word_valid;
  logic                    pack_word_take;
  logic [            63:0] pack_word_data;

  // Staging writes and blocks
  logic [ MPDU_WORD_W-1:0] word_count_q;
  logic [ STG_BLOCK_W-1:0] block_q;
  logic [ STG_BLOCK_W-1:0] first_block_q;
  logic [MPDU_BLOCK_W-1:0] blocks_q;
  logic                    block_valid_q;
  logic                    need_block;
  logic                    alloc_take;
  logic                    link_wr_en;
  logic [ STG_BLOCK_W-1:0] link_wr_addr;
  logic [ STG_BLOCK_W-1:0] link_rd_data;
  logic                    link_rd_en;
  logic [ STG_BLOCK_W-1:0] link_rd_addr;

  // Block returns
  logic                    free_link_rd_valid;
  logic [ STG_BLOCK_W-1:0] free_link_rd_block;

  clm_tx_build_pack u_pack (
      .clk                (clk),
      .rst_n              (rst_n),
      .bld_pack_clear     (bld_write_clear),
      .bld_pack_in_valid  (bld_write_in_valid),
      .pack_bld_in_ready  (write_bld_in_ready),
      .bld_pack_in_data   (bld_write_in_data),
      .bld_pack_in_bytes  (bld_write_in_bytes),
      .bld_pack_in_last   (bld_write_in_last),
      .pack_bld_word_valid(pack_word_valid),
      .bld_pack_word_take (pack_word_take),
      .pack_bld_word_data (pack_word_data),
      .pack_bld_done      (write_bld_done)
  );

  // Write words, taking a block at each block start
  assign need_block = (word_count_q[STG_WORD_W-1:0] == '0) && !block_valid_q;
  assign agg_stg_alloc_valid = bld_write_busy && need_block && pack_word_valid;
  assign agg_stg_alloc_ac = bld_write_ac;
  assign alloc_take = agg_stg_alloc_valid && stg_agg_alloc_ready;
  assign agg_stg_wr_valid = pack_word_valid && !need_block;
  assign agg_stg_wr_addr = '{block: block_q, word: word_count_q[STG_WORD_W-1:0]};
  assign agg_stg_wr_data = pack_word_data;
  assign pack_word_take = agg_stg_wr_valid && stg_agg_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_count_q <= '0;
      block_q <= '0;
      first_block_q <= '0;
      blocks_q <= '0;
      block_valid_q <= 1'b0;
    end else begin
      if (bld_write_clear) begin
        word_count_q <= '0;
        blocks_q <= '0;
        block_valid_q <= 1'b0;
      end
      if (alloc_take) begin
        block_q <= stg_agg_alloc_block;
        block_valid_q <= 1'b1;
        blocks_q <= blocks_q + 1'b1;
        if (blocks_q == '0) begin
          first_block_q <= stg_agg_alloc_block;
        end
      end
      if (pack_word_take) begin
        word_count_q <= word_count_q + 1'b1;
        if (word_count_q[STG_WORD_W-1:0] == '1) begin
          block_valid_q <= 1'b0;
        end
      end
    end
  end

  assign write_bld_first_block = first_block_q;
  assign write_bld_blocks = blocks_q;

  // Chain blocks; the framer's link reads go first
  assign link_wr_en = alloc_take && (blocks_q != '0);
  assign link_wr_addr = block_q;
  assign link_rd_en = frm_bld_link_rd_valid || free_link_rd_valid;
  assign link_rd_addr = frm_bld_link_rd_valid ? frm_bld_link_rd_block : free_link_rd_block;
  assign bld_frm_link_next = link_rd_data;

  clm_ram_1r1w #(
      .WIDTH(STG_BLOCK_W),
      .DEPTH(BLOCKS)
  ) u_link_ram (
      .clk    (clk),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(stg_agg_alloc_block)
  );

  // Hand the blocks of a failed or passed MPDU to the walk. The walk runs apart from the
  // builder, because a builder waiting for a block may need the blocks of a discarded plan.
  clm_tx_build_free u_free (
      .clk                 (clk),
      .rst_n               (rst_n),
      .str_bld_free_valid  (str_bld_free_valid),
      .bld_str_free_ready  (bld_str_free_ready),
      .str_bld_free_ac     (str_bld_free_ac),
      .str_bld_free_block  (str_bld_free_block),
      .str_bld_free_count  (str_bld_free_count),
      .bld_free_chain_valid(bld_write_chain_valid),
      .free_bld_chain_ready(write_bld_chain_ready),
      .bld_free_chain_ac   (bld_write_ac),
      .bld_free_chain_block(first_block_q),
      .bld_free_chain_count(blocks_q),
      .free_link_rd_valid  (free_link_rd_valid),
      .free_link_rd_block  (free_link_rd_block),
      .frm_link_rd_busy    (frm_bld_link_rd_valid),
      .link_free_next      (link_rd_data),
      .bld_free_valid      (bld_free_valid),
      .free_bld_ready      (free_bld_ready),
      .bld_free_block      (bld_free_block),
      .bld_free_ac         (bld_free_ac)
  );

endmodule
