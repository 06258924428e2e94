// Lifetime sweep of MPDU records

module clm_tba_life
  import clm_pkg::*;
#(
    parameter int unsigned QUEUES = 20,
    parameter int unsigned QUEUE_ID_W = 5,
    parameter int unsigned GEN_W = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] tsf_us,

    // Record reads in cycles the other readers leave free
    input  logic                             rec_cleared,
    output logic                             rec_rd_req,
    output logic      [QUEUE_ID_W+WIN_W-1:0] rec_rd_addr,
    input  logic      [           GEN_W-1:0] rec_rd_gen,
    input  logic                             rec_rd_grant,
    input  mpdu_rec_t                        rec_rd_data,

    // Records replaced by new MPDUs
    input logic                        rec_wr_valid,
    input logic [QUEUE_ID_W+WIN_W-1:0] rec_wr_addr,

    // MPDUs of the PPDU on air, by window index
    input logic                  air_valid,
    input logic [QUEUE_ID_W-1:0] air_session,
    input logic [  WIN_SIZE-1:0] air_mask,

    // Expired records toward the pipeline, by window index
    output logic                  life_expire_valid,
    output logic [QUEUE_ID_W-1:0] life_expire_session,
    output logic [     WIN_W-1:0] life_expire_index,
    output logic [     GEN_W-1:0] life_expire_gen,
    input  logic                  life_expire_ready
);

  localparam logic [QUEUE_ID_W-1:0] LAST_QUEUE = QUEUE_ID_W'(QUEUES - 1);

  typedef struct packed {
    logic [QUEUE_ID_W-1:0] session;
    logic [WIN_W-1:0]      index;
  } rec_addr_t;

  logic                       grant;
  logic                       take;
  rec_addr_t                  request_addr;
  rec_addr_t                  resume_addr;
  logic      [QUEUE_ID_W-1:0] session_q;
  logic      [     WIN_W-1:0] index_q;
  logic                       wait_q;
  logic                       wait_hit_q;
  rec_addr_t                  wait_addr_q;
  logic      [     GEN_W-1:0] wait_gen_q;
  logic                       read_q;
  logic                       read_hit_q;
  rec_addr_t                  read_addr_q;
  logic      [     GEN_W-1:0] read_gen_q;
  logic                       hold_q;
  rec_addr_t                  hold_addr_q;
  logic      [     GEN_W-1:0] hold_gen_q;
  logic      [          15:0] age;
  logic                       expired;
  logic                       read_replaced;
  logic                       hold_replaced;
  logic                       read_on_air;
  logic                       hold_on_air;
  logic                       unused_fields;

  function automatic rec_addr_t next_addr(input rec_addr_t addr);
    rec_addr_t result;
    result.index   = addr.index + 1'b1;
    result.session = addr.session;
    if (addr.index == '1) begin
      result.session = (addr.session == LAST_QUEUE) ? '0 : addr.session + 1'b1;
    end
    return result;
  endfunction

  // Read a record every free cycle while no expired record waits
  assign request_addr = '{session: session_q, index: index_q};
  assign rec_rd_req = rec_cleared && !hold_q;
  assign rec_rd_addr = request_addr;
  assign grant = rec_rd_req && rec_rd_grant;

  function automatic logic on_air(input rec_addr_t addr);
    return air_valid && (addr.session == air_session) && air_mask[addr.index];
  endfunction

  // Check the expiry as the record arrives, as the retry stream does
  assign age = tsf_us - rec_rd_data.expiry_us;
  assign expired = !rec_rd_data.no_expiry && !age[15];
  assign read_replaced = read_hit_q || (rec_wr_valid && (rec_wr_addr == read_addr_q));
  assign hold_replaced = rec_wr_valid && (rec_wr_addr == hold_addr_q);

  // Pass over an MPDU of the PPDU on air until the framer reports it, and give up one already
  // held when its PPDU starts. The framer reports an MPDU only as it reaches it, so a sweep drop
  // in between would complete an MPDU that is still to be sent. Its report, its answer or the
  // next pass settles it.
  assign read_on_air = on_air(read_addr_q);
  assign hold_on_air = on_air(hold_addr_q);
  assign take = read_q && expired && !read_replaced && !read_on_air;
  assign resume_addr = next_addr(read_addr_q);

  // Resume after a taken record, because the reads behind it are dropped while it is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= '0;
      index_q   <= '0;
    end else if (take) begin
      session_q <= resume_addr.session;
      index_q   <= resume_addr.index;
    end else if (grant) begin
      session_q <= next_addr(request_addr).session;
      index_q   <= next_addr(request_addr).index;
    end
  end

  // Hold an expired record until the pipeline takes it. A new MPDU written to the same record
  // from the cycle of the request on cancels it, because the RAM's registered write lands no
  // earlier than its registered read and the drop would then name the new MPDU. The session's
  // setup count at the request goes with the record, so that a drop read before a write of the
  // session entry is fenced off at issue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q      <= 1'b0;
      wait_hit_q  <= 1'b0;
      wait_addr_q <= '0;
      wait_gen_q  <= '0;
      read_q      <= 1'b0;
      read_hit_q  <= 1'b0;
      read_addr_q <= '0;
      read_gen_q  <= '0;
      hold_q      <= 1'b0;
      hold_addr_q <= '0;
      hold_gen_q  <= '0;
    end else begin
      wait_q <= grant && !take;
      wait_hit_q <= rec_wr_valid && (rec_wr_addr == request_addr);
      wait_addr_q <= request_addr;
      wait_gen_q <= rec_rd_gen;
      read_q <= wait_q && !take;
      read_hit_q <= wait_hit_q || (rec_wr_valid && (rec_wr_addr == wait_addr_q));
      read_addr_q <= wait_addr_q;
      read_gen_q <= wait_gen_q;
      if (take) begin
        hold_q      <= 1'b1;
        hold_addr_q <= read_addr_q;
        hold_gen_q  <= read_gen_q;
      end else if (hold_q && (life_expire_ready || hold_replaced || hold_on_air)) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign life_expire_valid = hold_q && !hold_replaced && !hold_on_air;
  assign life_expire_session = hold_addr_q.session;
  assign life_expire_index = hold_addr_q.index;
  assign life_expire_gen = hold_gen_q;

  assign unused_fields = ^{rec_rd_data.cookie, rec_rd_data.desc_index, rec_rd_data.msdus,
      rec_rd_data.mpdu_len, rec_rd_data.sec_words, rec_rd_data.on_air, rec_rd_data.key, age[14:0]};

endmodule
