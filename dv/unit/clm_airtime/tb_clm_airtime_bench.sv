// Air-time bench for one build

module tb_clm_airtime_bench
  import clm_pkg::*;
#(
    parameter bit SMALL_BUILD = 1'b0,
    parameter string NAME = "large",
    parameter int unsigned SLIDE_VECTORS = 50
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned cycle,
    output logic        done,
    output int unsigned errors,
    output int unsigned max_latency
);

  typedef struct {
    int unsigned client;
    at_req_t     req;
    int unsigned mask;
    int unsigned error;
    int unsigned nsym;
    int unsigned ppdu;
    int unsigned padded;
    int unsigned fit;
    int unsigned duration;
  } vector_t;

  typedef struct {
    int unsigned index;
    int unsigned taken;
  } flight_t;

  vector_t                      vectors            [         $];
  int unsigned                  pending            [AT_CLIENTS] [$];
  flight_t                      inflight           [AT_CLIENTS] [$];
  int unsigned                  checked = 0;
  int unsigned                  slides_checked = 0;
  int unsigned                  dropped = 0;
  bit                           loaded = 1'b0;

  logic                         req_valid          [AT_CLIENTS];
  at_req_t                      req                [AT_CLIENTS];
  int unsigned                  req_index          [AT_CLIENTS];
  logic        [AT_CLIENTS-1:0] req_ready;
  logic        [AT_CLIENTS-1:0] rsp_valid;
  at_rsp_t                      rsp                [AT_CLIENTS];
  logic        [AT_CLIENTS-1:0] rsp_error;

  clm_airtime #(
      .SMALL_BUILD(SMALL_BUILD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rsp_at_req_valid(req_valid[AT_CLIENT_RESP]),
      .rsp_at_req(req[AT_CLIENT_RESP]),
      .at_rsp_req_ready(req_ready[AT_CLIENT_RESP]),
      .at_rsp_rsp_valid(rsp_valid[AT_CLIENT_RESP]),
      .at_rsp_rsp(rsp[AT_CLIENT_RESP]),
      .at_rsp_rsp_error(rsp_error[AT_CLIENT_RESP]),
      .ca_at_req_valid(req_valid[AT_CLIENT_CHAN]),
      .ca_at_req(req[AT_CLIENT_CHAN]),
      .at_ca_req_ready(req_ready[AT_CLIENT_CHAN]),
      .at_ca_rsp_valid(rsp_valid[AT_CLIENT_CHAN]),
      .at_ca_rsp(rsp[AT_CLIENT_CHAN]),
      .at_ca_rsp_error(rsp_error[AT_CLIENT_CHAN]),
      .agg_at_req_valid(req_valid[AT_CLIENT_AGG]),
      .agg_at_req(req[AT_CLIENT_AGG]),
      .at_agg_req_ready(req_ready[AT_CLIENT_AGG]),
      .at_agg_rsp_valid(rsp_valid[AT_CLIENT_AGG]),
      .at_agg_rsp(rsp[AT_CLIENT_AGG]),
      .at_agg_rsp_error(rsp_error[AT_CLIENT_AGG])
  );

  // Read the vectors written by gen.py
  initial begin
    string       out;
    int          fd;
    int unsigned op;
    int unsigned tag;
    int unsigned rate_bits;
    int unsigned length;
    int unsigned cycles;
    vector_t     v;
    if (!$value$plusargs("out=%s", out)) begin
      $display("FAIL tb_clm_airtime: no +out directory");
      $fatal(1);
    end
    fd = $fopen({out, "/vectors_", NAME, ".txt"}, "r");
    if (fd == 0) begin
      $display("FAIL tb_clm_airtime: cannot open %s/vectors_%s.txt", out, NAME);
      $fatal(1);
    end
    while ($fscanf(
        fd,
        "%d %d %d %h %d %d %h %d %d %d %d %d %d\n",
        v.client,
        op,
        tag,
        rate_bits,
        length,
        cycles,
        v.mask,
        v.error,
        v.nsym,
        v.ppdu,
        v.padded,
        v.fit,
        v.duration
    ) == 13) begin
      v.req.op = at_op_e'(op);
      v.req.tag = AT_TAG_W'(tag);
      v.req.rate = phy_rate_t'(rate_bits[13:0]);
      v.req.length = PSDU_LEN_W'(length);
      v.req.cycles = CYC_W'(cycles);
      pending[v.client].push_back(vectors.size());
      vectors.push_back(v);
    end
    $fclose(fd);
    $display("tb_clm_airtime: %s build, %0d vectors loaded", NAME, vectors.size());
    loaded = 1'b1;
  end

  // Compare one response with its vector
  function automatic int unsigned compare(int unsigned index, at_rsp_t got, logic got_error);
    vector_t     v = vectors[index];
    int unsigned bad = 0;
    if (got.tag != v.req.tag) bad++;
    if ((v.mask & 1) != 0 && got_error != v.error[0]) bad++;
    if ((v.mask & 2) != 0 && got.nsym != v.nsym) bad++;
    if ((v.mask & 4) != 0 && got.ppdu_cycles != v.ppdu) bad++;
    if ((v.mask & 8) != 0 && got.psdu_padded != v.padded) bad++;
    if ((v.mask & 16) != 0 && got.fit_length != v.fit) bad++;
    if ((v.mask & 32) != 0 && got.duration_us != v.duration) bad++;
    if (bad != 0) begin
      $display("error: %s vector %0d op %0d rate %h length %0d cycles %0d", NAME, index, v.req.op,
               v.req.rate, v.req.length, v.req.cycles);
      $display("  got  error %0d nsym %0d ppdu %0d padded %0d fit %0d duration %0d tag %0d",
               got_error, got.nsym, got.ppdu_cycles, got.psdu_padded, got.fit_length,
               got.duration_us, got.tag);
      $display("  want error %0d nsym %0d ppdu %0d padded %0d fit %0d duration %0d tag %0d mask %h",
               v.error, v.nsym, v.ppdu, v.padded, v.fit, v.duration, v.req.tag, v.mask);
    end
    return bad;
  endfunction

  // Drive requests and check responses
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < AT_CLIENTS; c++) begin
        dropped += inflight[c].size();
        inflight[c].delete();
        if (!loaded) begin
          req_valid[c] <= 1'b0;
        end
      end
    end else if (loaded) begin
      for (int c = 0; c < AT_CLIENTS; c++) begin
        automatic bit offer_next = !req_valid[c];
        automatic int unsigned chance = (cycle < 3000) ? 100 : 20 + (cycle / 1000 % 5) * 20;

        // Check the response of this cycle
        if (rsp_valid[c]) begin
          if (inflight[c].size() == 0) begin
            $display("error: %s client %0d answered with nothing owed", NAME, c);
            errors++;
          end else begin
            automatic flight_t f = inflight[c].pop_front();
            automatic int unsigned latency = cycle - f.taken;
            errors += (compare(f.index, rsp[c], rsp_error[c]) != 0) ? 1 : 0;
            if (latency > max_latency) max_latency = latency;
            checked++;
            if (f.index < SLIDE_VECTORS) slides_checked++;
            if (checked % 5000 == 0) begin
              $display("tb_clm_airtime: %s build, %0d responses checked, %0d errors", NAME,
                       checked, errors);
            end
          end
        end

        // Record a taken request
        if (req_valid[c] && req_ready[c]) begin
          inflight[c].push_back('{index: req_index[c], taken: cycle});
          offer_next = 1'b1;
          req_valid[c] <= 1'b0;
        end

        // Offer the next request of this client
        if (offer_next && pending[c].size() != 0 && $urandom_range(99) < chance) begin
          automatic int unsigned index = pending[c].pop_front();
          req_valid[c] <= 1'b1;
          req[c] <= vectors[index].req;
          req_index[c] <= index;
        end
      end
    end
  end

  assign done = loaded && rst_n && (pending[0].size() == 0) && (pending[1].size() == 0)
      && (pending[2].size() == 0) && (inflight[0].size() == 0) && (inflight[1].size() == 0)
      && (inflight[2].size() == 0) && !req_valid[0] && !req_valid[1] && !req_valid[2];

  initial begin
    errors = 0;
    max_latency = 0;
    for (int c = 0; c < AT_CLIENTS; c++) begin
      req_valid[c] = 1'b0;
      req[c] = '0;
    end
  end

endmodule
