// EDCA backoff of the four access categories

module clm_ca_backoff
  import clm_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  edca_cfg_t [AC_NUM-1:0] edca,
    input  logic      [      15:0] eifs_us,
    input  logic      [       7:0] short_retry_limit,
    input  logic      [       7:0] long_retry_limit,
    input  logic      [      47:0] own_addr,
    input  logic                   medium_idle,
    input  logic      [AC_NUM-1:0] contend,
    input  logic                   rxend_valid,
    input  logic                   rxend_error,
    input  logic      [AC_NUM-1:0] cw_fail,
    input  logic      [AC_NUM-1:0] cw_fail_long,
    input  logic      [AC_NUM-1:0] cw_success,
    input  logic      [AC_NUM-1:0] draw,
    output logic                   win_valid,
    output ac_e                    win_ac,
    output logic      [AC_NUM-1:0] collision
);

  localparam int unsigned IDLE_W = 26;
  localparam int unsigned SLOT_W = $clog2(SLOT_CYC);
  localparam int unsigned BACKOFF_W = 15;
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned LFSR_W = 64;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 64'hD800_0000_0000_0000;

  logic [IDLE_W-1:0]                idle_count_q;
  logic [IDLE_W-1:0]                eifs_cycles_q;
  logic [AC_NUM-1:0][   IDLE_W-1:0] aifs_cycles_q;
  logic                             use_eifs_q;
  logic [AC_NUM-1:0][   SLOT_W-1:0] slot_count_q;
  logic [AC_NUM-1:0][BACKOFF_W-1:0] backoff_q;
  logic [AC_NUM-1:0][  STAGE_W-1:0] stage_q;
  logic [AC_NUM-1:0][          7:0] retries_q;
  logic [LFSR_W-1:0]                lfsr_q;
  logic [LFSR_W-1:0]                lfsr_step;
  logic [LFSR_W-1:0]                lfsr_fold;
  logic [      47:0]                seed_addr_q;
  logic [      15:0]                seed_crc;
  logic                             seed_change;
  logic                             seed_draw_q;
  logic [AC_NUM-1:0]                past_aifs;
  logic [AC_NUM-1:0]                slot_end;
  logic [AC_NUM-1:0]                ready;
  logic [AC_NUM-1:0]                fail_all;
  logic [AC_NUM-1:0]                limit_hit;
  logic [AC_NUM-1:0][  STAGE_W-1:0] stage_next;
  logic [AC_NUM-1:0][BACKOFF_W-1:0] cw_mask;
  logic [AC_NUM-1:0]                redraw;

  // Convert the configuration to cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aifs_cycles_q <= '0;
      eifs_cycles_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        aifs_cycles_q[c] <= IDLE_W'(SIFS_CYC) + IDLE_W'(edca[c].aifsn) * IDLE_W'(SLOT_CYC);
      end
      eifs_cycles_q <= IDLE_W'({eifs_us, 8'd0}) + IDLE_W'({eifs_us, 6'd0});
    end
  end

  // Count idle cycles of the medium
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (!medium_idle) begin
      idle_count_q <= '0;
    end else if (idle_count_q != '1) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  // Replace AIFS by EIFS after an erroneous reception
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_eifs_q <= 1'b0;
    end else if (rxend_valid) begin
      use_eifs_q <= rxend_error;
    end else if (medium_idle && (idle_count_q >= eifs_cycles_q)) begin
      use_eifs_q <= 1'b0;
    end
  end

  // Find slot boundaries after AIFS. A category whose work arrives after its backoff has ended
  // waits for the next boundary, because transmissions start only on slot boundaries.
  always_comb begin
    for (int c = 0; c < AC_NUM; c++) begin
      past_aifs[c] = medium_idle &&
          (idle_count_q >= (use_eifs_q ? eifs_cycles_q : aifs_cycles_q[c]));
      slot_end[c] = past_aifs[c] && (slot_count_q[c] == SLOT_W'(SLOT_CYC - 1));
      ready[c] = past_aifs[c] && (slot_count_q[c] == '0) && (backoff_q[c] == '0) && contend[c];
    end
  end

  // Grant the highest ready category
  always_comb begin
    win_valid = |ready;
    win_ac = AC_BK;
    for (int c = 0; c < AC_NUM; c++) begin
      if (ready[c]) begin
        win_ac = ac_e'(c);
      end
    end
    collision = ready & ~(AC_NUM'(1) << win_ac);
  end

  // Double or restore the contention window
  always_comb begin
    fail_all = cw_fail | collision;
    for (int c = 0; c < AC_NUM; c++) begin
      limit_hit[c] = fail_all[c] && ((retries_q[c] + 8'd1) >= (cw_fail_long[c] ?
          long_retry_limit : short_retry_limit));
      if (cw_success[c] || limit_hit[c]) begin
        stage_next[c] = '0;
      end else if (fail_all[c] && (stage_q[c] != '1)) begin
        stage_next[c] = stage_q[c] + 1'b1;
      end else begin
        stage_next[c] = stage_q[c];
      end
    end
  end

  // Mask the random draw with the new window
  always_comb begin
    for (int c = 0; c < AC_NUM; c++) begin
      logic [STAGE_W:0] exponent;
      exponent = {1'b0, edca[c].cwmin_exp} + {1'b0, stage_next[c]};
      if (exponent > {1'b0, edca[c].cwmax_exp}) begin
        exponent = {1'b0, edca[c].cwmax_exp};
      end
      cw_mask[c] = ~(BACKOFF_W'('1) << exponent);
    end
    redraw = draw | collision | {AC_NUM{seed_draw_q}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q   <= '0;
      retries_q <= '0;
    end else begin
      stage_q <= stage_next;
      for (int c = 0; c < AC_NUM; c++) begin
        if (cw_success[c] || limit_hit[c]) begin
          retries_q[c] <= '0;
        end else if (fail_all[c]) begin
          retries_q[c] <= retries_q[c] + 8'd1;
        end
      end
    end
  end

  // Step the random source every cycle
  assign lfsr_step = lfsr_q[0] ? ((lfsr_q >> 1) ^ LFSR_TAPS) : (lfsr_q >> 1);

  // Hash the own address with CRC-16 (polynomial 0x1021)
  always_comb begin
    seed_crc = '1;
    for (int i = 0; i < 48; i++) begin
      seed_crc = {seed_crc[14:0], 1'b0} ^ ((seed_crc[15] ^ own_addr[i]) ? 16'h1021 : 16'h0000);
    end
  end

  // Fold a new own address into the source and draw again. Blocks released from reset together
  // would otherwise draw the same backoffs. The hash is rotated for each category so that every
  // address bit reaches the low bits of every draw. A fold that clears the register restarts it
  // at one, because an all-zero LFSR never leaves zero.
  assign seed_change = (own_addr != seed_addr_q);
  assign lfsr_fold = lfsr_step ^ {{seed_crc[3:0], seed_crc[15:4]}, {seed_crc[7:0], seed_crc[15:8]},
      {seed_crc[11:0], seed_crc[15:12]}, seed_crc};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q      <= 64'h1;
      seed_addr_q <= '0;
      seed_draw_q <= 1'b0;
    end else begin
      seed_draw_q <= seed_change;
      if (seed_change) begin
        seed_addr_q <= own_addr;
        lfsr_q      <= (lfsr_fold == '0) ? 64'h1 : lfsr_fold;
      end else begin
        lfsr_q <= lfsr_step;
      end
    end
  end

  // Draw and count down the backoff
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backoff_q    <= '0;
      slot_count_q <= '0;
    end else begin
      for (int c = 0; c < AC_NUM; c++) begin
        if (!past_aifs[c] || slot_end[c]) begin
          slot_count_q[c] <= '0;
        end else begin
          slot_count_q[c] <= slot_count_q[c] + 1'b1;
        end

        if (redraw[c]) begin
          backoff_q[c] <= lfsr_q[16*c+:BACKOFF_W] & cw_mask[c];
        end else if (slot_end[c] && (backoff_q[c] != '0)) begin
          backoff_q[c] <= backoff_q[c] - 1'b1;
        end
      end
    end
  end

endmodule
