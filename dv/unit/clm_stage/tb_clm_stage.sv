// Staging unit test

module tb_clm_stage;
  import clm_pkg::*;

  parameter bit SMALL_BUILD = 1'b0;

  localparam int unsigned TX_BLOCKS = SMALL_BUILD ? 64 : 256;
  localparam int unsigned TX_WORDS = TX_BLOCKS * 32;
  localparam int unsigned RX_WORDS = SMALL_BUILD ? 4096 : 16384;
  localparam int unsigned RESERVE = 4;
  localparam int unsigned SWEEP_LIMIT = 20000;
  localparam int unsigned WATCHDOG = 2000000;
  localparam int unsigned MAX_OPEN = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // Draw true once in a number of tries
  function automatic bit one_in(input int unsigned tries);
    return $urandom_range(tries - 1) == 0;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_clm_stage watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // Report a mismatch
  function automatic void fail(input string text);
    errors++;
    if (errors < 20) begin
      $display("error: cycle %0d %s", cycle, text);
    end
  endfunction

  // Device ports
  logic                             agg_stg_alloc_valid;
  ac_e                              agg_stg_alloc_ac;
  logic                             stg_agg_alloc_ready;
  logic          [ STG_BLOCK_W-1:0] stg_agg_alloc_block;
  logic                             agg_stg_free_valid;
  logic          [ STG_BLOCK_W-1:0] agg_stg_free_block;
  logic                             agg_stg_wr_valid;
  stg_tx_addr_t                     agg_stg_wr_addr;
  logic          [            63:0] agg_stg_wr_data;
  logic                             stg_agg_wr_ready;
  logic                             agg_stg_rd_valid;
  stg_tx_addr_t                     agg_stg_rd_addr;
  logic                             stg_agg_rd_valid;
  stg_rd_t                          stg_agg_rd_data;
  logic                             dag_stg_rsv_valid;
  logic          [  MPDU_LEN_W-1:0] dag_stg_rsv_length;
  logic          [  MPDU_LEN_W-1:0] dag_stg_ask_length;
  logic                             stg_dag_rsv_ok;
  logic                             dag_stg_wr_valid;
  logic          [            63:0] dag_stg_wr_data;
  logic                             dag_stg_close_valid;
  rx_stage_hdr_t                    dag_stg_close_hdr;
  rx_stage_info_t                   dag_stg_close_info;
  logic                             stg_dma_rx_valid;
  logic                             dma_stg_rx_ready;
  logic          [            63:0] stg_dma_rx_data;
  rx_stage_info_t                   stg_dma_rx_info;
  logic                             stg_dma_rx_last;
  logic                             stg_dma_rx_error;
  logic          [            15:0] reg_stg_scrub_interval;
  logic                             reg_stg_inject_valid;
  logic                             reg_stg_inject_rx;
  logic                             reg_stg_inject_double;
  logic                             stg_reg_log_valid;
  logic                             reg_stg_log_ready;
  stg_err_log_t                     stg_reg_log;
  logic          [            15:0] stg_reg_corrected_count;
  logic          [            15:0] stg_reg_uncorrectable_count;
  logic          [            15:0] stg_reg_lost_count;
  logic          [STG_REG_EV_W-1:0] stg_reg_event;
  stg_ecc_event_t                   stg_reg_ecc_event;
  logic                             stg_all_init_done;

  clm_stage #(
      .SMALL_BUILD(SMALL_BUILD),
      .TX_RESERVE (RESERVE)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .agg_stg_alloc_valid(agg_stg_alloc_valid),
      .agg_stg_alloc_ac(agg_stg_alloc_ac),
      .stg_agg_alloc_ready(stg_agg_alloc_ready),
      .stg_agg_alloc_block(stg_agg_alloc_block),
      .agg_stg_free_valid(agg_stg_free_valid),
      .agg_stg_free_block(agg_stg_free_block),
      .agg_stg_wr_valid(agg_stg_wr_valid),
      .agg_stg_wr_addr(agg_stg_wr_addr),
      .agg_stg_wr_data(agg_stg_wr_data),
      .stg_agg_wr_ready(stg_agg_wr_ready),
      .agg_stg_rd_valid(agg_stg_rd_valid),
      .agg_stg_rd_addr(agg_stg_rd_addr),
      .stg_agg_rd_valid(stg_agg_rd_valid),
      .stg_agg_rd_data(stg_agg_rd_data),
      .dag_stg_rsv_valid(dag_stg_rsv_valid),
      .dag_stg_rsv_length(dag_stg_rsv_length),
      .dag_stg_ask_length(dag_stg_ask_length),
      .stg_dag_rsv_ok(stg_dag_rsv_ok),
      .dag_stg_wr_valid(dag_stg_wr_valid),
      .dag_stg_wr_data(dag_stg_wr_data),
      .dag_stg_close_valid(dag_stg_close_valid),
      .dag_stg_close_hdr(dag_stg_close_hdr),
      .dag_stg_close_info(dag_stg_close_info),
      .stg_dma_rx_valid(stg_dma_rx_valid),
      .dma_stg_rx_ready(dma_stg_rx_ready),
      .stg_dma_rx_data(stg_dma_rx_data),
      .stg_dma_rx_info(stg_dma_rx_info),
      .stg_dma_rx_last(stg_dma_rx_last),
      .stg_dma_rx_error(stg_dma_rx_error),
      .reg_stg_scrub_interval(reg_stg_scrub_interval),
      .reg_stg_inject_valid(reg_stg_inject_valid),
      .reg_stg_inject_rx(reg_stg_inject_rx),
      .reg_stg_inject_double(reg_stg_inject_double),
      .stg_reg_log_valid(stg_reg_log_valid),
      .reg_stg_log_ready(reg_stg_log_ready),
      .stg_reg_log(stg_reg_log),
      .stg_reg_corrected_count(stg_reg_corrected_count),
      .stg_reg_uncorrectable_count(stg_reg_uncorrectable_count),
      .stg_reg_lost_count(stg_reg_lost_count),
      .stg_reg_event(stg_reg_event),
      .stg_reg_ecc_event(stg_reg_ecc_event),
      .stg_all_init_done(stg_all_init_done)
  );

  // ---------------------------------------------------------------------
  // Knobs and counters
  // ---------------------------------------------------------------------

  bit           tx_run = 1'b0;
  bit           rx_run = 1'b0;
  int unsigned  framer_pct = 60;
  int unsigned  dma_ready_pct = 70;
  int unsigned  mpdu_pct = 20;
  int unsigned  max_tx_length = 1600;
  int unsigned  tx_reads = 0;
  int unsigned  tx_blocks_written = 0;
  int unsigned  rx_entries = 0;
  int unsigned  rx_no_space = 0;
  int unsigned  rx_error_beats = 0;
  int unsigned  tx_error_reads = 0;
  int unsigned  log_events = 0;
  int unsigned  log_scrub_written = 0;
  int unsigned  log_scrub_dropped = 0;
  int unsigned  rx_scrub_written = 0;
  int unsigned  header_errors = 0;
  bit           rx_header_inject_req = 1'b0;
  bit           dma_busy = 1'b0;
  bit           fill_mode = 1'b0;
  bit           writer_pause = 1'b0;
  int unsigned  ecc_pulses = 0;
  stg_err_log_t last_log;

  // Injection requests, taken by the writer of the chosen buffer
  bit           tx_inject_req = 1'b0;
  bit           rx_inject_req = 1'b0;
  bit           inject_double = 1'b0;
  bit           tx_inject_driven = 1'b0;
  bit           rx_inject_driven = 1'b0;

  always_comb begin
    reg_stg_inject_valid = tx_inject_driven || rx_inject_driven;
    reg_stg_inject_rx = rx_inject_driven;
    reg_stg_inject_double = inject_double;
  end

  // ---------------------------------------------------------------------
  // Transmit model
  // ---------------------------------------------------------------------

  typedef struct {
    int unsigned addr;
    logic [63:0] data;
    bit          bad;
    int unsigned due;
  } tx_expect_t;

  logic        [63:0] tx_data               [int unsigned];
  bit                 tx_bad                [int unsigned];
  int unsigned        ready_blocks          [     $];
  bit                 block_held            [int unsigned];
  int unsigned        block_owner           [int unsigned];
  int unsigned        held_per_ac           [AC_NUM];
  tx_expect_t         tx_expect             [     $];
  bit                 builder_pause = 1'b0;
  bit                 framer_pause = 1'b0;
  bit                 builder_parked = 1'b0;
  int unsigned        reset_epoch = 0;
  bit                 framer_parked = 1'b0;

  // Reset the transmit model
  function automatic void tx_model_clear();
    tx_data.delete();
    tx_bad.delete();
    ready_blocks.delete();
    block_held.delete();
    block_owner.delete();
    tx_expect.delete();
    for (int c = 0; c < AC_NUM; c++) begin
      held_per_ac[c] = 0;
    end
  endfunction

  // Check the reserve rule whenever a category asks
  function automatic void check_reserve(input int unsigned ac, input logic ready);
    int unsigned held_total;
    held_total = 0;
    for (int c = 0; c < AC_NUM; c++) begin
      held_total += held_per_ac[c];
    end
    if (held_per_ac[ac] < RESERVE && !ready) begin
      fail($sformatf("category %0d refused inside its reserve", ac));
    end
    if (ready && held_total >= TX_BLOCKS) begin
      fail("allocation with every block held");
    end
  endfunction

  // Builder: take a block, fill it, hand it to the framer
  initial begin : builder
    bit          idle;
    int unsigned block;
    int unsigned ac;
    bit          pulse_pending;
    int unsigned pulse_cycle;
    int unsigned epoch;
    pulse_pending = 1'b0;
    pulse_cycle = 0;
    agg_stg_alloc_valid = 1'b0;
    agg_stg_alloc_ac = AC_BK;
    agg_stg_wr_valid = 1'b0;
    agg_stg_wr_addr = '0;
    agg_stg_wr_data = '0;
    forever begin
      @(negedge clk);
      if (builder_pause) begin
        if (!builder_parked) begin
          agg_stg_alloc_valid = 1'b0;
          agg_stg_wr_valid = 1'b0;
          tx_inject_driven = 1'b0;
          builder_parked = 1'b1;
        end
        continue;
      end
      builder_parked = 1'b0;
      agg_stg_alloc_valid = 1'b0;
      agg_stg_wr_valid = 1'b0;
      tx_inject_driven = 1'b0;
      if (!rst_n || !stg_all_init_done || !tx_run || ready_blocks.size() > TX_BLOCKS / 2) begin
        pulse_pending = 1'b0;
        continue;
      end

      // Take a block
      ac = $urandom_range(AC_NUM - 1);
      agg_stg_alloc_valid = 1'b1;
      agg_stg_alloc_ac = ac_e'(ac);
      #1;
      check_reserve(ac, stg_agg_alloc_ready);
      if (!stg_agg_alloc_ready) begin
        continue;
      end
      block = int'(stg_agg_alloc_block);
      epoch = reset_epoch;
      if (block_held.exists(block) || block >= TX_BLOCKS) begin
        fail($sformatf("block %0d handed out twice or out of range", block));
      end
      block_held[block]  = 1'b1;
      block_owner[block] = ac;
      held_per_ac[ac]++;

      // Fill its 32 words, waiting while the framer holds the bank
      for (int w = 0; w < 32; w++) begin
        @(negedge clk);
        agg_stg_alloc_valid = 1'b0;
        tx_inject_driven = 1'b0;
        if (epoch != reset_epoch) begin
          break;
        end
        idle = one_in(4);
        while (idle) begin
          agg_stg_wr_valid = 1'b0;
          @(negedge clk);
          tx_inject_driven = 1'b0;
          idle = one_in(4);
        end
        agg_stg_wr_valid = 1'b1;
        agg_stg_wr_addr  = '{block: STG_BLOCK_W'(block), word: STG_WORD_W'(w)};
        agg_stg_wr_data  = {$urandom, $urandom};
        if (tx_inject_req && !pulse_pending) begin
          tx_inject_driven = 1'b1;
          tx_inject_req = 1'b0;
          pulse_pending = 1'b1;
          pulse_cycle = cycle;
        end
        #1;
        while (!stg_agg_wr_ready && epoch == reset_epoch) begin
          @(negedge clk);
          tx_inject_driven = 1'b0;
          #1;
        end
        if (epoch != reset_epoch) begin
          agg_stg_wr_valid = 1'b0;
          break;
        end

        // The armed flip lands on the first write taken after the arming cycle
        tx_data[block*32+w] = agg_stg_wr_data;
        tx_bad[block*32+w]  = 1'b0;
        if (pulse_pending && pulse_cycle < cycle) begin
          tx_bad[block*32+w] = inject_double;
          pulse_pending = 1'b0;
        end
      end
      if (epoch == reset_epoch) begin
        ready_blocks.push_back(block);
        tx_blocks_written++;
      end
    end
  end

  // Framer: read each block in order, with random reads of other blocks between
  initial begin : framer
    int unsigned block;
    int unsigned word;
    int unsigned next_word;
    int unsigned epoch;
    next_word = 0;
    epoch = reset_epoch;
    agg_stg_rd_valid = 1'b0;
    agg_stg_rd_addr = '0;
    agg_stg_free_valid = 1'b0;
    agg_stg_free_block = '0;
    forever begin
      @(negedge clk);

      // Start at the first word again after a reset taken while parked
      if (epoch != reset_epoch) begin
        next_word = 0;
        epoch = reset_epoch;
      end
      if (framer_pause) begin
        if (!framer_parked) begin
          agg_stg_rd_valid = 1'b0;
          agg_stg_free_valid = 1'b0;
          framer_parked = 1'b1;
        end
        continue;
      end
      framer_parked = 1'b0;
      agg_stg_rd_valid = 1'b0;
      agg_stg_free_valid = 1'b0;
      if (!rst_n) begin
        next_word = 0;
        continue;
      end
      if (!stg_all_init_done || !tx_run || ready_blocks.size() == 0) begin
        continue;
      end
      if ($urandom_range(99) >= framer_pct) begin
        continue;
      end

      // Free the oldest block once every word has been read
      if (next_word == 32) begin
        block = ready_blocks.pop_front();
        agg_stg_free_valid = 1'b1;
        agg_stg_free_block = STG_BLOCK_W'(block);
        block_held.delete(block);
        held_per_ac[block_owner[block]]--;
        next_word = 0;
        continue;
      end
      if ($urandom_range(3) == 0) begin
        block = ready_blocks[$urandom_range(ready_blocks.size()-1)];
        word  = $urandom_range(31);
      end else begin
        block = ready_blocks[0];
        word  = next_word;
        next_word++;
      end
      agg_stg_rd_valid = 1'b1;
      agg_stg_rd_addr  = '{block: STG_BLOCK_W'(block), word: STG_WORD_W'(word)};
      tx_expect.push_back('{addr: block * 32 + word, data: tx_data[block*32+word],
                          bad: tx_bad[block*32+word], due: cycle + 2});
    end
  end

  // Check every framer read at its fixed latency
  always @(negedge clk) begin
    if (rst_n) begin
      if (stg_agg_rd_valid) begin
        if (tx_expect.size() == 0) begin
          fail("framer data without a read");
        end else begin
          tx_expect_t expect_read;
          expect_read = tx_expect.pop_front();
          tx_reads++;
          if (expect_read.due != cycle) begin
            fail($sformatf(
                 "framer read of %0d late by %0d", expect_read.addr, cycle - expect_read.due));
          end
          if (stg_agg_rd_data.uncorrectable != expect_read.bad) begin
            fail($sformatf(
                 "framer word %0d uncorrectable %b, expected %b",
                 expect_read.addr,
                 stg_agg_rd_data.uncorrectable,
                 expect_read.bad
                 ));
          end
          if (!expect_read.bad && stg_agg_rd_data.data != expect_read.data) begin
            fail($sformatf(
                 "framer word %0d read %h, expected %h",
                 expect_read.addr,
                 stg_agg_rd_data.data,
                 expect_read.data
                 ));
          end
          if (expect_read.bad) begin
            tx_error_reads++;
          end
        end
      end else if (tx_expect.size() != 0 && tx_expect[0].due <= cycle) begin
        fail("framer read delayed");
        void'(tx_expect.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------
  // Receive model
  // ---------------------------------------------------------------------

  typedef struct {
    int unsigned length;
    int unsigned rsv_cycle;
  } rx_rsv_t;

  typedef struct {
    rx_stage_hdr_t  hdr;
    rx_stage_info_t info;
    logic [63:0]    words[$];
    bit             bad[$];
    bit             hdr_bad;
  } rx_entry_t;

  rx_rsv_t   rx_reserved[$];
  rx_entry_t rx_expect  [$];

  // Draw an MPDU length, mostly short with a few long ones
  function automatic int unsigned draw_length();
    int unsigned r;
    r = $urandom_range(99);
    if (r < 50) begin
      return $urandom_range(14, 200);
    end else if (r < 95) begin
      return $urandom_range(14, max_tx_length);
    end
    return $urandom_range(14, MPDU_MAX_11454);
  endfunction

  // Deaggregator reservations: ask with a delimiter length, reserve it in the next cycle
  initial begin : reserver
    bit          want;
    bit          rsv_next;
    int unsigned length_next;
    int unsigned length_ask;
    rsv_next = 1'b0;
    length_next = 0;
    dag_stg_rsv_valid = 1'b0;
    dag_stg_rsv_length = '0;
    dag_stg_ask_length = '0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        dag_stg_rsv_valid = 1'b0;
        rsv_next = 1'b0;
        continue;
      end
      if (fill_mode) begin
        rsv_next = 1'b0;
        continue;
      end
      dag_stg_rsv_valid  = rsv_next;
      dag_stg_rsv_length = MPDU_LEN_W'(length_next);
      if (rsv_next) begin
        rx_reserved.push_back('{length: length_next, rsv_cycle: cycle});
      end
      rsv_next = 1'b0;
      length_ask = draw_length();
      dag_stg_ask_length = MPDU_LEN_W'(length_ask);
      #1;
      want = ($urandom_range(99) < mpdu_pct);
      if (rx_run && want && (rx_reserved.size() + 32'(dag_stg_rsv_valid) < MAX_OPEN)) begin
        if (stg_dag_rsv_ok) begin
          rsv_next = 1'b1;
          length_next = length_ask;
        end else begin
          rx_no_space++;
        end
      end
    end
  end

  // Deaggregator writes and closes, oldest reservation first
  initial begin : writer
    bit          idle;
    rx_rsv_t     rsv;
    rx_entry_t   entry;
    int unsigned words;
    int unsigned written;
    bit          cut;
    bit          flip_pending;
    int unsigned epoch;
    dag_stg_wr_valid = 1'b0;
    dag_stg_wr_data = '0;
    dag_stg_close_valid = 1'b0;
    dag_stg_close_hdr = '0;
    dag_stg_close_info = '0;
    forever begin
      @(negedge clk);
      dag_stg_wr_valid = 1'b0;
      dag_stg_close_valid = 1'b0;
      rx_inject_driven = 1'b0;
      if (!rst_n || writer_pause || rx_reserved.size() == 0 || rx_reserved[0].rsv_cycle >= cycle) begin
        continue;
      end
      rsv = rx_reserved[0];
      epoch = reset_epoch;
      words = (rsv.length + 7) / 8;
      cut = !rx_header_inject_req && ($urandom_range(19) == 0);
      written = cut ? $urandom_range(words - 1) : words;
      entry.words.delete();
      entry.bad.delete();
      entry.hdr_bad = rx_header_inject_req;
      entry.hdr = rx_stage_hdr_t'({$urandom, $urandom});
      entry.hdr.length = MPDU_LEN_W'(rsv.length);
      entry.hdr.skip = cut || (!rx_header_inject_req && $urandom_range(4) == 0);
      entry.info = rx_stage_info_t'({$urandom, $urandom});
      flip_pending = 1'b0;

      // Write the words with gaps, injecting on request
      for (int w = 0; w < written; w++) begin
        if (w != 0) begin
          @(negedge clk);
          dag_stg_close_valid = 1'b0;
          rx_inject_driven = 1'b0;
        end
        if (epoch != reset_epoch) begin
          break;
        end
        idle = !flip_pending && one_in(5);
        while (idle) begin
          dag_stg_wr_valid = 1'b0;
          @(negedge clk);
          idle = one_in(5);
        end
        dag_stg_wr_valid = 1'b1;
        dag_stg_wr_data  = {$urandom, $urandom};
        entry.words.push_back(dag_stg_wr_data);
        entry.bad.push_back(flip_pending && inject_double);
        flip_pending = 1'b0;
        if (rx_inject_req && !entry.hdr.skip && w + 1 < written) begin
          rx_inject_driven = 1'b1;
          rx_inject_req = 1'b0;
          flip_pending = 1'b1;
        end
      end
      if (epoch != reset_epoch) begin
        dag_stg_wr_valid = 1'b0;
        rx_inject_driven = 1'b0;
        continue;
      end

      // Flip two bits of the header by arming just before the close
      if (rx_header_inject_req) begin
        inject_double = 1'b1;
        rx_inject_driven = 1'b1;
        rx_header_inject_req = 1'b0;
        @(negedge clk);
        rx_inject_driven = 1'b0;
      end

      // Close with the last word or a few cycles later
      if (written == 0 || $urandom_range(1) == 0) begin
        if (written != 0) begin
          @(negedge clk);
          dag_stg_wr_valid = 1'b0;
          rx_inject_driven = 1'b0;
        end
      end
      dag_stg_close_valid = 1'b1;
      dag_stg_close_hdr   = entry.hdr;
      dag_stg_close_info  = entry.info;
      void'(rx_reserved.pop_front());
      rx_expect.push_back(entry);
    end
  end

  // DMA: take beats with random backpressure and compare
  initial begin : dma
    int unsigned beat;
    rx_entry_t   entry;
    bit          in_entry;
    int unsigned expect_words;
    in_entry = 1'b0;
    beat = 0;
    dma_stg_rx_ready = 1'b0;
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        in_entry = 1'b0;
        dma_busy = 1'b0;
        dma_stg_rx_ready = 1'b0;
        continue;
      end
      dma_stg_rx_ready = ($urandom_range(99) < dma_ready_pct);
      #1;
      if (!(stg_dma_rx_valid && dma_stg_rx_ready)) begin
        continue;
      end
      if (!in_entry) begin
        if (rx_expect.size() == 0) begin
          fail("drain beat without an entry");
          continue;
        end
        entry = rx_expect.pop_front();
        expect_words = entry.hdr.skip ? 0 : entry.words.size();
        if (stg_dma_rx_data != 64'(entry.hdr) || stg_dma_rx_info != entry.info) begin
          fail($sformatf("drain header %h %h, expected %h %h", stg_dma_rx_data, stg_dma_rx_info,
                         64'(entry.hdr), entry.info));
        end
        if (entry.hdr_bad) begin
          if (!stg_dma_rx_error || !stg_dma_rx_last) begin
            fail("corrupt header not flagged as a last beat in error");
          end
          rx_entries++;
          rx_error_beats++;
          header_errors++;
          in_entry = 1'b0;
          continue;
        end
        if (stg_dma_rx_last != (expect_words == 0) || stg_dma_rx_error) begin
          fail($sformatf(
               "drain header last %b error %b for %0d words",
               stg_dma_rx_last,
               stg_dma_rx_error,
               expect_words
               ));
        end
        rx_entries++;
        beat = 0;
        in_entry = !stg_dma_rx_last;
        dma_busy = in_entry;
      end else begin
        if (beat >= entry.words.size()) begin
          fail("drain beat past the entry");
        end else begin
          if (stg_dma_rx_error != entry.bad[beat]) begin
            fail($sformatf(
                 "drain word %0d error %b, expected %b", beat, stg_dma_rx_error, entry.bad[beat]));
          end
          if (!entry.bad[beat] && stg_dma_rx_data != entry.words[beat]) begin
            fail($sformatf(
                 "drain word %0d data %h, expected %h", beat, stg_dma_rx_data, entry.words[beat]));
          end
          if (entry.bad[beat]) begin
            rx_error_beats++;
          end
          if (stg_dma_rx_last != (beat + 1 == entry.words.size())) begin
            fail($sformatf(
                 "drain word %0d last %b of %0d", beat, stg_dma_rx_last, entry.words.size()));
          end
        end
        beat++;
        in_entry = !stg_dma_rx_last;
        dma_busy = in_entry;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Reservation answers
  // ---------------------------------------------------------------------

  // Ask for one length and compare the answer with the model's free words
  task automatic ask_room(input int unsigned length, input int unsigned free_words,
                          input int unsigned open_entries, input bit take, output bit ok);
    int unsigned need;
    bit          predicted;
    need = 1 + (length + 7) / 8;
    @(negedge clk);
    dag_stg_rsv_valid  = 1'b0;
    dag_stg_ask_length = MPDU_LEN_W'(length);
    #1;
    predicted = (free_words >= need) && (open_entries < 7);
    ok = stg_dag_rsv_ok;
    if (ok != predicted) begin
      fail($sformatf("ask for %0d octets with %0d words free answered %b, expected %b", length,
                     free_words, ok, predicted));
    end
    if (ok && take) begin
      @(negedge clk);
      dag_stg_rsv_valid  = 1'b1;
      dag_stg_rsv_length = MPDU_LEN_W'(length);
      rx_reserved.push_back('{length: length, rsv_cycle: cycle});
    end
  endtask

  // Fill receive staging from empty, keeping the entries open so nothing drains
  task automatic fill_test();
    int unsigned free_words;
    int unsigned open_entries;
    int unsigned largest;
    int unsigned exact;
    bit          ok;
    fill_mode = 1'b1;
    writer_pause = 1'b1;
    free_words = RX_WORDS;
    open_entries = 0;
    largest = 1 + (MPDU_MAX_11454 + 7) / 8;

    // Take the longest MPDUs until the rest fits one entry or the open limit nears
    while (free_words - 1 > (MPDU_MAX_11454 / 8) && open_entries < 6) begin
      ask_room(MPDU_MAX_11454, free_words, open_entries, 1'b1, ok);
      if (!ok) break;
      free_words -= largest;
      open_entries++;
    end
    $display("fill: %0d longest entries reserved, %0d words left", open_entries, free_words);

    // One octet too many is refused, the exact rest is taken, then nothing fits
    if (free_words - 1 <= MPDU_MAX_11454 / 8) begin
      exact = (free_words - 1) * 8;
      ask_room(exact + 1, free_words, open_entries, 1'b0, ok);
      ask_room(exact, free_words, open_entries, 1'b1, ok);
      if (ok) begin
        free_words = 0;
        open_entries++;
      end
      ask_room(1, free_words, open_entries, 1'b0, ok);
      if (free_words != 0) begin
        fail("receive staging not filled to its last word");
      end
      $display("fill: receive staging filled to its last word with %0d entries", open_entries);
    end else begin
      ask_room(MPDU_MAX_11454, free_words, open_entries, 1'b0, ok);
      $display("fill: %0d words left at the open-entry limit", free_words);
    end
    @(negedge clk);
    dag_stg_rsv_valid = 1'b0;
    writer_pause = 1'b0;
    fill_mode = 1'b0;
  endtask

  // Hold the drain and count entries until the entry limit refuses one
  task automatic entry_limit_test();
    int unsigned taken;
    int unsigned refused;
    bit          ok;
    dma_ready_pct = 0;
    fill_mode = 1'b1;
    taken = 0;
    refused = 0;
    for (int i = 0; i < 2000 && refused < 50; i++) begin
      @(negedge clk);
      dag_stg_rsv_valid  = 1'b0;
      dag_stg_ask_length = MPDU_LEN_W'(8);
      #1;
      if (rx_reserved.size() >= MAX_OPEN) continue;
      ok = stg_dag_rsv_ok;
      if (ok && refused != 0) begin
        fail("entry limit released while the drain was held");
      end
      if (ok) begin
        @(negedge clk);
        dag_stg_rsv_valid  = 1'b1;
        dag_stg_rsv_length = MPDU_LEN_W'(8);
        rx_reserved.push_back('{length: 8, rsv_cycle: cycle});
        taken++;
      end else begin
        refused++;
      end
    end
    @(negedge clk);
    dag_stg_rsv_valid = 1'b0;
    fill_mode = 1'b0;
    if (taken < 64 || taken > 72) begin
      fail($sformatf("%0d one-word entries taken before the entry limit", taken));
    end
    $display("entry limit: %0d one-word entries taken with the drain held", taken);
    dma_ready_pct = 70;
  endtask

  // ---------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------

  assign reg_stg_log_ready = 1'b1;

  always @(negedge clk) begin
    if (rst_n) begin
      ecc_pulses += 32'(stg_reg_ecc_event.tx_corrected) + 32'(stg_reg_ecc_event.tx_uncorrectable) +
          32'(stg_reg_ecc_event.rx_corrected) + 32'(stg_reg_ecc_event.rx_uncorrectable);
    end
  end

  always @(negedge clk) begin
    if (rst_n && stg_reg_log_valid) begin
      log_events++;
      last_log <= stg_reg_log;
      if (stg_reg_log.scrub && !stg_reg_log.uncorrectable) begin
        if (stg_reg_log.rx) begin
          rx_scrub_written += 32'(stg_reg_log.written);
        end else if (stg_reg_log.written) begin
          log_scrub_written++;
        end else begin
          log_scrub_dropped++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  // Apply reset and wait for the sweep, checking that no port opens early
  task automatic reset_and_sweep(input int unsigned hold);
    int unsigned waited;
    @(negedge clk);
    rst_n = 1'b0;
    reset_epoch++;
    ecc_pulses = 0;
    tx_model_clear();
    rx_reserved.delete();
    rx_expect.delete();
    repeat (hold) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!stg_all_init_done) begin
      if (stg_agg_wr_ready || stg_agg_alloc_ready || stg_dag_rsv_ok || stg_dma_rx_valid) begin
        fail("port open during the sweep");
      end
      @(negedge clk);
      waited++;
      if (waited > SWEEP_LIMIT) begin
        fail("sweep too long");
        break;
      end
    end
    $display("reset: sweep took %0d cycles", waited);
  endtask

  // Check that traffic since a reset logged nothing
  task automatic check_clean(input string name, input int unsigned events_at_reset);
    if (stg_reg_corrected_count != 0 || stg_reg_uncorrectable_count != 0 ||
        log_events != events_at_reset) begin
      fail($sformatf(
           "%s: %0d corrected, %0d uncorrectable, %0d log events without injection",
           name,
           stg_reg_corrected_count,
           stg_reg_uncorrectable_count,
           log_events - events_at_reset
           ));
    end else begin
      $display("%s: no error events since reset", name);
    end
  endtask

  // Run traffic for a number of cycles and report
  task automatic run_traffic(input string name, input int unsigned cycles);
    tx_run = 1'b1;
    rx_run = 1'b1;
    repeat (cycles) @(negedge clk);
    $display("%s: %0d framer reads, %0d blocks, %0d receive entries, %0d no-space, %0d errors",
             name, tx_reads, tx_blocks_written, rx_entries, rx_no_space, errors);
  endtask

  // Stop new traffic and let the drain empty
  task automatic quiesce();
    tx_run = 1'b0;
    rx_run = 1'b0;
    repeat (200) @(negedge clk);
    for (
        int i = 0; i < 200000 && (rx_expect.size() != 0 || rx_reserved.size() != 0 || dma_busy); i++
    ) begin
      @(negedge clk);
    end
    if (rx_expect.size() != 0) begin
      fail($sformatf("%0d receive entries never drained", rx_expect.size()));
    end
    repeat (20) @(negedge clk);
  endtask

  // Free every held block
  task automatic free_all_blocks();
    while (ready_blocks.size() != 0) begin
      @(negedge clk);
      agg_stg_free_valid = 1'b1;
      agg_stg_free_block = STG_BLOCK_W'(ready_blocks[0]);
      held_per_ac[block_owner[ready_blocks[0]]]--;
      block_held.delete(ready_blocks[0]);
      void'(ready_blocks.pop_front());
    end
    @(negedge clk);
    agg_stg_free_valid = 1'b0;
  endtask

  initial begin
    int unsigned taken[AC_NUM];
    int unsigned held_blocks[$];
    int unsigned target;
    int unsigned events_before;
    int unsigned written_before;
    int unsigned events_at_reset;
    logic [63:0] new_data;

    reg_stg_scrub_interval = '0;
    repeat (2) @(negedge clk);
    reset_and_sweep(3);

    // A full scrub pass after reset finds nothing
    reg_stg_scrub_interval = 16'd1;
    repeat (2 * RX_WORDS + 100) @(negedge clk);
    if (stg_reg_corrected_count != 0 || stg_reg_uncorrectable_count != 0 || log_events != 0) begin
      fail("scrub after reset logged events");
    end
    $display("scrub pass after reset: %0d events", log_events);
    reg_stg_scrub_interval = '0;

    // Random traffic
    run_traffic("traffic", 30000);
    check_clean("traffic", 0);

    // Single and double flips on both buffers
    for (int i = 0; i < 8; i++) begin
      inject_double = i[0];
      tx_inject_req = 1'b1;
      while (tx_inject_req) @(negedge clk);
      repeat (300) @(negedge clk);
      rx_inject_req = 1'b1;
      while (rx_inject_req) @(negedge clk);
      repeat (300) @(negedge clk);
    end
    run_traffic("injection", 10000);
    if (stg_reg_corrected_count == 0 || stg_reg_uncorrectable_count == 0 || tx_error_reads == 0 ||
        rx_error_beats == 0) begin
      fail($sformatf(
           "injection seen: %0d corrected, %0d uncorrectable, %0d tx, %0d rx",
           stg_reg_corrected_count,
           stg_reg_uncorrectable_count,
           tx_error_reads,
           rx_error_beats
           ));
    end
    $display("injection: %0d corrected, %0d uncorrectable, %0d log events",
             stg_reg_corrected_count, stg_reg_uncorrectable_count, log_events);

    // Scrub at full rate under traffic
    reg_stg_scrub_interval = 16'd1;
    for (int i = 0; i < 8; i++) begin
      inject_double = 1'b0;
      tx_inject_req = 1'b1;
      while (tx_inject_req) @(negedge clk);
      rx_inject_req = 1'b1;
      while (rx_inject_req) @(negedge clk);
    end
    run_traffic("scrub under traffic", 40000);
    $display("scrub: %0d transmit words written back, %0d dropped, %0d receive words written back",
             log_scrub_written, log_scrub_dropped, rx_scrub_written);
    quiesce();
    reg_stg_scrub_interval = '0;

    // Fill the receive buffer behind a slow DMA
    dma_ready_pct = 2;
    mpdu_pct = 80;
    reg_stg_scrub_interval = 16'd2;
    written_before = rx_scrub_written;
    run_traffic("receive full", 5000);
    for (int i = 0; i < 4; i++) begin
      inject_double = 1'b0;
      rx_inject_req = 1'b1;
      while (rx_inject_req) @(negedge clk);
    end
    run_traffic("receive full", 40000);
    reg_stg_scrub_interval = '0;
    if (rx_no_space == 0) begin
      fail("receive buffer never refused a reservation");
    end
    if (rx_scrub_written == written_before) begin
      fail("scrub corrected nothing in the receive buffer");
    end
    $display("receive full: %0d receive words corrected by the scrub", rx_scrub_written);
    dma_ready_pct = 90;
    mpdu_pct = 20;
    quiesce();
    dma_ready_pct = 70;

    // A header with two flipped bits is flagged, then traffic goes on
    tx_run = 1'b0;
    mpdu_pct = 100;
    rx_header_inject_req = 1'b1;
    @(negedge clk);
    rx_run = 1'b1;
    @(negedge clk);
    rx_run   = 1'b0;
    mpdu_pct = 20;
    for (int i = 0; i < 5000 && header_errors == 0; i++) begin
      @(negedge clk);
    end
    if (header_errors != 1 || rx_expect.size() != 0) begin
      fail($sformatf(
           "corrupt header: %0d flagged, %0d entries left", header_errors, rx_expect.size()));
    end
    run_traffic("after corrupt header", 5000);
    quiesce();
    $display("corrupt header: flagged with its fields kept, later entries intact");
    if (ecc_pulses != 32'(stg_reg_corrected_count) + 32'(stg_reg_uncorrectable_count)) begin
      fail($sformatf("%0d ECC event pulses for %0d counted errors", ecc_pulses,
                     32'(stg_reg_corrected_count) + 32'(stg_reg_uncorrectable_count)));
    end

    // Exact reservations up to the last word, then the entry limit
    fill_test();
    quiesce();
    entry_limit_test();
    quiesce();

    // Scrub write-back against a builder write to the same word
    builder_pause = 1'b1;
    framer_pause  = 1'b1;
    repeat (100) @(negedge clk);
    tx_run = 1'b1;
    free_all_blocks();
    repeat (5) @(negedge clk);
    agg_stg_alloc_valid = 1'b1;
    agg_stg_alloc_ac = AC_VO;
    #1;
    target = int'(stg_agg_alloc_block) * 32 + 5;
    @(negedge clk);
    agg_stg_alloc_valid = 1'b0;

    // Write two words, each flipped by one bit
    for (int k = 0; k < 2; k++) begin
      agg_stg_wr_valid = 1'b0;
      inject_double = 1'b0;
      tx_inject_driven = 1'b1;
      @(negedge clk);
      tx_inject_driven = 1'b0;
      agg_stg_wr_valid = 1'b1;
      agg_stg_wr_addr  = '{block: STG_BLOCK_W'(target / 32), word: STG_WORD_W'(5 + k)};
      agg_stg_wr_data  = 64'h1111_2222_3333_4444 + 64'(k);
      @(negedge clk);
    end
    agg_stg_wr_valid = 1'b0;
    events_before = log_scrub_dropped;
    written_before = log_scrub_written;
    reg_stg_scrub_interval = 16'd1;
    new_data = 64'hfeed_beef_cafe_f00d;
    for (int i = 0; i < 4 * TX_WORDS; i++) begin
      @(negedge clk);
      agg_stg_wr_valid = 1'b0;
      if (u_dut.u_tx.slot_grant[3] && int'(u_dut.u_tx.scrub_addr) == target) begin
        @(negedge clk);
        agg_stg_wr_valid = 1'b1;
        agg_stg_wr_data  = new_data;
        agg_stg_wr_addr  = '{block: STG_BLOCK_W'(target / 32), word: STG_WORD_W'(5)};
        @(negedge clk);
        agg_stg_wr_valid = 1'b0;
        break;
      end
    end

    // Let the scrub reach the second word and pass once more
    repeat (4 * TX_WORDS) @(negedge clk);
    reg_stg_scrub_interval = '0;
    repeat (4) @(negedge clk);
    if (log_scrub_dropped != events_before + 1 || log_scrub_written != written_before + 1) begin
      fail($sformatf(
           "scrub collision test logged %0d dropped and %0d written",
           log_scrub_dropped - events_before,
           log_scrub_written - written_before
           ));
    end
    for (int k = 0; k < 2; k++) begin
      agg_stg_rd_valid = 1'b1;
      agg_stg_rd_addr  = '{block: STG_BLOCK_W'(target / 32), word: STG_WORD_W'(5 + k)};
      tx_expect.push_back('{addr: target + k, data: (k == 0) ? new_data : 64'h1111_2222_3333_4445,
                          bad: 1'b0, due: cycle + 2});
      @(negedge clk);
    end
    agg_stg_rd_valid = 1'b0;
    repeat (4) @(negedge clk);
    $display("scrub collision: write-back dropped, new data kept, other word corrected");
    agg_stg_free_valid = 1'b1;
    agg_stg_free_block = STG_BLOCK_W'(target / 32);
    @(negedge clk);
    agg_stg_free_valid = 1'b0;

    // Fill the pool from one category, then each other category gets its reserve
    for (int c = 0; c < AC_NUM; c++) begin
      taken[c] = 0;
    end
    for (int c = 0; c < AC_NUM; c++) begin
      forever begin
        @(negedge clk);
        agg_stg_alloc_valid = 1'b1;
        agg_stg_alloc_ac = ac_e'(c);
        #1;
        if (!stg_agg_alloc_ready) begin
          break;
        end
        held_blocks.push_back(int'(stg_agg_alloc_block));
        taken[c]++;
      end
    end
    @(negedge clk);
    agg_stg_alloc_valid = 1'b0;
    if (taken[0] != TX_BLOCKS - 3 * RESERVE || taken[1] != RESERVE || taken[2] != RESERVE ||
        taken[3] != RESERVE) begin
      fail($sformatf("full pool gave %0d %0d %0d %0d blocks", taken[0], taken[1], taken[2], taken[3]
           ));
    end
    $display("full pool: %0d %0d %0d %0d blocks per category", taken[0], taken[1], taken[2],
             taken[3]);
    foreach (held_blocks[i]) begin
      agg_stg_free_valid = 1'b1;
      agg_stg_free_block = STG_BLOCK_W'(held_blocks[i]);
      @(negedge clk);
    end
    agg_stg_free_valid = 1'b0;
    builder_pause = 1'b0;
    framer_pause = 1'b0;

    // Reset in mid-traffic, then an access in the first cycle after the sweep
    tx_run = 1'b1;
    rx_run = 1'b1;
    repeat (5000 + $urandom_range(1000)) @(negedge clk);
    tx_run = 1'b0;
    rx_run = 1'b0;
    builder_pause = 1'b1;
    framer_pause = 1'b1;
    reset_and_sweep(2);
    events_at_reset = log_events;
    agg_stg_alloc_valid = 1'b1;
    agg_stg_alloc_ac = AC_BE;
    #1;
    if (!stg_agg_alloc_ready || !stg_agg_wr_ready || !stg_dag_rsv_ok) begin
      fail("ports not open in the first cycle after the sweep");
    end
    @(negedge clk);
    agg_stg_alloc_valid = 1'b0;
    agg_stg_free_valid  = 1'b1;
    agg_stg_free_block  = '0;
    @(negedge clk);
    agg_stg_free_valid = 1'b0;
    tx_model_clear();
    builder_pause = 1'b0;
    framer_pause  = 1'b0;
    run_traffic("after reset", 40000);
    quiesce();
    check_clean("after reset", events_at_reset);

    if (errors != 0 || tx_reads < 10000 || rx_entries < 1000) begin
      $display("FAIL tb_clm_stage: %0d errors, %0d framer reads, %0d receive entries", errors,
               tx_reads, rx_entries);
      $fatal(1);
    end
    $display("PASS tb_clm_stage: %0d framer reads, %0d receive entries, %0d log events", tx_reads,
             rx_entries, log_events);
    $finish;
  end

endmodule
