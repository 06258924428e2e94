// Event counters

module clm_regs_count
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Counter events
    input  logic          tba_reg_cnt_tx_valid,
    input  cnt_tx_event_t tba_reg_cnt_tx,
    input  logic          dma_reg_cnt_rx_valid,
    input  cnt_rx_event_t dma_reg_cnt_rx,
    output logic          count_dma_rx_ready,
    input  cnt_ac_event_t ca_reg_cnt_ac,

    // Error events kept here
    input logic [              1:0] top_count_ecc_uncorr,
    input logic                     top_count_replay,
    input logic [              1:0] top_count_mic_fail,
    input logic [CNT_DMA_ERR_W-1:0] top_count_dma_error,

    // Station of each transmit session, from table writes
    input logic                                           top_count_sess_wr_valid,
    input logic [$clog2(build_sessions(SMALL_BUILD))-1:0] top_count_sess_wr_index,
    input logic [                              STA_W-1:0] top_count_sess_wr_station,

    // Host reads and clears, one of each at a time
    input  logic                   top_count_read_valid,
    input  logic                   top_count_read_station_space,
    input  logic [      STA_W-1:0] top_count_read_station,
    input  logic [CNT_INDEX_W-1:0] top_count_read_index,
    input  logic                   top_count_clear_valid,
    input  logic                   top_count_clear_station_space,
    input  logic [      STA_W-1:0] top_count_clear_station,
    input  logic [CNT_INDEX_W-1:0] top_count_clear_index,
    output logic                   count_top_read_done,
    output logic [           31:0] count_top_read_data,
    output logic                   count_top_clear_busy,
    output logic                   count_top_ready
);

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned STA_ADDR_W = $clog2(STATIONS);
  localparam int unsigned SESS_ADDR_W = $clog2(SESSIONS);
  localparam int unsigned SWEEP_LEN = (STATIONS > SESSIONS) ? STATIONS : SESSIONS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN);
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned MERGE_MAX = 255;
  localparam int unsigned MERGE_W = 8;
  localparam int unsigned RETRY_SUM_W = 12;
  localparam int unsigned OCTET_SUM_W = 22;

  // Counters of one station, in one RAM word
  localparam int unsigned STA_COUNTERS = 7;
  localparam int unsigned STA_TX_MPDUS = 0;
  localparam int unsigned STA_TX_OCTETS = 1;
  localparam int unsigned STA_TX_RETRIES = 2;
  localparam int unsigned STA_TX_DROPS = 3;
  localparam int unsigned STA_BA_MISSED = 4;
  localparam int unsigned STA_RX_MPDUS = 5;
  localparam int unsigned STA_RX_OCTETS = 6;

  // Counters kept in flops
  localparam int unsigned FLAT_ECC_UNCORR = 0;
  localparam int unsigned FLAT_REPLAY = 1;
  localparam int unsigned FLAT_MIC_FAIL = 2;
  localparam int unsigned FLAT_DMA_ERR = 3;
  localparam int unsigned FLAT_TXOP_WON = 4;
  localparam int unsigned FLAT_COLLISION = FLAT_TXOP_WON + AC_NUM;
  localparam int unsigned FLAT_RTS_FAIL = FLAT_COLLISION + AC_NUM;
  localparam int unsigned FLAT_TIMEOUT = FLAT_RTS_FAIL + AC_NUM;
  localparam int unsigned FLAT_FOREIGN = FLAT_TIMEOUT + AC_NUM;
  localparam int unsigned FLAT_COUNTERS = FLAT_FOREIGN + AC_NUM;

  typedef logic [STA_COUNTERS-1:0][COUNTER_W-1:0] sta_row_t;

  typedef struct packed {
    logic             known;
    logic [STA_W-1:0] station;
  } sess_station_t;

  typedef enum logic [2:0] {
    OP_TX,
    OP_RX,
    OP_BA,
    OP_READ,
    OP_CLEAR
  } op_kind_e;

  typedef struct packed {
    op_kind_e               kind;
    logic [SESS_W-1:0]      session;
    logic [STA_W-1:0]       station;
    logic [CNT_INDEX_W-1:0] index;
    logic [MERGE_W-1:0]     delivered;
    logic [MERGE_W-1:0]     dropped;
    logic [RETRY_SUM_W-1:0] retries;
    logic [OCTET_SUM_W-1:0] octets;
  } op_t;

  typedef struct packed {
    op_kind_e               kind;
    logic [STA_W-1:0]       station;
    logic [CNT_INDEX_W-1:0] index;
    logic [MERGE_W-1:0]     delivered;
    logic [MERGE_W-1:0]     dropped;
    logic [RETRY_SUM_W-1:0] retries;
    logic [OCTET_SUM_W-1:0] octets;
  } upd_t;

  // Events of one source and one session or station, merged into one update
  typedef struct packed {
    logic                   via_session;
    logic [SESS_W-1:0]      session;
    logic [STA_W-1:0]       station;
    logic [MERGE_W-1:0]     delivered;
    logic [MERGE_W-1:0]     dropped;
    logic [RETRY_SUM_W-1:0] retries;
    logic [OCTET_SUM_W-1:0] octets;
  } tx_entry_t;

  typedef struct packed {
    logic [STA_W-1:0]       station;
    logic [MERGE_W-1:0]     delivered;
    logic [MERGE_W-1:0]     dropped;
    logic [RETRY_SUM_W-1:0] retries;
    logic [OCTET_SUM_W-1:0] octets;
  } tx_queued_t;

  typedef struct packed {
    logic [STA_W-1:0]       station;
    logic [MERGE_W-1:0]     delivered;
    logic [OCTET_SUM_W-1:0] octets;
  } rx_entry_t;

  // -------------------------------------------------------------------
  // Reset sweep
  // -------------------------------------------------------------------

  logic               sweep_active_q;
  logic [SWEEP_W-1:0] sweep_index_q;

  // Clear both RAMs before the port opens, because their contents are not trusted after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_index_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == SWEEP_W'(SWEEP_LEN - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign count_top_ready = !sweep_active_q;

  // -------------------------------------------------------------------
  // Event queues
  // -------------------------------------------------------------------

  tx_entry_t                         tx_in;
  tx_queued_t                        tx_queued;
  tx_queued_t                        tx_head;
  tx_entry_t                         tx_hold_q;
  logic                              tx_hold_valid_q;
  logic                              tx_merge;
  rx_entry_t                         rx_in;
  rx_entry_t                         rx_head;
  rx_entry_t                         rx_hold_q;
  logic                              rx_hold_valid_q;
  logic                              rx_merge;
  logic                              rx_can_merge;
  logic                              rx_room;
  logic       [          SESS_W-1:0] ba_head;
  logic                              tx_push;
  logic                              rx_push;
  logic                              ba_push;
  logic                              tx_in_ready;
  logic                              rx_in_ready;
  logic                              ba_in_ready;
  logic                              tx_valid;
  logic                              rx_valid;
  logic                              ba_valid;
  logic                              tx_pop;
  logic                              rx_pop;
  logic                              ba_pop;
  logic       [$clog2(FIFO_DEPTH):0] tx_level;
  logic       [$clog2(FIFO_DEPTH):0] rx_level;
  logic       [$clog2(FIFO_DEPTH):0] ba_level;

  // Keep session completions, category ring completions that name a
  // station, and delivered MPDUs of stations in the build. A session
  // completion carries the station its MPDU was sent to.
  assign tx_push = tba_reg_cnt_tx_valid && (32'(tba_reg_cnt_tx.station) < STATIONS) &&
      (tba_reg_cnt_tx.txq.is_session ? (32'(tba_reg_cnt_tx.txq.session) < SESSIONS) :
                                       tba_reg_cnt_tx.station_known);
  assign tx_in = '{
          via_session: tba_reg_cnt_tx.txq.is_session,
          session: tba_reg_cnt_tx.txq.session,
          station: tba_reg_cnt_tx.station,
          delivered: MERGE_W'(tba_reg_cnt_tx.status == TXS_OK),
          dropped: MERGE_W'(tba_reg_cnt_tx.status != TXS_OK),
          retries: RETRY_SUM_W'(tba_reg_cnt_tx.retries),
          octets: (tba_reg_cnt_tx.status == TXS_OK) ? OCTET_SUM_W'(tba_reg_cnt_tx.octets) : '0
      };
  assign rx_push = dma_reg_cnt_rx_valid && (dma_reg_cnt_rx.status == RXS_OK)
      && (32'(dma_reg_cnt_rx.station) < STATIONS);
  assign rx_in = '{
          station: dma_reg_cnt_rx.station,
          delivered: MERGE_W'(1),
          octets: OCTET_SUM_W'(dma_reg_cnt_rx.octets)
      };

  // Hold each event one cycle before its queue. While the queue is full, a
  // later event of the same session or station is added to the held one, so
  // a block ack that completes a whole window, or a release of a whole
  // window, costs the pipeline one update.
  assign tx_merge = tx_push && tx_hold_valid_q && !tx_in_ready
      && (tx_hold_q.via_session == tx_in.via_session)
      && (!tx_in.via_session || (tx_hold_q.session == tx_in.session))
      && (tx_hold_q.station == tx_in.station)
      && ((9'(tx_hold_q.delivered) + 9'(tx_hold_q.dropped)) < 9'(MERGE_MAX));
  assign rx_can_merge = rx_hold_valid_q && (rx_hold_q.station == rx_in.station)
      && (rx_hold_q.delivered < MERGE_W'(MERGE_MAX));
  assign rx_merge = rx_push && !rx_in_ready && rx_can_merge;

  // Hold back a receive completion that could be neither queued nor merged.
  // Receive completions are the only source that can come every cycle, so
  // they take the cycles the other sources leave.
  assign rx_room = !rx_hold_valid_q || rx_in_ready || rx_can_merge;
  assign count_dma_rx_ready = rx_room || (dma_reg_cnt_rx.status != RXS_OK)
      || (32'(dma_reg_cnt_rx.station) >= STATIONS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_hold_valid_q <= 1'b0;
      rx_hold_valid_q <= 1'b0;
    end else begin
      if (!tx_hold_valid_q || tx_in_ready) begin
        tx_hold_valid_q <= tx_push;
      end
      if (!rx_hold_valid_q || rx_in_ready) begin
        rx_hold_valid_q <= rx_push;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_push && (!tx_hold_valid_q || tx_in_ready)) begin
      tx_hold_q <= tx_in;
    end else if (tx_merge) begin
      tx_hold_q.delivered <= tx_hold_q.delivered + tx_in.delivered;
      tx_hold_q.dropped <= tx_hold_q.dropped + tx_in.dropped;
      tx_hold_q.retries <= tx_hold_q.retries + tx_in.retries;
      tx_hold_q.octets <= tx_hold_q.octets + tx_in.octets;
    end
    if (rx_push && (!rx_hold_valid_q || rx_in_ready)) begin
      rx_hold_q <= rx_in;
    end else if (rx_merge) begin
      rx_hold_q.delivered <= rx_hold_q.delivered + rx_in.delivered;
      rx_hold_q.octets <= rx_hold_q.octets + rx_in.octets;
    end
  end
  assign ba_push = ca_reg_cnt_ac.session_timeout && ca_reg_cnt_ac.session_timeout_txq.is_session
      && (32'(ca_reg_cnt_ac.session_timeout_txq.session) < SESSIONS);

  // Queue the counts without the session, which only the merge compares
  assign tx_queued = '{
          station: tx_hold_q.station,
          delivered: tx_hold_q.delivered,
          dropped: tx_hold_q.dropped,
          retries: tx_hold_q.retries,
          octets: tx_hold_q.octets
      };

  clm_fifo #(
      .WIDTH($bits(tx_queued_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_tx_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tx_hold_valid_q),
      .in_ready (tx_in_ready),
      .in_data  (tx_queued),
      .out_valid(tx_valid),
      .out_ready(tx_pop),
      .out_data (tx_head),
      .count    (tx_level)
  );

  clm_fifo #(
      .WIDTH($bits(rx_entry_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_rx_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_hold_valid_q),
      .in_ready (rx_in_ready),
      .in_data  (rx_hold_q),
      .out_valid(rx_valid),
      .out_ready(rx_pop),
      .out_data (rx_head),
      .count    (rx_level)
  );

  clm_fifo #(
      .WIDTH(SESS_W),
      .DEPTH(FIFO_DEPTH)
  ) u_ba_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ba_push),
      .in_ready (ba_in_ready),
      .in_data  (ca_reg_cnt_ac.session_timeout_txq.session),
      .out_valid(ba_valid),
      .out_ready(ba_pop),
      .out_data (ba_head),
      .count    (ba_level)
  );

  // -------------------------------------------------------------------
  // Host requests
  // -------------------------------------------------------------------

  logic                   read_pending_q;
  logic                   clear_pending_q;
  logic                   read_first_q;
  logic [      STA_W-1:0] read_station_q;
  logic [CNT_INDEX_W-1:0] read_index_q;
  logic [      STA_W-1:0] clear_station_q;
  logic [CNT_INDEX_W-1:0] clear_index_q;
  logic                   pick_read;
  logic                   pick_clear;

  // Hold station requests until the pipeline takes them. A clear written
  // earlier goes ahead of a later read, and a read in the same cycle goes first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q  <= 1'b0;
      clear_pending_q <= 1'b0;
      read_first_q    <= 1'b0;
    end else begin
      if (top_count_read_valid && top_count_read_station_space) begin
        read_pending_q <= 1'b1;
        read_first_q <= top_count_clear_valid && top_count_clear_station_space || !clear_pending_q;
      end else if (pick_read) begin
        read_pending_q <= 1'b0;
      end
      if (top_count_clear_valid && top_count_clear_station_space) begin
        clear_pending_q <= 1'b1;
      end else if (pick_clear) begin
        clear_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (top_count_read_valid) begin
      read_station_q <= top_count_read_station;
      read_index_q   <= top_count_read_index;
    end
    if (top_count_clear_valid) begin
      clear_station_q <= top_count_clear_station;
      clear_index_q   <= top_count_clear_index;
    end
  end

  assign count_top_clear_busy = clear_pending_q;

  // -------------------------------------------------------------------
  // Pick stage: one operation a cycle, host first
  // -------------------------------------------------------------------

  logic p_valid_q;
  op_t  p_op_q;
  op_t  pick_op;
  logic pick_valid;
  logic mirror_rd_en;

  assign pick_read = !sweep_active_q && read_pending_q && (!clear_pending_q || read_first_q);
  assign pick_clear = !sweep_active_q && clear_pending_q && !pick_read;
  // Receive events go last, because only they can come every cycle and they merge while they wait
  assign tx_pop = !sweep_active_q && !read_pending_q && !clear_pending_q && tx_valid;
  assign ba_pop = !sweep_active_q && !read_pending_q && !clear_pending_q && !tx_valid && ba_valid;
  assign rx_pop = !sweep_active_q && !read_pending_q && !clear_pending_q && !tx_valid && !ba_valid
      && rx_valid;
  assign pick_valid = pick_read || pick_clear || tx_pop || rx_pop || ba_pop;

  always_comb begin
    pick_op = '0;
    pick_op.kind = OP_BA;
    pick_op.session = ba_head;
    if (pick_read) begin
      pick_op.kind = OP_READ;
      pick_op.station = read_station_q;
      pick_op.index = read_index_q;
    end else if (pick_clear) begin
      pick_op.kind = OP_CLEAR;
      pick_op.station = clear_station_q;
      pick_op.index = clear_index_q;
    end else if (tx_pop) begin
      pick_op.kind = OP_TX;
      pick_op.station = tx_head.station;
      pick_op.delivered = tx_head.delivered;
      pick_op.dropped = tx_head.dropped;
      pick_op.retries = tx_head.retries;
      pick_op.octets = tx_head.octets;
    end else if (rx_pop) begin
      pick_op.kind = OP_RX;
      pick_op.station = rx_head.station;
      pick_op.delivered = rx_head.delivered;
      pick_op.octets = rx_head.octets;
    end
  end

  // Look up the station only for session timeouts, since completions carry theirs
  assign mirror_rd_en = pick_valid && (pick_op.kind == OP_BA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      p_op_q <= pick_op;
    end
  end

  // -------------------------------------------------------------------
  // Session to station map
  // -------------------------------------------------------------------

  logic                            mirror_wr_en;
  logic          [SESS_ADDR_W-1:0] mirror_wr_addr;
  sess_station_t                   mirror_wr_data;
  sess_station_t                   mirror_rd_data;
  logic                            mirror_last_valid_q;
  logic          [SESS_ADDR_W-1:0] mirror_last_addr_q;
  sess_station_t                   mirror_last_data_q;

  assign mirror_wr_en = sweep_active_q ? (32'(sweep_index_q) < SESSIONS) : top_count_sess_wr_valid;
  assign mirror_wr_addr = sweep_active_q ? SESS_ADDR_W'(sweep_index_q) : top_count_sess_wr_index;
  assign mirror_wr_data = sweep_active_q ? '0 : '{
          known: 1'b1,
          station: top_count_sess_wr_station
      };

  clm_ram_1r1w #(
      .WIDTH($bits(sess_station_t)),
      .DEPTH(SESSIONS)
  ) u_mirror (
      .clk    (clk),
      .rd_en  (mirror_rd_en),
      .rd_addr(SESS_ADDR_W'(pick_op.session)),
      .rd_data(mirror_rd_data),
      .wr_en  (mirror_wr_en),
      .wr_addr(mirror_wr_addr),
      .wr_data(mirror_wr_data)
  );

  // Keep the last map write, for a read of the same entry in that cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_last_valid_q <= 1'b0;
    end else begin
      mirror_last_valid_q <= mirror_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (mirror_wr_en) begin
      mirror_last_addr_q <= mirror_wr_addr;
      mirror_last_data_q <= mirror_wr_data;
    end
  end

  // -------------------------------------------------------------------
  // Map stage: find the station and read its counters
  // -------------------------------------------------------------------

  sess_station_t             map_entry;
  logic                      map_known;
  logic          [STA_W-1:0] map_station;
  logic                      m_valid_q;
  upd_t                      m_op_q;
  logic                      sta_rd_en;

  assign map_entry = (mirror_last_valid_q
      && (mirror_last_addr_q == SESS_ADDR_W'(p_op_q.session))) ?
      mirror_last_data_q : mirror_rd_data;
  assign map_known = (p_op_q.kind != OP_BA) || map_entry.known;
  assign map_station = (p_op_q.kind == OP_BA) ? map_entry.station : p_op_q.station;
  assign sta_rd_en = p_valid_q && map_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= sta_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (sta_rd_en) begin
      m_op_q <= '{
          kind: p_op_q.kind,
          station: map_station,
          index: p_op_q.index,
          delivered: p_op_q.delivered,
          dropped: p_op_q.dropped,
          retries: p_op_q.retries,
          octets: p_op_q.octets
      };
    end
  end

  // -------------------------------------------------------------------
  // Update stage: add and write back
  // -------------------------------------------------------------------

  sta_row_t                  sta_rd_data;
  sta_row_t                  row_old;
  sta_row_t                  row_new;
  logic                      sta_wr_en;
  logic     [STA_ADDR_W-1:0] sta_wr_addr;
  sta_row_t                  sta_wr_data;
  logic                      last_wr_valid_q;
  logic     [     STA_W-1:0] last_wr_station_q;
  sta_row_t                  last_wr_row_q;
  logic                      read_done_q;
  logic     [          31:0] read_data_q;
  logic     [          31:0] flat_read_data;
  logic                      flat_read;

  clm_ram_1r1w #(
      .WIDTH($bits(sta_row_t)),
      .DEPTH(STATIONS)
  ) u_counters (
      .clk    (clk),
      .rd_en  (sta_rd_en),
      .rd_addr(STA_ADDR_W'(map_station)),
      .rd_data(sta_rd_data),
      .wr_en  (sta_wr_en),
      .wr_addr(sta_wr_addr),
      .wr_data(sta_wr_data)
  );

  // Take the row written in the last cycle, because the RAM read of that cycle missed it
  assign row_old = (last_wr_valid_q && (last_wr_station_q == m_op_q.station)) ?
      last_wr_row_q : sta_rd_data;

  always_comb begin
    row_new = row_old;
    case (m_op_q.kind)
      OP_TX: begin
        row_new[STA_TX_MPDUS]   = row_old[STA_TX_MPDUS] + COUNTER_W'(m_op_q.delivered);
        row_new[STA_TX_OCTETS]  = row_old[STA_TX_OCTETS] + COUNTER_W'(m_op_q.octets);
        row_new[STA_TX_RETRIES] = row_old[STA_TX_RETRIES] + COUNTER_W'(m_op_q.retries);
        row_new[STA_TX_DROPS]   = row_old[STA_TX_DROPS] + COUNTER_W'(m_op_q.dropped);
      end
      OP_RX: begin
        row_new[STA_RX_MPDUS]  = row_old[STA_RX_MPDUS] + COUNTER_W'(m_op_q.delivered);
        row_new[STA_RX_OCTETS] = row_old[STA_RX_OCTETS] + COUNTER_W'(m_op_q.octets);
      end
      OP_BA: begin
        row_new[STA_BA_MISSED] = row_old[STA_BA_MISSED] + COUNTER_W'(1);
      end
      OP_CLEAR: begin
        row_new[m_op_q.index[2:0]] = '0;
      end
      default: ;
    endcase
  end

  assign sta_wr_en = sweep_active_q ? (32'(sweep_index_q) < STATIONS) :
      (m_valid_q && (m_op_q.kind != OP_READ));
  assign sta_wr_addr = sweep_active_q ? STA_ADDR_W'(sweep_index_q) : STA_ADDR_W'(m_op_q.station);
  assign sta_wr_data = sweep_active_q ? '0 : row_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_valid_q <= 1'b0;
    end else begin
      last_wr_valid_q <= sta_wr_en && !sweep_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sta_wr_en) begin
      last_wr_station_q <= m_op_q.station;
      last_wr_row_q <= row_new;
    end
  end

  // -------------------------------------------------------------------
  // Counters in flops
  // -------------------------------------------------------------------

  logic [FLAT_COUNTERS-1:0][2:0] flat_add;
  logic [FLAT_COUNTERS-1:0] flat_clear;
  logic [COUNTER_W-1:0] flat_q[FLAT_COUNTERS];

  // Add up the events of the cycle, as several DMA errors can end together
  always_comb begin
    flat_add = '0;
    flat_add[FLAT_ECC_UNCORR] = 3'(top_count_ecc_uncorr[0]) + 3'(top_count_ecc_uncorr[1]);
    flat_add[FLAT_REPLAY] = 3'(top_count_replay);
    flat_add[FLAT_MIC_FAIL] = 3'(top_count_mic_fail[0]) + 3'(top_count_mic_fail[1]);
    for (int k = 0; k < CNT_DMA_ERR_W; k++) begin
      flat_add[FLAT_DMA_ERR] = flat_add[FLAT_DMA_ERR] + 3'(top_count_dma_error[k]);
    end
    for (int ac = 0; ac < AC_NUM; ac++) begin
      flat_add[FLAT_TXOP_WON+ac]  = 3'(ca_reg_cnt_ac.txop_won[ac]);
      flat_add[FLAT_COLLISION+ac] = 3'(ca_reg_cnt_ac.internal_collision[ac]);
      flat_add[FLAT_RTS_FAIL+ac]  = 3'(ca_reg_cnt_ac.rts_fail[ac]);
      flat_add[FLAT_TIMEOUT+ac]   = 3'(ca_reg_cnt_ac.response_timeout[ac]);
      flat_add[FLAT_FOREIGN+ac]   = 3'(ca_reg_cnt_ac.foreign_ignored[ac]);
    end
  end

  // Count an event after a clear in the same cycle
  for (genvar i = 0; i < FLAT_COUNTERS; i++) begin : g_flat
    assign flat_clear[i] = top_count_clear_valid && !top_count_clear_station_space
        && (top_count_clear_index == CNT_INDEX_W'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flat_q[i] <= '0;
      end else if (flat_clear[i] || (flat_add[i] != '0)) begin
        flat_q[i] <= (flat_clear[i] ? '0 : flat_q[i]) + COUNTER_W'(flat_add[i]);
      end
    end
  end

  assign flat_read = top_count_read_valid && !top_count_read_station_space;
  assign flat_read_data = (32'(top_count_read_index) < FLAT_COUNTERS) ?
      flat_q[top_count_read_index] : '0;

  // -------------------------------------------------------------------
  // Read answers
  // -------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= flat_read || (m_valid_q && (m_op_q.kind == OP_READ));
    end
  end

  always_ff @(posedge clk) begin
    if (flat_read) begin
      read_data_q <= flat_read_data;
    end else if (m_valid_q && (m_op_q.kind == OP_READ)) begin
      read_data_q <= row_old[m_op_q.index[2:0]];
    end
  end

  assign count_top_read_done = read_done_q;
  assign count_top_read_data = read_data_q;

endmodule
