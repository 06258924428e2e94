// SECDED decoder unit test

module tb_clm_secded_dec;

  localparam int unsigned CODE_W = 39;

  logic        [38:0] codeword;
  logic        [31:0] data;
  logic               corrected;
  logic               uncorrectable;
  logic        [ 6:0] syndrome;
  int unsigned        errors = 0;
  int unsigned        decodes = 0;

  clm_secded_dec u_dut (
      .codeword(codeword),
      .data(data),
      .corrected(corrected),
      .uncorrectable(uncorrectable),
      .syndrome(syndrome)
  );

  logic [6:0] bit_syndrome[CODE_W];

  // Decode one word and compare every output
  task automatic check(input logic [38:0] code, input logic [31:0] word, input logic [6:0] syn,
                       input logic corr, input logic unc, input logic check_data);
    codeword = code;
    #1;
    decodes++;
    if ((check_data && data !== word) || corrected !== corr || uncorrectable !== unc ||
        syndrome !== syn) begin
      errors++;
      if (errors < 10) begin
        $display("error: code %h data %h corr %b unc %b syn %h, expected %h %b %b %h", code, data,
                 corrected, uncorrectable, syndrome, word, corr, unc, syn);
      end
    end
  endtask

  initial begin
    string out_dir;
    int fd;
    int words;
    logic [31:0] word;
    logic [38:0] code;

    if (!$value$plusargs("out=%s", out_dir)) begin
      $display("FAIL tb_clm_secded_dec: no +out");
      $fatal(1);
    end
    fd = $fopen({out_dir, "/secded_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_secded_dec: no vectors");
      $fatal(1);
    end
    void'($fscanf(fd, "%d", words));
    for (int i = 0; i < CODE_W; i++) begin
      void'($fscanf(fd, "%h", bit_syndrome[i]));
    end

    // Clean word, every single flip and every double flip
    for (int w = 0; w < words; w++) begin
      void'($fscanf(fd, "%h %h", word, code));
      check(code, word, '0, 1'b0, 1'b0, 1'b1);
      for (int i = 0; i < CODE_W; i++) begin
        check(code ^ (39'd1 << i), word, bit_syndrome[i], 1'b1, 1'b0, 1'b1);
        for (int k = i + 1; k < CODE_W; k++) begin
          check(code ^ (39'd1 << i) ^ (39'd1 << k), word, bit_syndrome[i] ^ bit_syndrome[k], 1'b0,
                1'b1, 1'b0);
        end
      end
      if (w % 50 == 49) begin
        $display("%0d words, %0d decodes, %0d errors", w + 1, decodes, errors);
      end
    end
    $fclose(fd);

    if (errors != 0 || words == 0) begin
      $display("FAIL tb_clm_secded_dec: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_secded_dec: %0d decodes", decodes);
    $finish;
  end

endmodule
