// Receive deaggregator internal types

package clm_rx_deagg_pkg;

  import clm_pkg::*;

  localparam int unsigned UNIT_BITS = 32;
  localparam int unsigned UNIT_LEFT_W = MPDU_LEN_W - 1;
  localparam int unsigned WORD_INDEX_W = 3;
  localparam int unsigned BYTE_COUNT_W = 4;
  localparam logic [47:0] NO_ADDR = '0;

  // Frame control fields
  localparam logic [1:0] FC_TYPE_MGMT = 2'd0;
  localparam logic [1:0] FC_TYPE_CTRL = 2'd1;
  localparam logic [1:0] FC_TYPE_DATA = 2'd2;
  localparam logic [3:0] SUBTYPE_BAR = 4'd8;
  localparam logic [3:0] SUBTYPE_BA = 4'd9;
  localparam logic [3:0] SUBTYPE_RTS = 4'd11;
  localparam logic [3:0] SUBTYPE_CTS = 4'd12;
  localparam logic [3:0] SUBTYPE_ACK = 4'd13;
  localparam logic [3:0] SUBTYPE_CF_END = 4'd14;
  localparam logic [3:0] SUBTYPE_CF_END_ACK = 4'd15;

  // Duplicate cache slot for frames without a TID
  localparam logic [TID_W-1:0] NON_QOS_TID = 4'd15;

  // Residue of a CRC-32 run over an MPDU and its own FCS
  localparam logic [31:0] FCS_RESIDUE = 32'h2144_DF1C;

  // Aligned MPDU word, octet 0 of the MPDU in bits 7:0 of the first word
  typedef struct packed {
    logic                    valid;
    logic                    first;
    logic                    last;
    logic                    cut;
    logic [BYTE_COUNT_W-1:0] bytes;
    logic                    staged;
    logic                    single;
    logic [MPDU_LEN_W-1:0]   length;
    logic [63:0]             data;
    logic                    ppdu_end;
    rxend_error_e            error;
  } dag_word_t;

  // MPDU summary at the end of its last word
  typedef struct packed {
    rx_hdr_t               hdr;
    logic                  fcs_ok;
    logic                  cut;
    logic                  typed;  // Frame Control arrived, so the frame type is known
    logic                  staged;
    logic                  single;
    logic                  qos;
    logic [MPDU_LEN_W-1:0] length;
    logic [3:0]            fragment;
    logic [63:0]           bitmap;
    logic                  bss_match;
    rx_security_t          security;
  } dag_mpdu_t;

endpackage
