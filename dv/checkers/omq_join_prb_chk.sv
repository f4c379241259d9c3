// ============================================================================
// omq_join_prb_chk.sv : probe key compare isolation assertions
// ============================================================================

module omq_join_prb_chk (
  input logic         clk,
  input logic         rst_n,
  input logic [  3:0] rsp_take,
  input logic [  4:0] rsp_ctx0,
  input logic [  4:0] rsp_ctx1,
  input logic [  4:0] rsp_ctx2,
  input logic [  4:0] rsp_ctx3,
  input logic [255:0] rsp_entry0,
  input logic [255:0] rsp_entry1,
  input logic [255:0] rsp_entry2,
  input logic [255:0] rsp_entry3
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  logic [3:0][260:0] operands;

  assign operands[0] = {rsp_ctx0, rsp_entry0};
  assign operands[1] = {rsp_ctx1, rsp_entry1};
  assign operands[2] = {rsp_ctx2, rsp_entry2};
  assign operands[3] = {rsp_ctx3, rsp_entry3};

  for (genvar port = 0; port < 4; port++) begin : g_port
    a_compare_held :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !rsp_take[port] |=> $stable(
        operands[port]
    ))
    else
      $error(
          "omq_join_prb_chk: key compare inputs of port %0d changed without a probe response", port
      );
  end

endmodule
