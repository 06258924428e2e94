// Staged block return

module clm_tx_build_free
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Chains from the plan buffers
    input  logic                    str_bld_free_valid,
    output logic                    bld_str_free_ready,
    input  ac_e                     str_bld_free_ac,
    input  logic [ STG_BLOCK_W-1:0] str_bld_free_block,
    input  logic [MPDU_BLOCK_W-1:0] str_bld_free_count,

    // Chains from the builder
    input  logic                    bld_free_chain_valid,
    output logic                    free_bld_chain_ready,
    input  ac_e                     bld_free_chain_ac,
    input  logic [ STG_BLOCK_W-1:0] bld_free_chain_block,
    input  logic [MPDU_BLOCK_W-1:0] bld_free_chain_count,

    // Link reads, after the framer's
    output logic                   free_link_rd_valid,
    output logic [STG_BLOCK_W-1:0] free_link_rd_block,
    input  logic                   frm_link_rd_busy,
    input  logic [STG_BLOCK_W-1:0] link_free_next,

    // Block returns
    output logic                   bld_free_valid,
    input  logic                   free_bld_ready,
    output logic [STG_BLOCK_W-1:0] bld_free_block,
    output ac_e                    bld_free_ac
);

  typedef enum logic [1:0] {
    FW_IDLE  = 2'd0,
    FW_READ  = 2'd1,
    FW_CATCH = 2'd2,
    FW_FREE  = 2'd3
  } walk_state_e;

  walk_state_e                    state_q;
  ac_e                            ac_q;
  logic        [ STG_BLOCK_W-1:0] block_q;
  logic        [ STG_BLOCK_W-1:0] next_q;
  logic        [MPDU_BLOCK_W-1:0] left_q;
  logic                           take_store;
  logic                           take_builder;

  // Take a chain when idle, the plan buffers first
  assign bld_str_free_ready = (state_q == FW_IDLE);
  assign free_bld_chain_ready = (state_q == FW_IDLE) && !str_bld_free_valid;
  assign take_store = bld_str_free_ready && str_bld_free_valid;
  assign take_builder = free_bld_chain_ready && bld_free_chain_valid;

  // Read each link before its block goes back, so a block taken again at once cannot
  // overwrite the link still to be followed
  assign free_link_rd_valid = (state_q == FW_READ) && (left_q != MPDU_BLOCK_W'(1)) &&
                              !frm_link_rd_busy;
  assign free_link_rd_block = block_q;

  // Return one block at a time
  assign bld_free_valid = (state_q == FW_FREE);
  assign bld_free_block = block_q;
  assign bld_free_ac = ac_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FW_IDLE;
      ac_q <= AC_BK;
      block_q <= '0;
      next_q <= '0;
      left_q <= '0;
    end else begin
      unique case (state_q)
        FW_IDLE: begin
          if (take_store && (str_bld_free_count != '0)) begin
            state_q <= FW_READ;
            ac_q <= str_bld_free_ac;
            block_q <= str_bld_free_block;
            left_q <= str_bld_free_count;
          end else if (take_builder && (bld_free_chain_count != '0)) begin
            state_q <= FW_READ;
            ac_q <= bld_free_chain_ac;
            block_q <= bld_free_chain_block;
            left_q <= bld_free_chain_count;
          end
        end
        FW_READ: begin
          if (left_q == MPDU_BLOCK_W'(1)) begin
            state_q <= FW_FREE;
          end else if (free_link_rd_valid) begin
            state_q <= FW_CATCH;
          end
        end
        FW_CATCH: begin
          next_q  <= link_free_next;
          state_q <= FW_FREE;
        end
        default: begin
          if (free_bld_ready) begin
            left_q  <= left_q - 1'b1;
            block_q <= next_q;
            state_q <= (left_q == MPDU_BLOCK_W'(1)) ? FW_IDLE : FW_READ;
          end
        end
      endcase
    end
  end

endmodule
