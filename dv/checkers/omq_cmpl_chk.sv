// ============================================================================
// omq_cmpl_chk.sv : transfers outstanding at the completion record
// ============================================================================

module omq_cmpl_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic        clk,
  input logic        rst_n,
  input logic [ 5:0] m_axi_awid,
  input logic [47:0] m_axi_awaddr,
  input logic        m_axi_awvalid,
  input logic        m_axi_awready,
  input logic [ 5:0] m_axi_bid,
  input logic        m_axi_bvalid,
  input logic        m_axi_bready,
  input logic        m_axi_arvalid,
  input logic        m_axi_arready,
  input logic        m_axi_rlast,
  input logic        m_axi_rvalid,
  input logic        m_axi_rready,
  input logic        cmd_cmpl_valid,
  input logic        cmd_cmpl_ready,
  input logic [47:0] cmd_cmpl_addr
);

  localparam int IDS = 64;

  int          fail_count;
  int          caught        [string];
  int          records;
  logic        aw_hs;
  logic        b_hs;
  logic        ar_hs;
  logic        r_end;
  logic        cmpl_hs;
  logic        record_aw;
  logic        record_wait_q;
  logic [47:0] record_addr_q;
  int          data_open_q;
  int          reads_open_q;

  // Kind of every AW still waiting for its B, per ID in issue order
  bit          record_kind   [IDS]    [$];

  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  assign aw_hs     = m_axi_awvalid && m_axi_awready;
  assign b_hs      = m_axi_bvalid && m_axi_bready;
  assign ar_hs     = m_axi_arvalid && m_axi_arready;
  assign r_end     = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign cmpl_hs   = cmd_cmpl_valid && cmd_cmpl_ready;

  // The first AW after the record handshake of omq_cmd is the record
  assign record_aw = aw_hs && record_wait_q;

  // ==========================================================================
  // Outstanding transfers
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    logic b_data;
    if (!rst_n) begin
      record_wait_q <= 1'b0;
      record_addr_q <= '0;
      data_open_q   <= 0;
      reads_open_q  <= 0;
      records       <= 0;
      for (int id = 0; id < IDS; id++) record_kind[id].delete();
    end else begin
      if (cmpl_hs) begin
        record_wait_q <= 1'b1;
        record_addr_q <= {cmd_cmpl_addr[47:5], 5'd0};
      end else if (record_aw) begin
        record_wait_q <= 1'b0;
      end

      // A B answers the oldest AW of its ID
      b_data = 1'b0;
      if (b_hs && record_kind[m_axi_bid].size() > 0) b_data = !record_kind[m_axi_bid].pop_front();
      if (aw_hs) record_kind[m_axi_awid].push_back(record_aw);
      data_open_q  <= data_open_q + int'(aw_hs && !record_aw) - int'(b_data);

      reads_open_q <= reads_open_q + int'(ar_hs) - int'(r_end);
      if (record_aw) records <= records + 1;
    end
  end

  // ==========================================================================
  // Rules at the record AW
  // ==========================================================================

  // Counts are taken before the cycle, so a response in the cycle of the
  // record AW is still outstanding
  a_record_writes :
  assert property (@(posedge clk) disable iff (!rst_n) record_aw |-> data_open_q == 0)
  else report("record_writes");

  a_record_reads :
  assert property (@(posedge clk) disable iff (!rst_n) record_aw |-> reads_open_q == 0)
  else report("record_reads");

  a_record_addr :
  assert property (@(posedge clk) disable iff (!rst_n) record_aw |-> m_axi_awaddr == record_addr_q)
  else report("record_addr");

  a_record_single :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_hs |-> !record_wait_q)
  else report("record_single");

endmodule
