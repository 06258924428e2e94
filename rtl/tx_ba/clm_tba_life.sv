// Lifetime sweep of MPDU records

module clm_tba_life
  import clm_pkg::*;
#(
    parameter int unsigned QUEUES = 20,
    parameter int unsigned QUEUE_ID_W = 5
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] tsf_us,

    // Record reads in cycles the other readers leave free
    output logic                             rec_rd_req,
    output logic      [QUEUE_ID_W+WIN_W-1:0] rec_rd_addr,
    input  logic                             rec_rd_grant,
    input  mpdu_rec_t                        rec_rd_data,

    // Records replaced by new MPDUs
    input logic                        rec_wr_valid,
    input logic [QUEUE_ID_W+WIN_W-1:0] rec_wr_addr,

    // Expired records toward the pipeline, by window index
    output logic                  life_expire_valid,
    output logic [QUEUE_ID_W-1:0] life_expire_session,
    output logic [     WIN_W-1:0] life_expire_index,
    input  logic                  life_expire_ready
);

  localparam logic [QUEUE_ID_W-1:0] LAST_QUEUE = QUEUE_ID_W'(QUEUES - 1);

  logic [QUEUE_ID_W-1:0] session_q;
  logic [     WIN_W-1:0] index_q;
  logic                  wait_q;
  logic                  wait_hit_q;
  logic                  read_q;
  logic                  read_hit_q;
  logic [QUEUE_ID_W-1:0] read_session_q;
  logic [     WIN_W-1:0] read_index_q;
  logic                  hold_q;
  logic [QUEUE_ID_W-1:0] hold_session_q;
  logic [     WIN_W-1:0] hold_index_q;
  logic [          15:0] age;
  logic                  expired;
  logic                  read_replaced;
  logic                  hold_replaced;
  logic                  unused_fields;

  // Read one record at a time while no expired record waits
  assign rec_rd_req  = !hold_q && !wait_q && !read_q;
  assign rec_rd_addr = {session_q, index_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      session_q <= '0;
      index_q   <= '0;
    end else if (rec_rd_req && rec_rd_grant) begin
      index_q <= index_q + 1'b1;
      if (index_q == '1) begin
        session_q <= (session_q == LAST_QUEUE) ? '0 : session_q + 1'b1;
      end
    end
  end

  // Check the expiry as the record arrives, as the retry stream does
  assign age = tsf_us - rec_rd_data.expiry_us;
  assign expired = !rec_rd_data.no_expiry && !age[15];
  assign read_replaced = read_hit_q ||
      (rec_wr_valid && (rec_wr_addr == {read_session_q, read_index_q}));
  assign hold_replaced = rec_wr_valid && (rec_wr_addr == {hold_session_q, hold_index_q});

  // Hold an expired record until the pipeline takes it. A new MPDU written to the same record
  // from the cycle of the request on cancels it, because the RAM's registered write lands no
  // earlier than its registered read and the drop would then name the new MPDU.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q         <= 1'b0;
      wait_hit_q     <= 1'b0;
      read_q         <= 1'b0;
      read_hit_q     <= 1'b0;
      read_session_q <= '0;
      read_index_q   <= '0;
      hold_q         <= 1'b0;
      hold_session_q <= '0;
      hold_index_q   <= '0;
    end else begin
      wait_q <= rec_rd_req && rec_rd_grant;
      wait_hit_q <= rec_wr_valid && (rec_wr_addr == {session_q, index_q});
      read_q <= wait_q;
      read_hit_q <= wait_hit_q || (rec_wr_valid && (rec_wr_addr == {read_session_q, read_index_q}));
      if (rec_rd_req && rec_rd_grant) begin
        read_session_q <= session_q;
        read_index_q   <= index_q;
      end
      if (read_q && expired && !read_replaced) begin
        hold_q         <= 1'b1;
        hold_session_q <= read_session_q;
        hold_index_q   <= read_index_q;
      end else if (hold_q && (life_expire_ready || hold_replaced)) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign life_expire_valid = hold_q && !hold_replaced;
  assign life_expire_session = hold_session_q;
  assign life_expire_index = hold_index_q;

  assign unused_fields = ^{rec_rd_data.cookie, rec_rd_data.desc_index, rec_rd_data.msdus,
      rec_rd_data.mpdu_len, rec_rd_data.pad, rec_rd_data.on_air, rec_rd_data.key, age[14:0]};

endmodule
