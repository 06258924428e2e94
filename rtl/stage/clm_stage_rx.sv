// Receive staging buffer

module clm_stage_rx
  import clm_pkg::*;
#(
    parameter int unsigned BANKS = 8
) (
    input logic clk,
    input logic rst_n,

    // Deaggregator reservations, writes and closes
    input  logic           [MPDU_LEN_W-1:0] dag_stg_ask_length,
    output logic                            stg_dag_rsv_ok,
    input  logic                            dag_stg_rsv_valid,
    input  logic           [MPDU_LEN_W-1:0] dag_stg_rsv_length,
    input  logic                            dag_stg_wr_valid,
    input  logic           [          63:0] dag_stg_wr_data,
    input  logic                            dag_stg_close_valid,
    input  rx_stage_hdr_t                   dag_stg_close_hdr,
    input  rx_stage_info_t                  dag_stg_close_info,

    // Drain toward the DMA
    output logic                  stg_dma_rx_valid,
    input  logic                  dma_stg_rx_ready,
    output logic           [63:0] stg_dma_rx_data,
    output rx_stage_info_t        stg_dma_rx_info,
    output logic                  stg_dma_rx_last,
    output logic                  stg_dma_rx_error,

    // Scrub, fault injection and status
    input  logic         [15:0] scrub_interval,
    input  logic                inject_arm,
    input  logic                inject_double,
    output logic                init_done,
    output logic                log_valid,
    output stg_err_log_t        log_record
);

  localparam int unsigned ROWS = 2048;
  localparam int unsigned WORDS = BANKS * ROWS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned CODE_W = 78;
  localparam int unsigned ENTRY_W = 12;
  localparam int unsigned ENTRY_DEPTH = 64;
  localparam int unsigned ENTRY_COUNT_W = $clog2(ENTRY_DEPTH) + 1;
  localparam int unsigned OPEN_DEPTH = 8;
  localparam int unsigned HDR_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OPEN_COUNT_W = $clog2(OPEN_DEPTH) + 1;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;

  // Access slots, highest priority first
  localparam int unsigned SLOT_DATA = 0;
  localparam int unsigned SLOT_HEADER = 1;
  localparam int unsigned SLOT_DRAIN = 2;
  localparam int unsigned SLOT_SCRUB_WR = 3;
  localparam int unsigned SLOT_SCRUB_RD = 4;
  localparam int unsigned SLOTS = 5;

  typedef enum logic [1:0] {
    DRAIN_IDLE   = 2'd0,
    DRAIN_HEADER = 2'd1,
    DRAIN_DATA   = 2'd2
  } drain_state_e;

  typedef struct packed {
    logic [PTR_W-1:0]      start;
    logic [MPDU_LEN_W-1:0] length;
  } open_entry_t;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [PTR_W-1:0]  end_ptr;
    logic [CODE_W-1:0] codeword;
  } header_entry_t;

  // Entry header and fields as written at the close, in flops
  typedef struct packed {
    rx_stage_hdr_t  hdr;
    rx_stage_info_t info;
  } entry_t;

  typedef struct packed {
    logic [63:0]    data;
    rx_stage_info_t info;
    logic           last;
    logic           error;
  } out_beat_t;

  logic                                             sweep_active_q;
  logic          [                10:0]             sweep_row_q;
  logic          [           SLOTS-1:0]             slot_valid;
  logic          [           SLOTS-1:0]             slot_write;
  logic          [           SLOTS-1:0][ADDR_W-1:0] slot_addr;
  logic          [           SLOTS-1:0][CODE_W-1:0] slot_codeword;
  logic          [           SLOTS-1:0]             slot_grant;
  logic          [          CODE_W-1:0]             rd_codeword;

  logic          [         ENTRY_W-1:0]             rsv_words;
  logic          [         ENTRY_W-1:0]             ask_words;
  logic          [           PTR_W-1:0]             rsv_ptr_q;
  logic          [           PTR_W-1:0]             free_q;
  logic          [           PTR_W-1:0]             free_next;
  logic          [           PTR_W-1:0]             room;
  logic          [   ENTRY_COUNT_W-1:0]             entries_q;
  logic          [   ENTRY_COUNT_W-1:0]             entries_held;
  logic                                             entry_pop;

  open_entry_t                                      open_push;
  logic                                             open_ready;
  logic                                             open_valid;
  open_entry_t                                      open_head;
  logic          [$clog2(OPEN_DEPTH):0]             open_count;
  logic          [         ENTRY_W-1:0]             open_words;
  logic          [         ENTRY_W-1:0]             wr_count_q;
  logic                                             data_write;
  logic          [          ADDR_W-1:0]             data_addr;
  logic          [          CODE_W-1:0]             data_codeword;

  rx_stage_hdr_t                                    close_hdr;
  logic          [          CODE_W-1:0]             close_codeword;
  header_entry_t                                    header_push;
  logic                                             header_ready;
  logic                                             header_valid;
  header_entry_t                                    header_head;
  logic          [ $clog2(HDR_DEPTH):0]             header_count;
  entry_t                                           entry_push;
  logic                                             entry_ready;
  logic                                             entry_valid;
  entry_t                                           entry_head;
  logic          [   ENTRY_COUNT_W-1:0]             entry_count;
  logic          [           PTR_W-1:0]             visible_ptr_q;

  logic                                             inject_armed_q;
  logic                                             inject_double_q;
  logic          [          CODE_W-1:0]             inject_mask;
  logic                                             inject_on_data;

  drain_state_e                                     drain_state_q;
  logic          [           PTR_W-1:0]             drain_ptr_q;
  logic          [         ENTRY_W-1:0]             words_left_q;
  logic                                             drain_req;
  logic                                             drain_credit;
  logic                                             drain_grant;
  logic          [         ENTRY_W-1:0]             entry_words_s1;
  logic                                             skip_s1;
  logic          [           PTR_W-1:0]             release_words;
  logic                                             drop_s1;
  logic          [           PTR_W-1:0]             drop_words_s1;

  logic                                             scrub_valid;
  logic          [          ADDR_W-1:0]             scrub_addr;

  logic                                             drain_s1_q;
  logic                                             header_s1_q;
  logic                                             last_s1_q;
  logic                                             scrub_s1_q;
  logic          [          ADDR_W-1:0]             addr_s1_q;
  logic          [                63:0]             data_s1;
  logic                                             corrected_s1;
  logic                                             uncorrectable_s1;
  logic          [                13:0]             syndrome_s1;
  logic          [          CODE_W-1:0]             scrub_codeword_s1;

  logic                                             out_push;
  out_beat_t                                        out_push_beat;
  logic                                             out_ready;
  out_beat_t                                        out_head;
  logic          [ $clog2(OUT_DEPTH):0]             out_count;

  logic                                             log_valid_q;
  stg_err_log_t                                     log_record_q;

  // Sweep every word after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_active_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == 11'(ROWS - 1)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign init_done = !sweep_active_q;

  // Reserve a header word and the MPDU words at each delimiter
  assign rsv_words = ENTRY_W'(1) + ENTRY_W'((32'(dag_stg_rsv_length) + 7) >> 3);
  assign ask_words = ENTRY_W'(1) + ENTRY_W'((32'(dag_stg_ask_length) + 7) >> 3);

  // Answer for the delimiter length asked now, behind the reservation arriving now
  assign room = free_q - (dag_stg_rsv_valid ? PTR_W'(rsv_words) : '0);
  assign entries_held = entries_q + ENTRY_COUNT_W'(dag_stg_rsv_valid);
  assign stg_dag_rsv_ok = init_done && (32'(room) >= 32'(ask_words)) &&
      (entries_held < ENTRY_COUNT_W'(ENTRY_DEPTH)) &&
      (open_count < OPEN_COUNT_W'(OPEN_DEPTH - 1));

  // Count entries from reservation until the drain takes their header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_q <= '0;
    end else if (dag_stg_rsv_valid != entry_pop) begin
      entries_q <= dag_stg_rsv_valid ? entries_q + 1'b1 : entries_q - 1'b1;
    end
  end

  assign open_push.start = rsv_ptr_q;
  assign open_push.length = dag_stg_rsv_length;

  clm_fifo #(
      .WIDTH($bits(open_entry_t)),
      .DEPTH(OPEN_DEPTH)
  ) u_open (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dag_stg_rsv_valid),
      .in_ready(open_ready),
      .in_data(open_push),
      .out_valid(open_valid),
      .out_ready(dag_stg_close_valid),
      .out_data(open_head),
      .count(open_count)
  );

  // Write data words after the header word of the oldest open entry
  assign open_words = ENTRY_W'(1) + ENTRY_W'((32'(open_head.length) + 7) >> 3);
  assign data_write = dag_stg_wr_valid && open_valid && ((wr_count_q + 1'b1) < open_words);
  assign data_addr  = ADDR_W'(open_head.start) + ADDR_W'(wr_count_q) + 1'b1;

  clm_stage_enc64 u_data_enc (
      .data(dag_stg_wr_data),
      .codeword(data_codeword)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= '0;
    end else if (dag_stg_close_valid) begin
      wr_count_q <= '0;
    end else if (data_write) begin
      wr_count_q <= wr_count_q + 1'b1;
    end
  end

  // Queue the header with the reserved length so the drain walks whole entries
  always_comb begin
    close_hdr = dag_stg_close_hdr;
    close_hdr.length = open_head.length;
  end

  clm_stage_enc64 u_header_enc (
      .data(close_hdr),
      .codeword(close_codeword)
  );

  // Keep the header and fields in flops, so a bad header word loses no entry
  assign entry_push.hdr  = close_hdr;
  assign entry_push.info = dag_stg_close_info;

  clm_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(ENTRY_DEPTH)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dag_stg_close_valid),
      .in_ready(entry_ready),
      .in_data(entry_push),
      .out_valid(entry_valid),
      .out_ready(entry_pop),
      .out_data(entry_head),
      .count(entry_count)
  );

  assign header_push.addr = ADDR_W'(open_head.start);
  assign header_push.end_ptr = open_head.start + PTR_W'(open_words);
  assign header_push.codeword = close_codeword;

  clm_fifo #(
      .WIDTH($bits(header_entry_t)),
      .DEPTH(HDR_DEPTH)
  ) u_headers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dag_stg_close_valid),
      .in_ready(header_ready),
      .in_data(header_push),
      .out_valid(header_valid),
      .out_ready(slot_grant[SLOT_HEADER]),
      .out_data(header_head),
      .count(header_count)
  );

  // Flip one or two bits of the next deaggregator write when armed
  assign inject_on_data = dag_stg_wr_valid;
  assign inject_mask = inject_armed_q ? {{(CODE_W - 2) {1'b0}}, inject_double_q, 1'b1} : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_arm) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= inject_double;
    end else if (slot_grant[SLOT_DATA] || (slot_grant[SLOT_HEADER] && !inject_on_data)) begin
      inject_armed_q <= 1'b0;
    end
  end

  // Collect requests
  always_comb begin
    slot_valid = '0;
    slot_write = '0;
    slot_addr = '0;
    slot_codeword = '0;

    slot_valid[SLOT_DATA] = data_write && init_done;
    slot_write[SLOT_DATA] = 1'b1;
    slot_addr[SLOT_DATA] = data_addr;
    slot_codeword[SLOT_DATA] = data_codeword ^ inject_mask;

    slot_valid[SLOT_HEADER] = header_valid && init_done;
    slot_write[SLOT_HEADER] = 1'b1;
    slot_addr[SLOT_HEADER] = header_head.addr;
    slot_codeword[SLOT_HEADER] = header_head.codeword ^ (inject_on_data ? '0 : inject_mask);

    slot_valid[SLOT_DRAIN] = drain_req;
    slot_addr[SLOT_DRAIN] = ADDR_W'(drain_ptr_q);

    slot_valid[SLOT_SCRUB_WR] = scrub_s1_q && corrected_s1 && !uncorrectable_s1;
    slot_write[SLOT_SCRUB_WR] = 1'b1;
    slot_addr[SLOT_SCRUB_WR] = addr_s1_q;
    slot_codeword[SLOT_SCRUB_WR] = scrub_codeword_s1;

    slot_valid[SLOT_SCRUB_RD] = scrub_valid;
    slot_addr[SLOT_SCRUB_RD] = scrub_addr;
  end

  clm_stage_mem #(
      .BANKS (BANKS),
      .SLOTS (SLOTS),
      .ADDR_W(ADDR_W)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_active_q),
      .sweep_row(sweep_row_q),
      .slot_valid(slot_valid),
      .slot_write(slot_write),
      .slot_addr(slot_addr),
      .slot_codeword(slot_codeword),
      .slot_grant(slot_grant),
      .rd_codeword(rd_codeword)
  );

  clm_stage_scrub #(
      .ADDR_W(ADDR_W)
  ) u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .enable(init_done),
      .interval(scrub_interval),
      .port_read(drain_req),
      .grant(slot_grant[SLOT_SCRUB_RD]),
      .scrub_valid(scrub_valid),
      .scrub_addr(scrub_addr)
  );

  // Read a header once it is written, then its data words
  assign drain_credit = (out_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign drain_req = init_done && drain_credit &&
      (((drain_state_q == DRAIN_IDLE) && (drain_ptr_q != visible_ptr_q) && entry_valid) ||
       ((drain_state_q == DRAIN_DATA) && (words_left_q != '0)));
  assign drain_grant = slot_grant[SLOT_DRAIN];

  // Size the entry from the flop copy of its header
  assign entry_pop = (drain_state_q == DRAIN_HEADER);
  assign entry_words_s1 = ENTRY_W'((32'(entry_head.hdr.length) + 7) >> 3);
  assign skip_s1 = entry_head.hdr.skip;

  // Step over a skipped entry, and over the data of a bad header word
  assign drop_s1 = skip_s1 || uncorrectable_s1;
  assign drop_words_s1 = PTR_W'(entry_words_s1);
  assign release_words = (drain_state_q == DRAIN_HEADER && drop_s1) ? drop_words_s1 :
                         PTR_W'(drain_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state_q <= DRAIN_IDLE;
      drain_ptr_q   <= '0;
      words_left_q  <= '0;
    end else begin
      case (drain_state_q)
        DRAIN_IDLE: begin
          if (drain_grant) begin
            drain_ptr_q   <= drain_ptr_q + 1'b1;
            drain_state_q <= DRAIN_HEADER;
          end
        end
        DRAIN_HEADER: begin
          if (drop_s1) begin
            drain_ptr_q   <= drain_ptr_q + drop_words_s1;
            drain_state_q <= DRAIN_IDLE;
          end else begin
            words_left_q  <= entry_words_s1;
            drain_state_q <= (entry_words_s1 == '0) ? DRAIN_IDLE : DRAIN_DATA;
          end
        end
        default: begin
          if (drain_grant) begin
            drain_ptr_q  <= drain_ptr_q + 1'b1;
            words_left_q <= words_left_q - 1'b1;
            if (words_left_q == ENTRY_W'(1)) begin
              drain_state_q <= DRAIN_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Track reserved, written and released words
  assign free_next = free_q + release_words - (dag_stg_rsv_valid ? PTR_W'(rsv_words) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_ptr_q <= '0;
      free_q <= PTR_W'(WORDS);
      visible_ptr_q <= '0;
    end else begin
      if (dag_stg_rsv_valid) begin
        rsv_ptr_q <= rsv_ptr_q + PTR_W'(rsv_words);
      end
      free_q <= free_next;
      if (slot_grant[SLOT_HEADER]) begin
        visible_ptr_q <= header_head.end_ptr;
      end
    end
  end

  // Track reads into the decode stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_s1_q  <= 1'b0;
      header_s1_q <= 1'b0;
      scrub_s1_q  <= 1'b0;
    end else begin
      drain_s1_q  <= drain_grant;
      header_s1_q <= drain_grant && (drain_state_q == DRAIN_IDLE);
      scrub_s1_q  <= slot_grant[SLOT_SCRUB_RD];
    end
  end

  always_ff @(posedge clk) begin
    if (drain_grant || slot_grant[SLOT_SCRUB_RD]) begin
      addr_s1_q <= drain_grant ? ADDR_W'(drain_ptr_q) : scrub_addr;
      last_s1_q <= (words_left_q == ENTRY_W'(1));
    end
  end

  // Decode, and re-encode the corrected word for the scrub write
  clm_stage_dec64 u_dec (
      .codeword(rd_codeword),
      .data(data_s1),
      .corrected(corrected_s1),
      .uncorrectable(uncorrectable_s1),
      .syndrome(syndrome_s1)
  );

  clm_stage_enc64 u_scrub_enc (
      .data(data_s1),
      .codeword(scrub_codeword_s1)
  );

  // Queue drained beats toward the DMA, the header from its flop copy
  assign out_push = drain_s1_q;
  assign out_push_beat.data = header_s1_q ? 64'(entry_head.hdr) : data_s1;
  assign out_push_beat.info = entry_head.info;
  assign out_push_beat.last = header_s1_q ? (drop_s1 || (entry_words_s1 == '0)) : last_s1_q;
  assign out_push_beat.error = uncorrectable_s1;

  clm_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(out_ready),
      .in_data(out_push_beat),
      .out_valid(stg_dma_rx_valid),
      .out_ready(dma_stg_rx_ready),
      .out_data(out_head),
      .count(out_count)
  );

  assign stg_dma_rx_data  = out_head.data;
  assign stg_dma_rx_info  = out_head.info;
  assign stg_dma_rx_last  = out_head.last;
  assign stg_dma_rx_error = out_head.error;

  // Register error events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= (drain_s1_q || scrub_s1_q) && (corrected_s1 || uncorrectable_s1);
    end
  end

  always_ff @(posedge clk) begin
    if (drain_s1_q || scrub_s1_q) begin
      log_record_q.rx <= 1'b1;
      log_record_q.scrub <= scrub_s1_q;
      log_record_q.word <= STG_RX_WORD_W'(addr_s1_q);
      log_record_q.syndrome <= syndrome_s1;
      log_record_q.uncorrectable <= uncorrectable_s1;
      log_record_q.written <= slot_grant[SLOT_SCRUB_WR];
    end
  end

  assign log_valid  = log_valid_q;
  assign log_record = log_record_q;

endmodule
