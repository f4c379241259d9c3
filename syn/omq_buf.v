// ============================================================================
// omq_buf.v : kept buffer cells for synthesis
// ============================================================================

module omq_buf #(
  parameter WIDTH = 1
) (
  input  wire [WIDTH-1:0] data_i,
  output wire [WIDTH-1:0] data_o
);

  genvar bit_index;

  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
      BUFx4_ASAP7_75t_R u_keep (
        .A(data_i[bit_index]),
        .Y(data_o[bit_index])
      );
    end
  endgenerate

endmodule
