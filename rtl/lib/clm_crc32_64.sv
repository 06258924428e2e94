// CRC-32 over 64-bit beats

module clm_crc32_64 (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        in_valid,
    input  logic        in_start,
    input  logic [ 7:0] in_mask,
    input  logic [63:0] in_data,
    output logic        out_valid,
    output logic [31:0] out_fcs
);

  localparam int unsigned LATENCY = 2;
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned DATA_W = 64;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef logic [CRC_W-1:0][DATA_W-1:0] data_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;

  // Shift bits through the reflected register, bit 0 of octet 0 first
  function automatic logic [CRC_W-1:0] crc_serial(
      input logic [CRC_W-1:0] state, input logic [DATA_W-1:0] data, input int unsigned bits);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = state;
    for (int unsigned i = 0; i < bits; i++) begin
      feedback = crc[0] ^ data[i];
      crc = crc >> 1;
      if (feedback) begin
        crc = crc ^ POLY_REFLECTED;
      end
    end
    return crc;
  endfunction

  // Build the data matrix of a full beat
  function automatic data_matrix_t data_rows();
    data_matrix_t rows;
    logic [CRC_W-1:0] column;
    for (int unsigned j = 0; j < DATA_W; j++) begin
      column = crc_serial('0, DATA_W'(1) << j, DATA_W);
      for (int unsigned i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  // Build the state matrix for a given number of octets
  function automatic state_matrix_t state_rows(input int unsigned octets);
    state_matrix_t rows;
    logic [CRC_W-1:0] column;
    for (int unsigned j = 0; j < CRC_W; j++) begin
      column = crc_serial(CRC_W'(1) << j, '0, 8 * octets);
      for (int unsigned i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam data_matrix_t DATA_ROWS = data_rows();

  logic [        2:0] in_last_octet;
  logic [ DATA_W-1:0] in_data_aligned;
  logic [  CRC_W-1:0] in_data_term;

  logic [LATENCY-1:0] valid_q;
  logic               valid_s1;
  logic               start_s1_q;
  logic [        2:0] last_octet_s1_q;
  logic [  CRC_W-1:0] data_term_s1_q;

  logic [  CRC_W-1:0] state_term      [BEAT_BYTES];
  logic [  CRC_W-1:0] state_next;
  logic [  CRC_W-1:0] crc_s2_q;

  // Find the last valid octet of a contiguous mask
  always_comb begin
    in_last_octet = '0;
    for (int unsigned i = 1; i < BEAT_BYTES; i++) begin
      if (in_mask[i]) begin
        in_last_octet = 3'(i);
      end
    end
  end

  // Move valid octets to the top so the leading zeros leave the data term alone
  assign in_data_aligned = in_data << (8 * (3'(BEAT_BYTES - 1) - in_last_octet));

  // Reduce the data term
  always_comb begin
    for (int unsigned i = 0; i < CRC_W; i++) begin
      in_data_term[i] = ^(in_data_aligned & DATA_ROWS[i]);
    end
  end

  // Track beats through the pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  assign valid_s1 = valid_q[0];

  // Register the data term

  always_ff @(posedge clk) begin
    if (in_valid) begin
      start_s1_q <= in_start;
      last_octet_s1_q <= in_last_octet;
      data_term_s1_q <= in_data_term;
    end
  end

  // Advance the state by the number of octets in the beat
  for (genvar n = 0; n < BEAT_BYTES; n++) begin : g_state_term
    localparam state_matrix_t STATE_ROWS = state_rows(n + 1);
    localparam logic [CRC_W-1:0] INIT_TERM = crc_serial(CRC_INIT, '0, 8 * (n + 1));

    always_comb begin
      for (int unsigned i = 0; i < CRC_W; i++) begin
        state_term[n][i] = start_s1_q ? INIT_TERM[i] : ^(crc_s2_q & STATE_ROWS[i]);
      end
    end
  end

  assign state_next = state_term[last_octet_s1_q] ^ data_term_s1_q;

  // Register the running CRC
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_s2_q <= CRC_INIT;
    end else begin
      if (valid_s1) begin
        crc_s2_q <= state_next;
      end
    end
  end

  assign out_valid = valid_q[LATENCY-1];
  assign out_fcs   = ~crc_s2_q;

endmodule
