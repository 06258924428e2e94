// Transmit staging buffer

module clm_stage_tx
  import clm_pkg::*;
#(
    parameter int unsigned BANKS = 4
) (
    input logic clk,
    input logic rst_n,

    // Framer reads, always taken
    input  logic         agg_stg_rd_valid,
    input  stg_tx_addr_t agg_stg_rd_addr,
    output logic         stg_agg_rd_valid,
    output stg_rd_t      stg_agg_rd_data,

    // Builder writes
    input  logic                agg_stg_wr_valid,
    input  stg_tx_addr_t        agg_stg_wr_addr,
    input  logic         [63:0] agg_stg_wr_data,
    output logic                stg_agg_wr_ready,

    // Scrub, fault injection and status
    input  logic         [15:0] scrub_interval,
    input  logic                inject_arm,
    input  logic                inject_double,
    output logic                init_done,
    output logic                log_valid,
    output stg_err_log_t        log_record
);

  localparam int unsigned ROWS = 2048;
  localparam int unsigned ADDR_W = $clog2(BANKS * ROWS);
  localparam int unsigned CODE_W = 78;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // Access slots, highest priority first
  localparam int unsigned SLOT_FRAMER = 0;
  localparam int unsigned SLOT_BUILDER = 1;
  localparam int unsigned SLOT_SCRUB_WR = 2;
  localparam int unsigned SLOT_SCRUB_RD = 3;
  localparam int unsigned SLOTS = 4;

  logic                                  sweep_active_q;
  logic         [      10:0]             sweep_row_q;
  logic         [ SLOTS-1:0]             slot_valid;
  logic         [ SLOTS-1:0]             slot_write;
  logic         [ SLOTS-1:0][ADDR_W-1:0] slot_addr;
  logic         [ SLOTS-1:0][CODE_W-1:0] slot_codeword;
  logic         [ SLOTS-1:0]             slot_grant;
  logic         [CODE_W-1:0]             rd_codeword;

  logic         [ADDR_W-1:0]             framer_addr;
  logic         [ADDR_W-1:0]             builder_addr;
  logic         [CODE_W-1:0]             builder_codeword;
  logic                                  inject_armed_q;
  logic                                  inject_double_q;
  logic         [CODE_W-1:0]             inject_mask;

  logic                                  scrub_valid;
  logic         [ADDR_W-1:0]             scrub_addr;

  logic                                  framer_s1_q;
  logic                                  scrub_s1_q;
  logic         [ADDR_W-1:0]             addr_s1_q;
  logic         [      63:0]             data_s1;
  logic                                  corrected_s1;
  logic                                  uncorrectable_s1;
  logic         [      13:0]             syndrome_s1;
  logic         [CODE_W-1:0]             scrub_codeword_s1;

  logic                                  framer_s2_q;
  stg_rd_t                               framer_data_s2_q;
  logic                                  log_valid_s2_q;
  stg_err_log_t                          log_record_s2_q;

  // Sweep every word after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_active_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == 11'(ROWS - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done = !sweep_active_q;

  // Form word addresses
  assign framer_addr = ADDR_W'({agg_stg_rd_addr.block, agg_stg_rd_addr.word});
  assign builder_addr = ADDR_W'({agg_stg_wr_addr.block, agg_stg_wr_addr.word});

  // Flip one or two bits of the next builder write when armed
  assign inject_mask = inject_armed_q ? {{(CODE_W - 2) {1'b0}}, inject_double_q, 1'b1} : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_arm) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= inject_double;
    end else if (slot_grant[SLOT_BUILDER]) begin
      inject_armed_q <= 1'b0;
    end
  end

  clm_stage_enc64 u_builder_enc (
      .data(agg_stg_wr_data),
      .codeword(builder_codeword)
  );

  // Collect requests
  always_comb begin
    slot_valid = '0;
    slot_write = '0;
    slot_addr = '0;
    slot_codeword = '0;

    slot_valid[SLOT_FRAMER] = agg_stg_rd_valid && init_done;
    slot_addr[SLOT_FRAMER] = framer_addr;

    slot_valid[SLOT_BUILDER] = agg_stg_wr_valid && init_done;
    slot_write[SLOT_BUILDER] = 1'b1;
    slot_addr[SLOT_BUILDER] = builder_addr;
    slot_codeword[SLOT_BUILDER] = builder_codeword ^ inject_mask;

    slot_valid[SLOT_SCRUB_WR] = scrub_s1_q && corrected_s1 && !uncorrectable_s1;
    slot_write[SLOT_SCRUB_WR] = 1'b1;
    slot_addr[SLOT_SCRUB_WR] = addr_s1_q;
    slot_codeword[SLOT_SCRUB_WR] = scrub_codeword_s1;

    slot_valid[SLOT_SCRUB_RD] = scrub_valid;
    slot_addr[SLOT_SCRUB_RD] = scrub_addr;
  end

  // The builder waits only for a framer read of the same bank
  assign stg_agg_wr_ready = init_done && !(agg_stg_rd_valid &&
      ((BANKS == 1) || (framer_addr[BANK_W-1:0] == builder_addr[BANK_W-1:0])));

  clm_stage_mem #(
      .BANKS (BANKS),
      .SLOTS (SLOTS),
      .ADDR_W(ADDR_W)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_active_q),
      .sweep_row(sweep_row_q),
      .slot_valid(slot_valid),
      .slot_write(slot_write),
      .slot_addr(slot_addr),
      .slot_codeword(slot_codeword),
      .slot_grant(slot_grant),
      .rd_codeword(rd_codeword)
  );

  clm_stage_scrub #(
      .ADDR_W(ADDR_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done),
      .interval(scrub_interval),
      .port_read(agg_stg_rd_valid),
      .grant(slot_grant[SLOT_SCRUB_RD]),
      .scrub_valid(scrub_valid),
      .scrub_addr(scrub_addr)
  );

  // Track reads into the decode stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framer_s1_q <= 1'b0;
      scrub_s1_q  <= 1'b0;
    end else begin
      framer_s1_q <= slot_grant[SLOT_FRAMER];
      scrub_s1_q  <= slot_grant[SLOT_SCRUB_RD];
    end
  end

  always_ff @(posedge clk) begin
    if (slot_grant[SLOT_FRAMER] || slot_grant[SLOT_SCRUB_RD]) begin
      addr_s1_q <= slot_grant[SLOT_FRAMER] ? framer_addr : scrub_addr;
    end
  end

  // Decode, and re-encode the corrected word for the scrub write
  clm_stage_dec64 u_dec (
      .codeword(rd_codeword),
      .data(data_s1),
      .corrected(corrected_s1),
      .uncorrectable(uncorrectable_s1),
      .syndrome(syndrome_s1)
  );

  clm_stage_enc64 u_scrub_enc (
      .data(data_s1),
      .codeword(scrub_codeword_s1)
  );

  // Register read data and error events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framer_s2_q <= 1'b0;
      log_valid_s2_q <= 1'b0;
    end else begin
      framer_s2_q <= framer_s1_q;
      log_valid_s2_q <= (framer_s1_q || scrub_s1_q) && (corrected_s1 || uncorrectable_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (framer_s1_q) begin
      framer_data_s2_q.data <= data_s1;
      framer_data_s2_q.uncorrectable <= uncorrectable_s1;
    end
    if (framer_s1_q || scrub_s1_q) begin
      log_record_s2_q.rx <= 1'b0;
      log_record_s2_q.scrub <= scrub_s1_q;
      log_record_s2_q.word <= STG_RX_WORD_W'(addr_s1_q);
      log_record_s2_q.syndrome <= syndrome_s1;
      log_record_s2_q.uncorrectable <= uncorrectable_s1;
      log_record_s2_q.written <= slot_grant[SLOT_SCRUB_WR];
    end
  end

  assign stg_agg_rd_valid = framer_s2_q;
  assign stg_agg_rd_data = framer_data_s2_q;
  assign log_valid = log_valid_s2_q;
  assign log_record = log_record_s2_q;

endmodule
