// ============================================================================
// omq_stream_chk.sv : valid/ready stream checker
// ============================================================================

module omq_stream_chk #(
  parameter int WIDTH    = 8,
  parameter bit SELFTEST = 1'b0
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid_i,
  input logic             ready_i,
  input logic [WIDTH-1:0] data_i
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  int fail_count;
  int caught     [string];

  // With SELFTEST set, a violation is counted and printed without $error so
  // that a negative test can pass.
  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  // Handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) valid_i && !ready_i |=> valid_i)
  else report("valid_held");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) valid_i && !ready_i |=> $stable(data_i))
  else report("data_stable");

  // Four-state simulators only, Verilator has no X
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !$isunknown(valid_i))
  else report("valid_known");

endmodule
