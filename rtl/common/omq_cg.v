// ============================================================================
// omq_cg.v : latch-based clock gate model
// ============================================================================

module omq_cg (
  input  wire clk,
  input  wire en_i,
  input  wire test_en_i,
  output wire gclk_o
);

  reg cg_en_latch;

  // The enable latch is transparent while clk is low, so the enable cannot
  // change while gclk_o is high. This is the only latch that make elab
  // accepts, and only inside this module.
  /* verilator lint_off LATCH */
  always @(*) begin
    if (!clk) begin
      cg_en_latch = en_i || test_en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign gclk_o = clk && cg_en_latch;

endmodule
