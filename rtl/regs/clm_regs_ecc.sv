// Staging ECC registers

module clm_regs_ecc
  import clm_pkg::*;
#(
    parameter logic [15:0] RESET_SCRUB_INTERVAL = 16'd256
) (
    input logic clk,
    input logic rst_n,

    // Decoded accesses from the register block
    input  logic        top_ecc_open,
    input  logic        top_ecc_scrub_write,
    input  logic        top_ecc_inject_write,
    input  logic [31:0] top_ecc_write_data,
    input  logic        top_ecc_log_read,
    output logic [15:0] ecc_top_scrub_interval,
    output logic [31:0] ecc_top_log_word,
    output logic [31:0] ecc_top_syndrome_word,
    output logic        ecc_top_log_refill,

    // Staging unit
    output logic         [15:0] reg_stg_scrub_interval,
    output logic                reg_stg_inject_valid,
    output logic                reg_stg_inject_rx,
    output logic                reg_stg_inject_double,
    input  logic                stg_reg_log_valid,
    output logic                reg_stg_log_ready,
    input  stg_err_log_t        stg_reg_log
);

  localparam int unsigned INJECT_RX_BIT = 0;
  localparam int unsigned INJECT_DOUBLE_BIT = 1;
  localparam int unsigned SYNDROME_W = 14;

  // Register view of one log record
  typedef struct packed {
    logic                     valid;
    logic [10:0]              reserved1;
    logic                     written;
    logic                     uncorrectable;
    logic                     scrub;
    logic                     rx;
    logic [1:0]               reserved0;
    logic [STG_RX_WORD_W-1:0] word;
  } log_word_t;

  logic         [          15:0] scrub_interval_q;
  logic                          head_valid_q;
  stg_err_log_t                  head_q;
  logic         [SYNDROME_W-1:0] syndrome_q;
  logic                          refill_q;
  logic                          head_take;
  log_word_t                     log_word;

  // Hold the scrub interval
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= RESET_SCRUB_INTERVAL;
    end else if (top_ecc_scrub_write) begin
      scrub_interval_q <= top_ecc_write_data[15:0];
    end
  end

  assign ecc_top_scrub_interval = scrub_interval_q;
  assign reg_stg_scrub_interval = scrub_interval_q;

  // Pass one injection command per write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_stg_inject_valid  <= 1'b0;
      reg_stg_inject_rx     <= 1'b0;
      reg_stg_inject_double <= 1'b0;
    end else begin
      reg_stg_inject_valid <= top_ecc_inject_write;
      if (top_ecc_inject_write) begin
        reg_stg_inject_rx     <= top_ecc_write_data[INJECT_RX_BIT];
        reg_stg_inject_double <= top_ecc_write_data[INJECT_DOUBLE_BIT];
      end
    end
  end

  // Take the next record only into an empty head, so ready comes from flops
  assign reg_stg_log_ready = top_ecc_open && !head_valid_q;
  assign head_take = stg_reg_log_valid && reg_stg_log_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_take) begin
      head_valid_q <= 1'b1;
    end else if (top_ecc_log_read) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) begin
      head_q <= stg_reg_log;
    end
  end

  // Keep the syndrome of the record just read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome_q <= '0;
    end else if (top_ecc_log_read) begin
      syndrome_q <= head_valid_q ? head_q.syndrome : '0;
    end
  end

  // Hold off reads for the cycle in which the head refills after a pop.
  // A read in that cycle would otherwise answer empty while records wait.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_q <= 1'b0;
    end else begin
      refill_q <= top_ecc_log_read && head_valid_q;
    end
  end

  assign ecc_top_log_refill = refill_q;

  // Form the register views
  always_comb begin
    log_word = '0;
    if (head_valid_q) begin
      log_word.valid = 1'b1;
      log_word.written = head_q.written;
      log_word.uncorrectable = head_q.uncorrectable;
      log_word.scrub = head_q.scrub;
      log_word.rx = head_q.rx;
      log_word.word = head_q.word;
    end
  end

  assign ecc_top_log_word = log_word;
  assign ecc_top_syndrome_word = 32'(syndrome_q);

endmodule
