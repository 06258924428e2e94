// Receive station and session match

module clm_rx_deagg_tables
  import clm_pkg::*;
#(
    parameter int unsigned STATIONS = 128,
    parameter int unsigned SESSIONS = 256
) (
    input logic clk,
    input logic rst_n,

    input  logic    reg_dag_tbl_wr_valid,
    input  tbl_wr_t reg_dag_tbl_wr,
    output logic    dag_reg_tbl_wr_ready,
    input  logic    tables_write_allowed,

    input  logic      [     47:0] lookup_ta,
    output logic                  lookup_sta_hit_s2,
    output logic      [STA_W-1:0] lookup_station_s2,
    output max_mpdu_e             lookup_max_mpdu_s2,

    input  logic [ STA_W-1:0] lookup_sess_station,
    input  logic [ TID_W-1:0] lookup_sess_tid,
    output logic              lookup_sess_hit_s2,
    output logic [SESS_W-1:0] lookup_session_s2
);

  sta_entry_t                    station_entry;
  rx_sess_entry_t                session_entry;
  logic                          write_take;

  logic                          sta_valid_q     [STATIONS];
  logic           [        47:0] sta_addr_q      [STATIONS];
  max_mpdu_e                     sta_max_q       [STATIONS];
  logic                          sess_valid_q    [SESSIONS];
  logic           [   STA_W-1:0] sess_station_q  [SESSIONS];
  logic           [   TID_W-1:0] sess_tid_q      [SESSIONS];

  logic           [STATIONS-1:0] sta_match;
  logic           [STATIONS-1:0] sta_match_s1_q;
  logic           [SESSIONS-1:0] sess_match;
  logic           [SESSIONS-1:0] sess_match_s1_q;
  logic           [   STA_W-1:0] station_index;
  logic           [         1:0] max_mpdu_bits;
  max_mpdu_e                     max_mpdu_s2_q;
  logic           [  SESS_W-1:0] session_index;
  logic                          sta_hit_s2_q;
  logic           [   STA_W-1:0] station_s2_q;
  logic                          sess_hit_s2_q;
  logic           [  SESS_W-1:0] session_s2_q;

  // Take table writes only between PPDUs
  assign dag_reg_tbl_wr_ready = tables_write_allowed;
  assign write_take = reg_dag_tbl_wr_valid && tables_write_allowed;
  assign station_entry = sta_entry_t'(reg_dag_tbl_wr.data[$bits(sta_entry_t)-1:0]);
  assign session_entry = rx_sess_entry_t'(reg_dag_tbl_wr.data[$bits(rx_sess_entry_t)-1:0]);

  // Keep the station addresses
  for (genvar s = 0; s < STATIONS; s++) begin : g_station
    logic write_here;
    assign write_here = write_take && (reg_dag_tbl_wr.table_id == TBL_STATION) &&
                        (reg_dag_tbl_wr.index == TBL_INDEX_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sta_valid_q[s] <= 1'b0;
      end else begin
        if (write_here) begin
          sta_valid_q[s] <= station_entry.valid;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write_here) begin
        sta_addr_q[s] <= station_entry.addr;
        sta_max_q[s]  <= station_entry.max_mpdu;
      end
    end

    assign sta_match[s] = sta_valid_q[s] && (sta_addr_q[s] == lookup_ta);
  end

  // Keep the station and TID of each receive session
  for (genvar s = 0; s < SESSIONS; s++) begin : g_session
    logic write_here;
    assign write_here = write_take && (reg_dag_tbl_wr.table_id == TBL_RX_SESS) &&
                        (reg_dag_tbl_wr.index == TBL_INDEX_W'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sess_valid_q[s] <= 1'b0;
      end else begin
        if (write_here) begin
          sess_valid_q[s] <= session_entry.valid;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (write_here) begin
        sess_station_q[s] <= session_entry.station;
        sess_tid_q[s] <= session_entry.tid;
      end
    end

    assign sess_match[s] = sess_valid_q[s] && (sess_station_q[s] == lookup_sess_station) &&
                           (sess_tid_q[s] == lookup_sess_tid);
  end

  // Register the match vectors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_match_s1_q  <= '0;
      sess_match_s1_q <= '0;
    end else begin
      sta_match_s1_q  <= sta_match;
      sess_match_s1_q <= sess_match;
    end
  end

  // Encode the one-hot matches
  always_comb begin
    station_index = '0;
    max_mpdu_bits = '0;
    for (int s = 0; s < STATIONS; s++) begin
      station_index = station_index | (sta_match_s1_q[s] ? STA_W'(s) : '0);
      max_mpdu_bits = max_mpdu_bits | (sta_match_s1_q[s] ? 2'(sta_max_q[s]) : '0);
    end
  end

  always_comb begin
    session_index = '0;
    for (int s = 0; s < SESSIONS; s++) begin
      session_index = session_index | (sess_match_s1_q[s] ? SESS_W'(s) : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sta_hit_s2_q  <= 1'b0;
      max_mpdu_s2_q <= MAX_MPDU_11454;
      station_s2_q  <= '0;
      sess_hit_s2_q <= 1'b0;
      session_s2_q  <= '0;
    end else begin
      sta_hit_s2_q  <= (sta_match_s1_q != '0);
      station_s2_q  <= station_index;
      max_mpdu_s2_q <= max_mpdu_e'(max_mpdu_bits);
      sess_hit_s2_q <= (sess_match_s1_q != '0);
      session_s2_q  <= session_index;
    end
  end

  assign lookup_sta_hit_s2  = sta_hit_s2_q;
  assign lookup_station_s2  = station_s2_q;
  assign lookup_max_mpdu_s2 = max_mpdu_s2_q;
  assign lookup_sess_hit_s2 = sess_hit_s2_q;
  assign lookup_session_s2  = session_s2_q;

endmodule
