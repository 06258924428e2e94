// Crypto key cache, PN allocation and replay counters

module clm_crypto_keys
  import clm_pkg::*;
  import clm_crypto_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Key table writes
    input  logic    reg_cry_tbl_wr_valid,
    input  tbl_wr_t reg_cry_tbl_wr,
    output logic    cry_reg_tbl_wr_ready,

    // Slot state reads
    input  logic                   reg_cry_tbl_rd_valid,
    input  logic [TBL_INDEX_W-1:0] reg_cry_tbl_rd_index,
    output logic                   cry_reg_tbl_rd_ready,
    output logic                   cry_reg_tbl_rd_valid,
    output logic [ TBL_DATA_W-1:0] cry_reg_tbl_rd_data,

    // Key reads of the transmit (0) and receive (1) engines
    input  logic     [1:0]                 key_req_valid,
    output logic     [1:0]                 key_req_ready,
    input  logic     [1:0][KEY_SLOT_W-1:0] key_req_slot,
    output logic     [1:0]                 key_rsp_valid,
    output key_rsp_t                       key_rsp,

    // PN allocation
    input  logic                     agg_cry_pn_req_valid,
    output logic                     cry_agg_pn_req_ready,
    input  logic    [KEY_SLOT_W-1:0] agg_cry_pn_req_slot,
    output logic                     cry_agg_pn_valid,
    output pn_rsp_t                  cry_agg_pn,

    // Slot state for the planner
    input  logic       [KEY_SLOT_W-1:0] agg_cry_key_slot,
    output key_state_t                  cry_agg_key_state,
    input  logic       [KEY_SLOT_W-1:0] agg_cry_bld_slot,
    output key_state_t                  cry_agg_bld_state,
    input  logic       [KEY_SLOT_W-1:0] agg_cry_frm_slot,
    output key_state_t                  cry_agg_frm_state,
    output logic                        cry_agg_key_write_valid,
    output logic       [KEY_SLOT_W-1:0] cry_agg_key_write_slot,

    // Pairwise slots of one station, for the receive drain
    input  logic [STA_W-1:0] dma_cry_key_station,
    output logic [      1:0] cry_dma_key_valid,
    output logic             cry_dma_group_key_valid,

    // Replay check
    input  logic           ror_cry_replay_valid,
    output logic           cry_ror_replay_ready,
    input  replay_req_t    ror_cry_replay,
    output logic           cry_ror_replay_answer_valid,
    output replay_answer_e cry_ror_replay_answer
);

  localparam int unsigned SLOTS = build_key_slots(SMALL_BUILD);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COUNTERS = SLOTS * TIDS;
  localparam int unsigned COUNTER_W = $clog2(COUNTERS);
  localparam int unsigned LAP_PERIOD_W = 25;

  logic                                             open_q;
  logic           [       SLOTS-1:0]                valid_q;
  logic           [       SLOTS-1:0][KEY_GEN_W-1:0] gen_q;
  logic           [       SLOTS-1:0]                gcmp_q;
  logic           [       SLOTS-1:0]                spp_q;
  logic                                             state_in_range;
  logic                                             bld_in_range;
  logic                                             frm_in_range;
  logic                                             drain_in_range;
  logic           [             1:0][  BLOCK_W-1:0] stage_key_q;

  // Table writes
  logic                                             key_half_write;
  logic                                             ctrl_write;
  logic                                             ctrl_take;
  logic                                             ctrl_in_range;
  logic                                             ctrl_lap_full;
  key_ctrl_t                                        ctrl;

  // Generation laps
  logic           [LAP_PERIOD_W-1:0]                lap_timer_q;
  logic                                             lap_turn;
  logic           [       SLOTS-1:0][KEY_GEN_W-1:0] lap_now_q;
  logic           [       SLOTS-1:0][KEY_GEN_W-1:0] lap_floor_q;

  // PN pipeline
  logic                                             take_pn;
  logic                                             take_in_range;
  logic                                             pn_valid_q;
  logic                                             pn_commit_q;
  logic                                             pn_range_q;
  logic           [      SLOT_W-1:0]                pn_slot_q;
  key_ctrl_t                                        pn_ctrl_q;
  logic           [        PN_W-1:0]                pn_rd_data;
  logic           [        PN_W-1:0]                pn_current;
  logic                                             pn_wr_en;
  logic           [        PN_W-1:0]                pn_wr_data;
  logic                                             pn_last_valid_q;
  logic           [      SLOT_W-1:0]                pn_last_slot_q;
  logic           [        PN_W-1:0]                pn_last_data_q;
  logic                                             pn_rsp_valid_q;
  pn_rsp_t                                          pn_rsp_q;
  logic                                             state_read;
  logic                                             state_read_q;
  logic                                             state_rsp_valid_q;
  key_read_t                                        state_rsp_q;
  logic                                             unused_rd_index;

  // Key RAM
  logic                                             key_grant_rx;
  logic                                             key_turn_q;
  logic                                             key_rd_en;
  logic           [      SLOT_W-1:0]                key_rd_slot;
  logic                                             key_rd_in_range;
  key_entry_t                                       key_rd_data;
  key_entry_t                                       key_wr_data;
  logic           [             1:0]                key_pending_q;
  logic                                             key_range_q;
  logic           [      SLOT_W-1:0]                key_slot_q;
  logic                                             key_bypass_q;
  key_entry_t                                       key_bypass_data_q;

  // Replay pipeline
  logic                                             sweep_q;
  logic           [       TID_W-1:0]                sweep_tid_q;
  logic           [      SLOT_W-1:0]                sweep_slot_q;
  logic                                             replay_take;
  logic                                             replay_in_range;
  logic           [   COUNTER_W-1:0]                replay_index;
  logic                                             rp_valid_q;
  logic                                             rp_range_q;
  logic           [   COUNTER_W-1:0]                rp_index_q;
  replay_req_t                                      rp_req_q;
  logic           [        PN_W-1:0]                rp_rd_data;
  logic           [        PN_W-1:0]                rp_counter;
  logic                                             rp_current;
  logic                                             rp_pass;
  logic                                             rp_last_valid_q;
  logic           [   COUNTER_W-1:0]                rp_last_index_q;
  logic           [        PN_W-1:0]                rp_last_data_q;
  logic                                             rp_wr_en;
  logic           [   COUNTER_W-1:0]                rp_wr_index;
  logic           [        PN_W-1:0]                rp_wr_data;
  logic                                             answer_valid_q;
  replay_answer_e                                   answer_q;

  // Open the ports one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Table writes: key halves are staged, the control word writes the slot
  assign key_half_write = reg_cry_tbl_wr_valid && (reg_cry_tbl_wr.table_id == TBL_KEY);
  assign ctrl_write = reg_cry_tbl_wr_valid && (reg_cry_tbl_wr.table_id == TBL_KEY_CTRL);
  assign ctrl_take = ctrl_write && open_q && !sweep_q && !pn_commit_q && !rp_valid_q &&
                     !ctrl_lap_full;
  assign ctrl_in_range = (32'(reg_cry_tbl_wr.index) < SLOTS);
  assign ctrl_lap_full = ctrl_in_range &&
                         (gen_q[SLOT_W'(reg_cry_tbl_wr.index)] + 1'b1 ==
                          lap_floor_q[SLOT_W'(reg_cry_tbl_wr.index)]);
  assign ctrl = key_ctrl_t'(reg_cry_tbl_wr.data[$bits(key_ctrl_t)-1:0]);
  assign cry_reg_tbl_wr_ready = open_q && (ctrl_write ? ctrl_take : 1'b1);

  always_ff @(posedge clk) begin
    if (key_half_write && open_q) begin
      stage_key_q[reg_cry_tbl_wr.index[TBL_INDEX_W-1]] <= reg_cry_tbl_wr.data;
    end
  end

  // PN pipeline: a slot write, a state read or a take enters, in that order. A state read
  // passes the pipeline without a write, so that it sees every earlier take.
  assign state_read = reg_cry_tbl_rd_valid && open_q && !ctrl_take;
  assign cry_reg_tbl_rd_ready = state_read;
  assign take_pn = agg_cry_pn_req_valid && cry_agg_pn_req_ready;
  assign cry_agg_pn_req_ready = open_q && !ctrl_take && !state_read;
  assign take_in_range = (32'(agg_cry_pn_req_slot) < SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_valid_q   <= 1'b0;
      pn_commit_q  <= 1'b0;
      pn_range_q   <= 1'b0;
      pn_slot_q    <= '0;
      pn_ctrl_q    <= '0;
      state_read_q <= 1'b0;
    end else begin
      pn_valid_q   <= (ctrl_take && ctrl_in_range) || take_pn;
      pn_commit_q  <= ctrl_take && ctrl_in_range;
      pn_range_q   <= ctrl_take || take_in_range;
      state_read_q <= state_read;
      if (ctrl_take) begin
        pn_slot_q <= SLOT_W'(reg_cry_tbl_wr.index);
        pn_ctrl_q <= ctrl;
      end else if (state_read) begin
        pn_slot_q <= SLOT_W'(reg_cry_tbl_rd_index);
      end else if (take_pn) begin
        pn_slot_q <= SLOT_W'(agg_cry_pn_req_slot);
      end
    end
  end

  clm_ram_1r1w #(
      .WIDTH(PN_W),
      .DEPTH(SLOTS)
  ) u_pn_ram (
      .clk    (clk),
      .rd_en  ((take_pn && take_in_range) || state_read),
      .rd_addr(state_read ? SLOT_W'(reg_cry_tbl_rd_index) : SLOT_W'(agg_cry_pn_req_slot)),
      .rd_data(pn_rd_data),
      .wr_en  (pn_wr_en),
      .wr_addr(pn_slot_q),
      .wr_data(pn_wr_data)
  );

  // Take the PN just written when the slot was written in the cycle before
  assign pn_current = (pn_last_valid_q && (pn_last_slot_q == pn_slot_q)) ? pn_last_data_q :
                                                                           pn_rd_data;
  assign pn_wr_en = pn_valid_q && pn_range_q && (pn_commit_q || valid_q[pn_slot_q]);
  assign pn_wr_data = pn_commit_q ? pn_ctrl_q.tx_pn : pn_current + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pn_last_valid_q <= 1'b0;
      pn_last_slot_q <= '0;
      pn_last_data_q <= '0;
      pn_rsp_valid_q <= 1'b0;
      pn_rsp_q <= '0;
    end else begin
      pn_last_valid_q <= pn_wr_en;
      if (pn_wr_en) begin
        pn_last_slot_q <= pn_slot_q;
        pn_last_data_q <= pn_wr_data;
      end
      pn_rsp_valid_q <= 1'b0;
      if (pn_valid_q && !pn_commit_q) begin
        pn_rsp_valid_q <= 1'b1;
        pn_rsp_q.valid <= pn_range_q && valid_q[pn_slot_q];
        pn_rsp_q.key_gen <= pn_range_q ? gen_q[pn_slot_q] : '0;
        pn_rsp_q.pn <= pn_current;
      end
    end
  end

  assign cry_agg_pn_valid = pn_rsp_valid_q;
  assign cry_agg_pn = pn_rsp_q;

  // Answer a state read with the next PN, cipher, valid bit and generation, never the key
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_rsp_valid_q <= 1'b0;
      state_rsp_q <= '0;
    end else begin
      state_rsp_valid_q <= state_read_q;
      if (state_read_q) begin
        state_rsp_q <= '0;
        state_rsp_q.tx_pn <= pn_current;
        state_rsp_q.cipher <= gcmp_q[pn_slot_q] ? CIPHER_GCMP_256 : CIPHER_CCMP_128;
        state_rsp_q.valid <= valid_q[pn_slot_q];
        state_rsp_q.spp_amsdu <= spp_q[pn_slot_q];
        state_rsp_q.key_gen <= KEY_GEN_READ_W'(gen_q[pn_slot_q]);
      end
    end
  end

  // The window reads only slots of the build
  assign unused_rd_index = ^reg_cry_tbl_rd_index[TBL_INDEX_W-1:SLOT_W];

  assign cry_reg_tbl_rd_valid = state_rsp_valid_q;
  assign cry_reg_tbl_rd_data = TBL_DATA_W'(state_rsp_q);

  // Valid bits and generations step with each slot write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      gen_q   <= '0;
      gcmp_q  <= '0;
      spp_q   <= '0;
    end else if (pn_valid_q && pn_commit_q) begin
      valid_q[pn_slot_q] <= pn_ctrl_q.valid;
      gen_q[pn_slot_q]   <= gen_q[pn_slot_q] + 1'b1;
      gcmp_q[pn_slot_q]  <= (pn_ctrl_q.cipher == CIPHER_GCMP_256);
      spp_q[pn_slot_q]   <= pn_ctrl_q.spp_amsdu;
    end
  end

  // Hold a slot write that would bring the generation back to its value at the start of the
  // previous period. Any 2^KEY_GEN_W writes of one slot then span more than a whole period, so a
  // generation can come back only to an MPDU held longer than that.
  assign lap_turn = (lap_timer_q == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lap_timer_q <= '0;
      lap_now_q   <= '0;
      lap_floor_q <= '0;
    end else begin
      lap_timer_q <= lap_timer_q + 1'b1;
      if (lap_turn) begin
        lap_floor_q <= lap_now_q;
        lap_now_q   <= gen_q;
      end
    end
  end

  // Slot state from the flops
  assign state_in_range = (32'(agg_cry_key_slot) < SLOTS);
  assign cry_agg_key_state.valid = state_in_range && valid_q[SLOT_W'(agg_cry_key_slot)];
  assign cry_agg_key_state.gcmp = state_in_range && gcmp_q[SLOT_W'(agg_cry_key_slot)];
  assign cry_agg_key_state.key_gen = state_in_range ? gen_q[SLOT_W'(agg_cry_key_slot)] : '0;
  assign bld_in_range = (32'(agg_cry_bld_slot) < SLOTS);

  // Report each slot write as its generation steps
  assign cry_agg_key_write_valid = pn_valid_q && pn_commit_q;
  assign cry_agg_key_write_slot = KEY_SLOT_W'(pn_slot_q);
  assign cry_agg_bld_state.valid = bld_in_range && valid_q[SLOT_W'(agg_cry_bld_slot)];
  assign cry_agg_bld_state.gcmp = bld_in_range && gcmp_q[SLOT_W'(agg_cry_bld_slot)];
  assign cry_agg_bld_state.key_gen = bld_in_range ? gen_q[SLOT_W'(agg_cry_bld_slot)] : '0;

  // Slot state of the plan on air, for the framer's generation check
  assign frm_in_range = (32'(agg_cry_frm_slot) < SLOTS);
  assign cry_agg_frm_state.valid = frm_in_range && valid_q[SLOT_W'(agg_cry_frm_slot)];
  assign cry_agg_frm_state.gcmp = frm_in_range && gcmp_q[SLOT_W'(agg_cry_frm_slot)];
  assign cry_agg_frm_state.key_gen = frm_in_range ? gen_q[SLOT_W'(agg_cry_frm_slot)] : '0;

  // Valid bits of the drain's station, key IDs 0 and 1
  assign drain_in_range = (32'(dma_cry_key_station) < (SLOTS - GROUP_SLOTS) / 2);
  assign cry_dma_key_valid = drain_in_range ?
      {valid_q[SLOT_W'({dma_cry_key_station, 1'b1})], valid_q[SLOT_W'({dma_cry_key_station, 1'b0})]} :
      2'b00;

  // Any group key installed, for the receive drain
  assign cry_dma_group_key_valid = (valid_q[SLOTS-1:SLOTS-GROUP_SLOTS] != '0);

  // Key reads, the engines in turn
  assign key_grant_rx = key_req_valid[1] && (!key_req_valid[0] || key_turn_q);
  assign key_req_ready[0] = open_q && key_req_valid[0] && !key_grant_rx;
  assign key_req_ready[1] = open_q && key_grant_rx;
  assign key_rd_en = open_q && (key_req_valid != '0);
  assign key_rd_slot = SLOT_W'(key_grant_rx ? key_req_slot[1] : key_req_slot[0]);
  assign key_rd_in_range = (32'(key_grant_rx ? key_req_slot[1] : key_req_slot[0]) < SLOTS);
  assign key_wr_data.cipher = pn_ctrl_q.cipher;
  assign key_wr_data.spp_amsdu = pn_ctrl_q.spp_amsdu;
  assign key_wr_data.key = {stage_key_q[1], stage_key_q[0]};

  clm_ram_1r1w #(
      .WIDTH($bits(key_entry_t)),
      .DEPTH(SLOTS)
  ) u_key_ram (
      .clk    (clk),
      .rd_en  (key_rd_en),
      .rd_addr(key_rd_slot),
      .rd_data(key_rd_data),
      .wr_en  (pn_valid_q && pn_commit_q),
      .wr_addr(pn_slot_q),
      .wr_data(key_wr_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_turn_q <= 1'b0;
      key_pending_q <= '0;
      key_range_q <= 1'b0;
      key_slot_q <= '0;
      key_bypass_q <= 1'b0;
    end else begin
      key_pending_q <= key_req_ready & key_req_valid;
      if (key_rd_en) begin
        key_turn_q   <= !key_grant_rx;
        key_range_q  <= key_rd_in_range;
        key_slot_q   <= key_rd_slot;
        key_bypass_q <= pn_valid_q && pn_commit_q && (pn_slot_q == key_rd_slot);
      end
    end
  end

  // A slot written in the cycle of the read is answered with the new key
  always_ff @(posedge clk) begin
    if (key_rd_en) begin
      key_bypass_data_q <= key_wr_data;
    end
  end

  assign key_rsp_valid   = key_pending_q;
  assign key_rsp.valid   = key_range_q && valid_q[key_slot_q];
  assign key_rsp.key_gen = gen_q[key_slot_q];
  assign key_rsp.entry   = key_bypass_q ? key_bypass_data_q : key_rd_data;

  // Replay counters of a written slot are cleared, one TID a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
      sweep_tid_q <= '0;
      sweep_slot_q <= '0;
    end else if (pn_valid_q && pn_commit_q) begin
      sweep_q <= 1'b1;
      sweep_tid_q <= '0;
      sweep_slot_q <= pn_slot_q;
    end else if (sweep_q) begin
      sweep_tid_q <= sweep_tid_q + 1'b1;
      if (sweep_tid_q == TID_W'(TIDS - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // Replay check: read, then compare and write
  assign cry_ror_replay_ready = open_q && !sweep_q && !pn_commit_q && !ctrl_write;
  assign replay_take = ror_cry_replay_valid && cry_ror_replay_ready;
  assign replay_in_range = (32'(ror_cry_replay.key_slot) < SLOTS);
  assign replay_index = COUNTER_W'({ror_cry_replay.key_slot, ror_cry_replay.tid});

  clm_ram_1r1w #(
      .WIDTH(PN_W),
      .DEPTH(COUNTERS)
  ) u_replay_ram (
      .clk    (clk),
      .rd_en  (replay_take && replay_in_range),
      .rd_addr(replay_index),
      .rd_data(rp_rd_data),
      .wr_en  (rp_wr_en),
      .wr_addr(rp_wr_index),
      .wr_data(rp_wr_data)
  );

  assign rp_counter = (rp_last_valid_q && (rp_last_index_q == rp_index_q)) ? rp_last_data_q :
                                                                             rp_rd_data;
  assign rp_current = rp_range_q && valid_q[SLOT_W'(rp_req_q.key_slot)] &&
                      (gen_q[SLOT_W'(rp_req_q.key_slot)] == rp_req_q.key_gen);
  assign rp_pass = rp_current && (rp_req_q.pn > rp_counter);
  assign rp_wr_en = sweep_q || (rp_valid_q && rp_pass);
  assign rp_wr_index = sweep_q ? COUNTER_W'({sweep_slot_q, sweep_tid_q}) : rp_index_q;
  assign rp_wr_data = sweep_q ? '0 : rp_req_q.pn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_valid_q <= 1'b0;
      rp_range_q <= 1'b0;
      rp_index_q <= '0;
      rp_req_q <= '0;
      rp_last_valid_q <= 1'b0;
      rp_last_index_q <= '0;
      rp_last_data_q <= '0;
      answer_valid_q <= 1'b0;
      answer_q <= REPLAY_PASS;
    end else begin
      rp_valid_q <= replay_take;
      if (replay_take) begin
        rp_range_q <= replay_in_range;
        rp_index_q <= replay_index;
        rp_req_q   <= ror_cry_replay;
      end
      rp_last_valid_q <= rp_wr_en;
      if (rp_wr_en) begin
        rp_last_index_q <= rp_wr_index;
        rp_last_data_q  <= rp_wr_data;
      end
      answer_valid_q <= rp_valid_q;
      if (rp_valid_q) begin
        answer_q <= !rp_current ? REPLAY_KEY_OLD : rp_pass ? REPLAY_PASS : REPLAY_REPLAY;
      end
    end
  end

  assign cry_ror_replay_answer_valid = answer_valid_q;
  assign cry_ror_replay_answer = answer_q;

endmodule
