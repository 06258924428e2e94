// Two-entry skid buffer

module clm_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             push;
  logic             pop;
  logic             main_load;
  logic             skid_load;

  // Handshakes
  assign in_ready = !skid_valid_q;
  assign out_valid = main_valid_q;
  assign out_data = main_data_q;
  assign push = in_valid && in_ready;
  assign pop = main_valid_q && out_ready;

  // Fill the output register first, then the skid register
  assign main_load = pop || !main_valid_q;
  assign skid_load = push && main_valid_q && !out_ready;

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (main_load) begin
        main_valid_q <= skid_valid_q || push;
      end
      if (skid_load || pop) begin
        skid_valid_q <= skid_load;
      end
    end
  end

  // Data registers
  always_ff @(posedge clk) begin
    if (main_load) begin
      main_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_load) begin
      skid_data_q <= in_data;
    end
  end

endmodule
