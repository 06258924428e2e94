// Receive reorder checker

module clm_rx_reorder_chk
  import clm_pkg::*;
  import clm_rx_reorder_pkg::*;
#(
    parameter bit          SMALL_BUILD    = 1'b0,
    parameter int unsigned ANSWER_LATENCY = 4,
    parameter int unsigned WINDOW         = WIN_SIZE
) (
    input logic clk,
    input logic rst_n,

    input logic reg_ror_tbl_wr_valid,
    input logic ror_reg_tbl_wr_ready,
    input logic reg_ror_tbl_rd_valid,
    input logic ror_reg_tbl_rd_ready,
    input logic ror_reg_tbl_rd_valid,
    input logic dag_ror_req_valid,
    input logic ror_dag_answer_valid,
    input logic rsp_ror_ba_req_valid,
    input logic ror_rsp_ba_valid,
    input logic dma_ror_result_valid,
    input logic ror_dma_release_valid,
    input logic dma_ror_release_ready,
    input rx_cpl_t ror_dma_release,

    input logic open_q,
    input logic ba_wait_q,
    input logic drain_in_ready,
    input logic release_push,
    input logic stale_push,
    input logic stale_in_ready,
    input logic release_push_ready,
    input logic grant_dag,
    input logic grant_read,
    input logic grant_drain,
    input logic grant_release,
    input logic grant_sweep,
    input logic write_valid_q,
    input ror_types#(WINDOW)::step_t write_step_q,
    input logic slot_rd_en,
    input logic slot_wr_en
);

  localparam logic [SN_W-1:0] HALF = SN_W'(HALF_SPACE);
  localparam logic [SN_W-1:0] WINDOW_SN = SN_W'(WINDOW);
  localparam int unsigned SLOT_W = ror_types#(WINDOW)::SLOT_W;

  logic [SN_W-1:0] written_lag;
  logic [SN_W-1:0] written_ahead;

  assign written_lag   = write_step_q.state.word.start - write_step_q.state.word.head;
  assign written_ahead = write_step_q.state.word.head - write_step_q.state.word.start;

  // No transfer is taken in reset or in the first cycle after it
  a_closed_in_reset :
  assert property (@(posedge clk) !open_q |-> !ror_reg_tbl_wr_ready);

  a_read_closed_in_reset :
  assert property (@(posedge clk) !open_q |-> !ror_reg_tbl_rd_ready);

  // A deaggregator request is never delayed and is answered at a fixed latency
  a_dag_taken :
  assert property (@(posedge clk) disable iff (!rst_n) dag_ror_req_valid && open_q |-> grant_dag);

  a_answer_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dag_ror_req_valid && open_q |-> ##ANSWER_LATENCY ror_dag_answer_valid);

  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ror_dag_answer_valid |-> $past(
      dag_ror_req_valid && open_q, ANSWER_LATENCY
  ));

  // One block-ack read at a time, answered within the pipeline
  a_ba_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ror_ba_req_valid |-> !ba_wait_q);

  a_ba_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rsp_ror_ba_req_valid && open_q |-> ##[3:8] ror_rsp_ba_valid);

  // Drain results and releases never overflow their queues
  a_drain_room :
  assert property (@(posedge clk) disable iff (!rst_n) dma_ror_result_valid && open_q |-> drain_in_ready);

  a_stale_room :
  assert property (@(posedge clk) disable iff (!rst_n) stale_push |-> stale_in_ready);

  a_release_room :
  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> release_push_ready);

  // Release handshake holds its data until taken
  a_release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ror_dma_release_valid && !dma_ror_release_ready |=>
                   ror_dma_release_valid && $stable(
      ror_dma_release
  ));

  // Setup is never passed over by a drain result, a release step or the sweep
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_ror_tbl_wr_valid && !ror_reg_tbl_wr_ready |->
                   !(grant_drain || grant_release || grant_sweep));

  // A table read is taken below setup and answered three cycles later
  a_read_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_ror_tbl_rd_valid && !ror_reg_tbl_rd_ready |->
                   !(grant_drain || grant_release || grant_sweep));

  a_read_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ror_reg_tbl_rd_ready |-> grant_read);

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_ror_tbl_rd_valid && ror_reg_tbl_rd_ready |-> ##3 ror_reg_tbl_rd_valid);

  a_read_asked :
  assert property (@(posedge clk) disable iff (!rst_n) ror_reg_tbl_rd_valid |-> $past(
      reg_ror_tbl_rd_valid && ror_reg_tbl_rd_ready, 3
  ));

  // The slot record RAM has one port, taken by a release or a drain result
  a_slot_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_rd_en && slot_wr_en));

  // Written session words keep their invariants
  a_done_within_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q && write_step_q.write && write_step_q.state.valid |->
                   ((write_step_q.state.word.done & ~write_step_q.state.word.held) == '0));

  a_head_lag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q && write_step_q.write && write_step_q.state.valid |->
                   (written_ahead <= WINDOW_SN) || (written_lag < HALF));

  // The bitmap covers acknowledged SNs between WinStartR and the head
  a_bitmap_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write_valid_q && write_step_q.write && write_step_q.state.valid &&
                   (written_ahead <= WINDOW_SN) && (written_ahead != '0) && (written_ahead < WINDOW_SN) |->
                   (64'(write_step_q.state.word.bitmap) & ((64'(1) << written_ahead[SLOT_W-1:0]) - 1'b1)) ==
                   ((64'(1) << written_ahead[SLOT_W-1:0]) - 1'b1));

endmodule

bind clm_rx_reorder clm_rx_reorder_chk #(
    .SMALL_BUILD   (SMALL_BUILD),
    .ANSWER_LATENCY(ANSWER_LATENCY),
    .WINDOW        (WINDOW)
) u_rx_reorder_chk (.*);
