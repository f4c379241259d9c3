// ============================================================================
// omq_skid.v : two-entry register slice
// ============================================================================

module omq_skid #(
  parameter WIDTH = 8
) (
  input  wire             clk,
  input  wire             rst_n,
  input  wire             clear_i,
  input  wire             in_valid_i,
  output wire             in_ready_o,
  input  wire [WIDTH-1:0] in_data_i,
  output wire             out_valid_o,
  input  wire             out_ready_i,
  output wire [WIDTH-1:0] out_data_o
);

  reg              skid_out_valid_q;
  reg  [WIDTH-1:0] skid_out_data_q;
  reg              skid_hold_valid_q;
  reg  [WIDTH-1:0] skid_hold_data_q;

  wire             skid_push;
  wire             skid_out_free;

  assign in_ready_o    = !skid_hold_valid_q;
  assign skid_push     = in_valid_i && !skid_hold_valid_q;
  assign skid_out_free = !skid_out_valid_q || out_ready_i;

  // Valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_out_valid_q  <= 1'b0;
      skid_hold_valid_q <= 1'b0;
    end else if (clear_i) begin
      skid_out_valid_q  <= 1'b0;
      skid_hold_valid_q <= 1'b0;
    end else if (skid_out_free) begin
      skid_out_valid_q  <= skid_hold_valid_q || skid_push;
      skid_hold_valid_q <= 1'b0;
    end else if (skid_push) begin
      skid_hold_valid_q <= 1'b1;
    end
  end

  // Data
  always @(posedge clk) begin
    if (skid_out_free) begin
      if (skid_hold_valid_q) begin
        skid_out_data_q <= skid_hold_data_q;
      end else if (skid_push) begin
        skid_out_data_q <= in_data_i;
      end
    end else if (skid_push) begin
      skid_hold_data_q <= in_data_i;
    end
  end

  assign out_valid_o = skid_out_valid_q;
  assign out_data_o  = skid_out_data_q;

endmodule
