// Air-time rate tables

module clm_airtime_rate
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0,
    parameter int unsigned NDBPS_W = 14,
    parameter int unsigned PREAMBLE_W = 15
) (
    input  phy_rate_t                  top_rate_rate,
    output logic      [   NDBPS_W-1:0] rate_top_ndbps,
    output logic      [           5:0] rate_top_tail_bits,
    output logic      [PREAMBLE_W-1:0] rate_top_preamble_cycles,
    output logic                       rate_top_short_symbol,
    output logic                       rate_top_error
);

  localparam int unsigned NES_W = 3;
  localparam int unsigned ENTRY_W = 1 + NES_W + NDBPS_W;
  localparam int unsigned BW_INDEX_W = 2;
  localparam int unsigned NSS_INDEX_W = 2;
  localparam int unsigned MCS_INDEX_W = 4;
  localparam int unsigned VHT_ENTRIES = 1 << (BW_INDEX_W + NSS_INDEX_W + MCS_INDEX_W);
  localparam int unsigned STREAMS = build_streams(SMALL_BUILD);
  localparam int unsigned LTF_CYC = 4 * CYC_PER_US;
  localparam int unsigned VHT_PREAMBLE_BASE_CYC = 36 * CYC_PER_US;

  typedef struct packed {
    logic               valid;
    logic [NES_W-1:0]   nes;
    logic [NDBPS_W-1:0] ndbps;
  } vht_entry_t;

  typedef logic [VHT_ENTRIES-1:0][ENTRY_W-1:0] vht_table_t;

  // Fill the VHT-MCS table at elaboration
  function automatic vht_table_t build_vht_table();
    int unsigned data_subcarriers[4] = '{52, 108, 234, 468};
    int unsigned bits_per_subcarrier[10] = '{1, 2, 2, 4, 4, 6, 6, 6, 8, 8};
    int unsigned rate_numerator[10] = '{1, 1, 3, 1, 3, 2, 3, 5, 3, 5};
    int unsigned rate_denominator[10] = '{2, 2, 4, 2, 4, 3, 4, 6, 4, 6};
    vht_table_t table_value;
    vht_entry_t entry;
    int unsigned coded_bits;
    int unsigned data_bits;
    int unsigned encoders;
    int unsigned streams;
    bit excluded;
    table_value = '0;
    for (int unsigned bw = 0; bw < 4; bw++) begin
      for (int unsigned nss_m1 = 0; nss_m1 < 4; nss_m1++) begin
        for (int unsigned mcs = 0; mcs < 10; mcs++) begin
          streams = nss_m1 + 1;
          coded_bits = streams * data_subcarriers[bw] * bits_per_subcarrier[mcs];
          data_bits = coded_bits * rate_numerator[mcs] / rate_denominator[mcs];

          // The standard leaves these combinations out of its rate tables
          excluded = (bw == 0 && mcs == 9 && streams != 3)
              || (bw == 2 && mcs == 6 && streams == 3)
              || (bw == 3 && mcs == 9 && streams == 3);

          // One BCC encoder per 600 Mb/s at short GI, raised until both
          // bits per symbol divide evenly, as in 160 MHz 4-stream MCS 7
          encoders = (data_bits + 2159) / 2160;
          while ((data_bits % encoders) != 0 || (coded_bits % encoders) != 0) begin
            encoders++;
          end

          entry.valid = !excluded;
          entry.nes = NES_W'(encoders);
          entry.ndbps = NDBPS_W'(data_bits);
          table_value[(bw<<(NSS_INDEX_W+MCS_INDEX_W))|(nss_m1<<MCS_INDEX_W)|mcs] = entry;
        end
      end
    end
    return table_value;
  endfunction

  localparam vht_table_t VHT_TABLE = build_vht_table();

  logic                        vht;
  logic       [BW_INDEX_W-1:0] bw_index;
  logic                        bw_error;
  logic                        nss_error;
  vht_entry_t                  vht_entry;
  logic       [   NDBPS_W-1:0] nonht_ndbps;
  logic                        nonht_error;
  logic       [     NES_W-1:0] nes;
  logic       [PREAMBLE_W-1:0] vht_preamble;

  assign vht = (top_rate_rate.format == FMT_VHT);

  // Map the channel width
  always_comb begin
    bw_index = '0;
    bw_error = 1'b0;
    case (top_rate_rate.bw)
      BW_20:   bw_index = 2'd0;
      BW_40:   bw_index = 2'd1;
      BW_80:   bw_index = 2'd2;
      BW_160, BW_80P80: begin
        bw_index = 2'd3;
        bw_error = !build_has_160(SMALL_BUILD);
      end
      default: bw_error = 1'b1;
    endcase
  end

  assign nss_error = (32'(top_rate_rate.nss_m1) >= STREAMS);

  // Look up the VHT entry
  assign vht_entry = VHT_TABLE[{
    bw_index, top_rate_rate.nss_m1[NSS_INDEX_W-1:0], top_rate_rate.mcs
  }];

  // Look up the non-HT rate
  always_comb begin
    nonht_error = 1'b0;
    case (top_rate_rate.mcs)
      4'd0: nonht_ndbps = NDBPS_W'(24);
      4'd1: nonht_ndbps = NDBPS_W'(36);
      4'd2: nonht_ndbps = NDBPS_W'(48);
      4'd3: nonht_ndbps = NDBPS_W'(72);
      4'd4: nonht_ndbps = NDBPS_W'(96);
      4'd5: nonht_ndbps = NDBPS_W'(144);
      4'd6: nonht_ndbps = NDBPS_W'(192);
      4'd7: nonht_ndbps = NDBPS_W'(216);
      default: begin
        nonht_ndbps = '0;
        nonht_error = 1'b1;
      end
    endcase
  end

  // Count VHT-LTFs from the stream count
  always_comb begin
    case (top_rate_rate.nss_m1)
      3'd0: vht_preamble = PREAMBLE_W'(VHT_PREAMBLE_BASE_CYC + 1 * LTF_CYC);
      3'd1: vht_preamble = PREAMBLE_W'(VHT_PREAMBLE_BASE_CYC + 2 * LTF_CYC);
      3'd2, 3'd3: vht_preamble = PREAMBLE_W'(VHT_PREAMBLE_BASE_CYC + 4 * LTF_CYC);
      3'd4, 3'd5: vht_preamble = PREAMBLE_W'(VHT_PREAMBLE_BASE_CYC + 6 * LTF_CYC);
      default: vht_preamble = PREAMBLE_W'(VHT_PREAMBLE_BASE_CYC + 8 * LTF_CYC);
    endcase
  end

  // Select the format
  always_comb begin
    if (vht) begin
      rate_top_ndbps = vht_entry.ndbps;
      nes = vht_entry.nes;
      rate_top_preamble_cycles = vht_preamble;
      rate_top_short_symbol = top_rate_rate.sgi;
      rate_top_error = bw_error || nss_error || !vht_entry.valid;
    end else begin
      rate_top_ndbps = nonht_ndbps;
      nes = NES_W'(1);
      rate_top_preamble_cycles = PREAMBLE_W'(NONHT_PREAMBLE_CYC);
      rate_top_short_symbol = 1'b0;
      rate_top_error = nonht_error || (top_rate_rate.format != FMT_NON_HT);
    end
  end

  // Drop the tail bits for LDPC
  always_comb begin
    if (vht && top_rate_rate.ldpc) begin
      rate_top_tail_bits = '0;
    end else begin
      case (nes)
        3'd1: rate_top_tail_bits = 6'd6;
        3'd2: rate_top_tail_bits = 6'd12;
        3'd3: rate_top_tail_bits = 6'd18;
        3'd4: rate_top_tail_bits = 6'd24;
        3'd5: rate_top_tail_bits = 6'd30;
        3'd6: rate_top_tail_bits = 6'd36;
        default: rate_top_tail_bits = 6'd0;
      endcase
    end
  end

endmodule
