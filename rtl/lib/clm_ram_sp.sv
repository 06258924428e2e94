// Single-port RAM wrapper

module clm_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     req,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned MACRO_COUNT = 8;

  // Macro shapes and areas in square micrometres, in preference order
  localparam int unsigned MACRO_DEPTH[MACRO_COUNT] = '{2048, 256, 64, 256, 256, 128, 256, 256};
  localparam int unsigned MACRO_WIDTH[MACRO_COUNT] = '{39, 256, 256, 128, 64, 64, 32, 34};
  localparam int unsigned MACRO_AREA[MACRO_COUNT] = '{3387, 2793, 1556, 1404, 702, 361, 351, 375};

  // Choose the macro whose tiling takes the least area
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
    logic [WIDTH-1:0] storage_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write whole words
    always_ff @(posedge clk) begin
      if (req && we) begin
        storage_q[addr] <= wdata;
      end
    end

    // Read one cycle later
    always_ff @(posedge clk) begin
      if (req && !we) begin
        rdata_q <= storage_q[addr];
      end
    end

    assign rdata = rdata_q;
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

    logic [      ROW_W-1:0] row;
    logic [      ROW_W-1:0] row_q;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [  PAD_WIDTH-1:0] wdata_padded;
    logic [  PAD_WIDTH-1:0] rdata_row    [ROWS];

    // Split the address into tile row and word
    if (ROWS > 1) begin : g_rows
      assign row = addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign row = '0;
    end
    assign tile_addr = TILE_ADDR_W'(addr);
    assign wdata_padded = PAD_WIDTH'(wdata);

    // Remember the row of the last read
    always_ff @(posedge clk) begin
      if (req && !we) begin
        row_q <= row;
      end
    end

    assign rdata = rdata_row[row_q][WIDTH-1:0];

    // Place the macro tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;
      assign tile_ce = req && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_wd;
        logic [TILE_WIDTH-1:0] tile_rd;
        assign tile_wd = wdata_padded[c*TILE_WIDTH+:TILE_WIDTH];
        assign rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

        case (MACRO)
          0: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          3: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          4: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          6: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
          default:
          begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(tile_ce),
                .we_in(we),
                .addr_in(tile_addr),
                .wd_in(tile_wd),
                .rd_out(tile_rd)
            );
          end
        endcase
      end
    end
`endif
  end

endmodule
