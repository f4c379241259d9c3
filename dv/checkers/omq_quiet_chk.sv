// ============================================================================
// omq_quiet_chk.sv : AXI4 valids and readies quiet in stop
// ============================================================================

module omq_quiet_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic clk,
  input logic rst_n,
  input logic qacceptn,
  input logic m_axi_awvalid,
  input logic m_axi_wvalid,
  input logic m_axi_arvalid,
  input logic m_axi_rvalid,
  input logic m_axi_rready,
  input logic m_axi_bvalid,
  input logic m_axi_bready,
  input logic rd_en,
  input logic wr_en
);

  int              fail_count;
  int              caught         [string];
  longint unsigned stopped_cycles;
  longint unsigned b_held;
  longint unsigned r_held;

  logic            first_q;
  logic            drives;
  bit              reset_seen;

  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else
      $error(
          "%m: %s (awvalid %b wvalid %b arvalid %b rready %b bready %b)",
          rule,
          m_axi_awvalid,
          m_axi_wvalid,
          m_axi_arvalid,
          m_axi_rready,
          m_axi_bready
      );
  endtask

  assign drives = m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready;

  // The bench starts the design from random state before the first reset
  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen = 1'b1;

  // Set through reset and cleared by the first edge after it, so it marks
  // the first cycle after rst_n rises
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_q <= 1'b1;
    else first_q <= 1'b0;
  end

  // The rules are procedural rather than concurrent assertions, so that
  // they stay on while a test turns assertions off to present responses
  // that no memory would send
  always @(posedge clk) begin
    if (reset_seen) begin

      // Stopped, including reset and the cycles after it until the exit
      if (!qacceptn) begin
        stopped_cycles++;
        if (drives) report("stopped_quiet");
      end

      // Reset and the first cycle after it
      if ((!rst_n || first_q) && (m_axi_rready || m_axi_bready)) report("reset_readies");

      // Gated units. RREADY and BREADY are ANDed with the enable flops of
      // omq_rd and omq_wr.
      if (rst_n && m_axi_rready && !rd_en) report("rready_gated");
      if (rst_n && m_axi_bready && !wr_en) report("bready_gated");

      // Responses the block was offered and left alone, for the tests
      if (m_axi_bvalid && !m_axi_bready && (!rst_n || first_q || !qacceptn || !wr_en)) b_held++;
      if (m_axi_rvalid && !m_axi_rready && (!rst_n || first_q || !qacceptn || !rd_en)) r_held++;
    end
  end

endmodule
