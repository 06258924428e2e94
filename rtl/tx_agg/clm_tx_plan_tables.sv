// Planner tables

module clm_tx_plan_tables
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] pln_tbl_tsf_us,

    // Host table writes
    input logic    pln_tbl_wr_valid,
    input tbl_wr_t reg_agg_tbl_wr,

    // Session and station reads, one cycle
    input  logic                        pln_tbl_sess_rd_valid,
    input  logic           [SESS_W-1:0] pln_tbl_sess_rd_index,
    output tx_sess_entry_t              tbl_pln_sess,
    output logic                        tbl_pln_sess_known,
    input  logic                        pln_tbl_sta_rd_valid,
    input  logic           [ STA_W-1:0] pln_tbl_sta_rd_index,
    output sta_entry_t                  tbl_pln_sta,
    output logic                        tbl_pln_sta_known,

    // Station reads for the registers, taken only while the planner is idle
    input  logic                   pln_tbl_reg_rd_valid,
    input  logic [TBL_INDEX_W-1:0] pln_tbl_reg_rd_index,
    output logic                   tbl_reg_rd_valid,
    output logic [ TBL_DATA_W-1:0] tbl_reg_rd_data,

    // Descriptors left per queue
    input  logic                            pln_tbl_queue_rd_valid,
    input  logic       [$clog2(QUEUES)-1:0] pln_tbl_queue_rd_index,
    output pln_carry_t                      tbl_pln_queue,
    input  logic                            pln_tbl_queue_wr_valid,
    input  logic       [$clog2(QUEUES)-1:0] pln_tbl_queue_wr_index,
    input  pln_carry_t                      pln_tbl_queue_wr
);

  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUES);
  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned STATION_W = $clog2(STATIONS);
  localparam int unsigned ENTRY_W = $bits(sta_entry_t);

  logic                           sta_wr;
  logic                           sta_wr_in_build;
  logic                           sta_rd_en;
  logic       [    STATION_W-1:0] sta_rd_addr;
  logic       [     STATIONS-1:0] sta_written_q;
  logic                           reg_rd_in_build;
  logic                           reg_rd_valid_q;
  logic                           reg_rd_hit_q;
  logic                           reg_rd_forward_q;
  logic       [      ENTRY_W-1:0] reg_rd_forward_data_q;
  logic       [      ENTRY_W-1:0] reg_rd_entry;
  sta_entry_t                     sta_wr_entry;
  logic                           sess_wr;
  logic       [   TBL_DATA_W-1:0] sta_rd_data;
  logic       [   TBL_DATA_W-1:0] sess_rd_data;
  pln_carry_t                     queue_rd_data;
  logic       [     STATIONS-1:0] sta_valid_q;
  logic       [     SESS_MAX-1:0] sess_valid_q;
  logic       [       QUEUES-1:0] queue_known_q;
  logic       [        STA_W-1:0] sta_index_q;
  logic       [       SESS_W-1:0] sess_index_q;
  logic       [QUEUE_INDEX_W-1:0] queue_index_q;
  logic                           pln_rd_q;
  logic       [      ENTRY_W-1:0] pln_entry_q;

  // Age sweep of the carried stamps
  logic       [             15:0] sweep_tsf_q;
  logic                           sweep_due_q;
  logic                           sweep_rd;
  logic       [QUEUE_INDEX_W-1:0] sweep_index_q;
  logic                           sweep_rd_q;
  logic       [QUEUE_INDEX_W-1:0] sweep_rd_index_q;
  logic                           sweep_hold_q;
  logic       [QUEUE_INDEX_W-1:0] sweep_hold_index_q;
  logic                           sweep_hold_stale_q;
  pln_carry_t                     sweep_entry_q;
  logic       [             15:0] sweep_front_age;
  logic       [             15:0] sweep_back_age;
  logic                           sweep_front_old;
  logic                           sweep_back_old;
  logic                           sweep_wr;
  pln_carry_t                     sweep_wr_entry;
  logic                           queue_rd_en;
  logic       [QUEUE_INDEX_W-1:0] queue_rd_addr;
  logic                           queue_wr_en;
  logic       [QUEUE_INDEX_W-1:0] queue_wr_addr;
  pln_carry_t                     queue_wr_data;

  // Ignore station indices outside the build rather than folding them onto real entries
  assign sta_wr_in_build = (reg_agg_tbl_wr.index < TBL_INDEX_W'(STATIONS));
  assign sta_wr_entry = sta_entry_t'(reg_agg_tbl_wr.data[ENTRY_W-1:0]);
  assign sta_wr = pln_tbl_wr_valid && (reg_agg_tbl_wr.table_id == TBL_STATION) && sta_wr_in_build;
  assign sess_wr = pln_tbl_wr_valid && (reg_agg_tbl_wr.table_id == TBL_TX_SESS);

  // Share the station read port, the planner first
  assign reg_rd_in_build = (pln_tbl_reg_rd_index < TBL_INDEX_W'(STATIONS));
  assign sta_rd_en = pln_tbl_sta_rd_valid || pln_tbl_reg_rd_valid;
  assign sta_rd_addr = pln_tbl_sta_rd_valid ? STATION_W'(pln_tbl_sta_rd_index) :
                                              STATION_W'(pln_tbl_reg_rd_index);

  clm_ram_1r1w #(
      .WIDTH(TBL_DATA_W),
      .DEPTH(STATIONS)
  ) u_sta_ram (
      .clk    (clk),
      .rd_en  (sta_rd_en),
      .rd_addr(sta_rd_addr),
      .rd_data(sta_rd_data),
      .wr_en  (sta_wr),
      .wr_addr(STATION_W'(reg_agg_tbl_wr.index)),
      .wr_data(reg_agg_tbl_wr.data)
  );

  clm_ram_1r1w #(
      .WIDTH(TBL_DATA_W),
      .DEPTH(SESS_MAX)
  ) u_sess_ram (
      .clk    (clk),
      .rd_en  (pln_tbl_sess_rd_valid),
      .rd_addr(pln_tbl_sess_rd_index),
      .rd_data(sess_rd_data),
      .wr_en  (sess_wr),
      .wr_addr(SESS_W'(reg_agg_tbl_wr.index)),
      .wr_data(reg_agg_tbl_wr.data)
  );

  // Share the queue table ports with the age sweep, the planner first. The planner takes its
  // entry in the cycle after its read, before a sweep read can replace the read data.
  assign queue_rd_en   = pln_tbl_queue_rd_valid || sweep_rd;
  assign queue_rd_addr = pln_tbl_queue_rd_valid ? pln_tbl_queue_rd_index : sweep_index_q;
  assign queue_wr_en   = pln_tbl_queue_wr_valid || sweep_wr;
  assign queue_wr_addr = pln_tbl_queue_wr_valid ? pln_tbl_queue_wr_index : sweep_hold_index_q;
  assign queue_wr_data = pln_tbl_queue_wr_valid ? pln_tbl_queue_wr : sweep_wr_entry;

  clm_ram_1r1w #(
      .WIDTH($bits(pln_carry_t)),
      .DEPTH(QUEUES)
  ) u_queue_ram (
      .clk    (clk),
      .rd_en  (queue_rd_en),
      .rd_addr(queue_rd_addr),
      .rd_data(queue_rd_data),
      .wr_en  (queue_wr_en),
      .wr_addr(queue_wr_addr),
      .wr_data(queue_wr_data)
  );

  // Visit one queue entry per TSF microsecond
  assign sweep_rd = sweep_due_q && !pln_tbl_queue_rd_valid &&
                    !(pln_tbl_queue_wr_valid && (pln_tbl_queue_wr_index == sweep_index_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_tsf_q   <= '0;
      sweep_due_q   <= 1'b0;
      sweep_index_q <= '0;
    end else begin
      sweep_tsf_q <= pln_tbl_tsf_us;
      if (pln_tbl_tsf_us != sweep_tsf_q) begin
        sweep_due_q <= 1'b1;
      end else if (sweep_rd) begin
        sweep_due_q <= 1'b0;
      end
      if (sweep_rd) begin
        sweep_index_q <= (32'(sweep_index_q) == QUEUES - 1) ? '0 : sweep_index_q + 1'b1;
      end
    end
  end

  // Register the entry read, and give up the visit if the planner writes that entry first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_rd_q <= 1'b0;
      sweep_rd_index_q <= '0;
      sweep_hold_q <= 1'b0;
      sweep_hold_index_q <= '0;
      sweep_hold_stale_q <= 1'b0;
      sweep_entry_q <= '0;
    end else begin
      sweep_rd_q <= sweep_rd;
      if (sweep_rd) begin
        sweep_rd_index_q <= sweep_index_q;
      end
      sweep_hold_q <= sweep_rd_q;
      if (sweep_rd_q) begin
        sweep_hold_index_q <= sweep_rd_index_q;
        sweep_entry_q <= queue_rd_data;
      end
      sweep_hold_stale_q <= pln_tbl_queue_wr_valid && (pln_tbl_queue_wr_index == sweep_rd_index_q);
    end
  end

  // Hold a stamp older than 32,768 us at exactly that age, so that it never wraps round to look
  // fresh. Ages from 49,152 us up are left alone, because they come from a TSF written back.
  assign sweep_front_age = pln_tbl_tsf_us - sweep_entry_q.front_us;
  assign sweep_back_age  = pln_tbl_tsf_us - sweep_entry_q.back_us;
  assign sweep_front_old = (sweep_front_age[15:14] == 2'b10);
  assign sweep_back_old  = (sweep_back_age[15:14] == 2'b10);

  always_comb begin
    sweep_wr_entry = sweep_entry_q;
    if (sweep_front_old) begin
      sweep_wr_entry.front_us = pln_tbl_tsf_us ^ 16'h8000;
    end
    if (sweep_back_old) begin
      sweep_wr_entry.back_us = pln_tbl_tsf_us ^ 16'h8000;
    end
  end

  // Write back only an aged entry, and only into a cycle that neither planner port uses for it
  assign sweep_wr = sweep_hold_q && !sweep_hold_stale_q && queue_known_q[sweep_hold_index_q] &&
                    (sweep_entry_q.count != '0) &&
                    (sweep_front_old || sweep_back_old) && !pln_tbl_queue_wr_valid &&
                    !(pln_tbl_queue_rd_valid && (pln_tbl_queue_rd_index == sweep_hold_index_q));

  // Trust an entry only once written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_valid_q   <= '0;
      sta_written_q <= '0;
      sess_valid_q  <= '0;
      queue_known_q <= '0;
    end else begin
      if (sta_wr) begin
        sta_valid_q[STATION_W'(reg_agg_tbl_wr.index)]   <= sta_wr_entry.valid;
        sta_written_q[STATION_W'(reg_agg_tbl_wr.index)] <= 1'b1;
      end
      if (sess_wr) begin
        sess_valid_q[SESS_W'(reg_agg_tbl_wr.index)] <=
            reg_agg_tbl_wr.data[$bits(tx_sess_entry_t)-1];
      end
      if (pln_tbl_queue_wr_valid) begin
        queue_known_q[pln_tbl_queue_wr_index] <= 1'b1;
      end
    end
  end

  // Remember what was read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_index_q   <= '0;
      sess_index_q  <= '0;
      queue_index_q <= '0;
    end else begin
      if (pln_tbl_sta_rd_valid) begin
        sta_index_q <= pln_tbl_sta_rd_index;
      end
      if (pln_tbl_sess_rd_valid) begin
        sess_index_q <= pln_tbl_sess_rd_index;
      end
      if (pln_tbl_queue_rd_valid) begin
        queue_index_q <= pln_tbl_queue_rd_index;
      end
    end
  end

  // Hold the planner's station entry after its read cycle. A control-frame lookup can take the
  // read port before a ring plan uses the entry of its frame's station, which it reads as the
  // frame's first descriptor arrives and uses only after the last descriptor of the burst.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pln_rd_q <= 1'b0;
      pln_entry_q <= '0;
    end else begin
      pln_rd_q <= pln_tbl_sta_rd_valid;
      if (pln_rd_q) begin
        pln_entry_q <= sta_rd_data[ENTRY_W-1:0];
      end
    end
  end

  assign tbl_pln_sta = sta_entry_t'(pln_rd_q ? sta_rd_data[ENTRY_W-1:0] : pln_entry_q);
  assign tbl_pln_sta_known = (32'(sta_index_q) < STATIONS) && sta_valid_q[STATION_W'(sta_index_q)];
  assign tbl_pln_sess = tx_sess_entry_t'(sess_rd_data[$bits(tx_sess_entry_t)-1:0]);
  assign tbl_pln_sess_known = sess_valid_q[sess_index_q];
  assign tbl_pln_queue = queue_known_q[queue_index_q] ? queue_rd_data : '0;

  // Answer a register read one cycle later, taking a write that lands on the same entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_valid_q   <= 1'b0;
      reg_rd_hit_q     <= 1'b0;
      reg_rd_forward_q <= 1'b0;
    end else begin
      reg_rd_valid_q <= pln_tbl_reg_rd_valid;
      if (pln_tbl_reg_rd_valid) begin
        reg_rd_hit_q <= reg_rd_in_build &&
                        (sta_written_q[STATION_W'(pln_tbl_reg_rd_index)] ||
                         (sta_wr && (STATION_W'(reg_agg_tbl_wr.index) == sta_rd_addr)));
        reg_rd_forward_q <= sta_wr && (STATION_W'(reg_agg_tbl_wr.index) == sta_rd_addr);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rd_forward_data_q <= '0;
    end else if (pln_tbl_reg_rd_valid && sta_wr) begin
      reg_rd_forward_data_q <= reg_agg_tbl_wr.data[ENTRY_W-1:0];
    end
  end

  assign reg_rd_entry = reg_rd_forward_q ? reg_rd_forward_data_q : sta_rd_data[ENTRY_W-1:0];
  assign tbl_reg_rd_valid = reg_rd_valid_q;
  assign tbl_reg_rd_data = reg_rd_hit_q ? TBL_DATA_W'(reg_rd_entry) : '0;

endmodule
