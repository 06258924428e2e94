// Transmit session read-back

module clm_tba_read
  import clm_pkg::*;
#(
    parameter int unsigned SESSIONS  = 256,
    parameter int unsigned SESSION_W = $clog2(SESSIONS)
) (
    input logic clk,
    input logic rst_n,

    // Request index, mapped for the pipeline
    input  logic [TBL_INDEX_W-1:0] reg_tba_tbl_rd_index,
    output logic                   read_in_range,
    output logic [  SESSION_W-1:0] read_session,

    // Events at issue
    input logic                   issue_read,
    input logic                   issue_setup,
    input logic [TBL_INDEX_W-1:0] setup_index,
    input logic [           15:0] setup_lifetime_us,

    // Session word of the read at the write stage
    input logic             write_read,
    input logic             write_in_range,
    input logic             write_valid_session,
    input logic [STA_W-1:0] write_station,
    input logic [TID_W-1:0] write_tid,
    input logic [  WIN_W:0] write_win_size,
    input logic [ SN_W-1:0] write_ssn,

    // Answer toward the registers
    output logic                  tba_reg_tbl_rd_valid,
    output logic [TBL_DATA_W-1:0] tba_reg_tbl_rd_data
);

  logic                  setup_in_range;
  logic           [15:0] lifetime_rd_data;
  logic           [15:0] lifetime_s2_q;
  logic           [15:0] lifetime_s3_q;
  tx_sess_entry_t        read_entry;

  // Map a read outside the build to session 0, which answers zeros for it
  assign read_in_range  = (32'(reg_tba_tbl_rd_index) < SESSIONS);
  assign read_session   = read_in_range ? SESSION_W'(reg_tba_tbl_rd_index) : '0;
  assign setup_in_range = (32'(setup_index) < SESSIONS);

  // Keep each session's lifetime, written as its set-up issues
  clm_ram_1r1w #(
      .WIDTH(16),
      .DEPTH(SESSIONS)
  ) u_lifetime_ram (
      .clk    (clk),
      .rd_en  (issue_read),
      .rd_addr(read_session),
      .rd_data(lifetime_rd_data),
      .wr_en  (issue_setup && setup_in_range),
      .wr_addr(SESSION_W'(setup_index)),
      .wr_data(setup_lifetime_us)
  );

  // Follow the read down the pipeline
  always_ff @(posedge clk) begin
    lifetime_s2_q <= lifetime_rd_data;
    lifetime_s3_q <= lifetime_s2_q;
  end

  // Build the entry, zero when the session is not valid
  always_comb begin
    read_entry = '0;
    if (write_in_range && write_valid_session) begin
      read_entry.valid = 1'b1;
      read_entry.station = write_station;
      read_entry.tid = write_tid;
      read_entry.win_size = write_win_size;
      read_entry.ssn = write_ssn;
      read_entry.lifetime_us = lifetime_s3_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tba_reg_tbl_rd_valid <= 1'b0;
    end else begin
      tba_reg_tbl_rd_valid <= write_read;
    end
  end

  always_ff @(posedge clk) begin
    if (write_read) begin
      tba_reg_tbl_rd_data <= TBL_DATA_W'(read_entry);
    end
  end

endmodule
