// Transmit scoreboard MPDU records

module clm_tba_records
  import clm_pkg::*;
#(
    parameter int unsigned QUEUES     = 20,
    parameter int unsigned REC_ADDR_W = 11
) (
    input  logic clk,
    input  logic rst_n,
    output logic cleared,

    // New MPDU records
    input logic                       new_valid,
    input logic      [REC_ADDR_W-1:0] new_addr,
    input logic      [      SN_W-1:0] new_sn,
    input mpdu_rec_t                  new_rec,

    // Lengths of new and sent MPDUs
    input logic                        size_valid,
    input logic       [REC_ADDR_W-1:0] size_addr,
    input mpdu_size_t                  size,

    // PN writes from the builder
    input  logic                       key_valid,
    input  logic      [REC_ADDR_W-1:0] key_addr,
    input  logic      [      SN_W-1:0] key_sn,
    input  mpdu_key_t                  key,
    output logic                       key_ready,

    // Shared read port
    input  logic                       rd_req,
    input  logic      [REC_ADDR_W-1:0] rd_addr,
    output mpdu_rec_t                  rd_data,
    output logic      [      SN_W-1:0] rd_key_sn
);

  // Record fields apart from the length and the key
  typedef struct packed {
    logic [31:0] cookie;
    logic [15:0] desc_index;
    logic [5:0]  msdus;
    logic        on_air;
    logic [15:0] expiry_us;
    logic        no_expiry;
  } rec_base_t;

  localparam int unsigned KEY_W = $bits(mpdu_key_t);
  localparam logic [REC_ADDR_W-1:0] LAST_ADDR = REC_ADDR_W'(QUEUES * WIN_SIZE - 1);
  localparam rec_base_t CLEAR_REC = '{no_expiry: 1'b1, default: '0};

  logic                        clear_q;
  logic       [REC_ADDR_W-1:0] clear_addr_q;
  logic                        rd_en_q;
  logic       [REC_ADDR_W-1:0] rd_addr_q;
  logic                        rec_wr_en_q;
  logic       [REC_ADDR_W-1:0] rec_wr_addr_q;
  rec_base_t                   rec_wr_data_q;
  rec_base_t                   rec_rd_data;
  logic                        size_wr_en_q;
  logic       [REC_ADDR_W-1:0] size_wr_addr_q;
  mpdu_size_t                  size_wr_data_q;
  mpdu_size_t                  size_rd_data;
  mpdu_key_t                   key_rd_data;
  logic                        key_wr_en_q;
  logic       [REC_ADDR_W-1:0] key_wr_addr_q;
  mpdu_key_t                   key_wr_data_q;
  logic       [      SN_W-1:0] key_wr_sn_q;
  logic                        unused_key;

  // Clear every record after reset
  // Each address is written once, one per cycle, with a record the lifetime sweep passes over.
  // The RAM has no reset, and its power-up contents would otherwise reach the sweep's decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q <= 1'b1;
      clear_addr_q <= '0;
    end else if (clear_q) begin
      clear_q <= (clear_addr_q != LAST_ADDR);
      clear_addr_q <= clear_addr_q + 1'b1;
    end
  end

  assign cleared = !clear_q;

  // Register the RAM ports
  // The RAM spans hundreds of macros, so its address and enables come straight from flops that
  // the flow can replicate. Every reader sees its data two cycles after its grant.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_en_q <= 1'b0;
      rec_wr_en_q <= 1'b0;
    end else begin
      rd_en_q <= rd_req;
      rec_wr_en_q <= new_valid || clear_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_req) begin
      rd_addr_q <= rd_addr;
    end
    if (clear_q) begin
      rec_wr_addr_q <= clear_addr_q;
      rec_wr_data_q <= CLEAR_REC;
    end else if (new_valid) begin
      rec_wr_addr_q <= new_addr;
      rec_wr_data_q <= '{
          cookie: new_rec.cookie,
          desc_index: new_rec.desc_index,
          msdus: new_rec.msdus,
          on_air: new_rec.on_air,
          expiry_us: new_rec.expiry_us,
          no_expiry: new_rec.no_expiry
      };
    end
  end

  // Store each new MPDU record as it arrives, its length and key fields apart
  clm_ram_1r1w #(
      .WIDTH($bits(rec_base_t)),
      .DEPTH(QUEUES * WIN_SIZE)
  ) u_rec_ram (
      .clk    (clk),
      .rd_en  (rd_en_q),
      .rd_addr(rd_addr_q),
      .rd_data(rec_rd_data),
      .wr_en  (rec_wr_en_q),
      .wr_addr(rec_wr_addr_q),
      .wr_data(rec_wr_data_q)
  );

  // Keep the length of each MPDU as last sent, or as planned before it is sent. The pipeline
  // writes it in order with its events, for the completion and for the resize of a retry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_wr_en_q <= 1'b0;
    end else begin
      size_wr_en_q <= size_valid || clear_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_q) begin
      size_wr_addr_q <= clear_addr_q;
      size_wr_data_q <= '0;
    end else if (size_valid) begin
      size_wr_addr_q <= size_addr;
      size_wr_data_q <= size;
    end
  end

  clm_ram_1r1w #(
      .WIDTH($bits(mpdu_size_t)),
      .DEPTH(QUEUES * WIN_SIZE)
  ) u_size_ram (
      .clk    (clk),
      .rd_en  (rd_en_q),
      .rd_addr(rd_addr_q),
      .rd_data(size_rd_data),
      .wr_en  (size_wr_en_q),
      .wr_addr(size_wr_addr_q),
      .wr_data(size_wr_data_q)
  );

  always_comb begin
    rd_data.cookie = rec_rd_data.cookie;
    rd_data.desc_index = rec_rd_data.desc_index;
    rd_data.msdus = rec_rd_data.msdus;
    rd_data.mpdu_len = size_rd_data.mpdu_len;
    rd_data.sec_words = size_rd_data.sec_words;
    rd_data.on_air = rec_rd_data.on_air;
    rd_data.expiry_us = rec_rd_data.expiry_us;
    rd_data.no_expiry = rec_rd_data.no_expiry;
    rd_data.key = key_rd_data;
  end

  // Clear the key fields with each new record, and take the builder's PN otherwise. Each key
  // write is tagged with its whole SN, because a PN taken for an MPDU that has since left the
  // window can land on the record of SN + 64, and the retry stream must not offer that PN.
  assign key_ready = !new_valid && !clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_wr_en_q <= 1'b0;
    end else begin
      key_wr_en_q <= new_valid || key_valid || clear_q;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_q) begin
      key_wr_addr_q <= clear_addr_q;
      key_wr_data_q <= '0;
      key_wr_sn_q   <= '0;
    end else if (new_valid) begin
      key_wr_addr_q <= new_addr;
      key_wr_data_q <= '0;
      key_wr_sn_q   <= new_sn;
    end else if (key_valid) begin
      key_wr_addr_q <= key_addr;
      key_wr_data_q <= key;
      key_wr_sn_q   <= key_sn;
    end
  end

  clm_ram_1r1w #(
      .WIDTH(KEY_W + SN_W),
      .DEPTH(QUEUES * WIN_SIZE)
  ) u_key_ram (
      .clk    (clk),
      .rd_en  (rd_en_q),
      .rd_addr(rd_addr_q),
      .rd_data({rd_key_sn, key_rd_data}),
      .wr_en  (key_wr_en_q),
      .wr_addr(key_wr_addr_q),
      .wr_data({key_wr_sn_q, key_wr_data_q})
  );

  // The length and key fields of a new record are written through their own RAMs
  assign unused_key = ^{new_rec.key, new_rec.mpdu_len, new_rec.sec_words};

endmodule
