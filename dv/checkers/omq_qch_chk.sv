// ============================================================================
// omq_qch_chk.sv : Q-channel accept against port traffic
// ============================================================================

module omq_qch_chk #(
  parameter bit SELFTEST = 1'b0,
  parameter bit GATED    = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic qacceptn,
  input logic qactive,
  input logic m_axi_awvalid,
  input logic m_axi_awready,
  input logic m_axi_wvalid,
  input logic m_axi_wready,
  input logic m_axi_bvalid,
  input logic m_axi_bready,
  input logic m_axi_arvalid,
  input logic m_axi_arready,
  input logic m_axi_rvalid,
  input logic m_axi_rready,
  input logic m_axi_rlast,
  input logic s_axil_awvalid,
  input logic s_axil_awready,
  input logic s_axil_wvalid,
  input logic s_axil_wready,
  input logic s_axil_bvalid,
  input logic s_axil_bready,
  input logic s_axil_arvalid,
  input logic s_axil_arready,
  input logic s_axil_rvalid,
  input logic s_axil_rready
);

  int                fail_count;
  int                caught        [string];
  int                accepts;

  logic              ar_hs;
  logic              r_end;
  logic              aw_hs;
  logic              b_hs;
  logic              lite_aw_hs;
  logic              lite_w_hs;
  logic              lite_ar_hs;
  logic              lite_valid;
  logic              bursts_idle;
  logic              lite_idle;
  logic              stopped;
  logic              accept_now;

  int unsigned       reads_open_q;
  int unsigned       writes_open_q;
  logic              lite_aw_q;
  logic              lite_w_q;
  logic              lite_ar_q;
  logic              qacceptn_q;
  logic              run_seen_q;
  logic              bursts_idle_q;
  logic              lite_idle_q;
  logic              lite_valid_q;
  logic        [2:0] since_reset_q;

  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  assign ar_hs = m_axi_arvalid && m_axi_arready;
  assign r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_hs = m_axi_awvalid && m_axi_awready;
  assign b_hs = m_axi_bvalid && m_axi_bready;
  assign lite_aw_hs = s_axil_awvalid && s_axil_awready;
  assign lite_w_hs = s_axil_wvalid && s_axil_wready;
  assign lite_ar_hs = s_axil_arvalid && s_axil_arready;
  assign lite_valid = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;

  // A burst is outstanding from its address handshake to its last R or its
  // B, and while any address or write data valid is up
  assign bursts_idle = reads_open_q == 0 && writes_open_q == 0 &&
                       !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid;

  // A transfer taken in this cycle still counts as in progress
  assign lite_idle   = !lite_aw_q && !lite_w_q && !lite_ar_q && !s_axil_bvalid && !s_axil_rvalid &&
                       !lite_aw_hs && !lite_w_hs && !lite_ar_hs;

  // The stopped state after reset is checked only in a gated build, where
  // the port readies are gated too
  assign stopped = !qacceptn && (run_seen_q || GATED);
  assign accept_now = run_seen_q && qacceptn_q && !qacceptn;

  // ==========================================================================
  // Port counts
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q  <= 0;
      writes_open_q <= 0;
      lite_aw_q     <= 1'b0;
      lite_w_q      <= 1'b0;
      lite_ar_q     <= 1'b0;
      qacceptn_q    <= 1'b0;
      run_seen_q    <= 1'b0;
      bursts_idle_q <= 1'b0;
      lite_idle_q   <= 1'b0;
      lite_valid_q  <= 1'b0;
      since_reset_q <= '0;
    end else begin
      if (since_reset_q != '1) since_reset_q <= since_reset_q + 1'b1;
      reads_open_q  <= reads_open_q + ar_hs - r_end;
      writes_open_q <= writes_open_q + aw_hs - b_hs;
      if (s_axil_bvalid && s_axil_bready) begin
        lite_aw_q <= 1'b0;
        lite_w_q  <= 1'b0;
      end else begin
        lite_aw_q <= lite_aw_q || lite_aw_hs;
        lite_w_q  <= lite_w_q || lite_w_hs;
      end
      if (s_axil_rvalid && s_axil_rready) lite_ar_q <= 1'b0;
      else lite_ar_q <= lite_ar_q || lite_ar_hs;
      qacceptn_q    <= qacceptn;
      run_seen_q    <= run_seen_q || qacceptn;
      bursts_idle_q <= bursts_idle;
      lite_idle_q   <= lite_idle;
      lite_valid_q  <= lite_valid;
      if (accept_now) accepts++;
    end
  end

  // ==========================================================================
  // Accept
  // ==========================================================================

  // The decision cycle is the last one with QACCEPTn high
  a_accept_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now |-> bursts_idle_q)
  else report("accept_bursts");

  a_accept_lite :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now |-> lite_idle_q)
  else report("accept_lite");

  // ==========================================================================
  // Stopped
  // ==========================================================================

  a_stopped_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> bursts_idle)
  else report("stopped_bursts");

  a_stopped_lite :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stopped |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !lite_aw_q && !lite_w_q && !lite_ar_q)
  else report("stopped_lite");

  a_stopped_readies :
  assert property (@(posedge clk) disable iff (!rst_n) stopped |-> !m_axi_rready && !m_axi_bready)
  else report("stopped_readies");

  // In the stopped state only an AXI4-Lite valid raises QACTIVE, in the next
  // cycle
  a_stopped_active :
  assert property (@(posedge clk) disable iff (!rst_n) stopped && qactive |-> lite_valid_q)
  else report("stopped_active");

  // qactive stays low for two cycles after reset, while the release
  // passes the reset synchronizer
  if (GATED) begin : g_wake
    a_stopped_wake :
    assert property (@(posedge clk) disable iff (!rst_n) stopped && $past(
        stopped
    ) && lite_valid_q && since_reset_q > 3 |-> qactive)
    else report("stopped_wake");
  end

endmodule
