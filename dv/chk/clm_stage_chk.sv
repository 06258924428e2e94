// Staging checker

module clm_stage_chk
  import clm_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        stg_all_init_done,
    input logic        agg_stg_rd_valid,
    input logic        stg_agg_rd_valid,
    input logic        agg_stg_alloc_valid,
    input logic        stg_agg_alloc_ready,
    input logic        stg_agg_wr_ready,
    input logic        agg_stg_free_valid,
    input logic        dag_stg_rsv_valid,
    input logic        stg_dag_rsv_ok,
    input logic        dag_stg_close_valid,
    input logic        stg_dma_rx_valid,
    input logic        dma_stg_rx_ready,
    input logic [63:0] stg_dma_rx_data,
    input logic        stg_dma_rx_last,
    input logic        stg_dma_rx_error,
    input logic        framer_grant,
    input logic        builder_valid,
    input logic        builder_grant,
    input logic        tx_scrub_write,
    input logic        tx_builder_same_word,
    input logic        rx_scrub_write,
    input logic        rx_other_write_same_word,
    input logic        rx_open_ready,
    input logic        rx_open_valid,
    input logic        rx_header_ready,
    input logic        rx_out_push,
    input logic        rx_out_ready,
    input logic        rx_rsv_fits,
    input logic        rx_entry_ready,
    input logic        rx_entry_valid,
    input logic        rx_entry_pop,
    input logic        rx_entries_cover,
    input logic        pool_list_push,
    input logic        pool_list_ready,
    input logic        pool_in_reserve,
    input logic        pool_list_valid,
    input logic        pool_init_done,
    input logic        pool_free_held
);

  // Framer reads are never delayed
  logic [1:0] framer_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framer_pipe_q <= '0;
    end else begin
      framer_pipe_q <= {framer_pipe_q[0], agg_stg_rd_valid && stg_all_init_done};
    end
  end

  a_framer_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_stg_rd_valid && stg_all_init_done |-> framer_grant);

  a_framer_latency :
  assert property (@(posedge clk) disable iff (!rst_n) stg_agg_rd_valid == framer_pipe_q[1]);

  // The builder is refused only by a framer read of its bank
  a_builder_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    builder_valid && stg_agg_wr_ready |-> builder_grant);

  // No port opens during the sweep
  a_sweep_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    !stg_all_init_done |-> !stg_agg_wr_ready && !stg_agg_alloc_ready && !stg_dag_rsv_ok &&
        !stg_dma_rx_valid);

  // A scrub write never follows another write to its word
  a_tx_scrub_collision :
  assert property (@(posedge clk) disable iff (!rst_n) tx_scrub_write |-> !tx_builder_same_word);

  a_rx_scrub_collision :
  assert property (@(posedge clk) disable iff (!rst_n) rx_scrub_write |-> !rx_other_write_same_word);

  // Receive queues never overflow
  a_rx_open_room :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_rsv_valid |-> rx_open_ready);

  a_rx_rsv_fits :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_rsv_valid |-> rx_rsv_fits);

  a_rx_close_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    dag_stg_close_valid |-> rx_open_valid && rx_header_ready);

  a_rx_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) rx_out_push |-> rx_out_ready);

  // Entry headers in flops: room at every close, one for every header read
  a_rx_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) dag_stg_close_valid |-> rx_entry_ready);

  a_rx_entry_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rx_entry_pop |-> rx_entry_valid);

  a_rx_entries_cover :
  assert property (@(posedge clk) disable iff (!rst_n) rx_entries_cover);

  // Drain beats hold until taken
  logic        drain_hold_q;
  logic [65:0] drain_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_hold_q <= 1'b0;
    end else begin
      drain_hold_q <= stg_dma_rx_valid && !dma_stg_rx_ready;
    end
  end

  always_ff @(posedge clk) begin
    drain_beat_q <= {stg_dma_rx_data, stg_dma_rx_last, stg_dma_rx_error};
  end

  a_rx_drain_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_hold_q |-> stg_dma_rx_valid &&
        (drain_beat_q == {stg_dma_rx_data, stg_dma_rx_last, stg_dma_rx_error}));

  // Pool keeps every block and every reserve
  a_pool_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) pool_list_push |-> pool_list_ready);

  a_pool_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    pool_init_done && pool_in_reserve |-> pool_list_valid);

  a_pool_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) agg_stg_free_valid |-> pool_free_held);

  a_pool_free_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) agg_stg_free_valid |-> pool_init_done);

  a_alloc_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_stg_alloc_valid && stg_agg_alloc_ready |-> stg_all_init_done);

endmodule

bind clm_stage clm_stage_chk u_stage_chk (
    .clk(clk),
    .rst_n(rst_n),
    .stg_all_init_done(stg_all_init_done),
    .agg_stg_rd_valid(agg_stg_rd_valid),
    .stg_agg_rd_valid(stg_agg_rd_valid),
    .agg_stg_alloc_valid(agg_stg_alloc_valid),
    .stg_agg_alloc_ready(stg_agg_alloc_ready),
    .stg_agg_wr_ready(stg_agg_wr_ready),
    .agg_stg_free_valid(agg_stg_free_valid),
    .dag_stg_rsv_valid(dag_stg_rsv_valid),
    .stg_dag_rsv_ok(stg_dag_rsv_ok),
    .dag_stg_close_valid(dag_stg_close_valid),
    .stg_dma_rx_valid(stg_dma_rx_valid),
    .dma_stg_rx_ready(dma_stg_rx_ready),
    .stg_dma_rx_data(stg_dma_rx_data),
    .stg_dma_rx_last(stg_dma_rx_last),
    .stg_dma_rx_error(stg_dma_rx_error),
    .framer_grant(u_tx.slot_grant[0]),
    .builder_valid(u_tx.slot_valid[1]),
    .builder_grant(u_tx.slot_grant[1]),
    .tx_scrub_write(u_tx.slot_grant[2]),
    .tx_builder_same_word(u_tx.slot_grant[1] && (u_tx.builder_addr == u_tx.addr_s1_q)),
    .rx_scrub_write(u_rx.slot_grant[3]),
    .rx_other_write_same_word((u_rx.slot_grant[0] && (u_rx.data_addr == u_rx.addr_s1_q)) ||
                            (u_rx.slot_grant[1] && (u_rx.header_head.addr == u_rx.addr_s1_q))),
    .rx_open_ready(u_rx.open_ready),
    .rx_open_valid(u_rx.open_valid),
    .rx_header_ready(u_rx.header_ready),
    .rx_out_push(u_rx.out_push),
    .rx_out_ready(u_rx.out_ready),
    .rx_rsv_fits(32'(u_rx.free_q) >= 32'(u_rx.rsv_words)),
    .rx_entry_ready(u_rx.entry_ready),
    .rx_entry_valid(u_rx.entry_valid),
    .rx_entry_pop(u_rx.entry_pop),
    .rx_entries_cover(32'(u_rx.entries_q) >= 32'(u_rx.entry_count)),
    .pool_list_push(u_pool.list_push),
    .pool_list_ready(u_pool.list_ready),
    .pool_in_reserve(u_pool.in_reserve),
    .pool_list_valid(u_pool.list_valid),
    .pool_init_done(u_pool.init_done),
    .pool_free_held(u_pool.held_q[agg_stg_free_block])
);
