// Table access window

module clm_regs_window
  import clm_pkg::*;
  import clm_regs_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0,
    parameter int unsigned SESS_INDEX_W = $clog2(build_sessions(SMALL_BUILD))
) (
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic                  top_window_write_valid,
    input logic [REG_ADDR_W-1:0] top_window_write_addr,
    input logic [          31:0] top_window_write_data,
    input logic                  top_window_cmd_take,

    // Ring index reads
    input  logic              top_window_ring_read_valid,
    input  logic [RING_W-1:0] top_window_ring_read_ring,
    output logic              window_top_ring_read_done,
    output logic [      15:0] window_top_ring_host_index,
    output logic [      15:0] window_top_ring_hw_index,

    // Window registers
    output logic [            2:0] window_top_table,
    output logic [TBL_INDEX_W-1:0] window_top_index,
    output logic [ TBL_DATA_W-1:0] window_top_data,
    output logic [            2:0] window_top_status,

    // Transmit session writes toward the counters
    output logic                   window_top_sess_wr_valid,
    output logic [SESS_INDEX_W-1:0] window_top_sess_wr_index,
    output logic [      STA_W-1:0] window_top_sess_wr_station,
    output sess_hold_t              window_top_sess_hold,

    // Table writes
    output logic    reg_agg_tbl_wr_valid,
    output tbl_wr_t reg_agg_tbl_wr,
    input  logic    agg_reg_tbl_wr_ready,
    output logic    reg_dag_tbl_wr_valid,
    output tbl_wr_t reg_dag_tbl_wr,
    input  logic    dag_reg_tbl_wr_ready,
    output logic    reg_tba_tbl_wr_valid,
    output tbl_wr_t reg_tba_tbl_wr,
    input  logic    tba_reg_tbl_wr_ready,
    output logic    reg_ror_tbl_wr_valid,
    output tbl_wr_t reg_ror_tbl_wr,
    input  logic    ror_reg_tbl_wr_ready,
    output logic    reg_dma_tbl_wr_valid,
    output tbl_wr_t reg_dma_tbl_wr,
    input  logic    dma_reg_tbl_wr_ready,
    output logic    reg_cry_tbl_wr_valid,
    output tbl_wr_t reg_cry_tbl_wr,
    input  logic    cry_reg_tbl_wr_ready,

    // Table reads
    output logic                   reg_agg_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_agg_tbl_rd_index,
    input  logic                   agg_reg_tbl_rd_ready,
    input  logic                   agg_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] agg_reg_tbl_rd_data,
    output logic                   reg_tba_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_tba_tbl_rd_index,
    input  logic                   tba_reg_tbl_rd_ready,
    input  logic                   tba_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] tba_reg_tbl_rd_data,
    output logic                   reg_ror_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_ror_tbl_rd_index,
    input  logic                   ror_reg_tbl_rd_ready,
    input  logic                   ror_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] ror_reg_tbl_rd_data,
    output logic                   reg_dma_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_dma_tbl_rd_index,
    input  logic                   dma_reg_tbl_rd_ready,
    input  logic                   dma_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] dma_reg_tbl_rd_data,
    output logic                   reg_cry_tbl_rd_valid,
    output logic [TBL_INDEX_W-1:0] reg_cry_tbl_rd_index,
    input  logic                   cry_reg_tbl_rd_ready,
    input  logic                   cry_reg_tbl_rd_valid,
    input  logic [ TBL_DATA_W-1:0] cry_reg_tbl_rd_data
);

  localparam int unsigned STATIONS = build_stations(SMALL_BUILD);
  localparam int unsigned SESSIONS = build_sessions(SMALL_BUILD);
  localparam int unsigned KEY_SLOTS = 2 * STATIONS + 4;

  logic   [            2:0] table_q;
  logic   [TBL_INDEX_W-1:0] index_q;
  logic   [ TBL_DATA_W-1:0] data_q;
  logic                     done_q;
  logic                     error_q;
  logic                     ring_owner_q;
  logic                     busy;
  logic                     done_valid;
  logic   [ TBL_DATA_W-1:0] done_data;
  logic                     command;
  logic                     command_ok;
  logic                     key_read;
  logic                     start_valid;
  logic                     start_write;
  table_e                   start_table;
  logic   [TBL_INDEX_W-1:0] start_index;
  logic                     ring_read_start;
  logic                     hold_arm;
  logic                     cmd_write;
  logic                     arm_q;
  logic                     arm_next;
  logic                     sess_busy_q;
  logic                     sess_busy_next;
  logic   [     SESS_W-1:0] sess_busy_index_q;
  logic   [     SESS_W-1:0] sess_busy_index_next;
  sess_hold_t               hold_q;

  // Take the station of a transmit session entry
  function automatic logic [STA_W-1:0] sess_station(input logic [TBL_DATA_W-1:0] data);
    tx_sess_entry_t entry;
    entry = data[$bits(tx_sess_entry_t)-1:0];
    return entry.station;
  endfunction

  // Say whether a table index exists in this build
  function automatic logic entry_exists(input logic [2:0] table_id,
                                        input logic [TBL_INDEX_W-1:0] index);
    case (table_id)
      3'(TBL_STATION): return 32'(index) < STATIONS;
      3'(TBL_TX_SESS), 3'(TBL_RX_SESS): return 32'(index) < SESSIONS;
      3'(TBL_RING): return (index < TBL_INDEX_W'(512)) && ring_exists(RING_W'(index), SESSIONS);
      3'(TBL_KEY): return 1'b1;
      3'(TBL_KEY_CTRL): return 32'(index) < KEY_SLOTS;
      default: return 1'b0;
    endcase
  endfunction

  assign command = top_window_write_valid && (top_window_write_addr == ADDR_TBL_CMD)
      && (top_window_write_data[1:0] != 2'b00);

  // Refuse reads of the key halves, which are write-only. A slot reads back its state only.
  assign key_read = top_window_write_data[1] && (table_q == 3'(TBL_KEY));
  assign command_ok = !busy && (top_window_write_data[1:0] != 2'b11) && !key_read
      && entry_exists(table_q, index_q);

  // Start a window command, or a ring index read when the engine is free
  assign ring_read_start = top_window_ring_read_valid && !busy && !ring_owner_q;
  assign start_valid = (command && command_ok) || ring_read_start;
  assign start_write = !ring_read_start && top_window_write_data[0];
  assign start_table = ring_read_start ? TBL_RING : table_e'(table_q);
  assign start_index = ring_read_start ? TBL_INDEX_W'(top_window_ring_read_ring) : index_q;

  clm_regs_tbl u_tbl (
      .clk(clk),
      .rst_n(rst_n),
      .top_tbl_start_valid(start_valid),
      .top_tbl_start_write(start_write),
      .top_tbl_start_table(start_table),
      .top_tbl_start_index(start_index),
      .top_tbl_start_data(data_q),
      .tbl_top_busy(busy),
      .tbl_top_done_valid(done_valid),
      .tbl_top_done_data(done_data),
      .reg_agg_tbl_wr_valid(reg_agg_tbl_wr_valid),
      .reg_agg_tbl_wr(reg_agg_tbl_wr),
      .agg_reg_tbl_wr_ready(agg_reg_tbl_wr_ready),
      .reg_dag_tbl_wr_valid(reg_dag_tbl_wr_valid),
      .reg_dag_tbl_wr(reg_dag_tbl_wr),
      .dag_reg_tbl_wr_ready(dag_reg_tbl_wr_ready),
      .reg_tba_tbl_wr_valid(reg_tba_tbl_wr_valid),
      .reg_tba_tbl_wr(reg_tba_tbl_wr),
      .tba_reg_tbl_wr_ready(tba_reg_tbl_wr_ready),
      .reg_ror_tbl_wr_valid(reg_ror_tbl_wr_valid),
      .reg_ror_tbl_wr(reg_ror_tbl_wr),
      .ror_reg_tbl_wr_ready(ror_reg_tbl_wr_ready),
      .reg_dma_tbl_wr_valid(reg_dma_tbl_wr_valid),
      .reg_dma_tbl_wr(reg_dma_tbl_wr),
      .dma_reg_tbl_wr_ready(dma_reg_tbl_wr_ready),
      .reg_cry_tbl_wr_valid(reg_cry_tbl_wr_valid),
      .reg_cry_tbl_wr(reg_cry_tbl_wr),
      .cry_reg_tbl_wr_ready(cry_reg_tbl_wr_ready),
      .reg_agg_tbl_rd_valid(reg_agg_tbl_rd_valid),
      .reg_agg_tbl_rd_index(reg_agg_tbl_rd_index),
      .agg_reg_tbl_rd_ready(agg_reg_tbl_rd_ready),
      .agg_reg_tbl_rd_valid(agg_reg_tbl_rd_valid),
      .agg_reg_tbl_rd_data(agg_reg_tbl_rd_data),
      .reg_tba_tbl_rd_valid(reg_tba_tbl_rd_valid),
      .reg_tba_tbl_rd_index(reg_tba_tbl_rd_index),
      .tba_reg_tbl_rd_ready(tba_reg_tbl_rd_ready),
      .tba_reg_tbl_rd_valid(tba_reg_tbl_rd_valid),
      .tba_reg_tbl_rd_data(tba_reg_tbl_rd_data),
      .reg_ror_tbl_rd_valid(reg_ror_tbl_rd_valid),
      .reg_ror_tbl_rd_index(reg_ror_tbl_rd_index),
      .ror_reg_tbl_rd_ready(ror_reg_tbl_rd_ready),
      .ror_reg_tbl_rd_valid(ror_reg_tbl_rd_valid),
      .ror_reg_tbl_rd_data(ror_reg_tbl_rd_data),
      .reg_dma_tbl_rd_valid(reg_dma_tbl_rd_valid),
      .reg_dma_tbl_rd_index(reg_dma_tbl_rd_index),
      .dma_reg_tbl_rd_ready(dma_reg_tbl_rd_ready),
      .dma_reg_tbl_rd_valid(dma_reg_tbl_rd_valid),
      .dma_reg_tbl_rd_data(dma_reg_tbl_rd_data),
      .reg_cry_tbl_rd_valid(reg_cry_tbl_rd_valid),
      .reg_cry_tbl_rd_index(reg_cry_tbl_rd_index),
      .cry_reg_tbl_rd_ready(cry_reg_tbl_rd_ready),
      .cry_reg_tbl_rd_valid(cry_reg_tbl_rd_valid),
      .cry_reg_tbl_rd_data(cry_reg_tbl_rd_data)
  );

  // Keep the window state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
      index_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      ring_owner_q <= 1'b0;
    end else begin
      if (top_window_write_valid && (top_window_write_addr == ADDR_TBL_TABLE)) begin
        table_q <= top_window_write_data[2:0];
      end
      if (top_window_write_valid && (top_window_write_addr == ADDR_TBL_INDEX)) begin
        index_q <= top_window_write_data[TBL_INDEX_W-1:0];
      end
      if (command) begin
        if (command_ok) begin
          done_q  <= 1'b0;
          error_q <= 1'b0;
        end else begin
          error_q <= 1'b1;
          if (!busy) begin
            done_q <= 1'b0;
          end
        end
      end else if (done_valid && !ring_owner_q) begin
        done_q <= 1'b1;
      end
      if (ring_read_start) begin
        ring_owner_q <= 1'b1;
      end else if (done_valid) begin
        ring_owner_q <= 1'b0;
      end
    end
  end

  // Fill the data words from the host or from a read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q <= '0;
    end else if (top_window_write_valid
        && (top_window_write_addr[REG_ADDR_W-1:4] == ADDR_TBL_DATA0[REG_ADDR_W-1:4])) begin
      data_q[32*top_window_write_addr[3:2]+:32] <= top_window_write_data;
    end else if (done_valid && !ring_owner_q) begin
      data_q <= done_data;
    end
  end

  // Answer ring index reads from the entry read back
  assign window_top_ring_read_done = done_valid && ring_owner_q;
  assign window_top_ring_host_index = done_data[79:64];
  assign window_top_ring_hw_index = done_data[95:80];

  assign window_top_table = table_q;
  assign window_top_index = index_q;
  assign window_top_data = data_q;
  assign window_top_status = {error_q, done_q, busy && !ring_owner_q};

  // Tell the counters the station of each transmit session written
  assign window_top_sess_wr_valid = start_valid && start_write && (start_table == TBL_TX_SESS);
  assign window_top_sess_wr_index = SESS_INDEX_W'(start_index);
  assign window_top_sess_wr_station = sess_station(data_q);

  // Hold a transmit session from the cycle after the register port takes a write command for it
  // until every unit has taken the entry. The hold is armed at the AXI take, before the command
  // is applied, because a plan start of that session in between would send the MPDUs the write
  // completes as dropped. A command refused at its apply drops the arm.
  assign hold_arm = top_window_cmd_take && (table_q == 3'(TBL_TX_SESS)) &&
      entry_exists(table_q, index_q);
  assign cmd_write = top_window_write_valid && (top_window_write_addr == ADDR_TBL_CMD);
  assign arm_next = hold_arm || (arm_q && !cmd_write);
  assign sess_busy_next = window_top_sess_wr_valid || (sess_busy_q && !done_valid);
  assign sess_busy_index_next = window_top_sess_wr_valid ? SESS_W'(index_q) : sess_busy_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q <= 1'b0;
      sess_busy_q <= 1'b0;
      sess_busy_index_q <= '0;
      hold_q <= '0;
    end else begin
      arm_q <= arm_next;
      sess_busy_q <= sess_busy_next;
      sess_busy_index_q <= sess_busy_index_next;
      hold_q.valid <= arm_next || sess_busy_next;
      hold_q.all <= arm_next && sess_busy_next && (SESS_W'(index_q) != sess_busy_index_next);
      hold_q.session <= arm_next ? SESS_W'(index_q) : sess_busy_index_next;
    end
  end

  assign window_top_sess_hold = hold_q;

endmodule
