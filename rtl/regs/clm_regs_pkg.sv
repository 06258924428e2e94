// Register map

package clm_regs_pkg;
  import clm_pkg::*;

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] ADDR_BUILD = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] ADDR_OWN_ADDR_LO = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] ADDR_OWN_ADDR_HI = 16'h0104;
  localparam logic [REG_ADDR_W-1:0] ADDR_BSSID_LO = 16'h0108;
  localparam logic [REG_ADDR_W-1:0] ADDR_BSSID_HI = 16'h010C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CTRL = 16'h0110;
  localparam logic [REG_ADDR_W-1:0] ADDR_BASIC_RATES = 16'h0114;
  localparam logic [REG_ADDR_W-1:0] ADDR_RTS_THRESHOLD = 16'h0118;
  localparam logic [REG_ADDR_W-1:0] ADDR_RETRY_LIMIT = 16'h011C;
  localparam logic [REG_ADDR_W-1:0] ADDR_MAX_MPDUS = 16'h0120;
  localparam logic [REG_ADDR_W-1:0] ADDR_ACK_TIMEOUT = 16'h0124;
  localparam logic [REG_ADDR_W-1:0] ADDR_BA_TIMEOUT = 16'h0128;
  localparam logic [REG_ADDR_W-1:0] ADDR_BAR_TIMEOUT = 16'h012C;
  localparam logic [REG_ADDR_W-1:0] ADDR_EIFS = 16'h0130;
  localparam logic [REG_ADDR_W-1:0] ADDR_RX_BUF_SIZE = 16'h0134;
  localparam logic [REG_ADDR_W-1:0] ADDR_DRR_QUANTUM = 16'h0138;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_BK = 16'h0140;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_BE = 16'h0144;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_VI = 16'h0148;
  localparam logic [REG_ADDR_W-1:0] ADDR_EDCA_VO = 16'h014C;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_SCRUB = 16'h0150;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_INJECT = 16'h0154;
  localparam logic [REG_ADDR_W-1:0] ADDR_RING_LIFETIME_BK = 16'h0160;
  localparam logic [REG_ADDR_W-1:0] ADDR_RING_LIFETIME_BE = 16'h0164;
  localparam logic [REG_ADDR_W-1:0] ADDR_RING_LIFETIME_VI = 16'h0168;
  localparam logic [REG_ADDR_W-1:0] ADDR_RING_LIFETIME_VO = 16'h016C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TSF_LO = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] ADDR_TSF_HI = 16'h0204;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_TABLE = 16'h0300;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_INDEX = 16'h0304;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_CMD = 16'h0308;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_STATUS = 16'h030C;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA0 = 16'h0310;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA1 = 16'h0314;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA2 = 16'h0318;
  localparam logic [REG_ADDR_W-1:0] ADDR_TBL_DATA3 = 16'h031C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h0400;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_MASK = 16'h0404;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_RAW = 16'h0408;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_ERR_RING = 16'h040C;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_COAL_TX = 16'h0410;
  localparam logic [REG_ADDR_W-1:0] ADDR_IRQ_COAL_RX = 16'h0414;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_LOG = 16'h0418;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_LOG_SYNDROME = 16'h041C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_BAD_FCS = 16'h0500;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_BAD_DELIM = 16'h0504;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_PHY_ERR = 16'h0508;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_NO_BUFFER = 16'h050C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_DUPLICATE = 16'h0510;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_RETRY = 16'h0514;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_DROP = 16'h0518;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_ACK_SENT = 16'h051C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_CTS_SENT = 16'h0520;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_BA_SENT = 16'h0524;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_CTS_NAV = 16'h0528;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_LATE_START = 16'h052C;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_COUNTS = 16'h0540;
  localparam logic [REG_ADDR_W-1:0] ADDR_ECC_LOST = 16'h0544;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_ECC_UNCORR = 16'h0548;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_REPLAY = 16'h054C;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_MIC_FAIL = 16'h0550;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_DMA_ERR = 16'h0554;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_AC_BASE = 16'h0600;
  localparam logic [REG_ADDR_W-1:0] ADDR_CNT_STA_BASE = 16'h2000;
  localparam logic [REG_ADDR_W-1:0] ADDR_RING_BASE = 16'h1000;
  localparam int unsigned RING_STRIDE = 8;
  localparam int unsigned CNT_AC_KINDS = 5;
  localparam int unsigned CNT_STA_STRIDE = 32;
  localparam int unsigned CNT_STA_COUNTERS = 7;
  localparam int unsigned CNT_FLAT_AC_FIRST = 4;

  // Fixed values and reset values
  localparam logic [31:0] ID_VALUE = 32'h434C4D41;
  localparam logic [31:0] VERSION_VALUE = 32'h00010000;
  localparam logic [31:0] RESET_BASIC_RATES = 32'h00000015;
  localparam logic [31:0] RESET_RTS_THRESHOLD = 32'h0000FFFF;
  localparam logic [31:0] RESET_RETRY_LIMIT = 32'h00000407;
  localparam logic [31:0] RESET_MAX_MPDUS = 32'h00000040;
  localparam logic [31:0] RESET_ACK_TIMEOUT = 32'h0000002D;
  localparam logic [31:0] RESET_BA_TIMEOUT = 32'h0000002D;
  localparam logic [31:0] RESET_BAR_TIMEOUT = 32'h000003E8;
  localparam logic [31:0] RESET_EIFS = 32'h0000005E;
  localparam logic [31:0] RESET_RX_BUF_SIZE = 32'h00003000;
  localparam logic [31:0] RESET_DRR_QUANTUM = 32'h00000800;
  localparam logic [31:0] RESET_EDCA_BK = 32'h00000A47;
  localparam logic [31:0] RESET_EDCA_BE = 32'h00000A43;
  localparam logic [31:0] RESET_EDCA_VI = 32'h0BC00432;
  localparam logic [31:0] RESET_EDCA_VO = 32'h05E00322;
  localparam logic [31:0] RESET_IRQ_COAL_TX = 32'h00000001;
  localparam logic [31:0] RESET_IRQ_COAL_RX = 32'h00000001;
  localparam logic [31:0] RESET_ECC_SCRUB = 32'h00000100;

  // Interrupt bits
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_TX_CPL = 0;
  localparam int unsigned IRQ_RX_CPL = 1;
  localparam int unsigned IRQ_DESC_ERR = 2;
  localparam int unsigned IRQ_CPL_WR_ERR = 3;
  localparam int unsigned IRQ_MIC_FAIL = 4;
  localparam int unsigned IRQ_ECC_UNCORR = 5;

  typedef struct packed {
    logic [7:0]  count;
    logic [15:0] timer_us;
  } coalesce_t;

  // Convert EDCA parameters to and from their register
  function automatic edca_cfg_t edca_from_word(input logic [11:0] params, input logic [15:0] txop);
    edca_cfg_t edca;
    edca.aifsn = params[3:0];
    edca.cwmin_exp = params[7:4];
    edca.cwmax_exp = params[11:8];
    edca.txop_limit_us = txop;
    return edca;
  endfunction

  function automatic logic [31:0] edca_to_word(input edca_cfg_t edca);
    return {edca.txop_limit_us, 4'h0, edca.cwmax_exp, edca.cwmin_exp, edca.aifsn};
  endfunction

  // Say whether a ring number exists in a build with this many sessions
  function automatic logic ring_exists(input logic [RING_W-1:0] ring, input int unsigned sessions);
    return (32'(ring) < AC_NUM + sessions) || ((ring >= RING_TX_CPL) && (ring <= RING_RX_CPL));
  endfunction

endpackage
