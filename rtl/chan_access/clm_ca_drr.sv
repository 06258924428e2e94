// Deficit round robin over the queues of each category

module clm_ca_drr
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
    input logic [US_W-1:0] drr_quantum_us,

    // Queue activity
    input logic         dma_ca_qevent_valid,
    input queue_event_t dma_ca_qevent,
    input logic         tba_ca_qevent_valid,
    input queue_event_t tba_ca_qevent,

    // Plan requests
    output logic                   ca_agg_plan_req_valid,
    output plan_req_t              ca_agg_plan_req,
    input  logic                   agg_ca_plan_req_ready,
    input  logic      [AC_NUM-1:0] agg_ca_plan_valid,
    input  logic                   agg_ca_plan_empty_valid,
    input  ac_e                    agg_ca_plan_empty,
    input  logic                   ca_agg_start_valid,
    input  ac_e                    ca_agg_start_ac,

    // MPDUs sent as zero-length delimiters
    input logic   agg_ca_late_valid,
    input queue_t agg_ca_late_txq,

    // Budget and charge from the exchange
    input logic [AC_NUM-1:0][CYC_W-1:0] budget_cycles,
    input logic [AC_NUM-1:0]            budget_continuation,
    input logic [AC_NUM-1:0]            hold,
    input logic                         charge_valid,
    input ac_e                          charge_ac,
    input logic [ CYC_W-1:0]            charge_cycles,

    // Append queue state for the checker
    output logic [1:0] append_overflow
);

  localparam int unsigned QUEUES = AC_NUM + build_sessions(SMALL_BUILD);
  localparam int unsigned QUEUE_ID_W = $clog2(QUEUES);
  localparam int unsigned DEFICIT_W = 27;
  localparam int unsigned APPEND_W = QUEUE_ID_W + 2;
  localparam int unsigned APPEND_DEPTH = 4;

  typedef enum logic [1:0] {
    PICK_IDLE,
    PICK_EVAL,
    PICK_REQUEST
  } pick_state_e;

  typedef struct packed {
    logic [QUEUE_ID_W-1:0] queue_id;
    ac_e                   ac;
  } append_t;

  // Per-queue work flags
  logic        [            QUEUES-1:0]                 dma_work_q;
  logic        [            QUEUES-1:0]                 tba_work_q;
  logic        [            QUEUES-1:0]                 listed_q;
  logic        [            QUEUES-1:0]                 fresh_q;
  logic        [            QUEUES-1:0]                 woken_q;

  // Per-category lists and the served head
  logic        [            AC_NUM-1:0][QUEUE_ID_W-1:0] head_q;
  logic        [            AC_NUM-1:0][QUEUE_ID_W-1:0] tail_q;
  logic        [            AC_NUM-1:0]                 nonempty_q;
  logic        [            AC_NUM-1:0]                 cached_q;
  logic        [            AC_NUM-1:0][ DEFICIT_W-1:0] deficit_q;
  logic        [            AC_NUM-1:0]                 requested_q;
  logic        [            AC_NUM-1:0]                 empty_pending_q;
  logic        [            AC_NUM-1:0]                 plan_out_q;
  logic        [            AC_NUM-1:0]                 late_seen_q;
  logic        [            AC_NUM-1:0]                 yield_q;
  logic        [         DEFICIT_W-1:0]                 quantum_cycles_q;

  // Pick pipeline
  pick_state_e                                          pick_state_q;
  ac_e                                                  pick_ac_q;
  logic        [        QUEUE_ID_W-1:0]                 pick_queue_q;
  logic        [            AC_NUM-1:0]                 need;
  logic                                                 pick_start;
  ac_e                                                  pick_ac;

  // Next-pointer and deficit RAM ports
  logic                                                 next_wr_en;
  logic        [        QUEUE_ID_W-1:0]                 next_wr_addr;
  logic        [        QUEUE_ID_W-1:0]                 next_wr_data;
  logic        [        QUEUE_ID_W-1:0]                 next_rd_data;
  logic                                                 deficit_wr_en;
  logic        [        QUEUE_ID_W-1:0]                 deficit_wr_addr;
  logic        [         DEFICIT_W-1:0]                 deficit_wr_data;
  logic        [         DEFICIT_W-1:0]                 deficit_rd_data;
  logic                                                 next_wr_en_q;
  logic        [        QUEUE_ID_W-1:0]                 next_wr_addr_q;
  logic        [        QUEUE_ID_W-1:0]                 next_wr_data_q;
  logic        [        QUEUE_ID_W-1:0]                 next_fwd;

  // Event decode
  logic        [        QUEUE_ID_W-1:0]                 dma_index;
  logic        [        QUEUE_ID_W-1:0]                 tba_index;
  logic                                                 dma_active;
  logic                                                 tba_active;
  logic                                                 dma_push;
  logic                                                 tba_push;
  logic                                                 dma_in_ready;
  logic                                                 tba_in_ready;
  logic                                                 dma_out_valid;
  logic                                                 tba_out_valid;
  append_t                                              dma_out;
  append_t                                              tba_out;
  logic                                                 dma_pop;
  logic        [$clog2(APPEND_DEPTH):0]                 dma_append_count;
  logic        [$clog2(APPEND_DEPTH):0]                 tba_append_count;
  logic                                                 unused_append_state;
  logic                                                 tba_pop;

  // List operations of this cycle
  logic                                                 remove_valid;
  ac_e                                                  remove_ac;
  logic                                                 rotate_valid;
  logic                                                 drop_valid;
  logic                                                 relist_valid;
  logic        [             CYC_W-1:0]                 request_budget_q;
  logic                                                 request_continuation_q;
  logic                                                 append_valid;
  append_t                                              append;
  logic                                                 serve;
  logic                                                 yield_now;
  logic        [        QUEUE_ID_W-1:0]                 late_index;
  logic        [         DEFICIT_W-1:0]                 eval_deficit;
  logic                                                 quantum_zero;

  function automatic logic [QUEUE_ID_W-1:0] queue_index(input queue_t txq);
    return txq.is_session ? QUEUE_ID_W'(txq.session) + QUEUE_ID_W'(AC_NUM) :
        QUEUE_ID_W'(txq.session[1:0]);
  endfunction

  function automatic queue_t queue_of(input logic [QUEUE_ID_W-1:0] index);
    queue_t txq;
    txq.is_session = (index >= QUEUE_ID_W'(AC_NUM));
    txq.session = txq.is_session ? SESS_W'(index - QUEUE_ID_W'(AC_NUM)) : SESS_W'(index);
    return txq;
  endfunction

  // Convert the quantum to cycles, at least one microsecond
  assign quantum_zero = (drr_quantum_us == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_cycles_q <= DEFICIT_W'(CYC_PER_US);
    end else if (quantum_zero) begin
      quantum_cycles_q <= DEFICIT_W'(CYC_PER_US);
    end else begin
      quantum_cycles_q <= DEFICIT_W'({drr_quantum_us, 8'd0}) + DEFICIT_W'({drr_quantum_us, 6'd0});
    end
  end

  // Decode queue events
  assign dma_index = queue_index(dma_ca_qevent.txq);
  assign tba_index = queue_index(tba_ca_qevent.txq);

  // Queue a newly active queue for its list, once
  always_comb begin
    logic dma_free;
    logic tba_free;
    dma_active = dma_ca_qevent.has_work ||
        ((tba_ca_qevent_valid && (tba_index == dma_index)) ?
        tba_ca_qevent.has_work : tba_work_q[dma_index]);
    tba_active = tba_ca_qevent.has_work ||
        ((dma_ca_qevent_valid && (tba_index == dma_index)) ?
        dma_ca_qevent.has_work : dma_work_q[tba_index]);
    dma_free = !listed_q[dma_index] || (drop_valid && (pick_queue_q == dma_index));
    tba_free = !listed_q[tba_index] || (drop_valid && (pick_queue_q == tba_index));
    dma_push = dma_ca_qevent_valid && dma_active && dma_free;
    tba_push = tba_ca_qevent_valid && tba_active && tba_free &&
        !(dma_push && (tba_index == dma_index));
  end

  assign append_overflow = {tba_push && !tba_in_ready, dma_push && !dma_in_ready};

  clm_fifo #(
      .WIDTH(APPEND_W),
      .DEPTH(APPEND_DEPTH)
  ) u_dma_append (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_push),
      .in_ready (dma_in_ready),
      .in_data  ({dma_index, dma_ca_qevent.ac}),
      .out_valid(dma_out_valid),
      .out_ready(dma_pop),
      .out_data (dma_out),
      .count    (dma_append_count)
  );

  clm_fifo #(
      .WIDTH(APPEND_W),
      .DEPTH(APPEND_DEPTH)
  ) u_tba_append (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tba_push),
      .in_ready (tba_in_ready),
      .in_data  ({tba_index, tba_ca_qevent.ac}),
      .out_valid(tba_out_valid),
      .out_ready(tba_pop),
      .out_data (tba_out),
      .count    (tba_append_count)
  );

  // Leave the station fields and fill levels to the checker
  assign unused_append_state = ^{dma_ca_qevent.station, tba_ca_qevent.station,
      dma_append_count, tba_append_count};

  // Track work and list membership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_work_q <= '0;
      tba_work_q <= '0;
      listed_q   <= '0;
      fresh_q    <= '0;
      woken_q    <= '0;
    end else begin
      if (dma_ca_qevent_valid) begin
        dma_work_q[dma_index] <= dma_ca_qevent.has_work;
      end
      if (tba_ca_qevent_valid) begin
        tba_work_q[tba_index] <= tba_ca_qevent.has_work;
      end
      if (drop_valid) begin
        listed_q[pick_queue_q] <= 1'b0;
      end
      if (pick_state_q == PICK_EVAL) begin
        fresh_q[pick_queue_q] <= 1'b0;
      end
      if (serve || relist_valid) begin
        woken_q[pick_queue_q] <= 1'b0;
      end
      if (relist_valid) begin
        fresh_q[pick_queue_q] <= 1'b1;
      end
      if (dma_ca_qevent_valid && dma_active && listed_q[dma_index]) begin
        woken_q[dma_index] <= 1'b1;
      end
      if (tba_ca_qevent_valid && tba_active && listed_q[tba_index]) begin
        woken_q[tba_index] <= 1'b1;
      end
      if (dma_push && dma_in_ready) begin
        listed_q[dma_index] <= 1'b1;
        fresh_q[dma_index]  <= 1'b1;
      end
      if (tba_push && tba_in_ready) begin
        listed_q[tba_index] <= 1'b1;
        fresh_q[tba_index]  <= 1'b1;
      end
    end
  end

  // Track the plan the aggregator holds for each category, from its offer to its start or empty
  // report. A plan withdrawn for a rebuild is still held.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_out_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if ((ca_agg_start_valid && (ca_agg_start_ac == ac_e'(c))) ||
            (agg_ca_plan_empty_valid && (agg_ca_plan_empty == ac_e'(c)))) begin
          plan_out_q[c] <= 1'b0;
        end else if (agg_ca_plan_valid[c]) begin
          plan_out_q[c] <= 1'b1;
        end
      end
    end
  end

  // Choose a category that needs a plan, highest first. A category on hold waits for the charge
  // of its last PPDU, because an earlier pick would read a deficit that is about to change.
  always_comb begin
    pick_start = 1'b0;
    pick_ac = AC_BK;
    for (int c = 0; c < AC_NUM; c++) begin
      need[c] = nonempty_q[c] && !hold[c] && !requested_q[c] &&
          (empty_pending_q[c] || !plan_out_q[c]);
      if (need[c]) begin
        pick_start = (pick_state_q == PICK_IDLE);
        pick_ac = ac_e'(c);
      end
    end
  end

  // Forward a next pointer written while it was read
  assign next_fwd = (next_wr_en_q && (next_wr_addr_q == pick_queue_q)) ?
      next_wr_data_q : next_rd_data;

  // Evaluate the head: drop it, give it a new round, or serve it. Only the planner's empty report
  // drops a queue, because descriptors it has read but not planned no longer show as ring work.
  always_comb begin
    if (cached_q[pick_ac_q]) begin
      eval_deficit = deficit_q[pick_ac_q];
    end else if (fresh_q[pick_queue_q]) begin
      eval_deficit = quantum_cycles_q;
    end else begin
      eval_deficit = deficit_rd_data + quantum_cycles_q;
    end
    remove_valid = 1'b0;
    rotate_valid = 1'b0;
    relist_valid = 1'b0;
    serve = 1'b0;
    yield_now = 1'b0;
    if (pick_state_q == PICK_EVAL) begin
      if (empty_pending_q[pick_ac_q]) begin
        // Move a head that got work after its plan was asked for to the tail, because the
        // empty report may predate that work and a drop would park the queue
        remove_valid = 1'b1;
        rotate_valid = woken_q[pick_queue_q];
        relist_valid = woken_q[pick_queue_q];
      end else if (yield_q[pick_ac_q]) begin
        remove_valid = 1'b1;
        rotate_valid = 1'b1;
        yield_now = 1'b1;
      end else if (!eval_deficit[DEFICIT_W-1] && (eval_deficit != '0)) begin
        serve = 1'b1;
      end else begin
        remove_valid = 1'b1;
        rotate_valid = 1'b1;
      end
    end
    remove_ac  = pick_ac_q;
    drop_valid = remove_valid && !rotate_valid;
  end

  // Take one append per cycle, a rotation first
  always_comb begin
    dma_pop = 1'b0;
    tba_pop = 1'b0;
    append_valid = 1'b0;
    append = '0;
    if (rotate_valid) begin
      append_valid = 1'b1;
      append.queue_id = pick_queue_q;
      append.ac = pick_ac_q;
    end else if (dma_out_valid) begin
      append_valid = 1'b1;
      append = dma_out;
      dma_pop = 1'b1;
    end else if (tba_out_valid) begin
      append_valid = 1'b1;
      append = tba_out;
      tba_pop = 1'b1;
    end
  end

  // Link an append behind the tail that stays after a removal
  always_comb begin
    next_wr_en   = 1'b0;
    next_wr_addr = tail_q[append.ac];
    next_wr_data = append.queue_id;
    if (append_valid) begin
      if (remove_valid && (remove_ac == append.ac)) begin
        next_wr_en = (head_q[remove_ac] != tail_q[remove_ac]);
      end else begin
        next_wr_en = nonempty_q[append.ac];
      end
    end
  end

  // Update heads and tails
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      nonempty_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        logic removed_last;
        removed_last = remove_valid && (remove_ac == ac_e'(c)) && (head_q[c] == tail_q[c]);
        if (remove_valid && (remove_ac == ac_e'(c)) && !removed_last) begin
          head_q[c] <= next_fwd;
        end
        if (append_valid && (append.ac == ac_e'(c))) begin
          tail_q[c] <= append.queue_id;
          if (!nonempty_q[c] || removed_last) begin
            head_q[c] <= append.queue_id;
          end
          nonempty_q[c] <= 1'b1;
        end else if (removed_last) begin
          nonempty_q[c] <= 1'b0;
        end
      end
    end
  end

  // Write back the deficit of a head that moves to the tail. A head that yields gives up what is
  // left of its turn, because a queue whose data keeps failing would otherwise gain a quantum at
  // every visit without spending it.
  always_comb begin
    deficit_wr_en   = rotate_valid;
    deficit_wr_addr = pick_queue_q;
    deficit_wr_data = (yield_now && !eval_deficit[DEFICIT_W-1]) ? '0 : eval_deficit;
  end

  // End the turn of a head that sent an MPDU as zero-length delimiters, its data late or its
  // buffer read failed. The report arrives after the head's next plan was asked for, so it is
  // taken at that plan's start and the head yields at the pick after it. The other queues of
  // the category then send while the failed MPDU waits for its retry.
  assign late_index = queue_index(agg_ca_late_txq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_seen_q <= '0;
      yield_q     <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (remove_valid && (remove_ac == ac_e'(c))) begin
          late_seen_q[c] <= 1'b0;
          yield_q[c]     <= 1'b0;
        end else begin
          if (ca_agg_start_valid && (ca_agg_start_ac == ac_e'(c))) begin
            yield_q[c]     <= yield_q[c] || late_seen_q[c];
            late_seen_q[c] <= 1'b0;
          end
          if (agg_ca_late_valid && cached_q[c] && (head_q[c] == late_index)) begin
            late_seen_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // Keep the deficit of the served head in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cached_q  <= '0;
      deficit_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (serve && (pick_ac_q == ac_e'(c))) begin
          cached_q[c]  <= 1'b1;
          deficit_q[c] <= eval_deficit;
        end else if (remove_valid && (remove_ac == ac_e'(c))) begin
          cached_q[c] <= 1'b0;
        end else if (charge_valid && (charge_ac == ac_e'(c))) begin
          deficit_q[c] <= deficit_q[c] - DEFICIT_W'(charge_cycles);
        end
      end
    end
  end

  // Sequence the pick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_state_q <= PICK_IDLE;
      pick_ac_q    <= AC_BK;
      pick_queue_q <= '0;
    end else begin
      case (pick_state_q)
        PICK_IDLE: begin
          if (pick_start) begin
            pick_state_q <= PICK_EVAL;
            pick_ac_q    <= pick_ac;
            pick_queue_q <= head_q[pick_ac];
          end
        end
        PICK_EVAL: begin
          pick_state_q <= serve ? PICK_REQUEST : PICK_IDLE;
        end
        default: begin
          if (agg_ca_plan_req_ready) begin
            pick_state_q <= PICK_IDLE;
          end
        end
      endcase
    end
  end

  // Request the plan of the served head
  assign ca_agg_plan_req_valid = (pick_state_q == PICK_REQUEST);

  always_comb begin
    ca_agg_plan_req.ac = pick_ac_q;
    ca_agg_plan_req.txq = queue_of(pick_queue_q);
    ca_agg_plan_req.budget_cycles = request_budget_q;
    ca_agg_plan_req.continuation = request_continuation_q;
  end

  // Hold the budget while the request waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_budget_q       <= '0;
      request_continuation_q <= 1'b0;
    end else if (serve) begin
      request_budget_q       <= budget_cycles[pick_ac_q];
      request_continuation_q <= budget_continuation[pick_ac_q];
    end
  end

  // Mark requests until the plan is ready or reported empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested_q     <= '0;
      empty_pending_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (ca_agg_plan_req_valid && agg_ca_plan_req_ready && (pick_ac_q == ac_e'(c))) begin
          requested_q[c] <= 1'b1;
        end else if (agg_ca_plan_valid[c] ||
            (agg_ca_plan_empty_valid && (agg_ca_plan_empty == ac_e'(c)))) begin
          requested_q[c] <= 1'b0;
        end

        if (agg_ca_plan_empty_valid && (agg_ca_plan_empty == ac_e'(c))) begin
          empty_pending_q[c] <= 1'b1;
        end else if (remove_valid && (remove_ac == ac_e'(c))) begin
          empty_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // Record the forwarded write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_wr_en_q   <= 1'b0;
      next_wr_addr_q <= '0;
      next_wr_data_q <= '0;
    end else begin
      next_wr_en_q   <= next_wr_en;
      next_wr_addr_q <= next_wr_addr;
      next_wr_data_q <= next_wr_data;
    end
  end

  clm_ram_1r1w #(
      .WIDTH(QUEUE_ID_W),
      .DEPTH(QUEUES)
  ) u_next_ram (
      .clk    (clk),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data),
      .rd_en  (pick_start),
      .rd_addr(head_q[pick_ac]),
      .rd_data(next_rd_data)
  );

  clm_ram_1r1w #(
      .WIDTH(DEFICIT_W),
      .DEPTH(QUEUES)
  ) u_deficit_ram (
      .clk    (clk),
      .wr_en  (deficit_wr_en),
      .wr_addr(deficit_wr_addr),
      .wr_data(deficit_wr_data),
      .rd_en  (pick_start),
      .rd_addr(head_q[pick_ac]),
      .rd_data(deficit_rd_data)
  );

endmodule
