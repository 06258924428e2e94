// Register table access engine

module clm_regs_tbl
  import clm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Start one entry write or read, only while idle
    input  logic                     top_tbl_start_valid,
    input  logic                     top_tbl_start_write,
    input  table_e                   top_tbl_start_table,
    input  logic   [TBL_INDEX_W-1:0] top_tbl_start_index,
    input  logic   [ TBL_DATA_W-1:0] top_tbl_start_data,
    output logic                     tbl_top_busy,
    output logic                     tbl_top_done_valid,
    output logic   [ TBL_DATA_W-1:0] tbl_top_done_data,

    // Station entries to the aggregator and deaggregator
    output logic    reg_agg_tbl_wr_valid,
    output tbl_wr_t reg_agg_tbl_wr,
    input  logic    agg_reg_tbl_wr_ready,
    output logic    reg_dag_tbl_wr_valid,
    output tbl_wr_t reg_dag_tbl_wr,
    input  logic    dag_reg_tbl_wr_ready,

    // Session entries to the scoreboard and reorder engine
    output logic    reg_tba_tbl_wr_valid,
    output tbl_wr_t reg_tba_tbl_wr,
    input  logic    tba_reg_tbl_wr_ready,
    output logic    reg_ror_tbl_wr_valid,
    output tbl_wr_t reg_ror_tbl_wr,
    input  logic    ror_reg_tbl_wr_ready,

    // Ring and transmit session entries to the DMA
    output logic    reg_dma_tbl_wr_valid,
    output tbl_wr_t reg_dma_tbl_wr,
    input  logic    dma_reg_tbl_wr_ready,

    // Key halves and key slot control words to the crypto unit
    output logic    reg_cry_tbl_wr_valid,
    output tbl_wr_t reg_cry_tbl_wr,
    input  logic    cry_reg_tbl_wr_ready,

    // Entry reads from each owner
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

  typedef enum logic [2:0] {
    OWNER_AGG = 3'd0,
    OWNER_TBA = 3'd1,
    OWNER_ROR = 3'd2,
    OWNER_DMA = 3'd3,
    OWNER_CRY = 3'd4
  } owner_e;

  typedef struct packed {
    logic agg;
    logic dag;
    logic tba;
    logic ror;
    logic dma;
    logic cry;
  } write_targets_t;

  logic                            busy_q;
  logic                            reading_q;
  logic                            read_asked_q;
  owner_e                          owner_q;
  write_targets_t                  write_pending_q;
  write_targets_t                  write_start;
  write_targets_t                  write_taken;
  tbl_wr_t                         entry_q;
  owner_e                          start_owner;
  logic                            read_ready;
  logic                            read_valid;
  logic           [TBL_DATA_W-1:0] read_data;
  logic                            write_finish;
  logic                            read_finish;

  // Name the units that hold the selected table
  always_comb begin
    write_start = '0;
    start_owner = OWNER_DMA;
    case (top_tbl_start_table)
      TBL_STATION: begin
        write_start.agg = 1'b1;
        write_start.dag = 1'b1;
        start_owner = OWNER_AGG;
      end
      TBL_TX_SESS: begin
        write_start.tba = 1'b1;
        write_start.agg = 1'b1;
        write_start.dma = 1'b1;
        start_owner = OWNER_TBA;
      end
      TBL_RX_SESS: begin
        write_start.ror = 1'b1;
        write_start.dag = 1'b1;
        start_owner = OWNER_ROR;
      end
      TBL_KEY, TBL_KEY_CTRL: begin
        write_start.cry = 1'b1;
        start_owner = OWNER_CRY;
      end
      default: begin
        write_start.dma = 1'b1;
        start_owner = OWNER_DMA;
      end
    endcase
  end

  // Collect the owners' handshakes
  assign write_taken.agg = reg_agg_tbl_wr_valid && agg_reg_tbl_wr_ready;
  assign write_taken.dag = reg_dag_tbl_wr_valid && dag_reg_tbl_wr_ready;
  assign write_taken.tba = reg_tba_tbl_wr_valid && tba_reg_tbl_wr_ready;
  assign write_taken.ror = reg_ror_tbl_wr_valid && ror_reg_tbl_wr_ready;
  assign write_taken.dma = reg_dma_tbl_wr_valid && dma_reg_tbl_wr_ready;
  assign write_taken.cry = reg_cry_tbl_wr_valid && cry_reg_tbl_wr_ready;

  always_comb begin
    case (owner_q)
      OWNER_AGG: begin
        read_ready = agg_reg_tbl_rd_ready;
        read_valid = agg_reg_tbl_rd_valid;
        read_data  = agg_reg_tbl_rd_data;
      end
      OWNER_TBA: begin
        read_ready = tba_reg_tbl_rd_ready;
        read_valid = tba_reg_tbl_rd_valid;
        read_data  = tba_reg_tbl_rd_data;
      end
      OWNER_ROR: begin
        read_ready = ror_reg_tbl_rd_ready;
        read_valid = ror_reg_tbl_rd_valid;
        read_data  = ror_reg_tbl_rd_data;
      end
      OWNER_CRY: begin
        read_ready = cry_reg_tbl_rd_ready;
        read_valid = cry_reg_tbl_rd_valid;
        read_data  = cry_reg_tbl_rd_data;
      end
      default: begin
        read_ready = dma_reg_tbl_rd_ready;
        read_valid = dma_reg_tbl_rd_valid;
        read_data  = dma_reg_tbl_rd_data;
      end
    endcase
  end

  assign write_finish = busy_q && !reading_q && ((write_pending_q & ~write_taken) == '0);
  assign read_finish  = busy_q && reading_q && read_valid && (!read_asked_q || read_ready);

  // Track the command in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      reading_q <= 1'b0;
      read_asked_q <= 1'b0;
      owner_q <= OWNER_AGG;
      write_pending_q <= '0;
    end else if (top_tbl_start_valid && !busy_q) begin
      busy_q <= 1'b1;
      reading_q <= !top_tbl_start_write;
      read_asked_q <= !top_tbl_start_write;
      owner_q <= start_owner;
      write_pending_q <= top_tbl_start_write ? write_start : '0;
    end else if (busy_q) begin
      write_pending_q <= write_pending_q & ~write_taken;
      if (read_asked_q && read_ready) begin
        read_asked_q <= 1'b0;
      end
      if (write_finish || read_finish) begin
        busy_q <= 1'b0;
        reading_q <= 1'b0;
      end
    end
  end

  // Hold the entry for the owners
  always_ff @(posedge clk) begin
    if (top_tbl_start_valid && !busy_q) begin
      entry_q.table_id <= top_tbl_start_table;
      entry_q.index <= top_tbl_start_index;
      entry_q.data <= top_tbl_start_data;
    end
  end

  // Return the result as the command ends
  assign tbl_top_done_valid = write_finish || read_finish;
  assign tbl_top_done_data = read_data;

  assign tbl_top_busy = busy_q;

  assign reg_agg_tbl_wr_valid = write_pending_q.agg;
  assign reg_dag_tbl_wr_valid = write_pending_q.dag;
  assign reg_tba_tbl_wr_valid = write_pending_q.tba;
  assign reg_ror_tbl_wr_valid = write_pending_q.ror;
  assign reg_dma_tbl_wr_valid = write_pending_q.dma;
  assign reg_cry_tbl_wr_valid = write_pending_q.cry;
  assign reg_agg_tbl_wr = entry_q;
  assign reg_dag_tbl_wr = entry_q;
  assign reg_tba_tbl_wr = entry_q;
  assign reg_ror_tbl_wr = entry_q;
  assign reg_dma_tbl_wr = entry_q;
  assign reg_cry_tbl_wr = entry_q;

  assign reg_agg_tbl_rd_valid = read_asked_q && (owner_q == OWNER_AGG);
  assign reg_tba_tbl_rd_valid = read_asked_q && (owner_q == OWNER_TBA);
  assign reg_ror_tbl_rd_valid = read_asked_q && (owner_q == OWNER_ROR);
  assign reg_dma_tbl_rd_valid = read_asked_q && (owner_q == OWNER_DMA);
  assign reg_cry_tbl_rd_valid = read_asked_q && (owner_q == OWNER_CRY);
  assign reg_agg_tbl_rd_index = entry_q.index;
  assign reg_tba_tbl_rd_index = entry_q.index;
  assign reg_ror_tbl_rd_index = entry_q.index;
  assign reg_dma_tbl_rd_index = entry_q.index;
  assign reg_cry_tbl_rd_index = entry_q.index;

endmodule
