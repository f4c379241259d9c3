// ============================================================================
// omq_buf.v : kept buffer model
// ============================================================================

module omq_buf #(
  parameter WIDTH = 1
) (
  input  wire [WIDTH-1:0] data_i,
  output wire [WIDTH-1:0] data_o
);

  assign data_o = data_i;

endmodule
