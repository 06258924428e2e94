// Planner descriptor intake

module clm_tx_plan_desc
  import clm_pkg::*;
  import clm_tx_agg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] pln_desc_tsf_us,

    // Planner phase and plan settings
    input logic              pln_desc_start,
    input logic              pln_desc_tables,
    input logic              pln_desc_request,
    input logic              pln_desc_taking,
    input queue_t            pln_desc_txq,
    input logic              pln_desc_ring_retry,
    input logic       [15:0] pln_desc_ring_index,
    input pln_carry_t        pln_desc_carry,
    input logic              pln_desc_amsdu,
    input logic       [ 5:0] pln_desc_sec_len,
    input logic              pln_desc_msdu_done,
    input logic              pln_desc_fault_drop,
    input logic              pln_desc_frame_open,

    // Descriptor reads
    output logic      pln_dma_desc_req_valid,
    input  logic      dma_pln_desc_req_ready,
    output desc_req_t pln_dma_desc_req,
    input  logic      dma_pln_desc_valid,
    input  desc_rsp_t dma_pln_desc,

    // Registered beat and its MSDU
    output logic              desc_pln_beat_valid,
    output desc_rsp_t         desc_pln_beat,
    output logic       [15:0] desc_pln_beat_us,
    output logic              desc_pln_take,
    output logic              desc_pln_fault,
    output pln_msdu_t         desc_pln_msdu,
    output logic              desc_pln_unanswered,
    output logic              desc_pln_burst_short,
    output logic              desc_pln_burst_more,
    output pln_carry_t        desc_pln_queue_wr
);

  // Carried descriptors
  pln_carry_t                  carry_q;
  logic                        carry_pending_q;

  // First-read times of the plan's descriptors
  logic       [          15:0] carry_base_q;
  logic       [           4:0] carry_front_q;
  logic       [          15:0] carry_front_us_q;
  logic       [          15:0] carry_back_us_q;
  logic       [          15:0] beat_in_us;
  logic                        region_seen_q;
  logic       [          15:0] last_start_q;
  logic       [          15:0] last_us_q;
  logic       [          15:0] prev_start_q;
  logic       [          15:0] prev_us_q;
  logic       [          15:0] next_offset;
  logic       [          15:0] next_us;
  logic       [          15:0] back_offset;

  // MSDU in progress
  logic                        msdu_open_q;
  logic                        msdu_orphan_q;
  logic       [          15:0] msdu_index_q;
  logic       [          31:0] msdu_cookie_q;
  logic       [          15:0] msdu_len_q;
  logic       [           3:0] msdu_descs_q;
  logic       [           5:0] msdu_hdr_q;
  logic       [          15:0] msdu_us_q;
  tx_desc_t                    desc_in;
  logic                        beat_in_take;
  logic       [          15:0] msdu_len_now;
  logic       [           3:0] msdu_descs_now;
  logic       [          15:0] msdu_index_now;
  logic       [          31:0] msdu_cookie_now;
  logic                        msdu_first_now;
  logic       [           5:0] msdu_hdr_now;
  logic       [          15:0] msdu_us_now;
  logic                        msdu_orphan_now;
  logic                        msdu_cut_now;
  logic                        beat_in_error;
  logic       [MPDU_LEN_W-1:0] single_len_in;

  // Registered beat and burst
  logic                        beat_valid_q;
  desc_rsp_t                   beat_q;
  logic       [          15:0] beat_us_q;
  pln_msdu_t                   msdu_q;
  tx_desc_t                    desc;
  logic                        desc_take;
  logic                        orphan_q;
  logic                        fault;
  logic                        desc_seen_q;
  logic                        unanswered_q;
  logic       [          15:0] plan_next_q;
  logic       [          15:0] known_end_q;
  logic                        burst_refetch_q;
  logic       [           3:0] burst_got_q;
  logic       [           3:0] burst_count_q;
  logic                        burst_short_q;

  // Request descriptors, carried ones first
  assign pln_dma_desc_req_valid = pln_desc_request;
  always_comb begin
    pln_dma_desc_req = '0;
    pln_dma_desc_req.txq = pln_desc_txq;
    if (pln_desc_ring_retry) begin
      pln_dma_desc_req.refetch = 1'b1;
      pln_dma_desc_req.planned = 1'b1;
      pln_dma_desc_req.index   = pln_desc_ring_index;
      pln_dma_desc_req.count   = 4'd1;
    end else if (carry_pending_q) begin
      pln_dma_desc_req.refetch = 1'b1;
      pln_dma_desc_req.index   = carry_q.index;
      pln_dma_desc_req.count   = (carry_q.count > 5'd8) ? 4'd8 : carry_q.count[3:0];
    end else begin
      pln_dma_desc_req.refetch = 1'b0;
      pln_dma_desc_req.count   = 4'd8;
    end
  end

  // Step through the carried descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
      carry_pending_q <= 1'b0;
    end else begin
      if (pln_desc_tables) begin
        carry_q <= pln_desc_carry;
        carry_pending_q <= (pln_desc_carry.count != '0);
      end
      if (pln_desc_request && dma_pln_desc_req_ready && carry_pending_q && !pln_desc_ring_retry) begin
        carry_q.index   <= carry_q.index + 16'(pln_dma_desc_req.count);
        carry_q.count   <= carry_q.count - 5'(pln_dma_desc_req.count);
        carry_pending_q <= (carry_q.count > 5'd8);
      end
    end
  end

  // Stamp a new descriptor with the TSF as it arrives, and a carried one with its first read
  assign beat_in_us = !burst_refetch_q ? pln_desc_tsf_us :
                      ((dma_pln_desc.index - carry_base_q) < 16'(carry_front_q)) ?
                      carry_front_us_q : carry_back_us_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_base_q <= '0;
      carry_front_q <= '0;
      carry_front_us_q <= '0;
      carry_back_us_q <= '0;
    end else if (pln_desc_tables) begin
      carry_base_q <= pln_desc_carry.index;
      carry_front_q <= pln_desc_carry.front_count;
      carry_front_us_q <= pln_desc_carry.front_us;
      carry_back_us_q <= pln_desc_carry.back_us;
    end
  end

  // Follow each MSDU through its descriptors as they arrive
  assign desc_in = dma_pln_desc.desc;
  assign beat_in_take = pln_desc_taking && dma_pln_desc_valid && !dma_pln_desc.error;
  assign beat_in_error = pln_desc_taking && dma_pln_desc_valid && dma_pln_desc.error;

  // A failed read closes the MSDU it continues, which is then dropped whole with the first
  // descriptor's cookie. Descriptors without first that follow form an orphan MSDU, dropped
  // with cookie 0, because their first descriptor is lost.
  always_comb begin
    msdu_orphan_now = 1'b0;
    if (dma_pln_desc.error) begin
      msdu_index_now = msdu_open_q ? msdu_index_q : dma_pln_desc.index;
      msdu_cookie_now = msdu_open_q ? msdu_cookie_q : '0;
      msdu_first_now = msdu_open_q && !msdu_orphan_q;
      msdu_len_now = '0;
      msdu_descs_now = msdu_open_q ? msdu_descs_q + 4'd1 : 4'd1;
      msdu_hdr_now = msdu_hdr_q;
      msdu_us_now = msdu_open_q ? msdu_us_q : beat_in_us;
    end else if (desc_in.first || !msdu_open_q) begin
      msdu_orphan_now = !desc_in.first;
      msdu_index_now = dma_pln_desc.index;
      msdu_cookie_now = desc_in.first ? desc_in.cookie : '0;
      msdu_first_now = desc_in.first;
      msdu_len_now = desc_in.buf_len;
      msdu_descs_now = 4'd1;
      msdu_us_now = beat_in_us;
      unique case (desc_in.kind)
        KIND_QOS_DATA: msdu_hdr_now = desc_in.ht_control ? 6'd30 : 6'd26;
        default: msdu_hdr_now = 6'd24;
      endcase
    end else begin
      msdu_orphan_now = msdu_orphan_q;
      msdu_index_now = msdu_index_q;
      msdu_cookie_now = msdu_cookie_q;
      msdu_first_now = !msdu_orphan_q;
      msdu_len_now = msdu_len_q + desc_in.buf_len;
      msdu_descs_now = msdu_descs_q + 4'd1;
      msdu_hdr_now = msdu_hdr_q;
      msdu_us_now = msdu_us_q;
    end
  end

  // Close a chain at its eighth descriptor when that is not its last. The eight are dropped as
  // too long, and the descriptors after them have no first, so they are dropped as orphans in
  // pieces of at most eight. The 4-bit count therefore never wraps.
  assign msdu_cut_now = !dma_pln_desc.error && !desc_in.last &&
                        (msdu_descs_now == 4'(MPDU_DESC_MAX));

  assign single_len_in = MPDU_LEN_W'(msdu_hdr_now) + MPDU_LEN_W'(pln_desc_sec_len) +
                         (pln_desc_amsdu ? MPDU_LEN_W'(14) : '0) + MPDU_LEN_W'(msdu_len_now) +
                         MPDU_LEN_W'(4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msdu_open_q <= 1'b0;
      msdu_orphan_q <= 1'b0;
      msdu_index_q <= '0;
      msdu_cookie_q <= '0;
      msdu_len_q <= '0;
      msdu_descs_q <= '0;
      msdu_hdr_q <= '0;
      msdu_us_q <= '0;
    end else if (pln_desc_start || beat_in_error) begin
      msdu_open_q <= 1'b0;
    end else if (beat_in_take) begin
      msdu_open_q <= !desc_in.last && !msdu_cut_now;
      msdu_orphan_q <= msdu_orphan_now;
      msdu_index_q <= msdu_index_now;
      msdu_cookie_q <= msdu_cookie_now;
      msdu_len_q <= msdu_len_now;
      msdu_descs_q <= msdu_descs_now;
      msdu_hdr_q <= msdu_hdr_now;
      msdu_us_q <= msdu_us_now;
    end
  end

  // Register the beat with its MSDU totals, so the limit checks start from flops. The sums
  // that do not depend on the plan so far are formed here.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_q <= '0;
      beat_us_q <= '0;
      msdu_q <= '0;
      orphan_q <= 1'b0;
    end else begin
      beat_valid_q <= pln_desc_taking && dma_pln_desc_valid;
      if (pln_desc_taking && dma_pln_desc_valid) begin
        beat_q <= dma_pln_desc;
        beat_us_q <= beat_in_us;
        orphan_q <= msdu_orphan_now;
        msdu_q.len <= msdu_len_now;
        msdu_q.descs <= msdu_descs_now;
        msdu_q.index <= msdu_index_now;
        msdu_q.cookie <= msdu_cookie_now;
        msdu_q.first_seen <= msdu_first_now;
        msdu_q.read_us <= msdu_us_now;
        msdu_q.single_len <= single_len_in;
        msdu_q.single_sub <= subframe_len(single_len_in);
        msdu_q.grow_add <= MPDU_LEN_W'(14) + MPDU_LEN_W'(msdu_len_now);
        msdu_q.oversize <= (msdu_len_now[15:MPDU_LEN_W] != '0);
        msdu_q.cut <= msdu_cut_now;
      end
    end
  end

  // Decide on the registered beat. A read error, or the last descriptor of an orphan MSDU or of
  // its piece, is a fault. The planner either drops it with its slots or stops the plan before
  // it, and then the rest of the burst is left for the next plan.
  assign desc = beat_q.desc;
  assign desc_take = beat_valid_q && !beat_q.error && !burst_short_q && !orphan_q;
  assign fault = beat_valid_q && !burst_short_q &&
                 (beat_q.error ? !beat_q.empty : (orphan_q && (desc.last || msdu_q.cut)));

  // Track the burst and the first descriptor not yet planned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_seen_q <= 1'b0;
      unanswered_q <= 1'b0;
      plan_next_q <= '0;
      known_end_q <= '0;
      burst_refetch_q <= 1'b0;
      burst_got_q <= '0;
      burst_count_q <= '0;
      burst_short_q <= 1'b0;
    end else begin
      if (pln_desc_tables) begin
        desc_seen_q  <= 1'b0;
        unanswered_q <= 1'b0;
        plan_next_q  <= pln_desc_carry.index;
        known_end_q  <= pln_desc_carry.index + 16'(pln_desc_carry.count);
      end
      if (desc_take) begin
        desc_seen_q <= 1'b1;
        if (desc.first && !pln_desc_txq.is_session && pln_desc_frame_open) begin
          unanswered_q <= desc.group || desc.no_ack;
        end
        if (!desc_seen_q && !pln_desc_ring_retry) begin
          plan_next_q <= beat_q.index;
        end
      end

      // Keep every descriptor a new burst read, failed or not, since the ring has moved past it
      if (beat_valid_q && !beat_q.empty && !burst_refetch_q) begin
        known_end_q <= beat_q.index + 16'd1;
      end
      if (pln_desc_msdu_done) begin
        plan_next_q <= beat_q.index + 16'd1;
      end
      if (pln_desc_request && dma_pln_desc_req_ready) begin
        burst_refetch_q <= pln_dma_desc_req.refetch;
        burst_got_q <= '0;
        burst_count_q <= pln_dma_desc_req.count;
        burst_short_q <= 1'b0;
      end
      if (beat_valid_q) begin
        burst_got_q <= burst_got_q + 4'd1;
        if ((beat_q.error || fault) && !pln_desc_fault_drop) begin
          burst_short_q <= 1'b1;
        end
      end
    end
  end

  // Keep the two latest read regions, so a carry spanning a new burst keeps both times. The
  // carry's own two regions come first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_seen_q <= 1'b0;
      prev_start_q <= '0;
      prev_us_q <= '0;
      last_start_q <= '0;
      last_us_q <= '0;
    end else begin
      if (pln_desc_tables) begin
        prev_start_q <= pln_desc_carry.index;
        prev_us_q <= pln_desc_carry.front_us;
        last_start_q <= pln_desc_carry.index + 16'(pln_desc_carry.front_count);
        last_us_q <= (pln_desc_carry.front_count < pln_desc_carry.count) ?
            pln_desc_carry.back_us : pln_desc_carry.front_us;
      end
      if (pln_desc_request && dma_pln_desc_req_ready) begin
        region_seen_q <= 1'b0;
      end
      if (beat_valid_q && !beat_q.empty && !burst_refetch_q && !region_seen_q) begin
        region_seen_q <= 1'b1;
        prev_start_q <= last_start_q;
        prev_us_q <= last_us_q;
        last_start_q <= beat_q.index;
        last_us_q <= beat_us_q;
      end
    end
  end

  // Time the first descriptor left over, and the region after it
  assign next_offset = plan_next_q - carry_base_q;
  assign back_offset = last_start_q - plan_next_q;

  always_comb begin
    if (next_offset >= last_start_q - carry_base_q) begin
      next_us = last_us_q;
    end else if (next_offset >= prev_start_q - carry_base_q) begin
      next_us = prev_us_q;
    end else begin
      next_us = carry_front_us_q;
    end
  end

  // Hand the beat and the burst state to the planner
  assign desc_pln_beat_valid = beat_valid_q;
  assign desc_pln_beat = beat_q;
  assign desc_pln_beat_us = beat_us_q;
  assign desc_pln_take = desc_take;
  assign desc_pln_fault = fault;
  assign desc_pln_msdu = msdu_q;
  assign desc_pln_unanswered = unanswered_q;
  assign desc_pln_burst_short = burst_short_q;
  assign desc_pln_burst_more = (burst_got_q + 4'd1 < burst_count_q);

  // Save the descriptors left for the next plan of this queue
  always_comb begin
    desc_pln_queue_wr = '0;
    desc_pln_queue_wr.index = plan_next_q;
    desc_pln_queue_wr.count = 5'(known_end_q - plan_next_q);
    desc_pln_queue_wr.front_count = desc_pln_queue_wr.count;
    desc_pln_queue_wr.front_us = next_us;
    desc_pln_queue_wr.back_us = last_us_q;
    if ((back_offset != '0) && (next_offset < last_start_q - carry_base_q)) begin
      desc_pln_queue_wr.front_count = 5'(back_offset);
    end
  end

endmodule
