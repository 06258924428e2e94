// Host DMA transmit ring table

module clm_dma_ring
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Doorbells of transmit rings, never refused
    input logic                    top_ring_doorbell_valid,
    input logic [      RING_W-1:0] top_ring_doorbell_ring,
    input logic [RING_INDEX_W-1:0] top_ring_doorbell_index,

    // Ring and session table writes for transmit rings
    input  logic                  top_ring_setup_valid,
    output logic                  ring_top_setup_ready,
    input  logic                  top_ring_setup_session,
    input  logic [    RING_W-1:0] top_ring_setup_ring,
    input  logic [TBL_DATA_W-1:0] top_ring_setup_data,

    // Table reads of any ring
    input  logic                      top_ring_read_valid,
    output logic                      ring_top_read_ready,
    input  logic         [RING_W-1:0] top_ring_read_ring,
    input  dma_ring_rd_t              top_ring_read_other,
    output logic                      ring_top_read_valid,
    output dma_ring_rd_t              ring_top_read_data,

    // Descriptor fetch requests
    input  logic      agg_ring_fetch_valid,
    output logic      ring_agg_fetch_ready,
    input  desc_req_t agg_ring_fetch,

    // Descriptor jobs toward the read engine
    input  logic [             3:0] desc_ring_job_count,
    output logic                    ring_desc_job_valid,
    output logic [      RING_W-1:0] ring_desc_job_ring,
    output logic [RING_INDEX_W-1:0] ring_desc_job_index,
    output logic [             3:0] ring_desc_job_count,
    output logic [  AXI_ADDR_W-1:9] ring_desc_job_base,
    output logic [             3:0] ring_desc_job_size_exp,

    // Consumer index after a completion write
    input  logic                    cpl_ring_done_valid,
    output logic                    ring_cpl_done_ready,
    input  logic [      RING_W-1:0] cpl_ring_done_ring,
    input  logic [RING_INDEX_W-1:0] cpl_ring_done_index,
    input  logic [        SN_W-1:0] cpl_ring_done_sn,
    input  logic [             5:0] cpl_ring_done_msdus,
    input  logic [RING_EPOCH_W-1:0] cpl_ring_done_epoch,
    input  logic [  SESS_GEN_W-1:0] cpl_ring_done_gen,
    input  logic [        SN_W-1:0] cpl_ring_done_window_sn,

    // Category ring restarts by a table write
    output logic                    dma_ring_restart_valid,
    output logic [             1:0] dma_ring_restart_ring,
    output logic [RING_EPOCH_W-1:0] dma_ring_restart_epoch,

    // Queue events toward channel access
    output logic         dma_ca_qevent_valid,
    output queue_event_t dma_ca_qevent
);

  localparam int unsigned TX_RINGS = AC_NUM + (SMALL_BUILD ? 16 : 256);
  localparam int unsigned TX_RING_W = $clog2(TX_RINGS);
  localparam int unsigned JOB_FIFO_DEPTH = 4;
  localparam int unsigned STEP_FIFO_DEPTH = 4;
  localparam int unsigned STEP_COUNT_W = $clog2(STEP_FIFO_DEPTH) + 1;
  localparam int unsigned DONE_WIN = 64;
  localparam int unsigned DONE_WIN_W = $clog2(DONE_WIN);

  typedef enum logic [2:0] {
    OP_DOORBELL = 3'd0,
    OP_SETUP    = 3'd1,
    OP_SESSION  = 3'd2,
    OP_READ     = 3'd3,
    OP_DONE     = 3'd5,
    OP_FETCH    = 3'd6,
    OP_STEP     = 3'd7
  } ring_op_e;

  // One RAM word per transmit ring
  typedef struct packed {
    logic [AXI_ADDR_W-1:9]   base;
    logic [3:0]              size_exp;
    logic [STA_W-1:0]        station;
    ac_e                     ac;
    logic [RING_INDEX_W-1:0] producer;
    logic [RING_INDEX_W-1:0] fetch;
    logic [RING_INDEX_W-1:0] consumer;
    // Session rings: SN at the consumer, and completions written ahead of it
    logic                            window_unset;
    logic [SESS_GEN_W-1:0]           window_gen;
    logic [SN_W-1:0]                 consumer_sn;
    logic [DONE_WIN-1:0]             done;
    logic [DONE_WIN-1:0][5:0]        done_msdus;
  } ring_word_t;

  localparam int unsigned WORD_W = $bits(ring_word_t);

  logic           [    TX_RINGS-1:0] ring_valid_q;
  logic           [      AC_NUM-1:0][RING_EPOCH_W-1:0] epoch_q;
  logic           [RING_EPOCH_W-1:0] epoch_s0;
  logic           [RING_EPOCH_W-1:0] epoch_s1;
  logic                              restart_s1;

  ring_op_e                          op_s0;
  logic                              op_valid_s0;
  logic           [      RING_W-1:0] ring_s0;
  logic           [RING_INDEX_W-1:0] index_s0;
  logic           [        SN_W-1:0] sn_s0;
  logic           [             5:0] msdus_s0;
  logic           [  SESS_GEN_W-1:0] gen_s0;
  logic           [        SN_W-1:0] window_sn_s0;
  logic                              fetch_room;
  logic                              done_room;

  ring_op_e                          op_s1;
  logic                              op_valid_s1;
  logic           [      RING_W-1:0] ring_s1;
  logic           [RING_INDEX_W-1:0] index_s1;
  logic           [        SN_W-1:0] sn_s1;
  logic           [             5:0] msdus_s1;
  logic           [  SESS_GEN_W-1:0] gen_s1;
  logic           [        SN_W-1:0] window_sn_s1;
  logic           [  TBL_DATA_W-1:0] data_s1;
  desc_req_t                         fetch_s1;
  dma_ring_rd_t                      other_s1;

  logic                              ram_wr_en;
  ring_word_t                        ram_wr_data;
  logic           [      WORD_W-1:0] ram_rd_data;
  logic                              forward_valid_q;
  logic           [      RING_W-1:0] forward_ring_q;
  ring_word_t                        forward_word_q;

  ring_word_t                        word_s1;
  ring_word_t                        next_word_s1;
  logic           [   TX_RING_W-1:0] slot_s1;
  logic                              is_tx_s1;
  logic                              valid_s1;
  logic           [RING_INDEX_W-1:0] avail_s1;
  logic           [             3:0] count_s1;
  logic           [RING_INDEX_W-1:0] consumer_step_s1;
  logic                              work_old_s1;
  logic                              work_new_s1;
  logic                              next_valid_s1;
  ring_entry_t                       setup_entry_s1;
  tx_sess_entry_t                    session_entry_s1;
  logic                              session_ring_s1;
  logic                              session_done_s1;
  logic                              rebase_s1;
  logic           [        SN_W-1:0] head_sn_s1;
  logic           [    DONE_WIN-1:0] done_kept_s1;
  logic           [        SN_W-1:0] done_offset_s1;
  logic                              done_in_window_s1;
  logic           [    DONE_WIN-1:0] done_merged_s1;
  logic           [DONE_WIN-1:0][5:0] msdus_merged_s1;
  logic           [  DONE_WIN_W-1:0] head_slot_s1;
  logic                              head_done_s1;
  logic                              step_more_s1;

  logic                              step_push;
  logic                              step_in_ready;
  logic                              step_valid;
  logic           [      RING_W-1:0] step_ring;
  logic           [  STEP_COUNT_W-1:0] step_count;

  logic                              job_load;

  // Pick one operation, doorbells first
  assign fetch_room = (32'(desc_ring_job_count) + 32'(op_valid_s1 && (op_s1 == OP_FETCH))
                       + 32'(ring_desc_job_valid)) < JOB_FIFO_DEPTH;

  // Take a completion only once the steps of the one before are done. A completion of a later
  // setup empties the window, so it must not overtake the last MPDUs of the earlier setup.
  assign done_room = (step_count == '0) &&
                     !(op_valid_s1 && ((op_s1 == OP_DONE) || (op_s1 == OP_STEP)));

  always_comb begin
    op_valid_s0 = 1'b1;
    op_s0 = OP_DOORBELL;
    ring_s0 = top_ring_doorbell_ring;
    index_s0 = top_ring_doorbell_index;
    sn_s0 = cpl_ring_done_sn;
    msdus_s0 = cpl_ring_done_msdus;
    epoch_s0 = cpl_ring_done_epoch;
    gen_s0 = cpl_ring_done_gen;
    window_sn_s0 = cpl_ring_done_window_sn;
    ring_top_setup_ready = 1'b0;
    ring_top_read_ready = 1'b0;
    ring_cpl_done_ready = 1'b0;
    ring_agg_fetch_ready = 1'b0;
    if (top_ring_doorbell_valid) begin
      op_s0 = OP_DOORBELL;
    end else if (top_ring_setup_valid) begin
      op_s0 = top_ring_setup_session ? OP_SESSION : OP_SETUP;
      ring_s0 = top_ring_setup_ring;
      ring_top_setup_ready = 1'b1;
    end else if (top_ring_read_valid) begin
      op_s0 = OP_READ;
      ring_s0 = top_ring_read_ring;
      ring_top_read_ready = 1'b1;
    end else if (step_valid) begin
      op_s0 = OP_STEP;
      ring_s0 = step_ring;
    end else if (cpl_ring_done_valid && done_room) begin
      op_s0 = OP_DONE;
      ring_s0 = cpl_ring_done_ring;
      index_s0 = cpl_ring_done_index;
      ring_cpl_done_ready = 1'b1;
    end else if (agg_ring_fetch_valid && fetch_room) begin
      op_s0 = OP_FETCH;
      ring_s0 = agg_ring_fetch.txq.is_session ? RING_W'(agg_ring_fetch.txq.session) + RING_W'(AC_NUM)
                                              : RING_W'(agg_ring_fetch.txq.session[1:0]);
      ring_agg_fetch_ready = 1'b1;
    end else begin
      op_valid_s0 = 1'b0;
    end
  end

  // Register the operation into the compute stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= op_valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s0) begin
      op_s1 <= op_s0;
      ring_s1 <= ring_s0;
      index_s1 <= index_s0;
      sn_s1 <= sn_s0;
      msdus_s1 <= msdus_s0;
      epoch_s1 <= epoch_s0;
      gen_s1 <= gen_s0;
      window_sn_s1 <= window_sn_s0;
      data_s1 <= top_ring_setup_data;
      fetch_s1 <= agg_ring_fetch;
      other_s1 <= top_ring_read_other;
    end
  end

  // Ring words
  clm_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(TX_RINGS)
  ) u_ram (
      .clk(clk),
      .wr_en(op_valid_s1 && ram_wr_en),
      .wr_addr(TX_RING_W'(ring_s1)),
      .wr_data(ram_wr_data),
      .rd_en(op_valid_s0 && (32'(ring_s0) < TX_RINGS)),
      .rd_addr(TX_RING_W'(ring_s0)),
      .rd_data(ram_rd_data)
  );

  // Take the word written in the previous cycle over the RAM output. The RAM
  // returns an unknown word when one address is read and written together.
  assign word_s1 = (forward_valid_q && (forward_ring_q == ring_s1)) ? forward_word_q : ring_word_t'(ram_rd_data);

  assign slot_s1 = TX_RING_W'(ring_s1);
  assign is_tx_s1 = (32'(ring_s1) < TX_RINGS);
  assign valid_s1 = is_tx_s1 && ring_valid_q[slot_s1];
  assign avail_s1 = word_s1.producer - word_s1.fetch;

  // Never move the consumer index of a category ring back
  assign consumer_step_s1 = index_s1 - word_s1.consumer;

  // Session rings resolve out of ring order. Mark each written completion by
  // its SN, and move the consumer past the MPDU at its SN only when that
  // MPDU is done, one MPDU per operation. MPDUs take SNs in ring order.
  assign session_ring_s1 = (32'(ring_s1) >= AC_NUM);

  // Restart the window at the first completion of a later setup. Every completion of the
  // earlier setup is written before it, so the earlier MPDUs have all been passed by then, and
  // the window start that came with it is the first SN of its setup.
  assign session_done_s1 = (op_s1 == OP_DONE) && session_ring_s1;
  assign rebase_s1 = session_done_s1 && (word_s1.window_unset || (gen_s1 != word_s1.window_gen));
  assign head_sn_s1 = rebase_s1 ? window_sn_s1 : word_s1.consumer_sn;
  assign done_kept_s1 = rebase_s1 ? '0 : word_s1.done;

  assign done_offset_s1 = sn_s1 - head_sn_s1;
  assign done_in_window_s1 = (32'(done_offset_s1) < DONE_WIN);
  assign head_slot_s1 = head_sn_s1[DONE_WIN_W-1:0];

  always_comb begin
    done_merged_s1  = done_kept_s1;
    msdus_merged_s1 = word_s1.done_msdus;
    if ((op_s1 == OP_DONE) && done_in_window_s1) begin
      done_merged_s1[sn_s1[DONE_WIN_W-1:0]]  = 1'b1;
      msdus_merged_s1[sn_s1[DONE_WIN_W-1:0]] = msdus_s1;
    end
  end

  assign head_done_s1 = done_merged_s1[head_slot_s1];
  assign step_more_s1 = head_done_s1 && done_merged_s1[head_slot_s1+1'b1];
  assign work_old_s1 = valid_s1 && (session_ring_s1 ? (avail_s1 != '0) :
                                                    (word_s1.producer != word_s1.consumer));
  assign setup_entry_s1 = ring_entry_t'(data_s1[$bits(ring_entry_t)-1:0]);
  assign session_entry_s1 = tx_sess_entry_t'(data_s1[$bits(tx_sess_entry_t)-1:0]);

  // Clip a new fetch to the descriptors the host has posted
  always_comb begin
    if (fetch_s1.refetch) begin
      count_s1 = fetch_s1.count;
    end else if (avail_s1 < RING_INDEX_W'(fetch_s1.count)) begin
      count_s1 = avail_s1[3:0];
    end else begin
      count_s1 = fetch_s1.count;
    end
    if (!valid_s1) begin
      count_s1 = '0;
    end
  end

  // Compute the new word and flags
  always_comb begin
    next_word_s1 = word_s1;
    next_valid_s1 = valid_s1;
    ram_wr_en = 1'b0;
    case (op_s1)
      OP_DOORBELL: begin
        next_word_s1.producer = index_s1;
        ram_wr_en = valid_s1;
      end
      OP_SETUP: begin
        next_word_s1.base = setup_entry_s1.base[AXI_ADDR_W-1:9];
        next_word_s1.size_exp = setup_entry_s1.size_exp;
        next_word_s1.producer = '0;
        next_word_s1.fetch = '0;
        next_word_s1.consumer = '0;
        next_word_s1.done = '0;
        next_word_s1.window_unset = 1'b1;
        next_valid_s1 = setup_entry_s1.valid && is_tx_s1;
        ram_wr_en = is_tx_s1;
      end
      // Keep the window of the earlier setup, whose completions can still follow. A ring with
      // every fetched descriptor completed has none left, so its next completion sets the window.
      OP_SESSION: begin
        next_word_s1.station = session_entry_s1.station;
        next_word_s1.ac = tid_to_ac(session_entry_s1.tid);
        if (word_s1.consumer == word_s1.fetch) begin
          next_word_s1.window_unset = 1'b1;
        end
        ram_wr_en = is_tx_s1;
      end
      OP_DONE, OP_STEP: begin
        if (!session_ring_s1) begin
          if ((op_s1 == OP_DONE) && (consumer_step_s1[RING_INDEX_W-1] == 1'b0) &&
              (epoch_s1 == epoch_q[ring_s1[1:0]])) begin
            next_word_s1.consumer = index_s1;
          end
        end else begin
          next_word_s1.done = done_merged_s1;
          next_word_s1.done_msdus = msdus_merged_s1;
          next_word_s1.consumer_sn = head_sn_s1;
          if (op_s1 == OP_DONE) begin
            next_word_s1.window_unset = 1'b0;
            next_word_s1.window_gen = gen_s1;
          end
          if (head_done_s1) begin
            next_word_s1.done[head_slot_s1] = 1'b0;
            next_word_s1.consumer = word_s1.consumer + RING_INDEX_W'(msdus_merged_s1[head_slot_s1]);
            next_word_s1.consumer_sn = head_sn_s1 + 1'b1;
          end
        end
        ram_wr_en = valid_s1;
      end
      OP_FETCH: begin
        if (!fetch_s1.refetch) begin
          next_word_s1.fetch = word_s1.fetch + RING_INDEX_W'(count_s1);
        end
        ram_wr_en = valid_s1 && !fetch_s1.refetch;
      end
      default: begin
      end
    endcase
    ram_wr_data = next_word_s1;
  end

  // A category ring has work until every posted descriptor is completed
  assign work_new_s1 = next_valid_s1 &&
                       (session_ring_s1 ? (next_word_s1.producer != next_word_s1.fetch) :
                                          (next_word_s1.producer != next_word_s1.consumer));

  // Queue another step while the MPDU after the consumer is also done
  assign step_push = op_valid_s1 && ((op_s1 == OP_DONE) || (op_s1 == OP_STEP)) && valid_s1 &&
                     session_ring_s1 && step_more_s1;

  clm_fifo #(
      .WIDTH(RING_W),
      .DEPTH(STEP_FIFO_DEPTH)
  ) u_steps (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step_push),
      .in_ready(step_in_ready),
      .in_data(ring_s1),
      .out_valid(step_valid),
      .out_ready(op_valid_s0 && (op_s0 == OP_STEP)),
      .out_data(step_ring),
      .count(step_count)
  );

  // Map a TID to its access category
  function automatic ac_e tid_to_ac(input logic [TID_W-1:0] tid);
    case (tid[2:0])
      3'd1, 3'd2: return AC_BK;
      3'd4, 3'd5: return AC_VI;
      3'd6, 3'd7: return AC_VO;
      default: return AC_BE;
    endcase
  endfunction

  // Count the restarts of each category ring. A completion of a frame read before the last
  // restart is still written, but leaves the new ring's consumer index alone.
  assign restart_s1 = op_valid_s1 && (op_s1 == OP_SETUP) && (32'(ring_s1) < AC_NUM);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
      dma_ring_restart_valid <= 1'b0;
      dma_ring_restart_ring <= '0;
      dma_ring_restart_epoch <= '0;
    end else begin
      dma_ring_restart_valid <= restart_s1;
      if (restart_s1) begin
        epoch_q[ring_s1[1:0]] <= epoch_q[ring_s1[1:0]] + 1'b1;
        dma_ring_restart_ring <= ring_s1[1:0];
        dma_ring_restart_epoch <= epoch_q[ring_s1[1:0]] + 1'b1;
      end
    end
  end

  // Keep valid flags in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid_q <= '0;
    end else if (op_valid_s1 && is_tx_s1) begin
      ring_valid_q[slot_s1] <= next_valid_s1;
    end
  end

  // Hold the last write for forwarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= op_valid_s1 && ram_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1 && ram_wr_en) begin
      forward_ring_q <= ring_s1;
      forward_word_q <= next_word_s1;
    end
  end

  // Issue descriptor jobs
  assign job_load = op_valid_s1 && (op_s1 == OP_FETCH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_desc_job_valid <= 1'b0;
    end else begin
      ring_desc_job_valid <= job_load;
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      ring_desc_job_ring <= ring_s1;
      ring_desc_job_index <= fetch_s1.refetch ? fetch_s1.index : word_s1.fetch;
      ring_desc_job_count <= count_s1;
      ring_desc_job_base <= word_s1.base;
      ring_desc_job_size_exp <= word_s1.size_exp;
    end
  end

  // Report queues that gain or lose descriptors. A completion on a category ring that leaves
  // descriptors behind reports again, so that a queue dropped while its fetch was held is listed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_ca_qevent_valid <= 1'b0;
    end else begin
      dma_ca_qevent_valid <= op_valid_s1 && is_tx_s1 && ((work_old_s1 != work_new_s1) ||
                             ((op_s1 == OP_DONE) && !session_ring_s1 && work_new_s1));
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1) begin
      dma_ca_qevent.txq.is_session <= (32'(ring_s1) >= AC_NUM);
      dma_ca_qevent.txq.session <= SESS_W'(ring_s1 - RING_W'(AC_NUM));
      dma_ca_qevent.station <= next_word_s1.station;
      dma_ca_qevent.ac <= (32'(ring_s1) >= AC_NUM) ? next_word_s1.ac : ac_e'(ring_s1[1:0]);
      dma_ca_qevent.has_work <= work_new_s1;
      if (32'(ring_s1) < AC_NUM) begin
        dma_ca_qevent.txq.session <= SESS_W'(ring_s1);
        dma_ca_qevent.station <= '0;
      end
    end
  end

  // Answer table reads in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_top_read_valid <= 1'b0;
    end else begin
      ring_top_read_valid <= op_valid_s1 && (op_s1 == OP_READ);
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s1 && (op_s1 == OP_READ)) begin
      ring_top_read_data <= other_s1;
      if (is_tx_s1) begin
        ring_top_read_data <= '0;
      end
      if (valid_s1) begin
        ring_top_read_data.ring.valid <= 1'b1;
        ring_top_read_data.ring.base <= {word_s1.base, 9'd0};
        ring_top_read_data.ring.size_exp <= word_s1.size_exp;
        ring_top_read_data.host_index <= word_s1.producer;
        ring_top_read_data.hw_index <= word_s1.consumer;
      end
    end
  end

endmodule
