// ============================================================================
// omq_cmd_regs.v : AXI4-Lite register slave and ring registers
// ============================================================================

module omq_cmd_regs (
  clk,
  rst_n,
  s_axil_awaddr,
  s_axil_awprot,
  s_axil_awvalid,
  s_axil_awready,
  s_axil_wdata,
  s_axil_wstrb,
  s_axil_wvalid,
  s_axil_wready,
  s_axil_bresp,
  s_axil_bvalid,
  s_axil_bready,
  s_axil_araddr,
  s_axil_arprot,
  s_axil_arvalid,
  s_axil_arready,
  s_axil_rdata,
  s_axil_rresp,
  s_axil_rvalid,
  s_axil_rready,
  qch_run_i,
  pwr_lite_open_i,
  regs_irq_o,
  regs_lite_busy_o,
  regs_run_o,
  regs_enable_o,
  regs_prio_o,
  regs_log2_o,
  regs_head_o,
  regs_tail_o,
  regs_base_o,
  regs_cmpl_o,
  regs_abort_o,
  seq_active_i,
  seq_ring_i,
  seq_opcode_i,
  arb_pending_i,
  seq_end_i,
  seq_end_ok_i,
  seq_end_ring_i,
  seq_end_index_i,
  seq_end_code_i
);

  `include "omq_cfg.vh"
  `include "omq_regs.vh"
  `include "omq_job.vh"

  input wire clk;
  input wire rst_n;
  input wire [OMQ_LITE_ADDR_W-1:0] s_axil_awaddr;
  input wire [OMQ_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [OMQ_LITE_DATA_W-1:0] s_axil_wdata;
  input wire [OMQ_LITE_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [OMQ_RESP_W-1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [OMQ_LITE_ADDR_W-1:0] s_axil_araddr;
  input wire [OMQ_PROT_W-1:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [OMQ_LITE_DATA_W-1:0] s_axil_rdata;
  output wire [OMQ_RESP_W-1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  input wire qch_run_i;
  input wire pwr_lite_open_i;
  output wire regs_irq_o;
  output wire regs_lite_busy_o;
  output wire regs_run_o;
  output wire [OMQ_RINGS-1:0] regs_enable_o;
  output wire [OMQ_RINGS*OMQ_PRIO_W-1:0] regs_prio_o;
  output wire [OMQ_RINGS*OMQ_SIZE_LOG2_W-1:0] regs_log2_o;
  output wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] regs_head_o;
  output wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] regs_tail_o;
  output wire [OMQ_RINGS*OMQ_RING_BASE_W-1:0] regs_base_o;
  output wire [OMQ_RINGS*OMQ_RING_CMPL_W-1:0] regs_cmpl_o;
  output wire [OMQ_RINGS-1:0] regs_abort_o;
  input wire seq_active_i;
  input wire [OMQ_RING_W-1:0] seq_ring_i;
  input wire [OMQ_OP_W-1:0] seq_opcode_i;
  input wire arb_pending_i;
  input wire seq_end_i;
  input wire seq_end_ok_i;
  input wire [OMQ_RING_W-1:0] seq_end_ring_i;
  input wire [OMQ_RING_IDX_W-1:0] seq_end_index_i;
  input wire [OMQ_CODE_W-1:0] seq_end_code_i;

  // Stored field widths
  localparam integer BASE_W = OMQ_RING_BASE_W;
  localparam integer CMPL_W = OMQ_RING_CMPL_W;
  localparam integer HI_W = OMQ_ADDR_W - 32;
  localparam integer LOG2_W = OMQ_SIZE_LOG2_W;
  localparam integer PRIO_W = OMQ_PRIO_W;
  localparam integer INT_W = OMQ_INT_ERR_HI - OMQ_INT_DONE_LO + 1;
  localparam integer CODE_W = OMQ_CODE_W;
  localparam integer REG_SEL_W = 4;

  // Ring register numbers, offset / 4
  localparam [REG_SEL_W-1:0] SEL_BASE_LO = OMQ_RING_BASE_LO[5:2];
  localparam [REG_SEL_W-1:0] SEL_BASE_HI = OMQ_RING_BASE_HI[5:2];
  localparam [REG_SEL_W-1:0] SEL_SIZE = OMQ_RING_SIZE[5:2];
  localparam [REG_SEL_W-1:0] SEL_HEAD = OMQ_RING_HEAD[5:2];
  localparam [REG_SEL_W-1:0] SEL_TAIL = OMQ_RING_TAIL[5:2];
  localparam [REG_SEL_W-1:0] SEL_CTRL = OMQ_RING_CTRL[5:2];
  localparam [REG_SEL_W-1:0] SEL_CMPL_LO = OMQ_RING_CMPL_LO[5:2];
  localparam [REG_SEL_W-1:0] SEL_CMPL_HI = OMQ_RING_CMPL_HI[5:2];
  localparam [REG_SEL_W-1:0] SEL_ERR = OMQ_RING_ERR[5:2];

  // ==========================================================================
  // AXI4-Lite channels
  // ==========================================================================

  reg                        lite_live_q;
  reg                        lite_aw_held_q;
  reg  [OMQ_LITE_ADDR_W-1:0] lite_aw_addr_q;
  reg                        lite_w_held_q;
  reg  [OMQ_LITE_DATA_W-1:0] lite_w_data_q;
  reg  [OMQ_LITE_STRB_W-1:0] lite_w_strb_q;
  reg                        lite_bvalid_q;
  reg                        lite_ar_held_q;
  reg  [OMQ_LITE_ADDR_W-1:0] lite_ar_addr_q;
  reg                        lite_rvalid_q;
  reg  [OMQ_LITE_DATA_W-1:0] lite_rdata_q;
  wire                       lite_aw_take;
  wire                       lite_w_take;
  wire                       lite_ar_take;
  wire                       lite_wr_fire;
  wire                       lite_rd_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_live_q <= 1'b0;
    end else begin
      lite_live_q <= 1'b1;
    end
  end

  // The second half of a write already started is taken even while the
  // Q-channel is out of its run state, so a fenced slave can still finish
  // the transfer in progress and return its response. No ready is raised
  // while the gate of this unit is closed.
  assign s_axil_awready = lite_live_q && pwr_lite_open_i && !lite_aw_held_q && !lite_bvalid_q &&
                          (qch_run_i || lite_w_held_q);
  assign s_axil_wready  = lite_live_q && pwr_lite_open_i && !lite_w_held_q && !lite_bvalid_q &&
                          (qch_run_i || lite_aw_held_q);
  assign s_axil_arready = lite_live_q && pwr_lite_open_i && !lite_ar_held_q && !lite_rvalid_q &&
                          qch_run_i;

  assign lite_aw_take = s_axil_awvalid && s_axil_awready;
  assign lite_w_take = s_axil_wvalid && s_axil_wready;
  assign lite_ar_take = s_axil_arvalid && s_axil_arready;
  assign lite_wr_fire = lite_aw_held_q && lite_w_held_q && !lite_bvalid_q;
  assign lite_rd_fire = lite_ar_held_q && !lite_rvalid_q;

  // Write address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_aw_held_q <= 1'b0;
      lite_w_held_q  <= 1'b0;
      lite_bvalid_q  <= 1'b0;
    end else begin
      if (lite_aw_take) begin
        lite_aw_held_q <= 1'b1;
      end else if (lite_wr_fire) begin
        lite_aw_held_q <= 1'b0;
      end

      if (lite_w_take) begin
        lite_w_held_q <= 1'b1;
      end else if (lite_wr_fire) begin
        lite_w_held_q <= 1'b0;
      end

      if (lite_wr_fire) begin
        lite_bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        lite_bvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lite_aw_take) begin
      lite_aw_addr_q <= s_axil_awaddr;
    end
    if (lite_w_take) begin
      lite_w_data_q <= s_axil_wdata;
      lite_w_strb_q <= s_axil_wstrb;
    end
  end

  // Read address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_ar_held_q <= 1'b0;
      lite_rvalid_q  <= 1'b0;
    end else begin
      if (lite_ar_take) begin
        lite_ar_held_q <= 1'b1;
      end else if (lite_rd_fire) begin
        lite_ar_held_q <= 1'b0;
      end

      if (lite_rd_fire) begin
        lite_rvalid_q <= 1'b1;
      end else if (s_axil_rready) begin
        lite_rvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lite_ar_take) begin
      lite_ar_addr_q <= s_axil_araddr;
    end
  end

  assign s_axil_bresp = OMQ_RESP_OKAY;
  assign s_axil_bvalid = lite_bvalid_q;
  assign s_axil_rresp = OMQ_RESP_OKAY;
  assign s_axil_rvalid = lite_rvalid_q;
  assign s_axil_rdata = lite_rdata_q;
  assign regs_lite_busy_o = lite_aw_held_q || lite_w_held_q || lite_bvalid_q ||
                            lite_ar_held_q || lite_rvalid_q;

  // ==========================================================================
  // Write decode
  // ==========================================================================

  wire [OMQ_LITE_DATA_W-1:0] wr_mask;
  wire                       wr_global;
  wire                       wr_ring_area;
  wire [      REG_SEL_W-1:0] wr_sel;
  wire [     OMQ_RING_W-1:0] wr_ring;
  wire                       wr_ctrl;
  wire                       wr_int_status;
  wire                       wr_int_enable;

  assign wr_mask = {
    {8{lite_w_strb_q[3]}}, {8{lite_w_strb_q[2]}}, {8{lite_w_strb_q[1]}}, {8{lite_w_strb_q[0]}}
  };

  assign wr_global = lite_wr_fire && (lite_aw_addr_q[11:8] == 4'h0);
  assign wr_ring_area = lite_wr_fire && (lite_aw_addr_q[11:8] == OMQ_REG_RING_BASE[11:8]);
  assign wr_sel = lite_aw_addr_q[5:2];
  assign wr_ring = lite_aw_addr_q[7:6];
  assign wr_ctrl = wr_global && (lite_aw_addr_q[7:2] == OMQ_REG_CTRL[7:2]);
  assign wr_int_status = wr_global && (lite_aw_addr_q[7:2] == OMQ_REG_INT_STATUS[7:2]);
  assign wr_int_enable = wr_global && (lite_aw_addr_q[7:2] == OMQ_REG_INT_ENABLE[7:2]);

  // ==========================================================================
  // Global registers
  // ==========================================================================

  reg             run_q;
  reg [INT_W-1:0] int_status_q;
  reg [INT_W-1:0] int_enable_q;
  reg             irq_q;
  reg [INT_W-1:0] int_set;

  always @(*) begin
    int_set = {INT_W{1'b0}};
    if (seq_end_i) begin
      int_set[{!seq_end_ok_i, seq_end_ring_i}] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      int_status_q <= {INT_W{1'b0}};
      int_enable_q <= {INT_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      if (wr_ctrl && lite_w_strb_q[0]) begin
        run_q <= lite_w_data_q[OMQ_CTRL_RUN];
      end

      // A bit set by the engine in the cycle it is cleared stays set
      if (wr_int_status && lite_w_strb_q[0]) begin
        int_status_q <= (int_status_q & ~lite_w_data_q[INT_W-1:0]) | int_set;
      end else begin
        int_status_q <= int_status_q | int_set;
      end

      if (wr_int_enable && lite_w_strb_q[0]) begin
        int_enable_q <= lite_w_data_q[INT_W-1:0];
      end

      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign regs_irq_o = irq_q;
  assign regs_run_o = run_q;

  // ==========================================================================
  // Ring size of the running job
  // ==========================================================================

  // LOG2 is captured in the cycle the job goes active, the cycle in which
  // omq_cmd_fetch takes its BASE, CMPL and index, because SIZE can be
  // written once ENABLE is cleared while the job runs
  reg                       job_live_q;
  reg  [        LOG2_W-1:0] job_log2_q;
  wire [OMQ_RING_IDX_W-1:0] job_size_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live_q <= 1'b0;
      job_log2_q <= {LOG2_W{1'b0}};
    end else begin
      job_live_q <= seq_active_i;
      if (seq_active_i && !job_live_q) begin
        job_log2_q <= regs_log2_o[seq_ring_i*LOG2_W+:LOG2_W];
      end
    end
  end

  assign job_size_mask = ~({OMQ_RING_IDX_W{1'b1}} << job_log2_q);

  // ==========================================================================
  // Ring registers
  // ==========================================================================

  wire [               OMQ_RINGS-1:0] ring_err_v;
  wire [        OMQ_RINGS*CODE_W-1:0] ring_err_code;
  wire [OMQ_RINGS*OMQ_RING_IDX_W-1:0] ring_err_index;

  genvar ring;
  generate
    for (ring = 0; ring < OMQ_RINGS; ring = ring + 1) begin : g_ring
      reg  [        BASE_W-1:0] ring_base_q;
      reg  [        CMPL_W-1:0] ring_cmpl_q;
      reg  [        LOG2_W-1:0] ring_log2_q;
      reg  [OMQ_RING_IDX_W-1:0] ring_head_q;
      reg  [OMQ_RING_IDX_W-1:0] ring_tail_q;
      reg                       ring_enable_q;
      reg  [        PRIO_W-1:0] ring_prio_q;
      reg                       ring_abort_q;
      reg                       ring_err_v_q;
      reg  [        CODE_W-1:0] ring_err_code_q;
      reg  [OMQ_RING_IDX_W-1:0] ring_err_index_q;
      wire                      ring_wr;
      wire                      ring_locked;
      wire                      ring_end;
      wire [              25:0] ring_base_lo;
      wire [          HI_W-1:0] ring_base_hi;
      wire [              26:0] ring_cmpl_lo;
      wire [          HI_W-1:0] ring_cmpl_hi;
      wire [OMQ_RING_IDX_W-1:0] ring_head_word;
      wire [OMQ_RING_IDX_W-1:0] ring_tail_word;
      wire [        LOG2_W-1:0] ring_size_word;

      assign ring_wr = wr_ring_area && (wr_ring == ring);
      assign ring_locked = ring_enable_q;
      assign ring_end = seq_end_i && (seq_end_ring_i == ring);

      // Current contents merged with the write under its strobes
      assign ring_base_lo   = (ring_base_q[25:0] & ~wr_mask[31:6]) |
                              (lite_w_data_q[31:6] & wr_mask[31:6]);
      assign ring_base_hi   = (ring_base_q[BASE_W-1:26] & ~wr_mask[HI_W-1:0]) |
                              (lite_w_data_q[HI_W-1:0] & wr_mask[HI_W-1:0]);
      assign ring_cmpl_lo   = (ring_cmpl_q[26:0] & ~wr_mask[31:5]) |
                              (lite_w_data_q[31:5] & wr_mask[31:5]);
      assign ring_cmpl_hi   = (ring_cmpl_q[CMPL_W-1:27] & ~wr_mask[HI_W-1:0]) |
                              (lite_w_data_q[HI_W-1:0] & wr_mask[HI_W-1:0]);
      assign ring_head_word = (ring_head_q & ~wr_mask[OMQ_RING_IDX_W-1:0]) |
                              (lite_w_data_q[OMQ_RING_IDX_W-1:0] & wr_mask[OMQ_RING_IDX_W-1:0]);
      assign ring_tail_word = (ring_tail_q & ~wr_mask[OMQ_RING_IDX_W-1:0]) |
                              (lite_w_data_q[OMQ_RING_IDX_W-1:0] & wr_mask[OMQ_RING_IDX_W-1:0]);
      assign ring_size_word = (ring_log2_q & ~wr_mask[LOG2_W-1:0]) |
                              (lite_w_data_q[LOG2_W-1:0] & wr_mask[LOG2_W-1:0]);

      // Configuration, writable only while the ring is disabled
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_base_q <= {BASE_W{1'b0}};
          ring_cmpl_q <= {CMPL_W{1'b0}};
          ring_log2_q <= {LOG2_W{1'b0}};
        end else if (ring_wr && !ring_locked) begin
          case (wr_sel)
            SEL_BASE_LO: ring_base_q[25:0] <= ring_base_lo;
            SEL_BASE_HI: ring_base_q[BASE_W-1:26] <= ring_base_hi;
            SEL_SIZE:    ring_log2_q <= ring_size_word;
            SEL_CMPL_LO: ring_cmpl_q[26:0] <= ring_cmpl_lo;
            SEL_CMPL_HI: ring_cmpl_q[CMPL_W-1:27] <= ring_cmpl_hi;
            default: begin
            end
          endcase
        end
      end

      // Head and tail
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_head_q <= {OMQ_RING_IDX_W{1'b0}};
          ring_tail_q <= {OMQ_RING_IDX_W{1'b0}};
        end else begin
          if (ring_end && seq_end_ok_i) begin
            ring_head_q <= (seq_end_index_i + 16'd1) & job_size_mask;
          end else if (ring_wr && !ring_locked && (wr_sel == SEL_HEAD)) begin
            ring_head_q <= ring_head_word;
          end

          if (ring_wr && (wr_sel == SEL_TAIL)) begin
            ring_tail_q <= ring_tail_word;
          end
        end
      end

      // Control and abort
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_enable_q <= 1'b0;
          ring_prio_q   <= {PRIO_W{1'b0}};
          ring_abort_q  <= 1'b0;
        end else begin
          ring_abort_q <= 1'b0;
          if (ring_wr && (wr_sel == SEL_CTRL) && lite_w_strb_q[0]) begin
            ring_enable_q <= lite_w_data_q[OMQ_RCTRL_ENABLE] && !lite_w_data_q[OMQ_RCTRL_ABORT];
            ring_prio_q   <= lite_w_data_q[OMQ_RCTRL_PRIO_HI:OMQ_RCTRL_PRIO_LO];
            ring_abort_q  <= lite_w_data_q[OMQ_RCTRL_ABORT];
          end
          if (ring_end && !seq_end_ok_i) begin
            ring_enable_q <= 1'b0;
          end
        end
      end

      // Completion write error, cleared by writing 1 to VALID
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_err_v_q     <= 1'b0;
          ring_err_code_q  <= {CODE_W{1'b0}};
          ring_err_index_q <= {OMQ_RING_IDX_W{1'b0}};
        end else if (ring_end && !seq_end_ok_i) begin
          ring_err_v_q     <= 1'b1;
          ring_err_code_q  <= seq_end_code_i;
          ring_err_index_q <= seq_end_index_i;
        end else if (ring_wr && (wr_sel == SEL_ERR) && lite_w_strb_q[3] &&
                     lite_w_data_q[OMQ_RERR_VALID]) begin
          ring_err_v_q     <= 1'b0;
          ring_err_code_q  <= {CODE_W{1'b0}};
          ring_err_index_q <= {OMQ_RING_IDX_W{1'b0}};
        end
      end

      // Flattened views
      assign regs_enable_o[ring]                                 = ring_enable_q;
      assign regs_prio_o[ring*PRIO_W+:PRIO_W]                    = ring_prio_q;
      assign regs_log2_o[ring*LOG2_W+:LOG2_W]                    = ring_log2_q;
      assign regs_head_o[ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W]    = ring_head_q;
      assign regs_tail_o[ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W]    = ring_tail_q;
      assign regs_base_o[ring*BASE_W+:BASE_W]                    = ring_base_q;
      assign regs_cmpl_o[ring*CMPL_W+:CMPL_W]                    = ring_cmpl_q;
      assign regs_abort_o[ring]                                  = ring_abort_q;
      assign ring_err_v[ring]                                    = ring_err_v_q;
      assign ring_err_code[ring*CODE_W+:CODE_W]                  = ring_err_code_q;
      assign ring_err_index[ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W] = ring_err_index_q;
    end
  endgenerate

  // ==========================================================================
  // Read data
  // ==========================================================================

  reg  [OMQ_LITE_DATA_W-1:0] rd_word;
  wire [      REG_SEL_W-1:0] rd_sel;
  wire [     OMQ_RING_W-1:0] rd_ring;
  wire                       rd_ring_active;

  assign rd_sel         = lite_ar_addr_q[5:2];
  assign rd_ring        = lite_ar_addr_q[7:6];
  assign rd_ring_active = seq_active_i && (seq_ring_i == rd_ring);

  always @(*) begin
    rd_word = {OMQ_LITE_DATA_W{1'b0}};
    if (lite_ar_addr_q[11:8] == 4'h0) begin
      case (lite_ar_addr_q[7:2])
        OMQ_REG_ID[7:2]:         rd_word = OMQ_ID_VALUE;
        OMQ_REG_VERSION[7:2]:    rd_word = OMQ_VERSION_VALUE;
        OMQ_REG_CTRL[7:2]:       rd_word[OMQ_CTRL_RUN] = run_q;
        OMQ_REG_STATUS[7:2]: begin
          rd_word[OMQ_STATUS_BUSY]                       = seq_active_i;
          rd_word[OMQ_STATUS_RING_HI:OMQ_STATUS_RING_LO] = seq_ring_i;
          rd_word[OMQ_STATUS_PEND]                       = arb_pending_i;
          rd_word[OMQ_STATUS_OP_HI:OMQ_STATUS_OP_LO]     = seq_opcode_i;
        end
        OMQ_REG_INT_STATUS[7:2]: rd_word[INT_W-1:0] = int_status_q;
        OMQ_REG_INT_ENABLE[7:2]: rd_word[INT_W-1:0] = int_enable_q;
        OMQ_REG_CAPS[7:2]:       rd_word = OMQ_CAPS_VALUE;
        default: begin
        end
      endcase
    end else if (lite_ar_addr_q[11:8] == OMQ_REG_RING_BASE[11:8]) begin
      case (rd_sel)
        SEL_BASE_LO: rd_word = {regs_base_o[rd_ring*BASE_W+:26], 6'd0};
        SEL_BASE_HI: rd_word[HI_W-1:0] = regs_base_o[rd_ring*BASE_W+26+:HI_W];
        SEL_SIZE: rd_word[LOG2_W-1:0] = regs_log2_o[rd_ring*LOG2_W+:LOG2_W];
        SEL_HEAD: rd_word[OMQ_RING_IDX_W-1:0] = regs_head_o[rd_ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W];
        SEL_TAIL: rd_word[OMQ_RING_IDX_W-1:0] = regs_tail_o[rd_ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W];
        SEL_CTRL: begin
          rd_word[OMQ_RCTRL_ENABLE]                    = regs_enable_o[rd_ring];
          rd_word[OMQ_RCTRL_PRIO_HI:OMQ_RCTRL_PRIO_LO] = regs_prio_o[rd_ring*PRIO_W+:PRIO_W];
          rd_word[OMQ_RCTRL_ACTIVE]                    = rd_ring_active;
        end
        SEL_CMPL_LO: rd_word = {regs_cmpl_o[rd_ring*CMPL_W+:27], 5'd0};
        SEL_CMPL_HI: rd_word[HI_W-1:0] = regs_cmpl_o[rd_ring*CMPL_W+27+:HI_W];
        SEL_ERR: begin
          rd_word[OMQ_RERR_VALID] = ring_err_v[rd_ring];
          rd_word[OMQ_RERR_CODE_HI:OMQ_RERR_CODE_LO] = ring_err_code[rd_ring*CODE_W+:CODE_W];
          rd_word[OMQ_RERR_INDEX_HI:OMQ_RERR_INDEX_LO] = ring_err_index[rd_ring*OMQ_RING_IDX_W+:OMQ_RING_IDX_W];
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lite_rdata_q <= {OMQ_LITE_DATA_W{1'b0}};
    end else if (lite_rd_fire) begin
      lite_rdata_q <= rd_word;
    end
  end

  // Protection bits carry no meaning here
  /* verilator lint_off UNUSEDSIGNAL */
  wire lite_prot_unused;
  assign lite_prot_unused = ^{s_axil_awprot, s_axil_arprot, lite_aw_addr_q[1:0],
                              lite_ar_addr_q[1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
