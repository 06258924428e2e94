// A-MPDU delimiter CRC-8

module clm_crc8_delim (
    input  logic [15:0] delim_bits,
    output logic [ 7:0] crc_octet
);

  localparam int unsigned IN_W = 16;
  localparam int unsigned CRC_W = 8;
  localparam logic [CRC_W-1:0] POLY = 8'h07;
  localparam logic [CRC_W-1:0] CRC_INIT = 8'hFF;

  typedef logic [CRC_W-1:0][IN_W-1:0] matrix_t;

  // Shift B0 to B15 through the register, B0 first
  function automatic logic [CRC_W-1:0] crc_serial(input logic [CRC_W-1:0] state,
                                                  input logic [IN_W-1:0] bits);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = state;
    for (int unsigned i = 0; i < IN_W; i++) begin
      feedback = crc[CRC_W-1] ^ bits[i];
      crc = crc << 1;
      if (feedback) begin
        crc = crc ^ POLY;
      end
    end
    return crc;
  endfunction

  // Build the input matrix
  function automatic matrix_t input_rows();
    matrix_t rows;
    logic [CRC_W-1:0] column;
    for (int unsigned j = 0; j < IN_W; j++) begin
      column = crc_serial('0, IN_W'(1) << j);
      for (int unsigned i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam matrix_t INPUT_ROWS = input_rows();
  localparam logic [CRC_W-1:0] INIT_TERM = crc_serial(CRC_INIT, '0);

  logic [CRC_W-1:0] remainder;

  // Reduce each register bit
  always_comb begin
    for (int unsigned i = 0; i < CRC_W; i++) begin
      remainder[i] = ^(delim_bits & INPUT_ROWS[i]) ^ INIT_TERM[i];
    end
  end

  // Invert, and send c7 first, which lands it in bit 0 of the octet
  always_comb begin
    for (int unsigned i = 0; i < CRC_W; i++) begin
      crc_octet[i] = ~remainder[CRC_W-1-i];
    end
  end

endmodule
