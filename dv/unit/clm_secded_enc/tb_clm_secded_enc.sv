// SECDED encoder unit test

module tb_clm_secded_enc;

  logic [31:0] data;
  logic [38:0] codeword;
  int unsigned errors = 0;

  clm_secded_enc u_dut (
      .data(data),
      .codeword(codeword)
  );

  initial begin
    string out_dir;
    int fd;
    int words;
    logic [31:0] word;
    logic [38:0] expected;

    if (!$value$plusargs("out=%s", out_dir)) begin
      $display("FAIL tb_clm_secded_enc: no +out");
      $fatal(1);
    end
    fd = $fopen({out_dir, "/secded_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_secded_enc: no vectors");
      $fatal(1);
    end

    // Compare every codeword with the reference
    void'($fscanf(fd, "%d", words));
    for (int i = 0; i < words; i++) begin
      void'($fscanf(fd, "%h %h", word, expected));
      data = word;
      #1;
      if (codeword !== expected) begin
        errors++;
        $display("error: data %h codeword %h, expected %h", word, codeword, expected);
      end
      if (i % 500 == 499) begin
        $display("%0d words checked, %0d errors", i + 1, errors);
      end
    end
    $fclose(fd);

    if (errors != 0 || words < 1000) begin
      $display("FAIL tb_clm_secded_enc: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS tb_clm_secded_enc: %0d words", words);
    $finish;
  end

endmodule
