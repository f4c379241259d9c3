// ============================================================================
// omq_agg_merge_chk.sv : merge operand isolation assertions
// ============================================================================

module omq_agg_merge_chk (
  input logic        clk,
  input logic        rst_n,
  input logic        in_valid_i,
  input logic [ 2:0] cfg_used_i,
  input logic [95:0] base0_s1,
  input logic [95:0] base1_s1,
  input logic [95:0] base2_s1,
  input logic [95:0] delta0_s1,
  input logic [95:0] delta1_s1,
  input logic [95:0] delta2_s1
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  logic [2:0][191:0] operands;

  assign operands[0] = {base0_s1, delta0_s1};
  assign operands[1] = {base1_s1, delta1_s1};
  assign operands[2] = {base2_s1, delta2_s1};

  for (genvar agg = 0; agg < 3; agg++) begin : g_agg
    a_operands_held :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      !(in_valid_i && cfg_used_i[agg]) |=> $stable(
        operands[agg]
    ))
    else $error("omq_agg_merge_chk: operands of aggregate %0d changed without an update", agg);
  end

endmodule
