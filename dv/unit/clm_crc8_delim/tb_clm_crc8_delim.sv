// Delimiter CRC-8 unit test

module tb_clm_crc8_delim;

  localparam int unsigned HEADS = 65536;

  logic [15:0] delim_bits;
  logic [7:0] crc_octet;
  int unsigned errors = 0;

  clm_crc8_delim u_dut (
      .delim_bits(delim_bits),
      .crc_octet (crc_octet)
  );

  // Check one head against an expected octet
  task automatic check(input logic [15:0] head, input logic [7:0] octet);
    delim_bits = head;
    #1;
    if (crc_octet !== octet) begin
      errors++;
      if (errors < 10) begin
        $display("error: head %h CRC %h, expected %h", head, crc_octet, octet);
      end
    end
  endtask

  initial begin
    string out_dir;
    int fd;
    logic [7:0] octet;

    if (!$value$plusargs("out=%s", out_dir)) begin
      $display("FAIL tb_clm_crc8_delim: no +out");
      $fatal(1);
    end

    // Zero-length padding delimiter
    check(16'h0000, 8'h14);
    $display("known delimiter checked, %0d errors", errors);

    // Every head against the bitwise reference
    fd = $fopen({out_dir, "/crc8_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_crc8_delim: no vectors");
      $fatal(1);
    end
    for (int unsigned head = 0; head < HEADS; head++) begin
      if ($fscanf(fd, "%h", octet) != 1) begin
        $display("FAIL tb_clm_crc8_delim: vectors end at %0d", head);
        $fatal(1);
      end
      check(16'(head), octet);
      if (head % 16384 == 16383) begin
        $display("%0d heads checked, %0d errors", head + 1, errors);
      end
    end
    $fclose(fd);

    if (errors != 0) begin
      $display("FAIL tb_clm_crc8_delim: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_crc8_delim: %0d heads", HEADS);
    $finish;
  end

endmodule
