// ============================================================================
// omq_srt_bnet_chk.sv : bitonic network operand isolation checker
// ============================================================================

module omq_srt_bnet_chk #(
  parameter int BLOCK  = 16,
  parameter int KEEP_W = 228
) (
  input logic              clk,
  input logic              rst_n,
  input logic [KEEP_W-1:0] sort_data_q[0:BLOCK-1],
  input logic [ BLOCK-1:0] sort_end_q
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  // A slot's data changes only with a record entering it, so a slot that
  // holds an end marker after an edge kept its data. The data is compared in
  // a clocked block, because an assertion on a net taken from the unpacked
  // array sees it one edge apart from the end bits.
  logic [KEEP_W-1:0] last_q[0:BLOCK-1];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BLOCK; slot++) begin
      if (rst_n && chk_live_q) begin
        a_hold_slot :
        assert (sort_data_q[slot] == last_q[slot] || !sort_end_q[slot])
        else $error("omq_srt_bnet_chk: slot %0d data changed under an end marker", slot);
      end
      last_q[slot] <= sort_data_q[slot];
    end
  end

endmodule
