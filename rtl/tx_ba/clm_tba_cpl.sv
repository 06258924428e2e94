// Transmit completion sequencer

module clm_tba_cpl
  import clm_pkg::*;
#(
    parameter int unsigned QUEUE_ID_W = 9,
    parameter int unsigned DEPTH = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] tsf_low,

    // Resolved MPDUs of one event
    input  logic                              push_valid,
    input  logic       [ QUEUE_ID_W-1:0]      push_session,
    input  logic       [RING_EPOCH_W-1:0]     push_epoch,
    input  logic       [  SESS_GEN_W-1:0]     push_gen,
    input  logic       [      STA_W-1:0]      push_station,
    input  logic       [       SN_W-1:0]      push_base,
    input  logic       [   WIN_SIZE-1:0]      push_ok_mask,
    input  logic       [   WIN_SIZE-1:0]      push_drop_mask,
    input  tx_status_e                        push_ok_status,
    input  tx_status_e                        push_drop_status,
    input  logic       [   WIN_SIZE-1:0][3:0] push_retries,
    output logic       [$clog2(DEPTH):0]      count,
    output logic                              idle,

    // Record reads
    output logic                             rec_rd_req,
    output logic      [QUEUE_ID_W+WIN_W-1:0] rec_rd_addr,
    input  logic                             rec_rd_grant,
    input  mpdu_rec_t                        rec_rd_data,

    // Category ring frames by window place
    input logic       [AC_NUM-1:0][RING_WIN-1:0]            ring_station_known,
    input logic       [AC_NUM-1:0][RING_WIN-1:0][STA_W-1:0] ring_station,
    input logic       [AC_NUM-1:0][RING_WIN-1:0][ SN_W-1:0] ring_air_sn,
    input tx_status_e [AC_NUM-1:0][RING_WIN-1:0]            ring_status,

    // Completions toward the DMA
    output logic        tba_dma_cpl_valid,
    output tx_cpl_req_t tba_dma_cpl,
    input  logic        dma_tba_cpl_ready
);

  typedef struct packed {
    logic [QUEUE_ID_W-1:0]    session;
    logic [RING_EPOCH_W-1:0]  epoch;
    logic [SESS_GEN_W-1:0]    gen;
    logic [STA_W-1:0]         station;
    logic [SN_W-1:0]          base;
    logic [WIN_SIZE-1:0]      ok_mask;
    logic [WIN_SIZE-1:0]      drop_mask;
    tx_status_e               ok_status;
    tx_status_e               drop_status;
    logic [WIN_SIZE-1:0][3:0] retries;
  } job_t;

  typedef enum logic [1:0] {
    CPL_PICK,
    CPL_WAIT,
    CPL_READ,
    CPL_OUT
  } cpl_state_e;

  job_t                      push_job;
  job_t                      job;
  logic                      job_valid;
  logic                      job_pop;
  logic                      in_ready;
  cpl_state_e                state_q;
  logic       [WIN_SIZE-1:0] pending_q;
  logic                      loaded_q;
  logic       [WIN_SIZE-1:0] pending_offset;
  logic       [   WIN_W-1:0] first;
  logic                      any;
  logic       [    SN_W-1:0] sn_q;
  logic       [   WIN_W-1:0] index_q;
  logic                      unused_in_ready;

  assign push_job = '{
          session: push_session,
          epoch: push_epoch,
          gen: push_gen,
          station: push_station,
          base: push_base,
          ok_mask: push_ok_mask,
          drop_mask: push_drop_mask,
          ok_status: push_ok_status,
          drop_status: push_drop_status,
          retries: push_retries
      };

  clm_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(DEPTH)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (in_ready),
      .in_data  (push_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (count)
  );

  // Credits at issue keep the queue from overflowing
  assign unused_in_ready = ^{in_ready, rec_rd_data.key, rec_rd_data.sec_words, rec_rd_data.on_air, rec_rd_data.expiry_us,
      rec_rd_data.no_expiry};

  // Find the next resolved MPDU in sequence order
  always_comb begin
    logic [WIN_SIZE-1:0] mask;
    mask = loaded_q ? pending_q : (job.ok_mask | job.drop_mask);
    pending_offset = (mask >> job.base[WIN_W-1:0]) |
        (mask << (WIN_W'(WIN_SIZE) - job.base[WIN_W-1:0]));
    any = (pending_offset != '0);
    first = '0;
    for (int k = WIN_SIZE - 1; k >= 0; k--) begin
      if (pending_offset[k]) begin
        first = WIN_W'(k);
      end
    end
  end

  assign rec_rd_req = (state_q == CPL_PICK) && job_valid && any;
  assign rec_rd_addr = {job.session, job.base[WIN_W-1:0] + first};
  assign job_pop = (state_q == CPL_PICK) && job_valid && !any;
  assign idle = (state_q == CPL_PICK) && !job_valid;

  // Read each record, then offer its completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= CPL_PICK;
      pending_q <= '0;
      loaded_q  <= 1'b0;
      sn_q      <= '0;
      index_q   <= '0;
    end else begin
      case (state_q)
        CPL_PICK: begin
          if (job_pop) begin
            loaded_q <= 1'b0;
          end else if (rec_rd_req && rec_rd_grant) begin
            if (!loaded_q) begin
              pending_q <= job.ok_mask | job.drop_mask;
              loaded_q  <= 1'b1;
            end
            sn_q    <= job.base + SN_W'(first);
            index_q <= job.base[WIN_W-1:0] + first;
            state_q <= CPL_WAIT;
          end
        end

        // Wait out the registered RAM address
        CPL_WAIT: begin
          state_q <= CPL_READ;
        end
        CPL_READ: begin
          state_q <= CPL_OUT;
        end
        default: begin
          if (dma_tba_cpl_ready) begin
            pending_q[index_q] <= 1'b0;
            state_q <= CPL_PICK;
          end
        end
      endcase
    end
  end

  // Build the completion from the record
  always_ff @(posedge clk) begin
    if (state_q == CPL_READ) begin
      tba_dma_cpl <= '0;
      tba_dma_cpl.txq.is_session <= (job.session >= QUEUE_ID_W'(AC_NUM));
      tba_dma_cpl.txq.session <= (job.session >= QUEUE_ID_W'(AC_NUM)) ?
          SESS_W'(job.session - QUEUE_ID_W'(AC_NUM)) : SESS_W'(job.session);
      tba_dma_cpl.desc_index <= rec_rd_data.desc_index;
      tba_dma_cpl.msdus <= rec_rd_data.msdus;
      tba_dma_cpl.mpdu_len <= rec_rd_data.mpdu_len;
      tba_dma_cpl.cpl.tsf_low <= tsf_low;
      tba_dma_cpl.cpl.cookie <= rec_rd_data.cookie;
      tba_dma_cpl.cpl.msdus <= 16'(rec_rd_data.msdus);
      tba_dma_cpl.cpl.ring <= 9'(job.session);
      tba_dma_cpl.cpl.retries <= job.retries[index_q];
      tba_dma_cpl.cpl.status <= job.ok_mask[index_q] ? job.ok_status : job.drop_status;
      tba_dma_cpl.cpl.sn <= sn_q;
      tba_dma_cpl.ring_epoch <= job.epoch;
      tba_dma_cpl.session_gen <= job.gen;
      tba_dma_cpl.window_sn <= job.base;
      // Name the session's station as the MPDUs resolved, ahead of any rewrite of the entry
      if (job.session >= QUEUE_ID_W'(AC_NUM)) begin
        tba_dma_cpl.station <= job.station;
      end else begin
        tba_dma_cpl.cpl.status <= ring_status[job.session[1:0]][sn_q[RING_WIN_W-1:0]];
        tba_dma_cpl.cpl.sn <= ring_air_sn[job.session[1:0]][sn_q[RING_WIN_W-1:0]];
        tba_dma_cpl.station_known <= ring_station_known[job.session[1:0]][sn_q[RING_WIN_W-1:0]];
        tba_dma_cpl.station <= ring_station[job.session[1:0]][sn_q[RING_WIN_W-1:0]];
      end
    end
  end

  assign tba_dma_cpl_valid = (state_q == CPL_OUT);

endmodule
