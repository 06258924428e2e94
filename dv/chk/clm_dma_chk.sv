// Host DMA checker

module clm_dma_chk
  import clm_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            mac_mem_aw_valid,
    input axi_ax_t         mac_mem_aw,
    input logic            mem_mac_aw_ready,
    input logic            mac_mem_w_valid,
    input axi_w_t          mac_mem_w,
    input logic            mem_mac_w_ready,
    input logic            mem_mac_b_valid,
    input logic            mac_mem_b_ready,
    input logic            mac_mem_ar_valid,
    input axi_ax_t         mac_mem_ar,
    input logic            mem_mac_ar_ready,
    input logic            mem_mac_r_valid,
    input logic            mac_mem_r_ready,
    input logic            dma_agg_desc_valid,
    input logic            agg_dma_desc_ready,
    input desc_rsp_t       dma_agg_desc,
    input logic            dma_agg_data_valid,
    input logic            agg_dma_data_ready,
    input data_rsp_t       dma_agg_data,
    input logic            drain_rxcpl_valid,
    input logic            dma_dag_buf_avail,
    input logic            dag_dma_buf_take,
    input logic            stg_dma_rx_valid,
    input logic            dma_stg_rx_ready,
    input logic      [5:0] reads_in_flight,
    input logic            free_valid,
    input logic            free_ready,
    input logic            ring_cpl_valid,
    input logic            ring_cpl_ready,
    input rx_cpl_t         ring_cpl,
    input logic      [7:0] never_refused,
    input logic      [7:0] port_ready,
    input logic            drain_final_word,
    input logic            drain_data_word,
    input logic            stg_dma_rx_last,
    input logic      [1:0] cpl_halted,
    input logic      [1:0] cpl_take,
    input logic      [1:0] cpl_aw_valid,
    input logic      [1:0] cpl_fail,
    input logic      [1:0] cpl_queue_ok,
    input logic            step_push,
    input logic            step_in_ready,
    input logic            ring_session_done,
    input logic            ring_done_in_window,
    input logic            ring_rebase,
    input logic            ring_window_empty,
    input logic            rxbuf_discard_held
);

  localparam int unsigned BURST_BYTES_MAX = 256;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned READS_MAX = 32;

  // A halted completion ring takes nothing
  a_cpl_halted :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_halted & cpl_take) == '0);

  // No completion address from a failing response until the restart
  a_cpl_halt_address :
  assert property (@(posedge clk) disable iff (!rst_n) ((cpl_halted | cpl_fail) & cpl_aw_valid) == '0);

  // Held completions fit the queue and cover every response still to be counted down
  a_cpl_queue :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_queue_ok == '1);

  // Consumer steps always find room
  a_step_room :
  assert property (@(posedge clk) disable iff (!rst_n) step_push |-> step_in_ready);

  // A session completion lands in its ring's window, and a later setup's first completion finds
  // every MPDU of the earlier setup passed
  a_session_done_window :
  assert property (@(posedge clk) disable iff (!rst_n) ring_session_done |-> ring_done_in_window);

  a_session_rebase :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rebase |-> ring_window_empty);

  // Read data is never held
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mem_mac_r_valid |-> mac_mem_r_ready);

  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mem_mac_b_valid |-> mac_mem_b_ready);

  // Bursts stay within 256 octets and one 4 KB page
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_mem_ar_valid |-> (32'(mac_mem_ar.len) + 1) * 16 <= BURST_BYTES_MAX
                         && 32'(mac_mem_ar.addr[11:0]) + (32'(mac_mem_ar.len) + 1) * 16 <= PAGE_BYTES);

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_mem_aw_valid |-> (32'(mac_mem_aw.len) + 1) * 16 <= BURST_BYTES_MAX
                         && 32'(mac_mem_aw.addr[11:0]) + (32'(mac_mem_aw.len) + 1) * 16 <= PAGE_BYTES);

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mac_mem_ar_valid |-> mac_mem_ar.addr[3:0] == '0);

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mac_mem_aw_valid |-> mac_mem_aw.addr[3:0] == '0);

  // Outstanding reads
  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads_in_flight) <= READS_MAX);

  // Valid holds its payload until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_mem_ar_valid && !mem_mac_ar_ready |=> mac_mem_ar_valid && $stable(
      mac_mem_ar
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_mem_aw_valid && !mem_mac_aw_ready |=> mac_mem_aw_valid && $stable(
      mac_mem_aw
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_mem_w_valid && !mem_mac_w_ready |=> mac_mem_w_valid && $stable(
      mac_mem_w
  ));

  a_desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_agg_desc_valid && !agg_dma_desc_ready |=> dma_agg_desc_valid && $stable(
      dma_agg_desc
  ));

  a_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_agg_data_valid && !agg_dma_data_ready |=> dma_agg_data_valid && $stable(
      dma_agg_data
  ));

  a_data_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_agg_data_valid |-> dma_agg_data.bytes != '0 && dma_agg_data.bytes <= 5'd16
                           && (dma_agg_data.last || dma_agg_data.bytes == 5'd16));

  // Octets past a buffer word's length are zero
  a_data_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dma_agg_data_valid |-> (dma_agg_data.data >> (8 * dma_agg_data.bytes)) == '0);

  // No AXI valid while in reset, once the first edge has cleared the flops
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !mac_mem_ar_valid && !mac_mem_aw_valid && !mac_mem_w_valid);

  // No port takes a transfer while in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> port_ready == '0);

  // Staging ends each committed entry on the word its header length implies
  a_stage_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    drain_data_word |-> (drain_final_word == stg_dma_rx_last));

  // A buffer is reserved only after one was counted free. A buffer ring write
  // may take the count away in between, and the reservation then waits for
  // the new ring.
  a_take_avail :
  assert property (@(posedge clk) disable iff (!rst_n) dag_dma_buf_take |-> $past(
      dma_dag_buf_avail
  ));

  // Entries left by a buffer ring write are all held in the free queue
  a_rxbuf_discard :
  assert property (@(posedge clk) disable iff (!rst_n) rxbuf_discard_held);

  // The drain finds a buffer for every committed entry it is offered
  a_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n) free_ready |-> free_valid);

  // A drained result waits only for the completion ring
  a_drain_cpl_shape :
  assert property (@(posedge clk) disable iff (!rst_n) drain_rxcpl_valid |-> !$isunknown(
      drain_rxcpl_valid
  ));

  // Staging handshake
  // A failed buffer entry's completion holds until the completion ring takes it
  a_ring_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_cpl_valid && !ring_cpl_ready |=> ring_cpl_valid && $stable(
      ring_cpl
  ));

  a_stage_known :
  assert property (@(posedge clk) disable iff (!rst_n) stg_dma_rx_valid |-> !$isunknown(
      dma_stg_rx_ready
  ));

