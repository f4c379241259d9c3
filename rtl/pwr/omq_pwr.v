// ============================================================================
// omq_pwr.v : clock enables, done substitution and Q-channel
// ============================================================================

module omq_pwr (
  clk,
  rst_n,
  qreqn,
  qacceptn,
  qdeny,
  qactive,
  s_axil_awvalid,
  s_axil_wvalid,
  s_axil_arvalid,
  m_axi_arvalid,
  m_axi_arready,
  m_axi_rvalid,
  m_axi_rready,
  m_axi_rlast,
  m_axi_awvalid,
  m_axi_awready,
  m_axi_wvalid,
  m_axi_bvalid,
  m_axi_bready,
  cmd_job_i,
  cmd_work_i,
  cmd_run_i,
  cmd_lite_busy_i,
  cmd_fetch_i,
  cmd_cfg_open_i,
  cmd_job_units_i,
  cmd_phase_i,
  cmd_phase_mode_i,
  cmd_phase_spill_i,
  cmd_record_i,
  cmd_phase_start_i,
  cmd_phase_drain_i,
  cmd_phase_flush_i,
  cmd_wr_flush_i,
  unit_busy_i,
  unit_done_i,
  unit_ack_i,
  unit_err_i,
  pwr_done_o,
  pwr_ack_o,
  pwr_err_o,
  pwr_en_o,
  pwr_qch_run_o,
  pwr_lite_open_o
);

  `include "omq_cfg.vh"
  `include "omq_regs.vh"
  `include "omq_stream.vh"

  localparam integer GATES = OMQ_UNITS + 2;
  localparam integer BUSY_W = OMQ_UNITS + 1;
  localparam integer GATE_TBL = OMQ_UNITS;
  localparam integer GATE_CMD = OMQ_UNITS + 1;
  localparam integer RD_OUT_W = OMQ_RD_TAG_W + 1;
  localparam integer WR_OUT_W = $clog2(OMQ_WR_BURSTS + 1);
  localparam POWER = OMQ_CAPS_VALUE[OMQ_CAPS_QCHANNEL];

  // Units taking part in each mode, first pass and second pass
  localparam [BUSY_W-1:0] U_RD = 10'd1 << OMQ_UNIT_RD;
  localparam [BUSY_W-1:0] U_FLT = 10'd1 << OMQ_UNIT_FLT;
  localparam [BUSY_W-1:0] U_WR = 10'd1 << OMQ_UNIT_WR;
  localparam [BUSY_W-1:0] U_LIKE = 10'd1 << OMQ_UNIT_LIKE;
  localparam [BUSY_W-1:0] U_HSH = 10'd1 << OMQ_UNIT_HSH;
  localparam [BUSY_W-1:0] U_JOIN = 10'd1 << OMQ_UNIT_JOIN;
  localparam [BUSY_W-1:0] U_AGG = 10'd1 << OMQ_UNIT_AGG;
  localparam [BUSY_W-1:0] U_SRT = 10'd1 << OMQ_UNIT_SRT;
  localparam [BUSY_W-1:0] U_PART = 10'd1 << OMQ_UNIT_PART;
  localparam [BUSY_W-1:0] U_TBL = 10'd1 << GATE_TBL;

  input wire clk;
  input wire rst_n;
  input wire qreqn;
  output wire qacceptn;
  output wire qdeny;
  output wire qactive;
  input wire s_axil_awvalid;
  input wire s_axil_wvalid;
  input wire s_axil_arvalid;
  input wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire m_axi_rvalid;
  input wire m_axi_rready;
  input wire m_axi_rlast;
  input wire m_axi_awvalid;
  input wire m_axi_awready;
  input wire m_axi_wvalid;
  input wire m_axi_bvalid;
  input wire m_axi_bready;
  input wire cmd_job_i;
  input wire cmd_work_i;
  input wire cmd_run_i;
  input wire cmd_lite_busy_i;
  input wire cmd_fetch_i;
  input wire cmd_cfg_open_i;
  input wire [OMQ_UNITS-1:0] cmd_job_units_i;
  input wire cmd_phase_i;
  input wire [OMQ_MODE_W-1:0] cmd_phase_mode_i;
  input wire cmd_phase_spill_i;
  input wire cmd_record_i;
  input wire cmd_phase_start_i;
  input wire cmd_phase_drain_i;
  input wire cmd_phase_flush_i;
  input wire cmd_wr_flush_i;
  input wire [BUSY_W-1:0] unit_busy_i;
  input wire [OMQ_UNITS-1:0] unit_done_i;
  input wire [OMQ_UNITS-1:0] unit_ack_i;
  input wire [OMQ_UNITS-1:0] unit_err_i;
  output wire [OMQ_UNITS-1:0] pwr_done_o;
  output wire [OMQ_UNITS-1:0] pwr_ack_o;
  output wire [OMQ_UNITS-1:0] pwr_err_o;
  output wire [GATES-1:0] pwr_en_o;
  output wire pwr_qch_run_o;
  output wire pwr_lite_open_o;

  // ==========================================================================
  // Phase participation
  // ==========================================================================

  reg  [BUSY_W-1:0] pwr_part_live;
  wire [BUSY_W-1:0] pwr_job_units;
  wire [BUSY_W-1:0] pwr_take_live;

  always @(*) begin
    case (cmd_phase_mode_i)
      OMQ_MODE_SCAN: pwr_part_live = U_RD | U_FLT | U_WR | U_LIKE;
      OMQ_MODE_BUILD_A:
      pwr_part_live = cmd_phase_spill_i ? (U_RD | U_HSH | U_JOIN | U_PART | U_TBL) :
                                          (U_RD | U_FLT | U_HSH | U_JOIN | U_TBL);
      OMQ_MODE_BUILD_B: pwr_part_live = U_JOIN | U_TBL;
      OMQ_MODE_PROBE:
      pwr_part_live = cmd_phase_spill_i ? (U_RD | U_WR | U_HSH | U_JOIN | U_PART | U_TBL) :
                                          (U_RD | U_FLT | U_WR | U_HSH | U_JOIN | U_TBL);
      OMQ_MODE_AGGREGATE:
      pwr_part_live = cmd_phase_spill_i ? (U_RD | U_HSH | U_AGG | U_PART | U_TBL) :
                                          (U_RD | U_FLT | U_LIKE | U_HSH | U_AGG | U_TBL);
      OMQ_MODE_GROUP_OUT: pwr_part_live = U_WR | U_AGG | U_TBL;
      OMQ_MODE_RUN_GEN: pwr_part_live = U_RD | U_FLT | U_WR | U_LIKE | U_SRT;
      OMQ_MODE_MERGE: pwr_part_live = U_RD | U_WR | U_SRT;
      OMQ_MODE_HISTOGRAM: pwr_part_live = U_RD | U_FLT | U_LIKE | U_HSH | U_PART;
      OMQ_MODE_SCATTER: pwr_part_live = U_RD | U_FLT | U_WR | U_LIKE | U_HSH | U_PART;
      default: pwr_part_live = {BUSY_W{1'b0}};
    endcase
  end

  // omq_tbl serves the job's join or group-by
  assign pwr_job_units = {
    cmd_job_units_i[OMQ_UNIT_JOIN] || cmd_job_units_i[OMQ_UNIT_AGG], cmd_job_units_i
  };
  assign pwr_take_live = pwr_part_live & pwr_job_units & {BUSY_W{cmd_phase_i}};

  // ==========================================================================
  // Done and ack of units outside the phase
  // ==========================================================================

  reg [OMQ_UNITS-1:0] pwr_take_q;
  reg                 pwr_start_q;
  reg                 pwr_drain_q;
  reg                 pwr_flush_q;
  reg                 pwr_wr_flush_q;
  reg [OMQ_UNITS-1:0] pwr_sub_done;
  reg [OMQ_UNITS-1:0] pwr_sub_ack;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_take_q     <= {OMQ_UNITS{1'b0}};
      pwr_start_q    <= 1'b0;
      pwr_drain_q    <= 1'b0;
      pwr_flush_q    <= 1'b0;
      pwr_wr_flush_q <= 1'b0;
    end else begin
      if (cmd_phase_i) begin
        pwr_take_q <= pwr_take_live[OMQ_UNITS-1:0];
      end
      pwr_start_q    <= cmd_phase_start_i;
      pwr_drain_q    <= cmd_phase_drain_i;
      pwr_flush_q    <= cmd_phase_flush_i;
      pwr_wr_flush_q <= cmd_wr_flush_i;
    end
  end

  always @(*) begin
    pwr_sub_done              = {OMQ_UNITS{pwr_start_q}};
    pwr_sub_ack               = {OMQ_UNITS{pwr_flush_q}};
    pwr_sub_done[OMQ_UNIT_WR] = pwr_drain_q;
    pwr_sub_ack[OMQ_UNIT_WR]  = pwr_wr_flush_q;
  end

  assign pwr_done_o = (pwr_take_q & unit_done_i) | (~pwr_take_q & pwr_sub_done);
  assign pwr_ack_o  = (pwr_take_q & unit_ack_i) | (~pwr_take_q & pwr_sub_ack);
  assign pwr_err_o  = pwr_take_q & unit_err_i;

  // ==========================================================================
  // Bursts outstanding on the AXI4 master
  // ==========================================================================

  reg  [RD_OUT_W-1:0] pwr_rd_out_q;
  reg  [WR_OUT_W-1:0] pwr_wr_out_q;
  wire                pwr_ar_take;
  wire                pwr_r_end;
  wire                pwr_aw_take;
  wire                pwr_b_take;
  wire                pwr_burst;

  assign pwr_ar_take = m_axi_arvalid && m_axi_arready;
  assign pwr_r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign pwr_aw_take = m_axi_awvalid && m_axi_awready;
  assign pwr_b_take  = m_axi_bvalid && m_axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_rd_out_q <= {RD_OUT_W{1'b0}};
      pwr_wr_out_q <= {WR_OUT_W{1'b0}};
    end else begin
      if (pwr_ar_take != pwr_r_end) begin
        pwr_rd_out_q <= pwr_ar_take ? pwr_rd_out_q + 1'b1 : pwr_rd_out_q - 1'b1;
      end
      if (pwr_aw_take != pwr_b_take) begin
        pwr_wr_out_q <= pwr_aw_take ? pwr_wr_out_q + 1'b1 : pwr_wr_out_q - 1'b1;
      end
    end
  end

  assign pwr_burst = (|pwr_rd_out_q) || (|pwr_wr_out_q) || m_axi_arvalid || m_axi_awvalid ||
                     m_axi_wvalid;

  // ==========================================================================
  // Q-channel
  // ==========================================================================

  wire pwr_lite_valid;
  wire pwr_stop_next;
  reg  pwr_qactive_q;

  assign pwr_lite_valid = s_axil_awvalid || s_axil_wvalid || s_axil_arvalid;

  omq_qch #(
    .ACCEPT(POWER)
  ) u_qch (
    .clk            (clk),
    .rst_n          (rst_n),
    .qreqn_i        (qreqn),
    .qch_deny_i     (cmd_job_i || cmd_work_i),
    .qch_lite_busy_i(cmd_lite_busy_i),
    .qch_burst_i    (pwr_burst),
    .qacceptn_o     (qacceptn),
    .qdeny_o        (qdeny),
    .qch_run_o      (pwr_qch_run_o),
    .qch_stop_next_o(pwr_stop_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_qactive_q <= 1'b0;
    end else begin
      pwr_qactive_q <= cmd_job_i || cmd_work_i || cmd_lite_busy_i || pwr_lite_valid;
    end
  end

  assign qactive = pwr_qactive_q;

  // ==========================================================================
  // Enables
  // ==========================================================================

  reg  [ GATES-1:0] pwr_reason;
  reg  [ GATES-1:0] pwr_hold_q;
  reg  [ GATES-1:0] pwr_en_q;
  wire [BUSY_W-1:0] pwr_cfg_units;
  reg               pwr_wr_flush_wait_q;

  // omq_wr keeps partial output between the partitions of a spilled job
  // while its gate is closed, so it must see the write flush that ends a
  // failed phase even when it takes no part in that phase. Its gate opens
  // from the phase flush until the write flush has been taken.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_wr_flush_wait_q <= 1'b0;
    end else if (cmd_wr_flush_i || !cmd_phase_i) begin
      pwr_wr_flush_wait_q <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      pwr_wr_flush_wait_q <= 1'b1;
    end
  end

  assign pwr_cfg_units = {1'b0, cmd_job_units_i} & {BUSY_W{cmd_cfg_open_i}};

  always @(*) begin
    pwr_reason[BUSY_W-1:0] = pwr_cfg_units | pwr_take_live | unit_busy_i;
    pwr_reason[OMQ_UNIT_RD] = pwr_reason[OMQ_UNIT_RD] || cmd_fetch_i;
    pwr_reason[OMQ_UNIT_WR] = pwr_reason[OMQ_UNIT_WR] || cmd_record_i;
    pwr_reason[OMQ_UNIT_WR] = pwr_reason[OMQ_UNIT_WR] || pwr_wr_flush_wait_q || cmd_wr_flush_i;
    pwr_reason[GATE_CMD] = pwr_lite_valid || cmd_lite_busy_i || cmd_job_i ||
                           (cmd_work_i && cmd_run_i);
  end

  // Every enable is cleared on the move to STOPPED, so the whole block
  // stops at the edge that ends the decision cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_hold_q <= {GATES{1'b0}};
      pwr_en_q   <= {GATES{1'b0}};
    end else if (POWER == 0) begin
      pwr_hold_q <= {GATES{1'b0}};
      pwr_en_q   <= {GATES{1'b1}};
    end else if (pwr_stop_next) begin
      pwr_hold_q <= {GATES{1'b0}};
      pwr_en_q   <= {GATES{1'b0}};
    end else begin
      pwr_hold_q <= pwr_reason;
      pwr_en_q   <= pwr_reason | pwr_hold_q;
    end
  end

  assign pwr_en_o        = pwr_en_q;
  assign pwr_lite_open_o = pwr_en_q[GATE_CMD];

endmodule
