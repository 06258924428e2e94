// Testbench air times and frame helpers

package tb_air_pkg;
  import clm_pkg::*;

  typedef logic [7:0] octets_t[$];

  localparam int unsigned VHT_PREAMBLE_BASE_CYC = 36 * CYC_PER_US;
  localparam int unsigned VHT_LTF_CYC = 4 * CYC_PER_US;

  // The bodies are static methods, because a class method is compiled once
  // and a package function is inlined at every call site.
  class air;

    static function automatic int unsigned nonht_ndbps(input logic [3:0] rate_index);
      case (rate_index)
        4'd0: return 24;
        4'd1: return 36;
        4'd2: return 48;
        4'd3: return 72;
        4'd4: return 96;
        4'd5: return 144;
        4'd6: return 192;
        default: return 216;
      endcase
    endfunction

    static function automatic int unsigned vht_nsd(input phy_bw_e bw);
      case (bw)
        BW_20:   return 52;
        BW_40:   return 108;
        BW_80:   return 234;
        default: return 468;
      endcase
    endfunction

    static function automatic int unsigned vht_nbpscs(input logic [3:0] mcs);
      case (mcs)
        4'd0: return 1;
        4'd1, 4'd2: return 2;
        4'd3, 4'd4: return 4;
        4'd5, 4'd6, 4'd7: return 6;
        default: return 8;
      endcase
    endfunction

    // Coding rate as numerator and denominator
    static function automatic int unsigned vht_rate_num(input logic [3:0] mcs);
      case (mcs)
        4'd0, 4'd1, 4'd3: return 1;
        4'd5: return 2;
        4'd2, 4'd4, 4'd6, 4'd8: return 3;
        default: return 5;
      endcase
    endfunction

    static function automatic int unsigned vht_rate_den(input logic [3:0] mcs);
      case (mcs)
        4'd0, 4'd1, 4'd3: return 2;
        4'd5: return 3;
        4'd2, 4'd4, 4'd6, 4'd8: return 4;
        default: return 6;
      endcase
    endfunction

    static function automatic int unsigned ncbps(input phy_rate_t rate);
      return vht_nsd(rate.bw) * vht_nbpscs(rate.mcs) * (int'(rate.nss_m1) + 1);
    endfunction

    static function automatic int unsigned ndbps(input phy_rate_t rate);
      if (rate.format == FMT_NON_HT) return nonht_ndbps(rate.mcs);
      return ncbps(rate) * vht_rate_num(rate.mcs) / vht_rate_den(rate.mcs);
    endfunction

    // One BCC encoder per 600 Mb/s at short GI, raised until it divides evenly
    static function automatic int unsigned nes(input phy_rate_t rate);
      int unsigned count;
      if (rate.format == FMT_NON_HT) return 1;
      count = (ndbps(rate) + 2159) / 2160;
      while ((ndbps(rate) % count) != 0 || (ncbps(rate) % count) != 0) count++;
      return count;
    endfunction

    static function automatic int unsigned tail_bits(input phy_rate_t rate);
      if (rate.format == FMT_VHT && rate.ldpc) return 0;
      return 6 * nes(rate);
    endfunction

    static function automatic longint unsigned nsym(input phy_rate_t rate,
                                                    input longint unsigned psdu_len);
      longint unsigned bits;
      bits = 16 + 8 * psdu_len + tail_bits(rate);
      return (bits + ndbps(rate) - 1) / ndbps(rate);
    endfunction

    static function automatic int unsigned nltf(input phy_rate_t rate);
      case (rate.nss_m1)
        3'd0: return 1;
        3'd1: return 2;
        3'd2, 3'd3: return 4;
        3'd4, 3'd5: return 6;
        default: return 8;
      endcase
    endfunction

    static function automatic int unsigned preamble_cycles(input phy_rate_t rate);
      if (rate.format == FMT_NON_HT) return NONHT_PREAMBLE_CYC;
      return VHT_PREAMBLE_BASE_CYC + nltf(rate) * VHT_LTF_CYC;
    endfunction

    static function automatic int unsigned symbol_cycles(input phy_rate_t rate);
      return (rate.format == FMT_VHT && rate.sgi) ? SYM_SGI_CYC : SYM_LGI_CYC;
    endfunction

    static function automatic longint unsigned ppdu_cycles(input phy_rate_t rate,
                                                           input longint unsigned psdu_len);
      return preamble_cycles(rate) + nsym(rate, psdu_len) * symbol_cycles(rate);
    endfunction

    static function automatic phy_rate_t nonht_rate(input logic [3:0] rate_index);
      phy_rate_t rate;
      rate = '0;
      rate.format = FMT_NON_HT;
      rate.mcs = rate_index;
      return rate;
    endfunction

    static function automatic phy_rate_t vht_rate(input int mcs, input int nss, input phy_bw_e bw,
                                                  input bit sgi, input bit ldpc);
      phy_rate_t rate;
      rate.format = FMT_VHT;
      rate.mcs = 4'(mcs);
      rate.nss_m1 = 3'(nss - 1);
      rate.bw = bw;
      rate.sgi = sgi;
      rate.ldpc = ldpc;
      return rate;
    endfunction

    // Response rate index: reference rate lowered to a basic rate
    static function automatic logic [3:0] response_rate(input phy_rate_t rx_rate,
                                                        input logic [7:0] basic);
      logic [3:0] reference;
      if (rx_rate.format == FMT_NON_HT) begin
        reference = rx_rate.mcs;
      end else begin
        case (rx_rate.mcs)
          4'd0: reference = 4'd0;
          4'd1: reference = 4'd2;
          4'd2: reference = 4'd3;
          4'd3: reference = 4'd4;
          4'd4: reference = 4'd5;
          4'd5: reference = 4'd6;
          default: reference = 4'd7;
        endcase
      end
      for (int i = 7; i >= 0; i--) begin
        if (basic[i] && 4'(i) <= reference) return 4'(i);
      end
      for (int i = 0; i < 8; i++) begin
        if (basic[i]) return 4'(i);
      end
      return 4'd0;
    endfunction

    // CRC-32 of 802.11, bit-serial
    static function automatic logic [31:0] crc32(input octets_t data, input int unsigned count);
      logic [31:0] value;
      value = '1;
      for (int i = 0; i < count; i++) begin
        value ^= 32'(data[i]);
        for (int b = 0; b < 8; b++) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      end
      return ~value;
    endfunction

    static function automatic void append_fcs(ref octets_t data);
      logic [31:0] value;
      value = crc32(data, data.size());
      for (int i = 0; i < 4; i++) data.push_back(value[8*i+:8]);
    endfunction

    static function automatic bit fcs_good(input octets_t data, input int unsigned offset,
                                           input int unsigned length);
      octets_t body;
      logic [31:0] value;
      if (length < 5) return 1'b0;
      for (int i = 0; i < length - 4; i++) body.push_back(data[offset+i]);
      value = crc32(body, body.size());
      for (int i = 0; i < 4; i++) begin
        if (data[offset+length-4+i] != value[8*i+:8]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Delimiter CRC-8 over bits 15:0, CRC bit 7 in delimiter bit 16
    static function automatic logic [7:0] crc8(input logic [15:0] value);
      logic [7:0] state;
      logic [7:0] result;
      logic feedback;
      state = '1;
      for (int i = 0; i < 16; i++) begin
        feedback = value[i] ^ state[7];
        state = {state[6:0], 1'b0};
        if (feedback) state ^= 8'h07;
      end
      state = ~state;
      for (int i = 0; i < 8; i++) result[i] = state[7-i];
      return result;
    endfunction

    static function automatic logic [31:0] delimiter(input int unsigned length, input bit eof);
      logic [15:0] low;
      low = {14'(length), 1'b0, eof};
      return {DELIM_SIGNATURE, crc8(low), low};
    endfunction

    static function automatic void push_addr(ref octets_t data, input logic [47:0] addr);
      for (int i = 0; i < 6; i++) data.push_back(addr[8*i+:8]);
    endfunction

    static function automatic void push16(ref octets_t data, input logic [15:0] value);
      data.push_back(value[7:0]);
      data.push_back(value[15:8]);
    endfunction

    static function automatic logic [47:0] get_addr(input octets_t data, input int unsigned offset);
      logic [47:0] addr;
      for (int i = 0; i < 6; i++) addr[8*i+:8] = data[offset+i];
      return addr;
    endfunction

    static function automatic logic [15:0] get16(input octets_t data, input int unsigned offset);
      return {data[offset+1], data[offset]};
    endfunction

    static function automatic octets_t ack_frame(input logic [47:0] ra,
                                                 input logic [15:0] duration);
      octets_t frame;
      frame.push_back(8'hD4);
      frame.push_back(8'h00);
      push16(frame, duration);
      push_addr(frame, ra);
      append_fcs(frame);
      return frame;
    endfunction

    static function automatic octets_t cts_frame(input logic [47:0] ra,
                                                 input logic [15:0] duration);
      octets_t frame;
      frame = ack_frame(ra, duration);
      frame[0] = 8'hC4;
      void'(frame.pop_back());
      void'(frame.pop_back());
      void'(frame.pop_back());
      void'(frame.pop_back());
      append_fcs(frame);
      return frame;
    endfunction

    static function automatic octets_t block_ack_frame(
        input logic [47:0] ra, input logic [47:0] ta, input logic [3:0] tid, input logic [11:0] ssn,
        input logic [63:0] bitmap, input logic [15:0] duration);
      octets_t frame;
      frame.push_back(8'h94);
      frame.push_back(8'h00);
      push16(frame, duration);
      push_addr(frame, ra);
      push_addr(frame, ta);
      push16(frame, {tid, 9'd0, 1'b1, 2'b00});
      push16(frame, {ssn, 4'd0});
      for (int i = 0; i < 8; i++) frame.push_back(bitmap[8*i+:8]);
      append_fcs(frame);
      return frame;
    endfunction

    static function automatic octets_t block_ack_req_frame(
        input logic [47:0] ra, input logic [47:0] ta, input logic [3:0] tid,
        input logic [11:0] ssn);
      octets_t frame;
      frame.push_back(8'h84);
      frame.push_back(8'h00);
      push16(frame, 16'd0);
      push_addr(frame, ra);
      push_addr(frame, ta);
      push16(frame, {tid, 9'd0, 1'b1, 2'b00});
      push16(frame, {ssn, 4'd0});
      append_fcs(frame);
      return frame;
    endfunction

    // QoS data MPDU with a counting payload
    static function automatic octets_t qos_data_frame(
        input logic [47:0] ra, input logic [47:0] ta, input logic [11:0] sn, input logic [3:0] tid,
        input int unsigned body_len, input logic [7:0] seed);
      octets_t frame;
      frame.push_back(8'h88);
      frame.push_back(8'h02);
      push16(frame, 16'd0);
      push_addr(frame, ra);
      push_addr(frame, ta);
      push_addr(frame, ta);
      push16(frame, {sn, 4'd0});
      push16(frame, {12'd0, tid});
      for (int i = 0; i < body_len; i++) frame.push_back(8'(seed + i));
      append_fcs(frame);
      return frame;
    endfunction

    // A-MPDU subframe: delimiter, MPDU and padding
    static function automatic void push_subframe(ref octets_t psdu, input octets_t mpdu,
                                                 input bit eof);
      logic [31:0] word;
      word = delimiter(mpdu.size(), eof);
      for (int i = 0; i < 4; i++) psdu.push_back(word[8*i+:8]);
      foreach (mpdu[i]) psdu.push_back(mpdu[i]);
      while (psdu.size() % 4 != 0) psdu.push_back(8'h00);
    endfunction

    static function automatic void push_eof_padding(ref octets_t psdu, input int unsigned psdu_len);
      logic [31:0] word;
      word = delimiter(0, 1'b1);
      while (psdu.size() + 4 <= psdu_len) begin
        for (int i = 0; i < 4; i++) psdu.push_back(word[8*i+:8]);
      end
      while (psdu.size() < psdu_len) psdu.push_back(8'h00);
    endfunction

    // VHT PSDU length that fills the last symbol
    static function automatic longint unsigned psdu_padded(input phy_rate_t rate,
                                                           input longint unsigned apep);
      longint unsigned bits;
      if (rate.format != FMT_VHT) return apep;
      bits = nsym(rate, apep) * ndbps(rate) - 16 - tail_bits(rate);
      return bits / 8;
    endfunction

  endclass

  function automatic int unsigned nonht_ndbps(input logic [3:0] rate_index);
    return air::nonht_ndbps(rate_index);
  endfunction

  function automatic int unsigned vht_nsd(input phy_bw_e bw);
    return air::vht_nsd(bw);
  endfunction

  function automatic int unsigned vht_nbpscs(input logic [3:0] mcs);
    return air::vht_nbpscs(mcs);
  endfunction

  function automatic int unsigned vht_rate_num(input logic [3:0] mcs);
    return air::vht_rate_num(mcs);
  endfunction

  function automatic int unsigned vht_rate_den(input logic [3:0] mcs);
    return air::vht_rate_den(mcs);
  endfunction

  function automatic int unsigned ncbps(input phy_rate_t rate);
    return air::ncbps(rate);
  endfunction

  function automatic int unsigned ndbps(input phy_rate_t rate);
    return air::ndbps(rate);
  endfunction

  function automatic int unsigned nes(input phy_rate_t rate);
    return air::nes(rate);
  endfunction

  function automatic int unsigned tail_bits(input phy_rate_t rate);
    return air::tail_bits(rate);
  endfunction

  function automatic longint unsigned nsym(input phy_rate_t rate, input longint unsigned psdu_len);
    return air::nsym(rate, psdu_len);
  endfunction

  function automatic int unsigned nltf(input phy_rate_t rate);
    return air::nltf(rate);
  endfunction

  function automatic int unsigned preamble_cycles(input phy_rate_t rate);
    return air::preamble_cycles(rate);
  endfunction

  function automatic int unsigned symbol_cycles(input phy_rate_t rate);
    return air::symbol_cycles(rate);
  endfunction

  function automatic longint unsigned ppdu_cycles(input phy_rate_t rate,
                                                  input longint unsigned psdu_len);
    return air::ppdu_cycles(rate, psdu_len);
  endfunction

  function automatic phy_rate_t nonht_rate(input logic [3:0] rate_index);
    return air::nonht_rate(rate_index);
  endfunction

  function automatic phy_rate_t vht_rate(input int mcs, input int nss, input phy_bw_e bw,
                                         input bit sgi, input bit ldpc);
    return air::vht_rate(mcs, nss, bw, sgi, ldpc);
  endfunction

  function automatic logic [3:0] response_rate(input phy_rate_t rx_rate, input logic [7:0] basic);
    return air::response_rate(rx_rate, basic);
  endfunction

  function automatic logic [31:0] crc32(input octets_t data, input int unsigned count);
    return air::crc32(data, count);
  endfunction

  function automatic void append_fcs(ref octets_t data);
    air::append_fcs(data);
  endfunction

  function automatic bit fcs_good(input octets_t data, input int unsigned offset,
                                  input int unsigned length);
    return air::fcs_good(data, offset, length);
  endfunction

  function automatic logic [7:0] crc8(input logic [15:0] value);
    return air::crc8(value);
  endfunction

  function automatic logic [31:0] delimiter(input int unsigned length, input bit eof);
    return air::delimiter(length, eof);
  endfunction

  function automatic void push_addr(ref octets_t data, input logic [47:0] addr);
    air::push_addr(data, addr);
  endfunction

  function automatic void push16(ref octets_t data, input logic [15:0] value);
    air::push16(data, value);
  endfunction

  function automatic logic [47:0] get_addr(input octets_t data, input int unsigned offset);
    return air::get_addr(data, offset);
  endfunction

  function automatic logic [15:0] get16(input octets_t data, input int unsigned offset);
    return air::get16(data, offset);
  endfunction

  function automatic octets_t ack_frame(input logic [47:0] ra, input logic [15:0] duration);
    return air::ack_frame(ra, duration);
  endfunction

  function automatic octets_t cts_frame(input logic [47:0] ra, input logic [15:0] duration);
    return air::cts_frame(ra, duration);
  endfunction

  function automatic octets_t block_ack_frame(
      input logic [47:0] ra, input logic [47:0] ta, input logic [3:0] tid, input logic [11:0] ssn,
      input logic [63:0] bitmap, input logic [15:0] duration);
    return air::block_ack_frame(ra, ta, tid, ssn, bitmap, duration);
  endfunction

  function automatic octets_t block_ack_req_frame(input logic [47:0] ra, input logic [47:0] ta,
                                                  input logic [3:0] tid, input logic [11:0] ssn);
    return air::block_ack_req_frame(ra, ta, tid, ssn);
  endfunction

  function automatic octets_t qos_data_frame(input logic [47:0] ra, input logic [47:0] ta,
                                             input logic [11:0] sn, input logic [3:0] tid,
                                             input int unsigned body_len, input logic [7:0] seed);
    return air::qos_data_frame(ra, ta, sn, tid, body_len, seed);
  endfunction

  function automatic void push_subframe(ref octets_t psdu, input octets_t mpdu, input bit eof);
    air::push_subframe(psdu, mpdu, eof);
  endfunction

  function automatic void push_eof_padding(ref octets_t psdu, input int unsigned psdu_len);
    air::push_eof_padding(psdu, psdu_len);
  endfunction

  function automatic longint unsigned psdu_padded(input phy_rate_t rate,
                                                  input longint unsigned apep);
    return air::psdu_padded(rate, apep);
  endfunction

endpackage
