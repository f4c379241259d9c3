// ============================================================================
// omq_rd_unpack_slice.v : two-entry output slice with flush clear
// ============================================================================

module omq_rd_unpack_slice #(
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

  reg              slice_out_valid_q;
  reg  [WIDTH-1:0] slice_out_data_q;
  reg              slice_hold_valid_q;
  reg  [WIDTH-1:0] slice_hold_data_q;

  wire             slice_push;
  wire             slice_out_free;

  assign in_ready_o     = !slice_hold_valid_q;
  assign slice_push     = in_valid_i && !slice_hold_valid_q;
  assign slice_out_free = !slice_out_valid_q || out_ready_i;

  // Valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_out_valid_q  <= 1'b0;
      slice_hold_valid_q <= 1'b0;
    end else if (clear_i) begin
      slice_out_valid_q  <= 1'b0;
      slice_hold_valid_q <= 1'b0;
    end else if (slice_out_free) begin
      slice_out_valid_q  <= slice_hold_valid_q || slice_push;
      slice_hold_valid_q <= 1'b0;
    end else if (slice_push) begin
      slice_hold_valid_q <= 1'b1;
    end
  end

  // Data
  always @(posedge clk) begin
    if (slice_out_free) begin
      if (slice_hold_valid_q) begin
        slice_out_data_q <= slice_hold_data_q;
      end else if (slice_push) begin
        slice_out_data_q <= in_data_i;
      end
    end else if (slice_push) begin
      slice_hold_data_q <= in_data_i;
    end
  end

  assign out_valid_o = slice_out_valid_q;
  assign out_data_o  = slice_out_data_q;

endmodule
