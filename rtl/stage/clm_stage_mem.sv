// Staging banks with fixed-priority access

module clm_stage_mem #(
    parameter int unsigned BANKS  = 4,
    parameter int unsigned SLOTS  = 4,
    parameter int unsigned ADDR_W = 13
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         sweep_valid,
    input  logic [     10:0]             sweep_row,
    input  logic [SLOTS-1:0]             slot_valid,
    input  logic [SLOTS-1:0]             slot_write,
    input  logic [SLOTS-1:0][ADDR_W-1:0] slot_addr,
    input  logic [SLOTS-1:0][      77:0] slot_codeword,
    output logic [SLOTS-1:0]             slot_grant,
    output logic [     77:0]             rd_codeword
);

  localparam int unsigned ROWS = 2048;
  localparam int unsigned ROW_W = 11;
  localparam int unsigned HALF_W = 39;
  localparam int unsigned CODE_W = 2 * HALF_W;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;

  logic [ SLOTS-1:0][BANK_W-1:0] slot_bank;
  logic [ BANKS-1:0]             bank_req;
  logic [ BANKS-1:0][SLOT_W-1:0] bank_slot;
  logic [ BANKS-1:0]             bank_we;
  logic [ BANKS-1:0][ ROW_W-1:0] bank_row;
  logic [ BANKS-1:0][CODE_W-1:0] bank_wdata;
  logic [ BANKS-1:0][CODE_W-1:0] bank_rdata;
  logic [ BANKS-1:0]             bank_read;
  logic [BANK_W-1:0]             rd_bank_q;

  // Split word addresses into bank and row
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_bank[s] = (BANKS > 1) ? BANK_W'(slot_addr[s]) : '0;
    end
  end

  // Give each bank to its first requesting slot
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_req[b]  = 1'b0;
      bank_slot[b] = '0;
      for (int s = SLOTS - 1; s >= 0; s--) begin
        if (slot_valid[s] && (slot_bank[s] == BANK_W'(b))) begin
          bank_req[b]  = 1'b1;
          bank_slot[b] = SLOT_W'(s);
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_grant[s] = slot_valid[s] && !sweep_valid && (bank_slot[slot_bank[s]] == SLOT_W'(s));
    end
  end

  // Drive the banks, the sweep writing every bank at once
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      if (sweep_valid) begin
        bank_we[b] = 1'b1;
        bank_row[b] = sweep_row;
        bank_wdata[b] = '0;
      end else begin
        bank_we[b] = slot_write[bank_slot[b]];
        bank_row[b] = ROW_W'(slot_addr[bank_slot[b]] >> ((BANKS > 1) ? BANK_W : 0));
        bank_wdata[b] = slot_codeword[bank_slot[b]];
      end
      bank_read[b] = bank_req[b] && !sweep_valid && !bank_we[b];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar h = 0; h < 2; h++) begin : g_half
      clm_ram_sp #(
          .WIDTH(HALF_W),
          .DEPTH(ROWS)
      ) u_ram (
          .clk(clk),
          .req(sweep_valid || bank_req[b]),
          .we(bank_we[b]),
          .addr(bank_row[b]),
          .wdata(bank_wdata[b][h*HALF_W+:HALF_W]),
          .rdata(bank_rdata[b][h*HALF_W+:HALF_W])
      );
    end
  end

  // Return the bank read in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank_q <= '0;
    end else if (bank_read != '0) begin
      for (int b = 0; b < BANKS; b++) begin
        if (bank_read[b]) begin
          rd_bank_q <= BANK_W'(b);
        end
      end
    end
  end

  assign rd_codeword = bank_rdata[rd_bank_q];

endmodule
