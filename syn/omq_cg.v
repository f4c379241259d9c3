// ============================================================================
// omq_cg.v : integrated clock gate cell for synthesis
// ============================================================================

module omq_cg (
  input  wire clk,
  input  wire en_i,
  input  wire test_en_i,
  output wire gclk_o
);

  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk),
    .ENA (en_i),
    .SE  (test_en_i),
    .GCLK(gclk_o)
  );

endmodule
