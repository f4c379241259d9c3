// ============================================================================
// omq_axil_slave_chk.sv : AXI4-Lite register slave checker
// ============================================================================

module omq_axil_slave_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic        clk,
  input logic        rst_n,
  input logic [11:0] s_axil_awaddr,
  input logic        s_axil_awvalid,
  input logic        s_axil_awready,
  input logic [31:0] s_axil_wdata,
  input logic [ 3:0] s_axil_wstrb,
  input logic        s_axil_wvalid,
  input logic        s_axil_wready,
  input logic [ 1:0] s_axil_bresp,
  input logic        s_axil_bvalid,
  input logic        s_axil_bready,
  input logic [11:0] s_axil_araddr,
  input logic        s_axil_arvalid,
  input logic        s_axil_arready,
  input logic [31:0] s_axil_rdata,
  input logic [ 1:0] s_axil_rresp,
  input logic        s_axil_rvalid,
  input logic        s_axil_rready
);

  int   fail_count;
  int   caught       [string];
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  logic any_ready;
  logic aw_pending_q;
  logic w_pending_q;
  logic ar_pending_q;

  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  assign aw_hs     = s_axil_awvalid && s_axil_awready;
  assign w_hs      = s_axil_wvalid && s_axil_wready;
  assign b_hs      = s_axil_bvalid && s_axil_bready;
  assign ar_hs     = s_axil_arvalid && s_axil_arready;
  assign r_hs      = s_axil_rvalid && s_axil_rready;
  assign any_ready = s_axil_awready || s_axil_wready || s_axil_arready;

  // Accepted requests without a response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
      ar_pending_q <= 1'b0;
    end else begin
      if (b_hs) begin
        aw_pending_q <= aw_hs;
        w_pending_q  <= w_hs;
      end else begin
        aw_pending_q <= aw_pending_q || aw_hs;
        w_pending_q  <= w_pending_q || w_hs;
      end
      ar_pending_q <= r_hs ? ar_hs : (ar_pending_q || ar_hs);
    end
  end

  // Response handshakes
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else report("b_held");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else report("r_held");

  // One write and one read at a time
  a_one_aw :
  assert property (@(posedge clk) disable iff (!rst_n) aw_hs |-> !aw_pending_q || b_hs)
  else report("one_aw");

  a_one_w :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> !w_pending_q || b_hs)
  else report("one_w");

  a_one_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> !ar_pending_q || r_hs)
  else report("one_ar");

  // Responses follow their requests
  a_b_after_aw_w :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_pending_q && w_pending_q)
  else report("b_after_aw_w");

  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_pending_q)
  else report("r_after_ar");

  // Reset and the two cycles after its release
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !any_ready && !s_axil_bvalid && !s_axil_rvalid)
  else report("reset_quiet");

  a_release_quiet :
  assert property (@(posedge clk) $rose(rst_n) |-> !any_ready [* 3])
  else report("release_quiet");

endmodule
