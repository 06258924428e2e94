// Framer unit testbench

module tb_tx_framer;

  import clm_pkg::*;
  import clm_tx_agg_pkg::*;

  localparam int unsigned STG_BLOCKS = 512;
  localparam int unsigned STG_WORDS = STG_BLOCKS * STG_BLOCK_WORDS;
  localparam int unsigned STG_RD_LATENCY = 2;
  localparam int unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned GROUP_CYCLES = 2_000_000;

  logic                           clk;
  logic                           rst_n;

  // Framer ports
  logic                           pln_frm_start_valid;
  logic                           frm_pln_start_ready;
  frm_start_t                     pln_frm_start;
  logic                           pln_frm_mpdu_valid;
  logic                           frm_pln_mpdu_ready;
  frm_mpdu_t                      pln_frm_mpdu;
  logic                           frm_pln_done_valid;
  logic                           frm_pln_requeue_valid;
  logic                           frm_pln_fill_hold;
  logic                           rsp_agg_ctrl_valid;
  logic                           agg_rsp_ctrl_ready;
  ctrl_frame_t                    rsp_agg_ctrl;
  logic                           ca_agg_ctrl_valid;
  logic                           agg_ca_ctrl_ready;
  ctrl_frame_t                    ca_agg_ctrl;
  logic                           ca_agg_sifs_late;
  logic                           ca_agg_slot_late;
  logic                           phy_hold;
  logic                           agg_stg_rd_valid;
  stg_tx_addr_t                   agg_stg_rd_addr;
  logic                           stg_agg_rd_valid;
  stg_rd_t                        stg_agg_rd_data;
  logic                           frm_bld_link_rd_valid;
  logic         [STG_BLOCK_W-1:0] frm_bld_link_rd_block;
  logic         [STG_BLOCK_W-1:0] bld_frm_link_next;
  logic                           frm_bld_free_valid;
  logic         [STG_BLOCK_W-1:0] frm_bld_free_block;
  logic                           agg_tba_event_valid;
  tba_event_t                     agg_tba_event;
  logic                           agg_ca_txend_valid;
  tx_end_t                        agg_ca_txend;
  logic                           mac_phy_txstart_valid;
  txvector_t                      mac_phy_txvector;
  logic                           phy_mac_txstart_ready;
  logic                           mac_phy_tx_valid;
  logic         [           63:0] mac_phy_tx_data;
  logic                           mac_phy_tx_last;
  logic                           phy_mac_tx_ready;
  logic                           phy_mac_txend;

  clm_tx_framer u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pln_frm_start_valid  (pln_frm_start_valid),
      .frm_pln_start_ready  (frm_pln_start_ready),
      .pln_frm_start        (pln_frm_start),
      .pln_frm_mpdu_valid   (pln_frm_mpdu_valid),
      .frm_pln_mpdu_ready   (frm_pln_mpdu_ready),
      .pln_frm_mpdu         (pln_frm_mpdu),
      .frm_pln_done_valid   (frm_pln_done_valid),
      .frm_pln_requeue_valid(frm_pln_requeue_valid),
      .frm_pln_requeue_stale(),
      .frm_pln_fill_hold    (frm_pln_fill_hold),
      .reg_frm_sess_hold    ('0),
      .rsp_agg_ctrl_valid   (rsp_agg_ctrl_valid),
      .agg_rsp_ctrl_ready   (agg_rsp_ctrl_ready),
      .rsp_agg_ctrl         (rsp_agg_ctrl),
      .ca_agg_ctrl_valid    (ca_agg_ctrl_valid),
      .agg_ca_ctrl_ready    (agg_ca_ctrl_ready),
      .ca_agg_ctrl          (ca_agg_ctrl),
      .ca_agg_sifs_late     (ca_agg_sifs_late),
      .ca_agg_slot_late     (ca_agg_slot_late),
      .agg_stg_rd_valid     (agg_stg_rd_valid),
      .agg_stg_rd_addr      (agg_stg_rd_addr),
      .stg_agg_rd_valid     (stg_agg_rd_valid),
      .stg_agg_rd_data      (stg_agg_rd_data),
      .frm_bld_link_rd_valid(frm_bld_link_rd_valid),
      .frm_bld_link_rd_block(frm_bld_link_rd_block),
      .bld_frm_link_next    (bld_frm_link_next),
      .frm_bld_free_valid   (frm_bld_free_valid),
      .frm_bld_free_block   (frm_bld_free_block),
      .agg_tba_event_valid  (agg_tba_event_valid),
      .agg_tba_event        (agg_tba_event),
      .agg_ca_txend_valid   (agg_ca_txend_valid),
      .agg_ca_txend         (agg_ca_txend),
      .mac_phy_txstart_valid(mac_phy_txstart_valid),
      .mac_phy_txvector     (mac_phy_txvector),
      .phy_mac_txstart_ready(phy_mac_txstart_ready),
      .mac_phy_tx_valid     (mac_phy_tx_valid),
      .mac_phy_tx_data      (mac_phy_tx_data),
      .mac_phy_tx_last      (mac_phy_tx_last),
      .phy_mac_tx_ready     (phy_mac_tx_ready),
      .phy_mac_txend        (phy_mac_txend)
  );

  // Clock and cycle count
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_tx_framer: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Staging and block links
  logic    [           64:0] stg_mem      [     STG_WORDS];
  logic    [STG_BLOCK_W-1:0] link_mem     [    STG_BLOCKS];
  logic                      rd_valid_pipe[STG_RD_LATENCY];
  stg_rd_t                   rd_data_pipe [STG_RD_LATENCY];

  always @(posedge clk) begin
    rd_valid_pipe[0] <= rst_n && agg_stg_rd_valid;
    rd_data_pipe[0].data <= stg_mem[{agg_stg_rd_addr.block, agg_stg_rd_addr.word}][63:0];
    rd_data_pipe[0].uncorrectable <= stg_mem[{agg_stg_rd_addr.block, agg_stg_rd_addr.word}][64];
    for (int i = 1; i < STG_RD_LATENCY; i++) begin
      rd_valid_pipe[i] <= rd_valid_pipe[i-1];
      rd_data_pipe[i]  <= rd_data_pipe[i-1];
    end
    if (frm_bld_link_rd_valid) begin
      bld_frm_link_next <= link_mem[frm_bld_link_rd_block];
    end
  end

  assign stg_agg_rd_valid = rd_valid_pipe[STG_RD_LATENCY-1];
  assign stg_agg_rd_data  = rd_data_pipe[STG_RD_LATENCY-1];

  // Plan and control frame sources
  frm_mpdu_t mpdu_queue[$];
  logic      mpdu_hold;

  assign pln_frm_mpdu_valid = (mpdu_queue.size() != 0) && !mpdu_hold;
  assign pln_frm_mpdu = (mpdu_queue.size() != 0) ? mpdu_queue[0] : '0;

  always @(posedge clk) begin
    if (frm_pln_mpdu_ready) begin
      void'(mpdu_queue.pop_front());
    end
    if (frm_pln_start_ready) begin
      pln_frm_start_valid <= 1'b0;
    end
    if (agg_rsp_ctrl_ready) begin
      rsp_agg_ctrl_valid <= 1'b0;
    end
    if (agg_ca_ctrl_ready) begin
      ca_agg_ctrl_valid <= 1'b0;
    end
  end

  // PHY model: random start delay, pulls in random bursts, ends a few cycles after the last word.
  // In symbol mode it pulls the words of each symbol in one burst, from one symbol before that
  // symbol starts on air, as the top-level PHY model does.
  int fout;
  int unsigned start_wait;
  int unsigned burst_left;
  int unsigned gap_left;
  int unsigned end_wait;
  int unsigned ppdus_done;
  int unsigned words_seen;
  logic random_ready;
  bit symbol_mode;
  int unsigned symbol_lead;
  int unsigned symbol_words;
  int unsigned symbol_cycles;
  bit ppdu_open;
  longint unsigned ppdu_taken_cycle;
  longint unsigned ppdu_words;
  longint unsigned symbols_due;
  int unsigned underruns;
  int unsigned symbol_low_words;

  always_comb begin
    symbols_due = 0;
    if (ppdu_open && (cycle >= ppdu_taken_cycle + symbol_lead)) begin
      symbols_due = (cycle - ppdu_taken_cycle - symbol_lead) / symbol_cycles + 1;
    end
  end

  assign phy_mac_tx_ready = symbol_mode ? (ppdu_words < symbols_due * symbol_words) : random_ready;

  // Count underruns: the data stops inside a PSDU, or misses the start of the data field
  always @(posedge clk) begin
    if (!rst_n) begin
      ppdu_open  <= 1'b0;
      ppdu_words <= 0;
    end else begin
      if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
        ppdu_open <= 1'b1;
        ppdu_taken_cycle <= cycle;
        ppdu_words <= 0;
      end
      if (mac_phy_tx_valid && phy_mac_tx_ready) begin
        ppdu_words <= ppdu_words + 1;
        if (mac_phy_tx_last) begin
          ppdu_open <= 1'b0;
        end
      end
      if (symbol_mode && ppdu_open && (ppdu_words != 0) && !u_dut.u_asm.last_queued_q &&
          (u_dut.u_asm.fifo_count < symbol_low_words)) begin
        symbol_low_words <= u_dut.u_asm.fifo_count;
      end
      if (symbol_mode && phy_mac_tx_ready && !mac_phy_tx_valid &&
          ((ppdu_words != 0) || (cycle >= ppdu_taken_cycle + symbol_lead + symbol_cycles))) begin
        $display("tb: underrun at word %0d in cycle %0d", ppdu_words, cycle);
        underruns <= underruns + 1;
      end
    end
  end

  always @(posedge clk) begin
    phy_mac_txend <= 1'b0;
    if (!rst_n) begin
      phy_mac_txstart_ready <= 1'b0;
      random_ready <= 1'b0;
      start_wait <= 0;
      burst_left <= 0;
      gap_left <= 0;
      end_wait <= 0;
    end else begin
      phy_mac_txstart_ready <= 1'b0;
      if (mac_phy_txstart_valid && !phy_mac_txstart_ready && !phy_hold) begin
        if (start_wait == 0) begin
          phy_mac_txstart_ready <= 1'b1;
          start_wait <= $urandom_range(0, 6);
        end else begin
          start_wait <= start_wait - 1;
        end
      end
      if (mac_phy_txstart_valid && phy_mac_txstart_ready) begin
        $fdisplay(fout, "PPDU %0d %0d", mac_phy_txvector.rate.format, mac_phy_txvector.psdu_length);
      end
      if (mac_phy_tx_valid && phy_mac_tx_ready) begin
        $fdisplay(fout, "W %016x %0d", mac_phy_tx_data, mac_phy_tx_last);
        words_seen <= words_seen + 1;
        if (mac_phy_tx_last) begin
          end_wait <= $urandom_range(2, 12);
        end
      end
      if (end_wait != 0) begin
        end_wait <= end_wait - 1;
        if (end_wait == 1) begin
          phy_mac_txend <= 1'b1;
        end
      end
      if (burst_left != 0) begin
        burst_left   <= burst_left - 1;
        random_ready <= (burst_left != 1);
      end else if (gap_left != 0) begin
        gap_left <= gap_left - 1;
        random_ready <= 1'b0;
      end else begin
        burst_left <= $urandom_range(1, 48);
        gap_left <= $urandom_range(8, 160);
        random_ready <= 1'b1;
      end
    end
  end

  // Record reports
  always @(posedge clk) begin
    if (rst_n) begin
      if (agg_tba_event_valid) begin
        $fdisplay(fout, "EV %0d %0d %0d %0d", agg_tba_event.kind, agg_tba_event.ssn,
                  agg_tba_event.status, agg_tba_event.txq.session);
      end
      if (frm_bld_free_valid) begin
        $fdisplay(fout, "FREE %0d", frm_bld_free_block);
      end
      if (frm_pln_requeue_valid) begin
        $fdisplay(fout, "REQUEUE");
      end
      if (agg_ca_txend_valid) begin
        $fdisplay(fout, "TXEND %0d %0d %0d %0d", agg_ca_txend.ctrl, agg_ca_txend.ctrl_kind,
                  agg_ca_txend.ac, agg_ca_txend.withdrawn);
        ppdus_done <= ppdus_done + 1;
      end
    end
  end

  // Read the command file and run each group
  initial begin
    string outdir;
    string line;
    string cmd;
    int fin;
    int n;
    int unsigned group_count;
    int unsigned items;
    int unsigned simultaneous;
    int unsigned target;
    longint unsigned group_start;
    longint unsigned addr;
    longint unsigned value;
    int unsigned unc;
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned d;
    int unsigned e;
    int unsigned f;
    longint unsigned ra;
    longint unsigned ta;
    longint unsigned bitmap;
    frm_start_t start;
    frm_mpdu_t record;
    ctrl_frame_t ctrl;
    bit late_group;
    int busy_mode;

    if (!$value$plusargs("out=%s", outdir)) begin
      outdir = ".";
    end
    fin  = $fopen({outdir, "/cmds.txt"}, "r");
    fout = $fopen({outdir, "/capture.txt"}, "w");
    if (fin == 0 || fout == 0) begin
      $display("FAIL tb_tx_framer: cannot open files in %s", outdir);
      $fatal(1);
    end

    cycle = 0;
    ppdus_done = 0;
    words_seen = 0;
    group_count = 0;
    pln_frm_start_valid = 1'b0;
    rsp_agg_ctrl_valid = 1'b0;
    ca_agg_ctrl_valid = 1'b0;
    pln_frm_start = '0;
    rsp_agg_ctrl = '0;
    ca_agg_ctrl = '0;
    ca_agg_sifs_late = 1'b0;
    ca_agg_slot_late = 1'b0;
    phy_hold = 1'b0;
    late_group = 1'b0;
    busy_mode = -1;
    mpdu_hold = 1'b0;
    symbol_mode = 1'b0;
    symbol_lead = 0;
    symbol_words = 1;
    symbol_cycles = 1;
    underruns = 0;
    symbol_low_words = '1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    $display("tb: reset released, reading %s/cmds.txt", outdir);

    while ($fgets(
        line, fin
    )) begin
      n = $sscanf(line, "%s", cmd);
      if (n != 1) begin
        continue;
      end
      if (cmd == "STG") begin
        n = $sscanf(line, "STG %d %h %d", addr, value, unc);
        stg_mem[addr] = {unc[0], value[63:0]};
      end else if (cmd == "LINK") begin
        n = $sscanf(line, "LINK %d %d", a, b);
        link_mem[a] = STG_BLOCK_W'(b);
      end else if (cmd == "PLAN") begin
        n = $sscanf(line, "PLAN %d %d %d %d %d %d", a, b, c, d, e, f);
        start = '0;
        start.txvector.rate.format = phy_format_e'(a);
        start.txvector.psdu_length = PSDU_LEN_W'(b);
        start.duration_us = 16'(c);
        start.mpdus = 7'(d);
        start.ac = ac_e'(e);
        start.txq.is_session = 1'b1;
        start.txq.session = SESS_W'(f);
      end else if (cmd == "MPDU") begin
        n = $sscanf(line, "MPDU %d %d %d %d %d %d", a, b, c, d, e, f);
        record = '0;
        record.state = mpdu_state_e'(a);
        record.sn = SN_W'(b);
        record.mpdu_len = MPDU_LEN_W'(c);
        record.retry = d[0];
        record.first_block = STG_BLOCK_W'(e);
        record.status = tx_status_e'(f);
        mpdu_queue.push_back(record);
      end else if (cmd == "CTRL") begin
        n = $sscanf(line, "CTRL %d %d %d %h %h %d %d %h", a, b, c, ra, ta, d, e, bitmap);
        ctrl = '0;
        ctrl.kind = ctrl_kind_e'(b);
        ctrl.txvector.rate.format = FMT_NON_HT;
        ctrl.txvector.rate.mcs = 4'(RATE_24);
        ctrl.txvector.sifs_start = (a == 1);
        ctrl.duration_us = 16'(c);
        ctrl.ra = ra[47:0];
        ctrl.ta = ta[47:0];
        ctrl.tid = TID_W'(d);
        ctrl.ssn = SN_W'(e);
        ctrl.bitmap = bitmap;
        if (a == 1) begin
          rsp_agg_ctrl = ctrl;
        end else begin
          ca_agg_ctrl = ctrl;
        end
      end else if (cmd == "LATE") begin
        late_group = 1'b1;
      end else if (cmd == "SYMBOLS") begin
        n = $sscanf(line, "SYMBOLS %d %d %d", a, b, c);
        symbol_lead = a;
        symbol_words = b;
        symbol_cycles = c;
        symbol_mode = 1'b1;
      end else if (cmd == "BUSY") begin
        n = $sscanf(line, "BUSY %d", busy_mode);
      end else if (cmd == "GO") begin
        n = $sscanf(line, "GO %d %d", items, simultaneous);
        target = ppdus_done + items;
        group_start = cycle;
        // Present every item of the group in one cycle
        @(negedge clk);
        phy_hold  = late_group;
        mpdu_hold = (busy_mode >= 0);
        if (start.mpdus != 0) begin
          pln_frm_start = start;
          pln_frm_start_valid = 1'b1;
        end
        if (rsp_agg_ctrl.ra != 0) begin
          rsp_agg_ctrl_valid = 1'b1;
        end
        if (ca_agg_ctrl.ra != 0) begin
          ca_agg_ctrl_valid = 1'b1;
        end
        // Hold the PHY, raise the other late flag, then the one that applies
        if (late_group) begin
          bit response;
          response = rsp_agg_ctrl_valid;
          repeat (16) @(posedge clk);
          @(negedge clk);
          ca_agg_sifs_late = !response;
          ca_agg_slot_late = response;
          repeat (16) @(posedge clk);
          if (ppdus_done != target - items || !mac_phy_txstart_valid) begin
            $display("FAIL tb_tx_framer: group %0d withdrawn by the wrong late flag", group_count);
            $fatal(1);
          end
          @(negedge clk);
          ca_agg_sifs_late = response;
          ca_agg_slot_late = !response;
        end
        // Turn the medium busy after the win of a non-HT start: for two cycles before its record
        // arrives (mode 1), or in the cycle the record is taken (mode 0)
        if (busy_mode >= 0) begin
          @(posedge clk iff frm_pln_start_ready);
          @(negedge clk);
          if (busy_mode == 1) begin
            ca_agg_slot_late = 1'b1;
            repeat (2) @(negedge clk);
            ca_agg_slot_late = 1'b0;
            repeat (2) @(negedge clk);
            mpdu_hold = 1'b0;
          end else begin
            repeat (2) @(negedge clk);
            mpdu_hold = 1'b0;
            ca_agg_slot_late = 1'b1;
            @(negedge clk);
            ca_agg_slot_late = 1'b0;
          end
        end
        while (ppdus_done < target) begin
          @(posedge clk);
          if (cycle - group_start > GROUP_CYCLES) begin
            $display("FAIL tb_tx_framer: group %0d stuck", group_count);
            $fatal(1);
          end
        end
        if (mpdu_queue.size() != 0) begin
          $display("FAIL tb_tx_framer: group %0d left %0d records", group_count, mpdu_queue.size());
          $fatal(1);
        end
        @(negedge clk);
        ca_agg_sifs_late = 1'b0;
        ca_agg_slot_late = 1'b0;
        phy_hold = 1'b0;
        late_group = 1'b0;
        busy_mode = -1;
        mpdu_hold = 1'b0;
        symbol_mode = 1'b0;
        start = '0;
        rsp_agg_ctrl = '0;
        ca_agg_ctrl = '0;
        group_count++;
        if (group_count % 10 == 0) begin
          $display("tb: %0d groups done at cycle %0d, %0d words", group_count, cycle, words_seen);
        end
      end else if (cmd == "END") begin
        break;
      end
    end
    repeat (20) @(posedge clk);
    $fdisplay(fout, "UNDERRUNS %0d", underruns);
    $display(
        "tb: lowest output queue level under symbol bursts before the last word is queued: %0d words",
        symbol_low_words);
    $fclose(fout);
    $display("tb: simulation done, %0d groups, %0d PPDUs, %0d words, %0d cycles", group_count,
             ppdus_done, words_seen, cycle);
    $finish;
  end

endmodule
