// Configuration registers

module clm_regs_cfg
  import clm_pkg::*;
  import clm_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register writes
    input logic                  top_cfg_write_valid,
    input logic [REG_ADDR_W-1:0] top_cfg_write_addr,
    input logic [          31:0] top_cfg_write_data,

    // Configuration bus
    output cfg_t reg_all_cfg
);

  cfg_t cfg_q;

  // Load reset values, then take host writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      cfg_q.basic_rates <= RESET_BASIC_RATES[7:0];
      cfg_q.rts_threshold <= RESET_RTS_THRESHOLD[15:0];
      cfg_q.short_retry_limit <= RESET_RETRY_LIMIT[7:0];
      cfg_q.long_retry_limit <= RESET_RETRY_LIMIT[15:8];
      cfg_q.max_mpdus <= RESET_MAX_MPDUS[6:0];
      cfg_q.ack_timeout_us <= RESET_ACK_TIMEOUT[15:0];
      cfg_q.ba_timeout_us <= RESET_BA_TIMEOUT[15:0];
      cfg_q.bar_timeout_us <= RESET_BAR_TIMEOUT[15:0];
      cfg_q.eifs_us <= RESET_EIFS[15:0];
      cfg_q.rx_buf_size <= RESET_RX_BUF_SIZE[15:0];
      cfg_q.drr_quantum_us <= RESET_DRR_QUANTUM[15:0];
      cfg_q.edca[AC_BK] <= edca_from_word(RESET_EDCA_BK[11:0], RESET_EDCA_BK[31:16]);
      cfg_q.edca[AC_BE] <= edca_from_word(RESET_EDCA_BE[11:0], RESET_EDCA_BE[31:16]);
      cfg_q.edca[AC_VI] <= edca_from_word(RESET_EDCA_VI[11:0], RESET_EDCA_VI[31:16]);
      cfg_q.edca[AC_VO] <= edca_from_word(RESET_EDCA_VO[11:0], RESET_EDCA_VO[31:16]);
    end else if (top_cfg_write_valid) begin
      case (top_cfg_write_addr)
        ADDR_OWN_ADDR_LO: cfg_q.own_addr[31:0] <= top_cfg_write_data;
        ADDR_OWN_ADDR_HI: cfg_q.own_addr[47:32] <= top_cfg_write_data[15:0];
        ADDR_BSSID_LO: cfg_q.bssid[31:0] <= top_cfg_write_data;
        ADDR_BSSID_HI: cfg_q.bssid[47:32] <= top_cfg_write_data[15:0];
        ADDR_CTRL: begin
          cfg_q.tx_enable <= top_cfg_write_data[0];
          cfg_q.rx_enable <= top_cfg_write_data[1];
          cfg_q.accept_group <= top_cfg_write_data[2];
        end
        ADDR_BASIC_RATES: cfg_q.basic_rates <= top_cfg_write_data[7:0];
        ADDR_RTS_THRESHOLD: cfg_q.rts_threshold <= top_cfg_write_data[15:0];
        ADDR_RETRY_LIMIT: begin
          cfg_q.short_retry_limit <= top_cfg_write_data[7:0];
          cfg_q.long_retry_limit  <= top_cfg_write_data[15:8];
        end
        ADDR_MAX_MPDUS: cfg_q.max_mpdus <= top_cfg_write_data[6:0];
        ADDR_ACK_TIMEOUT: cfg_q.ack_timeout_us <= top_cfg_write_data[15:0];
        ADDR_BA_TIMEOUT: cfg_q.ba_timeout_us <= top_cfg_write_data[15:0];
        ADDR_BAR_TIMEOUT: cfg_q.bar_timeout_us <= top_cfg_write_data[15:0];
        ADDR_EIFS: cfg_q.eifs_us <= top_cfg_write_data[15:0];
        ADDR_RX_BUF_SIZE: cfg_q.rx_buf_size <= top_cfg_write_data[15:0];
        ADDR_DRR_QUANTUM: cfg_q.drr_quantum_us <= top_cfg_write_data[15:0];
        ADDR_EDCA_BK:
        cfg_q.edca[AC_BK] <= edca_from_word(top_cfg_write_data[11:0], top_cfg_write_data[31:16]);
        ADDR_EDCA_BE:
        cfg_q.edca[AC_BE] <= edca_from_word(top_cfg_write_data[11:0], top_cfg_write_data[31:16]);
        ADDR_EDCA_VI:
        cfg_q.edca[AC_VI] <= edca_from_word(top_cfg_write_data[11:0], top_cfg_write_data[31:16]);
        ADDR_EDCA_VO:
        cfg_q.edca[AC_VO] <= edca_from_word(top_cfg_write_data[11:0], top_cfg_write_data[31:16]);
        ADDR_RING_LIFETIME_BK: cfg_q.ring_lifetime_us[AC_BK] <= top_cfg_write_data[15:0];
        ADDR_RING_LIFETIME_BE: cfg_q.ring_lifetime_us[AC_BE] <= top_cfg_write_data[15:0];
        ADDR_RING_LIFETIME_VI: cfg_q.ring_lifetime_us[AC_VI] <= top_cfg_write_data[15:0];
        ADDR_RING_LIFETIME_VO: cfg_q.ring_lifetime_us[AC_VO] <= top_cfg_write_data[15:0];
        default: ;
      endcase
    end
  end

  assign reg_all_cfg = cfg_q;

endmodule
