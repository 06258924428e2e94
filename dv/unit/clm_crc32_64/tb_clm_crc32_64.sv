// CRC-32 unit test

module tb_clm_crc32_64;

  localparam int unsigned WATCHDOG = 1000000;
  localparam int unsigned RESET_FRAME = 26;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;

  // Draw true once in a number of tries
  function automatic bit one_in(input int unsigned tries);
    return $urandom_range(tries - 1) == 0;
  endfunction

  logic        in_valid;
  logic        in_start;
  logic [ 7:0] in_mask;
  logic [63:0] in_data;
  logic        out_valid;
  logic [31:0] out_fcs;

  clm_crc32_64 u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_start(in_start),
      .in_mask(in_mask),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_fcs(out_fcs)
  );

  // Expected FCS per beat, checked only on the last beat of a frame
  typedef struct {
    bit          last;
    logic [31:0] fcs;
    int unsigned length;
  } beat_t;

  beat_t expected[$];
  int unsigned frames_checked = 0;
  int unsigned resets = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_crc32_64 watchdog");
      $fatal(1);
    end
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $display("error: output without a beat");
      end else begin
        beat_t beat;
        beat = expected.pop_front();
        if (beat.last) begin
          frames_checked++;
          if (out_fcs != beat.fcs) begin
            errors++;
            $display("error: frame of %0d octets FCS %h, zlib %h", beat.length, out_fcs, beat.fcs);
          end
        end
      end
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  initial begin
    string out_dir;
    int fd;
    int frames;
    int length;
    int count;
    logic [31:0] fcs;
    logic [7:0] mask;
    logic [63:0] word;
    logic [7:0] masks[$];
    logic [63:0] words[$];
    int cut_at;
    bit idle;

    in_valid = 1'b0;
    in_start = 1'b0;
    in_mask  = '0;
    in_data  = '0;
    if (!$value$plusargs("out=%s", out_dir)) begin
      $display("FAIL tb_clm_crc32_64: no +out");
      $fatal(1);
    end
    fd = $fopen({out_dir, "/crc32_vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_crc32_64: no vectors");
      $fatal(1);
    end
    void'($fscanf(fd, "%d", frames));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Send each frame with random gaps between beats
    for (int f = 0; f < frames; f++) begin
      void'($fscanf(fd, "%d %d %h", length, count, fcs));
      masks.delete();
      words.delete();
      for (int i = 0; i < count; i++) begin
        void'($fscanf(fd, "%h %h", mask, word));
        masks.push_back(mask);
        words.push_back(word);
      end

      // Cut one long frame with a reset, then send it again from the first cycle after
      cut_at = (f == RESET_FRAME) ? count / 2 : count;
      for (int i = 0; i < count; i++) begin
        idle = (f % 3 != 0) && one_in(4);
        while (idle) begin
          in_valid <= 1'b0;
          in_mask  <= 8'($urandom);
          in_data  <= {$urandom, $urandom};
          @(posedge clk);
          idle = one_in(4);
        end
        if (i == cut_at) begin
          in_valid <= 1'b0;
          @(negedge clk);
          rst_n = 1'b0;
          expected.delete();
          @(negedge clk);
          rst_n = 1'b1;
          cut_at = count;
          i = 0;
          resets++;
          $display("reset in frame %0d, sending it again", f);
        end
        in_valid <= 1'b1;
        in_start <= (i == 0);
        in_mask  <= masks[i];
        in_data  <= words[i];
        expected.push_back('{last: (i == count - 1), fcs: fcs, length: length});
        @(posedge clk);
      end
      if (f % 100 == 99) begin
        $display("frame %0d sent, %0d checked, %0d errors", f + 1, frames_checked, errors);
      end
    end
    in_valid <= 1'b0;
    repeat (5) @(posedge clk);
    $fclose(fd);

    if (errors != 0 || frames_checked != frames || expected.size() != 0 || resets != 1) begin
      $display("FAIL tb_clm_crc32_64: %0d errors, %0d of %0d frames checked", errors,
               frames_checked, frames);
      $fatal(1);
    end
    $display("PASS tb_clm_crc32_64: %0d frames match zlib", frames_checked);
    $finish;
  end

endmodule
