// Category ring sequence numbers

module clm_tx_plan_sn
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Station table writes
    input logic                   pln_sn_station_wr_valid,
    input logic [TBL_INDEX_W-1:0] pln_sn_station_wr_index,
    input logic                   pln_sn_station_wr_enable,

    // Flow of the MSDU being planned
    input logic             pln_sn_lookup_valid,
    input logic [STA_W-1:0] pln_sn_lookup_station,
    input logic [TID_W-1:0] pln_sn_lookup_tid,
    input logic             pln_sn_lookup_qos,

    // Next SN of that flow, and the SN spent one cycle after each spend
    output logic [SN_W-1:0] sn_pln_current,
    input  logic            pln_sn_spend_valid,
    output logic [SN_W-1:0] sn_pln_spent
);

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned STATION_W = $clog2(STATIONS);
  localparam int unsigned TIDS = 1 << TID_W;

  typedef logic [TIDS-1:0][SN_W-1:0] sn_word_t;

  logic     [ STATIONS-1:0] known_q;
  logic                     station_new;
  logic                     lookup_in_build;
  logic                     qos_q;
  logic     [STATION_W-1:0] station_q;
  logic     [    TID_W-1:0] tid_q;
  logic                     fresh_q;
  logic                     spend_q;
  logic     [     SN_W-1:0] shared_q;
  sn_word_t                 word_q;
  sn_word_t                 word_now;
  sn_word_t                 word_spent;
  sn_word_t                 ram_rd_data;
  logic                     ram_wr_en;
  logic     [STATION_W-1:0] ram_wr_addr;
  sn_word_t                 ram_wr_data;
  logic                     forward_q;
  sn_word_t                 forward_word_q;

  // Restart a station's counters when its entry becomes valid
  assign station_new = pln_sn_station_wr_valid && pln_sn_station_wr_enable &&
                       (pln_sn_station_wr_index < TBL_INDEX_W'(STATIONS)) &&
                       !known_q[STATION_W'(pln_sn_station_wr_index)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
    end else if (pln_sn_station_wr_valid &&
                 (pln_sn_station_wr_index < TBL_INDEX_W'(STATIONS))) begin
      known_q[STATION_W'(pln_sn_station_wr_index)] <= pln_sn_station_wr_enable;
    end
  end

  // Count per station and TID only for a station with restarted counters
  assign lookup_in_build = (32'(pln_sn_lookup_station) < STATIONS) &&
                           known_q[STATION_W'(pln_sn_lookup_station)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qos_q     <= 1'b0;
      station_q <= '0;
      tid_q     <= '0;
    end else if (pln_sn_lookup_valid) begin
      qos_q     <= pln_sn_lookup_qos && lookup_in_build;
      station_q <= STATION_W'(pln_sn_lookup_station);
      tid_q     <= pln_sn_lookup_tid;
    end
  end

  // Select the word just read, or the write that landed on it
  assign word_now = !fresh_q ? word_q : (forward_q ? forward_word_q : ram_rd_data);
  assign sn_pln_current = qos_q ? word_now[tid_q] : shared_q;
  assign sn_pln_spent = sn_pln_current;

  always_comb begin
    word_spent = word_now;
    word_spent[tid_q] = word_now[tid_q] + SN_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q  <= 1'b0;
      spend_q  <= 1'b0;
      shared_q <= '0;
      word_q   <= '0;
    end else begin
      fresh_q <= pln_sn_lookup_valid;
      spend_q <= pln_sn_spend_valid;
      if (spend_q) begin
        word_q <= qos_q ? word_spent : word_now;
      end else if (fresh_q) begin
        word_q <= word_now;
      end
      if (spend_q && !qos_q) begin
        shared_q <= shared_q + SN_W'(1);
      end
    end
  end

  // Write back a spent counter, or clear a new station
  assign ram_wr_en   = station_new || (spend_q && qos_q);
  assign ram_wr_addr = station_new ? STATION_W'(pln_sn_station_wr_index) : station_q;
  assign ram_wr_data = station_new ? '0 : word_spent;

  clm_ram_1r1w #(
      .WIDTH($bits(sn_word_t)),
      .DEPTH(STATIONS)
  ) u_sn_ram (
      .clk    (clk),
      .rd_en  (pln_sn_lookup_valid),
      .rd_addr(STATION_W'(pln_sn_lookup_station)),
      .rd_data(ram_rd_data),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data)
  );

  // Forward a write that meets a lookup of the same station
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_q      <= 1'b0;
      forward_word_q <= '0;
    end else if (pln_sn_lookup_valid) begin
      forward_q      <= ram_wr_en && (ram_wr_addr == STATION_W'(pln_sn_lookup_station));
      forward_word_q <= ram_wr_data;
    end
  end

endmodule
