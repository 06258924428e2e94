// Crypto unit test

module tb_clm_crypto #(
    parameter bit SMALL_BUILD = 1'b0
);

  import clm_pkg::*;
  import clm_crypto_pkg::*;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned TX = 0;
  localparam int unsigned RX = 1;

  typedef struct {
    cry_out_t beat;
    bit       compare;
    bit       frame_last;
  } expect_t;

  typedef struct {
    logic [PN_W-1:0] pn;
    bit              valid;
    int unsigned     gen;
  } take_expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned idle_cycles = 0;
  int unsigned frames_checked[2] = '{0, 0};
  int unsigned status_count[2][4] = '{'{0, 0, 0, 0}, '{0, 0, 0, 0}};
  int unsigned bp_in = 0;
  int unsigned bp_out = 0;

  always #5 clk = ~clk;

  // Unit ports
  logic                              reg_cry_tbl_wr_valid;
  tbl_wr_t                           reg_cry_tbl_wr;
  logic                              cry_reg_tbl_wr_ready;
  logic                              state_rd_valid = 1'b0;
  logic           [ TBL_INDEX_W-1:0] state_rd_index = '0;
  logic                              state_rd_ready;
  logic                              state_rsp_valid;
  logic           [  TBL_DATA_W-1:0] state_rsp_data;
  int unsigned                       states_checked = 0;
  logic                              in_valid                    [2];
  logic                              in_ready                    [2];
  cry_in_t                           in_data                     [2];
  logic                              out_valid                   [2];
  logic                              out_ready                   [2];
  cry_out_t                          out_data                    [2];
  logic                              agg_cry_pn_req_valid;
  logic                              cry_agg_pn_req_ready;
  logic           [  KEY_SLOT_W-1:0] agg_cry_pn_req_slot;
  logic                              cry_agg_pn_valid;
  pn_rsp_t                           cry_agg_pn;
  logic                              ror_cry_replay_valid;
  logic                              cry_ror_replay_ready;
  replay_req_t                       ror_cry_replay;
  logic                              cry_ror_replay_answer_valid;
  replay_answer_e                    cry_ror_replay_answer;
  logic           [CRY_REG_EV_W-1:0] cry_reg_event;
  key_state_t                        cry_agg_key_state;

  clm_crypto #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .reg_cry_tbl_wr_valid       (reg_cry_tbl_wr_valid),
      .reg_cry_tbl_wr             (reg_cry_tbl_wr),
      .cry_reg_tbl_wr_ready       (cry_reg_tbl_wr_ready),
      .reg_cry_tbl_rd_valid       (state_rd_valid),
      .reg_cry_tbl_rd_index       (state_rd_index),
      .cry_reg_tbl_rd_ready       (state_rd_ready),
      .cry_reg_tbl_rd_valid       (state_rsp_valid),
      .cry_reg_tbl_rd_data        (state_rsp_data),
      .agg_cry_tx_valid           (in_valid[TX]),
      .cry_agg_tx_ready           (in_ready[TX]),
      .agg_cry_tx                 (in_data[TX]),
      .cry_stg_tx_valid           (out_valid[TX]),
      .stg_cry_tx_ready           (out_ready[TX]),
      .cry_stg_tx                 (out_data[TX]),
      .dma_cry_rx_valid           (in_valid[RX]),
      .cry_dma_rx_ready           (in_ready[RX]),
      .dma_cry_rx                 (in_data[RX]),
      .cry_dma_rx_valid           (out_valid[RX]),
      .dma_cry_rx_ready           (out_ready[RX]),
      .cry_dma_rx                 (out_data[RX]),
      .agg_cry_pn_req_valid       (agg_cry_pn_req_valid),
      .cry_agg_pn_req_ready       (cry_agg_pn_req_ready),
      .agg_cry_pn_req_slot        (agg_cry_pn_req_slot),
      .cry_agg_pn_valid           (cry_agg_pn_valid),
      .cry_agg_pn                 (cry_agg_pn),
      .agg_cry_key_slot           (agg_cry_pn_req_slot),
      .cry_agg_key_state          (cry_agg_key_state),
      .agg_cry_bld_slot           (agg_cry_pn_req_slot),
      .cry_agg_bld_state          (),
      .agg_cry_frm_slot           (agg_cry_pn_req_slot),
      .cry_agg_frm_state          (),
      .cry_agg_key_write_valid    (),
      .cry_agg_key_write_slot     (),
      .dma_cry_key_station        ('0),
      .cry_dma_key_valid          (),
      .cry_dma_group_key_valid    (),
      .ror_cry_replay_valid       (ror_cry_replay_valid),
      .cry_ror_replay_ready       (cry_ror_replay_ready),
      .ror_cry_replay             (ror_cry_replay),
      .cry_ror_replay_answer_valid(cry_ror_replay_answer_valid),
      .cry_ror_replay_answer      (cry_ror_replay_answer),
      .cry_reg_event              (cry_reg_event)
  );

  // Known-answer cores
  logic               kat_aes_start = 1'b0;
  logic               kat_aes_wide = 1'b0;
  logic [BLOCK_W-1:0] kat_aes_block = '0;
  logic [  KEY_W-1:0] kat_aes_key = '0;
  logic               kat_aes_busy;
  logic               kat_aes_done;
  logic [BLOCK_W-1:0] kat_aes_result;
  logic               kat_ghash_clear = 1'b0;
  logic [BLOCK_W-1:0] kat_ghash_key = '0;
  logic               kat_ghash_start = 1'b0;
  logic [BLOCK_W-1:0] kat_ghash_block = '0;
  logic               kat_ghash_busy;
  logic [BLOCK_W-1:0] kat_ghash_result;

  clm_crypto_aes u_kat_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (kat_aes_start),
      .start_wide (kat_aes_wide),
      .start_block(kat_aes_block),
      .start_key  (kat_aes_key),
      .busy       (kat_aes_busy),
      .done       (kat_aes_done),
      .result     (kat_aes_result)
  );

  clm_crypto_ghash u_kat_ghash (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (kat_ghash_clear),
      .hash_key   (kat_ghash_key),
      .start      (kat_ghash_start),
      .start_block(kat_ghash_block),
      .busy       (kat_ghash_busy),
      .result     (kat_ghash_result)
  );

  // Queues
  cry_in_t      in_q               [2] [$];
  expect_t      expect_q           [2] [$];
  int unsigned  take_slot_q        [$];
  take_expect_t take_exp_q         [$];
  replay_req_t  replay_q           [$];
  int unsigned  replay_exp_q       [$];

  // Throughput measurement
  string        measure_name = "";
  int unsigned  measure_dir = 0;
  int unsigned  measure_first = 0;
  int unsigned  measure_last = 0;
  int unsigned  measure_frames = 0;
  int unsigned  measure_octets = 0;
  int unsigned  frame_octets       [2] [$];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // Cycle count and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    idle_cycles <= idle_cycles + 1;
    if (idle_cycles > WATCHDOG) begin
      $display("FAIL tb_clm_crypto: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Stop at the first error when run as a mutant check
  bit stop_on_error = $test$plusargs("stop_on_error");
  always @(posedge clk) begin
    if (stop_on_error && errors != 0) $fatal(1, "stopped at the first error");
  end

  // Frame drivers with random gaps; valid holds until taken
  for (genvar d = 0; d < 2; d++) begin : g_driver
    always @(posedge clk) begin
      if (!rst_n) begin
        in_valid[d] <= 1'b0;
      end else begin
        if (in_valid[d] && in_ready[d]) begin
          void'(in_q[d].pop_front());
          idle_cycles <= 0;
        end
        if (!(in_valid[d] && !in_ready[d])) begin
          if ((in_q[d].size() > 0) && ($urandom_range(99) >= bp_in)) begin
            in_valid[d] <= 1'b1;
            in_data[d]  <= in_q[d][0];
          end else begin
            in_valid[d] <= 1'b0;
          end
        end
      end
    end

    // Output monitor with random backpressure
    always @(posedge clk) begin
      out_ready[d] <= rst_n && ($urandom_range(99) >= bp_out);
      if (rst_n && out_valid[d] && out_ready[d]) begin
        idle_cycles <= 0;
        if (expect_q[d].size() == 0) begin
          fail($sformatf("dir %0d: unexpected beat %h", d, out_data[d].data));
        end else begin
          expect_t  e;
          cry_out_t got;
          e   = expect_q[d].pop_front();
          got = out_data[d];
          if ((got.bytes != e.beat.bytes) || (got.header != e.beat.header) ||
              (got.last != e.beat.last) || (e.compare && (got.data != e.beat.data))) begin
            fail($sformatf(
                 "dir %0d frame %0d: beat %h bytes %0d header %0d last %0d, want %h %0d %0d %0d",
                 d,
                 frames_checked[d],
                 got.data,
                 got.bytes,
                 got.header,
                 got.last,
                 e.beat.data,
                 e.beat.bytes,
                 e.beat.header,
                 e.beat.last
                 ));
          end
          if (got.last) begin
            status_count[d][got.status]++;
            if ((got.status != e.beat.status) || (got.key_gen != e.beat.key_gen)) begin
              fail($sformatf(
                   "dir %0d frame %0d: status %0d gen %0d, want %0d %0d",
                   d,
                   frames_checked[d],
                   got.status,
                   got.key_gen,
                   e.beat.status,
                   e.beat.key_gen
                   ));
            end
            frames_checked[d]++;
            if ((measure_name != "") && (d == measure_dir)) begin
              if (measure_frames == 0) begin
                measure_first = cycle;
              end else begin
                measure_octets += frame_octets[d][0];
              end
              measure_last = cycle;
              measure_frames++;
            end
            void'(frame_octets[d].pop_front());
          end
        end
      end
    end
  end

  // PN takes, pipelined, answered two cycles later
  always @(posedge clk) begin
    if (!rst_n) begin
      agg_cry_pn_req_valid <= 1'b0;
    end else begin
      if (agg_cry_pn_req_valid && cry_agg_pn_req_ready) begin
        void'(take_slot_q.pop_front());
      end
      if (!(agg_cry_pn_req_valid && !cry_agg_pn_req_ready)) begin
        if (take_slot_q.size() > 0) begin
          agg_cry_pn_req_valid <= 1'b1;
          agg_cry_pn_req_slot  <= KEY_SLOT_W'(take_slot_q[0]);
        end else begin
          agg_cry_pn_req_valid <= 1'b0;
        end
      end
      if (cry_agg_pn_valid) begin
        take_expect_t e;
        idle_cycles <= 0;
        e = take_exp_q.pop_front();
        if ((cry_agg_pn.valid != e.valid) || (int'(cry_agg_pn.key_gen) != e.gen) ||
            (e.valid && (cry_agg_pn.pn != e.pn))) begin
          fail($sformatf(
               "take: valid %0d gen %0d pn %h, want %0d %0d %h",
               cry_agg_pn.valid,
               cry_agg_pn.key_gen,
               cry_agg_pn.pn,
               e.valid,
               e.gen,
               e.pn
               ));
        end
      end
    end
  end

  // Replay checks, pipelined
  always @(posedge clk) begin
    if (!rst_n) begin
      ror_cry_replay_valid <= 1'b0;
    end else begin
      if (ror_cry_replay_valid && cry_ror_replay_ready) begin
        void'(replay_q.pop_front());
      end
      if (!(ror_cry_replay_valid && !cry_ror_replay_ready)) begin
        if (replay_q.size() > 0) begin
          ror_cry_replay_valid <= 1'b1;
          ror_cry_replay <= replay_q[0];
        end else begin
          ror_cry_replay_valid <= 1'b0;
        end
      end
      if (cry_ror_replay_answer_valid) begin
        int unsigned want;
        idle_cycles <= 0;
        want = replay_exp_q.pop_front();
        if (int'(cry_ror_replay_answer) != want) begin
          fail($sformatf("replay: answer %0d, want %0d", cry_ror_replay_answer, want));
        end
      end
    end
  end

  // Table writes, in order
  tbl_wr_t tbl_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      reg_cry_tbl_wr_valid <= 1'b0;
    end else begin
      if (reg_cry_tbl_wr_valid && cry_reg_tbl_wr_ready) begin
        void'(tbl_q.pop_front());
      end
      if (!(reg_cry_tbl_wr_valid && !cry_reg_tbl_wr_ready)) begin
        if (tbl_q.size() > 0) begin
          reg_cry_tbl_wr_valid <= 1'b1;
          reg_cry_tbl_wr <= tbl_q[0];
        end else begin
          reg_cry_tbl_wr_valid <= 1'b0;
        end
      end
    end
  end

  task automatic table_write(input table_e id, input int unsigned index,
                             input logic [TBL_DATA_W-1:0] data);
    tbl_wr_t entry;
    entry.table_id = id;
    entry.index = TBL_INDEX_W'(index);
    entry.data = data;
    tbl_q.push_back(entry);
  endtask

  task automatic wait_idle();
    while ((in_q[0].size() != 0) || (in_q[1].size() != 0) || (expect_q[0].size() != 0) ||
           (expect_q[1].size() != 0) || (take_slot_q.size() != 0) || (take_exp_q.size() != 0) ||
           (replay_q.size() != 0) || (replay_exp_q.size() != 0) || in_valid[0] || in_valid[1] ||
           (tbl_q.size() != 0) || reg_cry_tbl_wr_valid) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  // Run one AES block on the known-answer core
  task automatic kat_aes(input bit wide, input logic [KEY_W-1:0] key,
                         input logic [BLOCK_W-1:0] block, output logic [BLOCK_W-1:0] result);
    kat_aes_start <= 1'b1;
    kat_aes_wide  <= wide;
    kat_aes_key   <= key;
    kat_aes_block <= block;
    @(posedge clk);
    kat_aes_start <= 1'b0;
    do @(posedge clk); while (!kat_aes_done);
    result = kat_aes_result;
  endtask

  task automatic kat_ghash(input logic [BLOCK_W-1:0] block);
    kat_ghash_start <= 1'b1;
    kat_ghash_block <= block;
    @(posedge clk);
    kat_ghash_start <= 1'b0;
    do @(posedge clk); while (kat_ghash_busy);
  endtask

  // Stimulus
  initial begin
    string out_dir;
    string path;
    string word;
    int fd;
    int code;
    if (!$value$plusargs("out=%s", out_dir)) begin
      out_dir = ".";
    end
    path = {out_dir, "/stim.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_crypto: no stimulus at %s", path);
      $finish;
    end
    reg_cry_tbl_wr = '0;
    repeat (5) @(posedge clk);

    // A port that is in reset takes nothing
    if (in_ready[TX] || in_ready[RX] || cry_reg_tbl_wr_ready || cry_agg_pn_req_ready ||
        cry_ror_replay_ready) begin
      fail("a port is ready in reset");
    end
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) begin
        break;
      end
      if (word == "AES") begin
        int wide;
        logic [KEY_W-1:0] key;
        logic [BLOCK_W-1:0] plain;
        logic [BLOCK_W-1:0] want;
        logic [BLOCK_W-1:0] got;
        code = $fscanf(fd, "%d %h %h %h", wide, key, plain, want);
        kat_aes(wide[0], key, plain, got);
        $display("kat: AES-%0d %s", wide ? 256 : 128, (got == want) ? "ok" : "BAD");
        if (got != want) fail($sformatf("AES: got %h want %h", got, want));
      end else if (word == "GCM") begin
        logic [KEY_W-1:0] key;
        logic [95:0] iv;
        int aad_len;
        int text_len;
        logic [255:0] aad;
        logic [511:0] plain;
        logic [511:0] want_cipher;
        logic [127:0] want_tag;
        logic [127:0] hash_key;
        logic [127:0] tag_mask;
        logic [127:0] stream;
        logic [511:0] got_cipher;
        int blocks;
        code = $fscanf(
            fd,
            "%h %h %d %h %d %h %h %h",
            key,
            iv,
            aad_len,
            aad,
            text_len,
            plain,
            want_cipher,
            want_tag
        );
        kat_aes(1'b1, key, '0, hash_key);
        kat_aes(1'b1, key, {iv, 32'd1}, tag_mask);
        kat_ghash_key   <= hash_key;
        kat_ghash_clear <= 1'b1;
        @(posedge clk);
        kat_ghash_clear <= 1'b0;
        for (int b = 0; b < (aad_len + 15) / 16; b++) begin
          kat_ghash(aad[255-128*b-:128]);
        end
        blocks = (text_len + 15) / 16;
        got_cipher = '0;
        for (int b = 0; b < blocks; b++) begin
          logic [127:0] block;
          kat_aes(1'b1, key, {iv, 32'(b + 2)}, stream);
          block = plain[511-128*b-:128] ^ stream;
          for (int k = 0; k < 16; k++) begin
            if (16 * b + k >= text_len) block[127-8*k-:8] = 8'h00;
          end
          got_cipher[511-128*b-:128] = block;
          kat_ghash(block);
        end
        kat_ghash({64'(aad_len * 8), 64'(text_len * 8)});
        $display("kat: GCM-256 ciphertext %s, tag %s", (got_cipher == want_cipher) ? "ok" : "BAD",
                 ((kat_ghash_result ^ tag_mask) == want_tag) ? "ok" : "BAD");
        if (got_cipher != want_cipher) fail("GCM ciphertext");
        if ((kat_ghash_result ^ tag_mask) != want_tag) fail("GCM tag");
      end else if (word == "KEY") begin
        int slot;
        int cipher;
        int spp;
        int valid;
        logic [PN_W-1:0] pn;
        logic [KEY_W-1:0] key;
        key_ctrl_t ctrl;
        code = $fscanf(fd, "%d %d %d %d %h %h", slot, cipher, spp, valid, pn, key);
        table_write(TBL_KEY, slot, key[127:0]);
        table_write(TBL_KEY, 512 + slot, key[255:128]);
        ctrl.valid = valid[0];
        ctrl.spp_amsdu = spp[0];
        ctrl.cipher = cipher_e'(cipher[0]);
        ctrl.tx_pn = pn;
        table_write(TBL_KEY_CTRL, slot, TBL_DATA_W'(ctrl));
      end else if (word == "TAKE") begin
        int slot;
        int valid;
        int gen;
        logic [PN_W-1:0] pn;
        take_expect_t e;
        code = $fscanf(fd, "%d %d %d %h", slot, valid, gen, pn);
        e.valid = valid[0];
        e.gen = gen;
        e.pn = pn;
        take_slot_q.push_back(slot);
        take_exp_q.push_back(e);
      end else if (word == "REPLAY") begin
        int slot;
        int tid;
        int gen;
        int answer;
        logic [PN_W-1:0] pn;
        replay_req_t req;
        code = $fscanf(fd, "%d %d %d %h %d", slot, tid, gen, pn, answer);
        req.pn = pn;
        req.key_slot = KEY_SLOT_W'(slot);
        req.tid = TID_W'(tid);
        req.key_gen = KEY_GEN_W'(gen);
        replay_q.push_back(req);
        replay_exp_q.push_back(answer);
      end else if (word == "FRAME") begin
        int dir;
        int slot;
        int gen;
        int key_id;
        int length;
        int n_in;
        int n_out;
        int status;
        int out_gen;
        int compare;
        int data_octets;
        logic [PN_W-1:0] pn;
        logic [63:0] data;
        cry_frame_t frame;
        code = $fscanf(
            fd,
            "%d %d %d %d %h %d %d %d %d %d %d",
            dir,
            slot,
            gen,
            key_id,
            pn,
            length,
            n_in,
            n_out,
            status,
            out_gen,
            compare
        );
        frame.key_slot = KEY_SLOT_W'(slot);
        frame.key_gen = KEY_GEN_W'(gen);
        frame.key_id = 2'(key_id);
        frame.pn = pn;
        frame.length = MPDU_LEN_W'(length);
        data_octets = 0;
        for (int i = 0; i < n_in; i++) begin
          cry_in_t beat;
          int bytes;
          int header;
          int last;
          code = $fscanf(fd, "%s %h %d %d %d", word, data, bytes, header, last);
          beat.data = data;
          beat.bytes = 4'(bytes);
          beat.header = header[0];
          beat.last = last[0];
          beat.frame = frame;
          in_q[dir].push_back(beat);
        end
        for (int i = 0; i < n_out; i++) begin
          expect_t e;
          int bytes;
          int header;
          int last;
          code = $fscanf(fd, "%s %h %d %d %d", word, data, bytes, header, last);
          e.beat.data = data;
          e.beat.bytes = 4'(bytes);
          e.beat.header = header[0];
          e.beat.last = last[0];
          e.beat.status = cry_status_e'(status);
          e.beat.key_gen = KEY_GEN_W'(out_gen);
          e.compare = compare[0];
          e.frame_last = last[0];
          expect_q[dir].push_back(e);
          if (!header[0]) begin
            data_octets += bytes;
          end
        end
        frame_octets[dir].push_back((dir == RX) ? data_octets : length);
      end else if (word == "STATE") begin
        int slot;
        int written;
        int valid;
        int cipher;
        int spp;
        int gen;
        logic [PN_W-1:0] pn;
        key_read_t got;
        code = $fscanf(fd, "%d %d %d %d %d %d %h", slot, written, valid, cipher, spp, gen, pn);
        wait_idle();
        @(negedge clk);
        state_rd_valid = 1'b1;
        state_rd_index = TBL_INDEX_W'(slot);
        #1;
        while (!state_rd_ready) begin
          @(negedge clk);
          #1;
        end
        @(negedge clk);
        state_rd_valid = 1'b0;
        while (!state_rsp_valid) @(negedge clk);
        got = key_read_t'(state_rsp_data[$bits(key_read_t)-1:0]);
        if ((got.valid != valid[0]) || (32'(got.key_gen) != gen) ||
            (state_rsp_data[TBL_DATA_W-1:$bits(key_read_t)] != '0) ||
            (written[0] && ((got.cipher != cipher_e'(cipher[0])) || (got.spp_amsdu != spp[0]) ||
                            (got.tx_pn != pn)))) begin
          fail($sformatf("slot %0d state %h, model valid %0d cipher %0d spp %0d gen %0d PN %h",
                         slot, state_rsp_data, valid, cipher, spp, gen, pn));
        end
        states_checked++;
      end else if (word == "SYNC") begin
        wait_idle();
        if (measure_name != "") begin
          real rate;
          rate = 320.0 * measure_octets / (measure_last - measure_first);
          $display("throughput: %s %0d frames, %0d octets in %0d cycles, %0.1f MB/s", measure_name,
                   measure_frames - 1, measure_octets, measure_last - measure_first, rate);
          measure_name = "";
        end
      end else if (word == "RESET") begin
        int delay;
        code = $fscanf(fd, "%d", delay);
        repeat (delay) @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        for (int d = 0; d < 2; d++) begin
          $display("reset: dropped %0d input and %0d output beats of direction %0d",
                   in_q[d].size(), expect_q[d].size(), d);
          in_q[d].delete();
          expect_q[d].delete();
          frame_octets[d].delete();
        end
        take_slot_q.delete();
        take_exp_q.delete();
        replay_q.delete();
        replay_exp_q.delete();
        tbl_q.delete();
        repeat (4) @(posedge clk);
        if (in_ready[TX] || in_ready[RX] || cry_reg_tbl_wr_ready || cry_agg_pn_req_ready ||
            cry_ror_replay_ready || out_valid[TX] || out_valid[RX]) begin
          fail("a port is active in reset");
        end
        rst_n <= 1'b1;
      end else if (word == "STARTED") begin
        int dir;
        int left;
        code = $fscanf(fd, "%d", dir);
        left = in_q[dir].size();
        while (in_q[dir].size() == left) @(posedge clk);
      end else if (word == "BP") begin
        code = $fscanf(fd, "%d %d", bp_in, bp_out);
      end else if (word == "MEASURE") begin
        code = $fscanf(fd, "%s", measure_name);
        measure_dir = (measure_name.substr(0, 1) == "tx") ? TX : RX;
        measure_frames = 0;
        measure_octets = 0;
      end else if (word == "END") begin
        break;
      end else begin
        fail({"unknown stimulus line ", word});
        break;
      end
    end
    wait_idle();
    $display("frames checked: %0d transmit, %0d receive", frames_checked[TX], frames_checked[RX]);
    $display("slot states read back: %0d", states_checked);
    if (states_checked == 0) fail("no slot state was read back");
    for (int d = 0; d < 2; d++) begin
      $display("%s statuses: %0d ok, %0d MIC failure, %0d no key, %0d key changed",
               (d == TX) ? "transmit" : "receive", status_count[d][0], status_count[d][1],
               status_count[d][2], status_count[d][3]);
    end
    if (errors == 0) begin
      $display("PASS tb_clm_crypto");
    end else begin
      $display("FAIL tb_clm_crypto: %0d errors", errors);
    end
    $finish;
  end

endmodule
