// MPDU builder MAC header

module clm_tx_build_hdr
  import clm_pkg::*;
(
    input logic [47:0] cfg_own_addr,
    input logic [47:0] cfg_bssid,

    // MPDU at hand
    input tx_desc_t            bld_hdr_lead,
    input logic     [  47:0]   bld_hdr_ra,
    input logic     [SN_W-1:0] bld_hdr_sn,
    input logic                bld_hdr_amsdu,

    // Header octets, octet 0 in bits 7:0
    output logic [255:0] hdr_bld_header,
    output logic [  5:0] hdr_bld_length
);

  logic access_point;
  logic unused_lead;

  // The header takes a few descriptor fields only
  assign unused_lead = ^bld_hdr_lead;
  assign access_point = (cfg_own_addr == cfg_bssid);

  // Fill the fields by frame kind
  always_comb begin
    hdr_bld_header = '0;
    hdr_bld_length = 6'd24;
    unique case (bld_hdr_lead.kind)
      KIND_QOS_DATA: begin
        hdr_bld_header[7:0] = 8'h88;
        hdr_bld_length = bld_hdr_lead.ht_control ? 6'd30 : 6'd26;
      end
      KIND_DATA: hdr_bld_header[7:0] = 8'h08;
      default:   hdr_bld_header[7:0] = {bld_hdr_lead.mgmt_subtype, 4'h0};
    endcase
    if (bld_hdr_lead.kind != KIND_MGMT) begin
      hdr_bld_header[9:8] = access_point ? 2'b10 : 2'b01;
      hdr_bld_header[15] = (bld_hdr_lead.kind == KIND_QOS_DATA) && bld_hdr_lead.ht_control;
      hdr_bld_header[79:32] = bld_hdr_lead.group ? bld_hdr_lead.da : bld_hdr_ra;
      if (bld_hdr_amsdu) begin
        hdr_bld_header[175:128] = cfg_bssid;
      end else begin
        hdr_bld_header[175:128] = access_point ? bld_hdr_lead.sa : bld_hdr_lead.da;
      end
    end else begin
      hdr_bld_header[79:32]   = bld_hdr_lead.da;
      hdr_bld_header[175:128] = cfg_bssid;
    end
    hdr_bld_header[127:80]  = cfg_own_addr;
    hdr_bld_header[191:176] = {bld_hdr_sn, 4'h0};
    if (bld_hdr_lead.kind == KIND_QOS_DATA) begin
      hdr_bld_header[195:192] = bld_hdr_lead.tid;
      hdr_bld_header[198:197] = {1'b0, bld_hdr_lead.no_ack};
      hdr_bld_header[199] = bld_hdr_amsdu;
    end
  end

endmodule
