// One-read one-write RAM wrapper

module clm_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data
);

  localparam int unsigned MACRO_COUNT = 3;

  // Register file shapes and areas in square micrometres
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[MACRO_COUNT] = '{281, 234, 102};

  // Choose the register file whose tiling takes the least area
  function automatic int unsigned pick_macro();
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned m = 0; m < MACRO_COUNT; m++) begin
      area = ((DEPTH + MACRO_DEPTH[m] - 1) / MACRO_DEPTH[m]) *
             ((WIDTH + MACRO_WIDTH[m] - 1) / MACRO_WIDTH[m]) * MACRO_AREA[m];
      if (area < best_area) begin
        best = m;
        best_area = area;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit MACROS_ON = (WIDTH * DEPTH > FLOP_BITS_MAX);
`else
  localparam bit MACROS_ON = 1'b0;
`endif

  if (!MACROS_ON) begin : g_model
    logic [WIDTH-1:0] storage_q [DEPTH];
    logic [WIDTH-1:0] rd_data_q;
    logic             collision;

    // Write whole words
    always_ff @(posedge clk) begin
      if (wr_en) begin
        storage_q[wr_addr] <= wr_data;
      end
    end

    // Read one cycle later, unknown when the same word is written
    assign collision = wr_en && (wr_addr == rd_addr);

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= collision ? 'x : storage_q[rd_addr];
      end
    end

    assign rd_data = rd_data_q;
  end else begin : g_macro
`ifdef SYNTHESIS
    localparam int unsigned MACRO = pick_macro();
    localparam int unsigned TILE_DEPTH = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_WIDTH = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] rd_row_q;
    logic [      ROW_W-1:0] wr_row;
    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [  PAD_WIDTH-1:0] wr_data_padded;
    logic [  PAD_WIDTH-1:0] rd_data_row    [ROWS];

    // Split the addresses into tile row and word
    if (ROWS > 1) begin : g_rows
      assign rd_row = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row = wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end
    assign rd_tile_addr   = TILE_ADDR_W'(rd_addr);
    assign wr_tile_addr   = TILE_ADDR_W'(wr_addr);
    assign wr_data_padded = PAD_WIDTH'(wr_data);

    // Remember the row of the last read
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign rd_data = rd_data_row[rd_row_q][WIDTH-1:0];

    // Place the register file tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ren;
      logic tile_wen;
      assign tile_ren = rd_en && (rd_row == ROW_W'(r));
      assign tile_wen = wr_en && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wd;
        logic [TILE_WIDTH-1:0] tile_rd;
        assign tile_wd = wr_data_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(tile_ren),
                .wen_in(tile_wen),
                .raddr_in(rd_tile_addr),
                .waddr_in(wr_tile_addr),
                .wdata_in(tile_wd),
                .wmask_in('1),
                .rdata_out(tile_rd)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(tile_ren),
                .wen_in(tile_wen),
                .raddr_in(rd_tile_addr),
                .waddr_in(wr_tile_addr),
                .wdata_in(tile_wd),
                .wmask_in('1),
                .rdata_out(tile_rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(tile_ren),
                .wen_in(tile_wen),
                .raddr_in(rd_tile_addr),
                .waddr_in(wr_tile_addr),
                .wdata_in(tile_wd),
                .wmask_in('1),
                .rdata_out(tile_rd)
            );
          end
        endcase
      end
    end
`endif
  end

endmodule
