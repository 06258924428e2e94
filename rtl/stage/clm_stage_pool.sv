// Transmit block pool

module clm_stage_pool
  import clm_pkg::*;
#(
    parameter int unsigned BLOCKS  = 256,
    parameter int unsigned RESERVE = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   agg_stg_alloc_valid,
    input  ac_e                    agg_stg_alloc_ac,
    output logic                   stg_agg_alloc_ready,
    output logic [STG_BLOCK_W-1:0] stg_agg_alloc_block,
    input  logic                   agg_stg_free_valid,
    input  logic [STG_BLOCK_W-1:0] agg_stg_free_block,
    output logic                   init_done
);

  localparam int unsigned BLOCK_W = $clog2(BLOCKS);
  localparam int unsigned COUNT_W = BLOCK_W + 1;

  logic                            fill_active_q;
  logic [BLOCK_W-1:0]              fill_block_q;
  logic                            list_push;
  logic [BLOCK_W-1:0]              list_push_block;
  logic                            list_ready;
  logic                            list_valid;
  logic [BLOCK_W-1:0]              list_head;
  logic [COUNT_W-1:0]              list_count;
  logic                            take;

  logic [ BLOCKS-1:0][        1:0] owner_q;
  logic [ BLOCKS-1:0]              held_q;
  logic [ AC_NUM-1:0][COUNT_W-1:0] used_q;
  logic [COUNT_W+1:0]              owed_q;
  logic [        1:0]              free_ac;
  logic                            in_reserve;
  logic [ AC_NUM-1:0][COUNT_W-1:0] used_next;
  logic [COUNT_W+1:0]              owed_next;

  // Fill the free list with every block after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b1;
      fill_block_q  <= '0;
    end else if (fill_active_q) begin
      fill_block_q <= fill_block_q + 1'b1;
      if (fill_block_q == BLOCK_W'(BLOCKS - 1)) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  assign init_done = !fill_active_q;

  assign list_push = fill_active_q || agg_stg_free_valid;
  assign list_push_block = fill_active_q ? fill_block_q : BLOCK_W'(agg_stg_free_block);

  clm_fifo #(
      .WIDTH(BLOCK_W),
      .DEPTH(BLOCKS)
  ) u_free_list (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(list_push),
      .in_ready(list_ready),
      .in_data(list_push_block),
      .out_valid(list_valid),
      .out_ready(take),
      .out_data(list_head),
      .count(list_count)
  );

  // Take a block from the reserve, or from the shared part when every reserve stays whole
  assign in_reserve = (used_q[agg_stg_alloc_ac] < COUNT_W'(RESERVE));
  assign stg_agg_alloc_ready = init_done && list_valid &&
      (in_reserve || ((COUNT_W + 2)'(list_count) > owed_q));
  assign stg_agg_alloc_block = STG_BLOCK_W'(list_head);
  assign take = agg_stg_alloc_valid && stg_agg_alloc_ready;

  // Count blocks per category and the reserve still owed
  assign free_ac = owner_q[BLOCK_W'(agg_stg_free_block)];

  always_comb begin
    owed_next = '0;
    for (int c = 0; c < AC_NUM; c++) begin
      used_next[c] = used_q[c];
      if (take && (agg_stg_alloc_ac == ac_e'(c))) begin
        used_next[c] = used_next[c] + 1'b1;
      end
      if (agg_stg_free_valid && (free_ac == 2'(c))) begin
        used_next[c] = used_next[c] - 1'b1;
      end
      if (used_next[c] < COUNT_W'(RESERVE)) begin
        owed_next = owed_next + (COUNT_W + 2)'(COUNT_W'(RESERVE) - used_next[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= '0;
      owed_q <= (COUNT_W + 2)'(AC_NUM * RESERVE);
    end else begin
      used_q <= used_next;
      owed_q <= owed_next;
    end
  end

  // Mark blocks handed out, for the checker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int b = 0; b < BLOCKS; b++) begin
        if (take && (list_head == BLOCK_W'(b))) begin
          held_q[b] <= 1'b1;
        end else if (agg_stg_free_valid && (BLOCK_W'(agg_stg_free_block) == BLOCK_W'(b))) begin
          held_q[b] <= 1'b0;
        end
      end
    end
  end

  // Record the owner of each block taken
  always_ff @(posedge clk) begin
    if (take) begin
      owner_q[list_head] <= agg_stg_alloc_ac;
    end
  end

endmodule
