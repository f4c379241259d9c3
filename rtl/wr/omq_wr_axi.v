// ============================================================================
// omq_wr_axi.v : AW, W and B channels of the write engine
// ============================================================================

module omq_wr_axi (
  clk,
  rst_n,
  m_axi_awid,
  m_axi_awaddr,
  m_axi_awlen,
  m_axi_awsize,
  m_axi_awburst,
  m_axi_awcache,
  m_axi_awprot,
  m_axi_awvalid,
  m_axi_awready,
  m_axi_wdata,
  m_axi_wstrb,
  m_axi_wlast,
  m_axi_wvalid,
  m_axi_wready,
  m_axi_bid,
  m_axi_bresp,
  m_axi_bvalid,
  m_axi_bready,
  pwr_en_i,
  axi_aq_valid_i,
  axi_aq_ready_o,
  axi_aq_addr_i,
  axi_aq_len_i,
  axi_w_valid_i,
  axi_w_ready_o,
  axi_w_data_i,
  axi_w_strb_i,
  axi_w_last_i,
  cmd_cmpl_valid_i,
  cmd_cmpl_ready_o,
  cmd_cmpl_addr_i,
  cmd_cmpl_data_i,
  wr_cmpl_done_o,
  wr_cmpl_resp_o,
  axi_rec_push_o,
  axi_rec_data_o,
  axi_hold_i,
  axi_purge_i,
  axi_rec_allow_i,
  axi_quiet_o,
  axi_data_idle_o,
  axi_berr_o,
  axi_berr_code_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  input wire clk;
  input wire rst_n;

  // AXI4 write channels
  output wire [OMQ_ID_W-1:0] m_axi_awid;
  output wire [OMQ_ADDR_W-1:0] m_axi_awaddr;
  output wire [OMQ_LEN_W-1:0] m_axi_awlen;
  output wire [OMQ_SIZE_W-1:0] m_axi_awsize;
  output wire [OMQ_BURST_W-1:0] m_axi_awburst;
  output wire [OMQ_CACHE_W-1:0] m_axi_awcache;
  output wire [OMQ_PROT_W-1:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [OMQ_DATA_W-1:0] m_axi_wdata;
  output wire [OMQ_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [OMQ_ID_W-1:0] m_axi_bid;
  input wire [OMQ_RESP_W-1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire pwr_en_i;

  // Bursts and beats from the combining buffer
  input wire axi_aq_valid_i;
  output wire axi_aq_ready_o;
  input wire [OMQ_BLK_W-1:0] axi_aq_addr_i;
  input wire [OMQ_BURST_BEAT_W-1:0] axi_aq_len_i;
  input wire axi_w_valid_i;
  output wire axi_w_ready_o;
  input wire [OMQ_DATA_W-1:0] axi_w_data_i;
  input wire [OMQ_STRB_W-1:0] axi_w_strb_i;
  input wire axi_w_last_i;

  // Completion record
  input wire cmd_cmpl_valid_i;
  output wire cmd_cmpl_ready_o;
  input wire [OMQ_ADDR_W-1:0] cmd_cmpl_addr_i;
  input wire [OMQ_DATA_W-1:0] cmd_cmpl_data_i;
  output wire wr_cmpl_done_o;
  output wire [OMQ_RESP_W-1:0] wr_cmpl_resp_o;
  output wire axi_rec_push_o;
  output wire [OMQ_DATA_W-1:0] axi_rec_data_o;

  // Control and status
  input wire axi_hold_i;
  input wire axi_purge_i;
  input wire axi_rec_allow_i;
  output wire axi_quiet_o;
  output wire axi_data_idle_o;
  output wire axi_berr_o;
  output wire [OMQ_CODE_W-1:0] axi_berr_code_o;

  localparam integer OUT_W = 6;
  localparam integer CREDIT_W = 6;
  localparam integer SEQ_W = 5;
  localparam integer REC_ID_BIT = 5;

  localparam [OUT_W-1:0] OUT_LIMIT = OMQ_WR_BURSTS[OUT_W-1:0];
  localparam [OMQ_ID_W-1:0] REC_ID = 6'h20;

  // ==========================================================================
  // AW
  // ==========================================================================

  reg                   axi_aw_valid_q;
  reg  [OMQ_ADDR_W-1:0] axi_aw_addr_q;
  reg  [           1:0] axi_aw_len_q;
  reg  [  OMQ_ID_W-1:0] axi_aw_id_q;
  reg  [     SEQ_W-1:0] axi_seq_q;
  reg  [     OUT_W-1:0] axi_out_q;
  reg  [     OUT_W-1:0] axi_data_out_q;
  reg  [  CREDIT_W-1:0] axi_wcredit_q;

  wire                  aw_free;
  wire                  aw_room;
  wire                  data_load;
  wire                  rec_load;
  wire                  aw_load;
  wire                  b_hs;
  wire                  b_data;
  wire                  w_hs;
  wire                  w_burst_end;
  wire                  w_purge;

  assign aw_free = !axi_aw_valid_q || m_axi_awready;
  assign aw_room = (axi_out_q != OUT_LIMIT);
  assign data_load = axi_aq_valid_i && !axi_hold_i && aw_free && aw_room;

  // The record goes only into an empty AW register, so its ready does not
  // depend on awready.
  assign rec_load  = cmd_cmpl_valid_i && axi_rec_allow_i && !axi_aw_valid_q && aw_room &&
                     (axi_data_out_q == {OUT_W{1'b0}});
  assign aw_load = data_load || rec_load;

  assign b_hs = m_axi_bvalid && m_axi_bready;
  assign b_data = b_hs && !m_axi_bid[REC_ID_BIT];
  assign w_hs = m_axi_wvalid && m_axi_wready;
  assign w_burst_end = w_hs && m_axi_wlast;
  assign w_purge = axi_purge_i && !axi_aw_valid_q && (axi_wcredit_q == {CREDIT_W{1'b0}});

  // BREADY is low in reset, in the first cycle after it and while the gate
  // of omq_wr is closed, so no response is taken at an edge the unit misses
  reg axi_bready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bready_q <= 1'b0;
    end else begin
      axi_bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = axi_bready_q && pwr_en_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_aw_valid_q <= 1'b0;
      axi_seq_q      <= {SEQ_W{1'b0}};
      axi_out_q      <= {OUT_W{1'b0}};
      axi_data_out_q <= {OUT_W{1'b0}};
      axi_wcredit_q  <= {CREDIT_W{1'b0}};
    end else begin
      if (aw_load) begin
        axi_aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        axi_aw_valid_q <= 1'b0;
      end
      if (data_load) begin
        axi_seq_q <= axi_seq_q + {{(SEQ_W - 1) {1'b0}}, 1'b1};
      end
      axi_out_q      <= axi_out_q + {5'd0, aw_load} - {5'd0, b_hs};
      axi_data_out_q <= axi_data_out_q + {5'd0, data_load} - {5'd0, b_data};
      axi_wcredit_q  <= axi_wcredit_q + {5'd0, aw_load} - {5'd0, w_burst_end};
    end
  end

  always @(posedge clk) begin
    if (data_load) begin
      axi_aw_addr_q <= {axi_aq_addr_i, 7'd0};
      axi_aw_len_q  <= axi_aq_len_i;
      axi_aw_id_q   <= {1'b0, axi_seq_q};
    end else if (rec_load) begin
      axi_aw_addr_q <= {cmd_cmpl_addr_i[OMQ_ADDR_W-1:5], 5'd0};
      axi_aw_len_q  <= 2'd0;
      axi_aw_id_q   <= REC_ID;
    end
  end

  assign axi_aq_ready_o = data_load || axi_purge_i;

  assign m_axi_awid     = axi_aw_id_q;
  assign m_axi_awaddr   = axi_aw_addr_q;
  assign m_axi_awlen    = {6'd0, axi_aw_len_q};
  assign m_axi_awsize   = OMQ_SIZE_32B;
  assign m_axi_awburst  = OMQ_BURST_INCR;
  assign m_axi_awcache  = OMQ_AXCACHE;
  assign m_axi_awprot   = OMQ_AXPROT;
  assign m_axi_awvalid  = axi_aw_valid_q;

  // ==========================================================================
  // W
  // ==========================================================================

  // A beat goes out once the AW of its burst is in the AW register or sent.
  // Beats queued behind a held AW are dropped during a purge.
  assign m_axi_wvalid   = axi_w_valid_i && (axi_wcredit_q != {CREDIT_W{1'b0}});
  assign m_axi_wdata    = axi_w_data_i;
  assign m_axi_wstrb    = axi_w_strb_i;
  assign m_axi_wlast    = axi_w_last_i;
  assign axi_w_ready_o  = w_hs || (w_purge && axi_w_valid_i);

  assign axi_rec_push_o = rec_load;
  assign axi_rec_data_o = cmd_cmpl_data_i;

  // ==========================================================================
  // B
  // ==========================================================================

  reg       axi_cmpl_done_q;
  reg [1:0] axi_cmpl_resp_q;
  reg       axi_berr_q;
  reg [7:0] axi_berr_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_cmpl_done_q <= 1'b0;
      axi_cmpl_resp_q <= OMQ_RESP_OKAY;
      axi_berr_q      <= 1'b0;
      axi_berr_code_q <= OMQ_ST_OK;
    end else begin
      axi_cmpl_done_q <= b_hs && m_axi_bid[REC_ID_BIT];
      if (b_hs && m_axi_bid[REC_ID_BIT]) begin
        axi_cmpl_resp_q <= m_axi_bresp;
      end
      axi_berr_q <= b_data && (m_axi_bresp != OMQ_RESP_OKAY);
      if (b_data && (m_axi_bresp != OMQ_RESP_OKAY)) begin
        axi_berr_code_q <= (m_axi_bresp == OMQ_RESP_DECERR) ? OMQ_ST_WRITE_DECERR : OMQ_ST_WRITE_SLVERR;
      end
    end
  end

  assign cmd_cmpl_ready_o = rec_load;
  assign wr_cmpl_done_o = axi_cmpl_done_q;
  assign wr_cmpl_resp_o = axi_cmpl_resp_q;
  assign axi_berr_o = axi_berr_q;
  assign axi_berr_code_o = axi_berr_code_q;
  assign axi_quiet_o      = !axi_aw_valid_q && (axi_wcredit_q == {CREDIT_W{1'b0}}) &&
                            (axi_out_q == {OUT_W{1'b0}});
  // Records are 32-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_addr;
  assign unused_addr = ^cmd_cmpl_addr_i[4:0];
  /* verilator lint_on UNUSEDSIGNAL */

  assign axi_data_idle_o  = !axi_aw_valid_q && (axi_wcredit_q == {CREDIT_W{1'b0}}) &&
                            (axi_data_out_q == {OUT_W{1'b0}});

endmodule