endmodule

bind clm_dma clm_dma_chk u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mac_mem_aw_valid(mac_mem_aw_valid),
    .mac_mem_aw(mac_mem_aw),
    .mem_mac_aw_ready(mem_mac_aw_ready),
    .mac_mem_w_valid(mac_mem_w_valid),
    .mac_mem_w(mac_mem_w),
    .mem_mac_w_ready(mem_mac_w_ready),
    .mem_mac_b_valid(mem_mac_b_valid),
    .mac_mem_b_ready(mac_mem_b_ready),
    .mac_mem_ar_valid(mac_mem_ar_valid),
    .mac_mem_ar(mac_mem_ar),
    .mem_mac_ar_ready(mem_mac_ar_ready),
    .mem_mac_r_valid(mem_mac_r_valid),
    .mac_mem_r_ready(mac_mem_r_ready),
    .dma_agg_desc_valid(dma_agg_desc_valid),
    .agg_dma_desc_ready(agg_dma_desc_ready),
    .dma_agg_desc(dma_agg_desc),
    .dma_agg_data_valid(dma_agg_data_valid),
    .agg_dma_data_ready(agg_dma_data_ready),
    .dma_agg_data(dma_agg_data),
    .dma_dag_buf_avail(dma_dag_buf_avail),
    .dag_dma_buf_take(dag_dma_buf_take),
    .stg_dma_rx_valid(stg_dma_rx_valid),
    .dma_stg_rx_ready(dma_stg_rx_ready),
    .reads_in_flight(reads_in_flight),
    .free_valid(free_valid),
    .free_ready(free_ready),
    .ring_cpl_valid(ring_cpl_valid),
    .ring_cpl_ready(ring_cpl_ready),
    .ring_cpl(ring_cpl),
    .never_refused({
      !u_desc.u_land.read_valid_q || u_desc.u_land.out_fifo_ready,
      !u_data.u_land.read_valid_q || u_data.u_land.out_fifo_ready,
      !job_valid || u_desc.job_in_ready,
      !u_drain.axi_drain_b_valid || u_drain.b_in_ready,
      !u_tx_cpl.answer || ((u_tx_cpl.in_flight != '0) && u_tx_cpl.done_in_ready),
      !u_rx_cpl.answer || ((u_rx_cpl.in_flight != '0) && u_rx_cpl.done_in_ready),
      !u_rxbuf.axi_rxbuf_r_valid || u_rxbuf.fifo_in_ready,
      !u_drain.drain_rxbuf_ready || u_drain.rxbuf_drain_valid
    }),
    .drain_final_word(u_drain.final_word),
    .drain_data_word(u_drain.read_data_take),
    .stg_dma_rx_last(stg_dma_rx_last),
    .cpl_halted({u_rx_cpl.halted_q, u_tx_cpl.halted_q}),
    .cpl_take({u_rx_cpl.take, u_tx_cpl.take}),
    .cpl_aw_valid({u_rx_cpl.cpl_axi_aw_valid, u_tx_cpl.cpl_axi_aw_valid}),
    .cpl_fail({u_rx_cpl.fail, u_tx_cpl.fail}),
    .cpl_queue_ok({
      (u_rx_cpl.held_count <= 3'd4) && (u_rx_cpl.absorb_q <= u_rx_cpl.held_count),
      (u_tx_cpl.held_count <= 3'd4) && (u_tx_cpl.absorb_q <= u_tx_cpl.held_count)
    }),
    .step_push(u_ring.step_push),
    .step_in_ready(u_ring.step_in_ready),
    .ring_session_done(u_ring.op_valid_s1 && u_ring.valid_s1 && u_ring.session_done_s1),
    .ring_done_in_window(u_ring.done_in_window_s1),
    .ring_rebase(u_ring.op_valid_s1 && u_ring.valid_s1 && u_ring.rebase_s1),
    .ring_window_empty(u_ring.word_s1.done == '0),
    .rxbuf_discard_held(u_rxbuf.discard_q <= u_rxbuf.fifo_count),
    .port_ready({
      dma_reg_tbl_wr_ready,
      dma_reg_tbl_rd_ready,
      dma_agg_desc_req_ready,
      dma_agg_data_req_ready,
      dma_tba_cpl_ready,
      dma_stg_rx_ready,
      dma_ror_release_ready,
      mac_mem_r_ready
    })
);
