// ============================================================================
// omq_cmd_seq.v : job sequencer from descriptor fetch to completion
// ============================================================================

module omq_cmd_seq (
  input  wire         clk,
  input  wire         rst_n,
  input  wire         seq_run_i,
  input  wire [  3:0] seq_enable_i,
  input  wire [ 15:0] seq_log2_i,
  input  wire [ 63:0] seq_head_i,
  input  wire [167:0] seq_base_i,
  input  wire [171:0] seq_cmpl_i,
  input  wire [  3:0] seq_abort_i,
  input  wire         arb_grant_valid_i,
  input  wire [  1:0] arb_grant_ring_i,
  output wire         seq_take_o,
  output wire         seq_active_o,
  output wire [  1:0] seq_ring_o,
  output wire [  7:0] seq_opcode_o,
  output wire         seq_end_o,
  output wire         seq_end_ok_o,
  output wire [  1:0] seq_end_ring_o,
  output wire [ 15:0] seq_end_index_o,
  output wire [  7:0] seq_end_code_o,
  output wire         val_clear_o,
  output wire         val_valid_o,
  output wire [  4:0] val_index_o,
  output wire [255:0] val_data_o,
  input  wire         val_done_i,
  input  wire [  7:0] val_status_i,
  output wire         cmd_ctl_req_valid_o,
  input  wire         cmd_ctl_req_ready_i,
  output wire [ 47:0] cmd_ctl_req_addr_o,
  output wire [ 11:0] cmd_ctl_req_bytes_o,
  input  wire         rd_ctl_valid_i,
  output wire         rd_ctl_ready_o,
  input  wire [255:0] rd_ctl_data_i,
  input  wire         rd_ctl_last_i,
  input  wire [  1:0] rd_ctl_resp_i,
  output wire         cmd_cfg_valid_o,
  output wire [  6:0] cmd_cfg_index_o,
  output wire [255:0] cmd_cfg_data_o,
  output wire         cmd_phase_start_o,
  output wire [  3:0] cmd_phase_mode_o,
  output wire         cmd_phase_drain_o,
  output wire         cmd_phase_flush_o,
  output wire         cmd_wr_flush_o,
  input  wire [  8:0] unit_done_i,
  input  wire [  8:0] unit_ack_i,
  input  wire [  8:0] unit_err_i,
  input  wire [ 71:0] unit_err_code_i,
  output wire         cmd_cmpl_valid_o,
  input  wire         cmd_cmpl_ready_i,
  output wire [ 47:0] cmd_cmpl_addr_o,
  output wire [255:0] cmd_cmpl_data_o,
  input  wire         wr_cmpl_done_i,
  input  wire [  1:0] wr_cmpl_resp_i,
  input  wire [ 47:0] wr_rows_out_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_regs.vh"
  `include "omq_stream.vh"

  // Widths
  localparam integer BASE_W = OMQ_ADDR_W - 6;
  localparam integer CMPL_W = OMQ_ADDR_W - 5;
  localparam integer LOG2_W = 4;
  localparam integer IDX_W = OMQ_RING_IDX_W;
  localparam integer LOW_W = IDX_W + 1;
  localparam integer BEAT_W = 7;
  localparam integer SEC_W = 5;
  localparam integer CFG_W = 6;
  localparam integer CODE_W = 8;
  localparam integer STATE_W = 5;
  localparam integer HALF_W = OMQ_DATA_W;
  localparam integer DESC_W = 2 * OMQ_DATA_W;

  // Fixed values
  localparam [OMQ_CTL_BYTES_W-1:0] DESC_BYTES = OMQ_DESC_BYTES[OMQ_CTL_BYTES_W-1:0];
  localparam [31:0] JOB_MAX = OMQ_JOB_MAX_BYTES;
  localparam [CFG_W-1:0] CFG_LAST = 6'd33;
  localparam [SEC_W-1:0] SEC_LAST = 5'd31;
  localparam [OMQ_UNITS-1:0] WR_BIT = 9'd1 << OMQ_UNIT_WR;
  localparam CAPS_FILTER = OMQ_CAPS_VALUE[OMQ_CAPS_FILTER];
  localparam CAPS_JOIN = OMQ_CAPS_VALUE[OMQ_CAPS_JOIN];
  localparam CAPS_GROUPBY = OMQ_CAPS_VALUE[OMQ_CAPS_GROUPBY];
  localparam CAPS_SORT = OMQ_CAPS_VALUE[OMQ_CAPS_SORT];

  // States
  localparam [STATE_W-1:0] S_IDLE = 5'd0;
  localparam [STATE_W-1:0] S_LOAD = 5'd1;
  localparam [STATE_W-1:0] S_ADDR_LO = 5'd2;
  localparam [STATE_W-1:0] S_ADDR_HI = 5'd3;
  localparam [STATE_W-1:0] S_DREQ = 5'd4;
  localparam [STATE_W-1:0] S_DRECV = 5'd5;
  localparam [STATE_W-1:0] S_DCHECK = 5'd6;
  localparam [STATE_W-1:0] S_DSTATUS = 5'd7;
  localparam [STATE_W-1:0] S_JREQ = 5'd8;
  localparam [STATE_W-1:0] S_JRECV = 5'd9;
  localparam [STATE_W-1:0] S_ZFILL = 5'd10;
  localparam [STATE_W-1:0] S_VWAIT = 5'd11;
  localparam [STATE_W-1:0] S_CFG = 5'd12;
  localparam [STATE_W-1:0] S_START = 5'd13;
  localparam [STATE_W-1:0] S_RUN = 5'd14;
  localparam [STATE_W-1:0] S_FLUSH = 5'd15;
  localparam [STATE_W-1:0] S_FACK = 5'd16;
  localparam [STATE_W-1:0] S_WFLUSH = 5'd17;
  localparam [STATE_W-1:0] S_WACK = 5'd18;
  localparam [STATE_W-1:0] S_RECORD = 5'd19;
  localparam [STATE_W-1:0] S_CMPL = 5'd20;
  localparam [STATE_W-1:0] S_CWAIT = 5'd21;
  localparam [STATE_W-1:0] S_END = 5'd22;

  // A grant is used only after five idle cycles, so that the HEAD update of
  // the last job has passed through every arbiter stage.
  localparam [2:0] SETTLE_CYCLES = 3'd5;

  reg  [   STATE_W-1:0] seq_state_q;
  reg  [   STATE_W-1:0] seq_state_next;
  reg  [           2:0] seq_settle_q;
  wire                  seq_start_job;
  wire                  seq_committed;
  wire                  seq_abort_hit;
  wire                  seq_abort_now;
  reg                   seq_abort_q;

  // ==========================================================================
  // Job start and ring snapshot
  // ==========================================================================

  reg  [OMQ_RING_W-1:0] job_ring_q;
  reg  [     IDX_W-1:0] job_index_q;
  reg  [     IDX_W-1:0] job_slot_q;
  reg  [    BASE_W-1:0] job_base_q;
  reg  [    CMPL_W-1:0] job_cmpl_q;
  reg  [     LOW_W-1:0] job_desc_lo_q;
  reg  [     LOW_W-1:0] job_cmpl_lo_q;
  reg  [OMQ_ADDR_W-1:0] job_cmpl_addr_q;
  wire [     IDX_W-1:0] job_head;
  wire [    LOG2_W-1:0] job_log2;
  wire [     IDX_W-1:0] job_mask;

  assign seq_start_job = (seq_state_q == S_IDLE) && (seq_settle_q == SETTLE_CYCLES) &&
                         seq_run_i && arb_grant_valid_i && seq_enable_i[arb_grant_ring_i];
  assign seq_take_o = seq_start_job;

  assign job_head = seq_head_i[job_ring_q*IDX_W+:IDX_W];
  assign job_log2 = seq_log2_i[job_ring_q*LOG2_W+:LOG2_W];
  assign job_mask = ~({IDX_W{1'b1}} << job_log2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_settle_q <= 3'd0;
      job_ring_q   <= {OMQ_RING_W{1'b0}};
      job_index_q  <= {IDX_W{1'b0}};
    end else begin
      if (seq_state_q != S_IDLE) begin
        seq_settle_q <= 3'd0;
      end else if (seq_settle_q != SETTLE_CYCLES) begin
        seq_settle_q <= seq_settle_q + 3'd1;
      end
      if (seq_start_job) begin
        job_ring_q <= arb_grant_ring_i;
      end
      if (seq_state_q == S_LOAD) begin
        job_index_q <= job_head & job_mask;
      end
    end
  end

  // Descriptor and record addresses, low sum then high carry
  always @(posedge clk) begin
    if (seq_state_q == S_LOAD) begin
      job_slot_q <= job_head & job_mask;
      job_base_q <= seq_base_i[job_ring_q*BASE_W+:BASE_W];
      job_cmpl_q <= seq_cmpl_i[job_ring_q*CMPL_W+:CMPL_W];
    end
    if (seq_state_q == S_ADDR_LO) begin
      job_desc_lo_q <= {1'b0, job_base_q[IDX_W-1:0]} + {1'b0, job_slot_q};
      job_cmpl_lo_q <= {1'b0, job_cmpl_q[IDX_W-1:0]} + {1'b0, job_slot_q};
    end
    if (seq_state_q == S_ADDR_HI) begin
      job_cmpl_addr_q <= {
        job_cmpl_q[CMPL_W-1:IDX_W] + {{(CMPL_W - IDX_W - 1) {1'b0}}, job_cmpl_lo_q[IDX_W]},
        job_cmpl_lo_q[IDX_W-1:0],
        5'd0
      };
    end
  end

  // ==========================================================================
  // Control reads
  // ==========================================================================

  reg                        ctl_req_valid_q;
  reg  [     OMQ_ADDR_W-1:0] ctl_req_addr_q;
  reg  [OMQ_CTL_BYTES_W-1:0] ctl_req_bytes_q;
  reg  [         BEAT_W-1:0] ctl_beat_q;
  reg                        ctl_err_q;
  reg  [         CODE_W-1:0] ctl_err_code_q;
  reg  [         DESC_W-1:0] desc_q;
  reg                        desc_read_q;
  wire                       ctl_beat;
  wire                       ctl_beat_err;
  wire                       ctl_recv;

  assign ctl_recv            = (seq_state_q == S_DRECV) || (seq_state_q == S_JRECV);
  assign ctl_beat            = rd_ctl_valid_i && ctl_recv;
  assign ctl_beat_err        = rd_ctl_resp_i != OMQ_RESP_OKAY;

  assign cmd_ctl_req_valid_o = ctl_req_valid_q;
  assign cmd_ctl_req_addr_o  = ctl_req_addr_q;
  assign cmd_ctl_req_bytes_o = ctl_req_bytes_q;
  assign rd_ctl_ready_o      = ctl_recv;

  // Descriptor fields
  wire [ 7:0] desc_opcode;
  wire [31:0] desc_job_len;
  wire [63:0] desc_job_addr;
  wire [15:0] desc_scr_high;
  wire [31:0] desc_rows_a;
  wire [63:0] desc_tag;

  assign desc_opcode   = desc_q[OMQ_DESC_OPCODE*8+:8];
  assign desc_job_len  = desc_q[OMQ_DESC_JOB_LEN*8+:32];
  assign desc_job_addr = desc_q[OMQ_DESC_JOB_ADDR*8+:64];
  assign desc_scr_high = desc_q[OMQ_DESC_SCR_ADDR*8+OMQ_ADDR_W+:16];
  assign desc_rows_a   = desc_q[OMQ_DESC_ROWS_A*8+:32];
  assign desc_tag      = desc_q[OMQ_DESC_TAG*8+:64];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_req_valid_q <= 1'b0;
      ctl_req_addr_q  <= {OMQ_ADDR_W{1'b0}};
      ctl_req_bytes_q <= {OMQ_CTL_BYTES_W{1'b0}};
      ctl_beat_q      <= {BEAT_W{1'b0}};
      ctl_err_q       <= 1'b0;
      ctl_err_code_q  <= OMQ_ST_OK;
    end else begin
      if (seq_state_q == S_ADDR_HI) begin
        ctl_req_valid_q <= 1'b1;
        ctl_req_addr_q <= {
          job_base_q[BASE_W-1:IDX_W] + {{(BASE_W - IDX_W - 1) {1'b0}}, job_desc_lo_q[IDX_W]},
          job_desc_lo_q[IDX_W-1:0],
          6'd0
        };
        ctl_req_bytes_q <= DESC_BYTES;
      end else if ((seq_state_q == S_DSTATUS) && (seq_state_next == S_JREQ)) begin
        ctl_req_valid_q <= 1'b1;
        ctl_req_addr_q  <= desc_job_addr[OMQ_ADDR_W-1:0];
        ctl_req_bytes_q <= desc_job_len[OMQ_CTL_BYTES_W-1:0];
      end else if (cmd_ctl_req_ready_i) begin
        ctl_req_valid_q <= 1'b0;
      end

      if (seq_state_q == S_LOAD) begin
        ctl_err_q      <= 1'b0;
        ctl_err_code_q <= OMQ_ST_OK;
      end else if (ctl_beat && ctl_beat_err && !ctl_err_q) begin
        ctl_err_q <= 1'b1;
        ctl_err_code_q <= (rd_ctl_resp_i == OMQ_RESP_DECERR) ? OMQ_ST_READ_DECERR :
                                                               OMQ_ST_READ_SLVERR;
      end

      if ((seq_state_q == S_DREQ) || (seq_state_q == S_JREQ)) begin
        ctl_beat_q <= {BEAT_W{1'b0}};
      end else if (ctl_beat) begin
        ctl_beat_q <= ctl_beat_q + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_beat && (seq_state_q == S_DRECV)) begin
      if (ctl_beat_q[0]) begin
        desc_q[HALF_W+:HALF_W] <= rd_ctl_data_i;
      end else begin
        desc_q[0+:HALF_W] <= rd_ctl_data_i;
      end
    end
  end

  // ==========================================================================
  // Descriptor checks
  // ==========================================================================

  reg dck_bad_opcode_q;
  reg dck_unsupported_q;
  reg dck_bad_job_q;
  reg dck_op_built;

  always @(*) begin
    case (desc_opcode)
      OMQ_OP_FILTER:  dck_op_built = CAPS_FILTER;
      OMQ_OP_JOIN:    dck_op_built = CAPS_JOIN;
      OMQ_OP_GROUPBY: dck_op_built = CAPS_GROUPBY;
      OMQ_OP_SORT:    dck_op_built = CAPS_SORT;
      default:        dck_op_built = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (seq_state_q == S_DCHECK) begin
      dck_bad_opcode_q <= (desc_opcode < OMQ_OP_FILTER) || (desc_opcode > OMQ_OP_SORT);
      dck_unsupported_q <= !dck_op_built;
      dck_bad_job_q     <= (desc_job_len == 32'd0) || (|desc_job_len[4:0]) ||
                           (desc_job_len > JOB_MAX) || (|desc_job_addr[4:0]) ||
                           (|desc_job_addr[63:OMQ_ADDR_W]) ||
                           ((desc_opcode != OMQ_OP_FILTER) && (|desc_scr_high));
    end
  end

  // ==========================================================================
  // Job block: section store, zero fill and validation feed
  // ==========================================================================

  reg                   sec_valid_q;
  reg  [     SEC_W-1:0] sec_index_q;
  reg  [OMQ_DATA_W-1:0] sec_data_q;
  reg  [    BEAT_W-1:0] sec_next_q;
  reg  [    BEAT_W-1:0] sec_count_q;
  wire                  sec_fill_last;

  assign sec_fill_last = sec_next_q[SEC_W-1:0] == SEC_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sec_valid_q <= 1'b0;
      sec_index_q <= {SEC_W{1'b0}};
      sec_next_q  <= {BEAT_W{1'b0}};
      sec_count_q <= {BEAT_W{1'b0}};
    end else begin
      sec_valid_q <= 1'b0;
      if ((seq_state_q == S_DSTATUS) && (seq_state_next == S_JREQ)) begin
        sec_count_q <= desc_job_len[11:5];
      end
      if (ctl_beat && (seq_state_q == S_JRECV)) begin
        sec_valid_q <= !ctl_beat_q[BEAT_W-1] && !ctl_beat_q[BEAT_W-2];
        sec_index_q <= ctl_beat_q[SEC_W-1:0];
        sec_next_q  <= sec_count_q;
      end else if (seq_state_q == S_ZFILL) begin
        sec_valid_q <= 1'b1;
        sec_index_q <= sec_next_q[SEC_W-1:0];
        sec_next_q  <= sec_next_q + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_beat && (seq_state_q == S_JRECV)) begin
      sec_data_q <= rd_ctl_data_i;
    end else if (seq_state_q == S_ZFILL) begin
      sec_data_q <= {OMQ_DATA_W{1'b0}};
    end
  end

  assign val_clear_o = seq_state_q == S_LOAD;
  assign val_valid_o = sec_valid_q;
  assign val_index_o = sec_index_q;
  assign val_data_o  = sec_data_q;

  // ==========================================================================
  // Configuration replay
  // ==========================================================================

  reg  [          CFG_W-1:0] cfg_count_q;
  reg                        cfg_rd_valid_q;
  reg  [          CFG_W-1:0] cfg_rd_index_q;
  reg                        cfg_valid_q;
  reg  [OMQ_CFG_INDEX_W-1:0] cfg_index_q;
  reg  [     OMQ_DATA_W-1:0] cfg_data_q;
  wire                       cfg_issue;
  wire                       cfg_ram_rd;
  wire                       cfg_ram_en;
  wire [          SEC_W-1:0] cfg_ram_addr;
  wire [     OMQ_DATA_W-1:0] cfg_ram_rdata;
  wire                       cfg_idle;

  assign cfg_issue    = seq_state_q == S_CFG;
  assign cfg_ram_rd   = cfg_issue && !cfg_count_q[CFG_W-1];
  assign cfg_ram_en   = sec_valid_q || cfg_ram_rd;
  assign cfg_ram_addr = sec_valid_q ? sec_index_q : cfg_count_q[SEC_W-1:0];
  assign cfg_idle     = !cfg_rd_valid_q && !cfg_valid_q;

  omq_ram_1p #(
    .WIDTH (OMQ_DATA_W),
    .DEPTH (32),
    .ADDR_W(SEC_W)
  ) u_sections (
    .clk    (clk),
    .en_i   (cfg_ram_en),
    .we_i   (sec_valid_q),
    .addr_i (cfg_ram_addr),
    .wdata_i(sec_data_q),
    .rdata_o(cfg_ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_count_q    <= {CFG_W{1'b0}};
      cfg_rd_valid_q <= 1'b0;
      cfg_rd_index_q <= {CFG_W{1'b0}};
      cfg_valid_q    <= 1'b0;
      cfg_index_q    <= {OMQ_CFG_INDEX_W{1'b0}};
    end else begin
      if (cfg_issue) begin
        cfg_count_q <= cfg_count_q + 6'd1;
      end else begin
        cfg_count_q <= {CFG_W{1'b0}};
      end
      cfg_rd_valid_q <= cfg_issue;
      cfg_rd_index_q <= cfg_count_q;
      cfg_valid_q    <= cfg_rd_valid_q;
      if (cfg_rd_valid_q) begin
        cfg_index_q <= cfg_rd_index_q[CFG_W-1] ?
                       (OMQ_CFG_DESC_LO + {6'd0, cfg_rd_index_q[0]}) :
                       {1'b0, cfg_rd_index_q};
      end
    end
  end

  // Sections come from the store, the two halves from the descriptor
  always @(posedge clk) begin
    if (cfg_rd_valid_q) begin
      if (!cfg_rd_index_q[CFG_W-1]) begin
        cfg_data_q <= cfg_ram_rdata;
      end else if (cfg_rd_index_q[0]) begin
        cfg_data_q <= desc_q[HALF_W+:HALF_W];
      end else begin
        cfg_data_q <= desc_q[0+:HALF_W];
      end
    end
  end

  assign cmd_cfg_valid_o = cfg_valid_q;
  assign cmd_cfg_index_o = cfg_index_q;
  assign cmd_cfg_data_o  = cfg_data_q;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  reg                      ph_start_q;
  reg     [OMQ_MODE_W-1:0] ph_mode_q;
  reg                      ph_drain_q;
  reg                      ph_drain_sent_q;
  reg                      ph_flush_q;
  reg                      ph_wr_flush_q;
  reg     [ OMQ_UNITS-1:0] ph_done_q;
  reg     [ OMQ_UNITS-1:0] ph_ack_q;
  reg     [    CODE_W-1:0] ph_err_code;
  wire                     ph_err_any;
  wire                     ph_wr_finished;
  wire                     ph_producers_done;
  wire                     ph_others_acked;
  integer                  unit;

  assign ph_err_any = |unit_err_i;
  assign ph_wr_finished = ph_drain_sent_q && (ph_done_q[OMQ_UNIT_WR] || unit_done_i[OMQ_UNIT_WR]);
  assign ph_producers_done = &(ph_done_q | WR_BIT);
  assign ph_others_acked = &(ph_ack_q | WR_BIT);

  // Code of the lowest unit reporting an error
  always @(*) begin
    ph_err_code = OMQ_ST_OK;
    for (unit = OMQ_UNITS - 1; unit >= 0; unit = unit - 1) begin
      if (unit_err_i[unit]) begin
        ph_err_code = unit_err_code_i[unit*CODE_W+:CODE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_start_q      <= 1'b0;
      ph_mode_q       <= OMQ_MODE_SCAN;
      ph_drain_q      <= 1'b0;
      ph_drain_sent_q <= 1'b0;
      ph_flush_q      <= 1'b0;
      ph_wr_flush_q   <= 1'b0;
      ph_done_q       <= {OMQ_UNITS{1'b0}};
      ph_ack_q        <= {OMQ_UNITS{1'b0}};
    end else begin
      ph_start_q    <= 1'b0;
      ph_drain_q    <= 1'b0;
      ph_flush_q    <= 1'b0;
      ph_wr_flush_q <= 1'b0;

      // Start clears the done bits, later cycles collect them
      if ((seq_state_q == S_START) && (seq_state_next == S_RUN)) begin
        ph_start_q      <= 1'b1;
        ph_mode_q       <= OMQ_MODE_SCAN;
        ph_drain_sent_q <= 1'b0;
        ph_done_q       <= {OMQ_UNITS{1'b0}};
      end else begin
        ph_done_q <= ph_done_q | unit_done_i;
      end

      if ((seq_state_q == S_RUN) && !ph_start_q && !ph_drain_sent_q && ph_producers_done &&
          !ph_err_any && !seq_abort_now) begin
        ph_drain_q      <= 1'b1;
        ph_drain_sent_q <= 1'b1;
      end

      // Each flush step clears the acks it waits for
      if (seq_state_q == S_FLUSH) begin
        ph_flush_q <= 1'b1;
        ph_ack_q   <= {OMQ_UNITS{1'b0}};
      end else if (seq_state_q == S_WFLUSH) begin
        ph_wr_flush_q <= 1'b1;
        ph_ack_q      <= {OMQ_UNITS{1'b0}};
      end else begin
        ph_ack_q <= ph_ack_q | unit_ack_i;
      end
    end
  end

  assign cmd_phase_start_o = ph_start_q;
  assign cmd_phase_mode_o  = ph_mode_q;
  assign cmd_phase_drain_o = ph_drain_q;
  assign cmd_phase_flush_o = ph_flush_q;
  assign cmd_wr_flush_o    = ph_wr_flush_q;

  // ==========================================================================
  // Abort
  // ==========================================================================

  // An abort counts until the record handshake. The handshake cycle itself
  // still sees the job's own status, because the abort input is registered.
  assign seq_committed     = (seq_state_q == S_CWAIT) || (seq_state_q == S_END);
  assign seq_abort_hit     = (seq_state_q != S_IDLE) && !seq_committed && seq_abort_i[job_ring_q];
  assign seq_abort_now     = seq_abort_q || seq_abort_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_abort_q <= 1'b0;
    end else if (seq_state_q == S_IDLE) begin
      seq_abort_q <= 1'b0;
    end else if (seq_abort_hit) begin
      seq_abort_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Status and completion record
  // ==========================================================================

  reg  [    CODE_W-1:0] job_status_q;
  reg  [OMQ_DATA_W-1:0] rec_q;
  reg                   end_ok_q;
  reg  [    CODE_W-1:0] end_code_q;
  wire                  rec_ok;

  assign rec_ok = job_status_q == OMQ_ST_OK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_status_q <= OMQ_ST_OK;
      desc_read_q  <= 1'b0;
      end_ok_q     <= 1'b0;
      end_code_q   <= OMQ_ST_OK;
    end else begin
      case (seq_state_q)
        S_LOAD: begin
          job_status_q <= OMQ_ST_OK;
          desc_read_q  <= 1'b0;
        end
        S_DSTATUS: begin
          desc_read_q <= !ctl_err_q;
          if (ctl_err_q) begin
            job_status_q <= ctl_err_code_q;
          end else if (dck_bad_opcode_q) begin
            job_status_q <= OMQ_ST_BAD_OPCODE;
          end else if (dck_unsupported_q) begin
            job_status_q <= OMQ_ST_UNSUPPORTED;
          end else if (dck_bad_job_q) begin
            job_status_q <= OMQ_ST_BAD_JOB;
          end
        end
        S_VWAIT: begin
          job_status_q <= ctl_err_q ? ctl_err_code_q : val_status_i;
        end
        S_RUN: begin
          if (ph_err_any && !ph_wr_finished) begin
            job_status_q <= ph_err_code;
          end
        end
        S_CWAIT: begin
          if (wr_cmpl_done_i) begin
            end_ok_q <= !wr_cmpl_resp_i[1];
            end_code_q <= (wr_cmpl_resp_i == OMQ_RESP_DECERR) ? OMQ_ST_WRITE_DECERR :
                                                                OMQ_ST_WRITE_SLVERR;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (seq_state_q == S_RECORD) begin
      rec_q                                   <= {OMQ_DATA_W{1'b0}};
      rec_q[OMQ_CMPL_VALID*8+:8]              <= 8'd1;
      rec_q[OMQ_CMPL_STATUS*8+:8]             <= job_status_q;
      rec_q[OMQ_CMPL_OPCODE*8+:8]             <= desc_read_q ? desc_opcode : 8'd0;
      rec_q[OMQ_CMPL_RING*8+:OMQ_RING_W]      <= job_ring_q;
      rec_q[OMQ_CMPL_TAG*8+:64]               <= desc_read_q ? desc_tag : 64'd0;
      rec_q[OMQ_CMPL_ROWS_IN*8+:32]           <= rec_ok ? desc_rows_a : 32'd0;
      rec_q[OMQ_CMPL_ROWS_OUT*8+:OMQ_COUNT_W] <= rec_ok ? wr_rows_out_i : {OMQ_COUNT_W{1'b0}};
    end
  end

  // An abort before the handshake turns the waiting record into ABORTED
  assign cmd_cmpl_valid_o = seq_state_q == S_CMPL;
  assign cmd_cmpl_addr_o = job_cmpl_addr_q;
  assign cmd_cmpl_data_o  = seq_abort_now ?
                            {{(OMQ_DATA_W - OMQ_CMPL_ROWS_IN * 8) {1'b0}},
                             rec_q[OMQ_CMPL_ROWS_IN*8-1:OMQ_CMPL_OPCODE*8],
                             OMQ_ST_ABORTED,
                             rec_q[OMQ_CMPL_STATUS*8-1:0]} :
                            rec_q;

  // ==========================================================================
  // State machine
  // ==========================================================================

  always @(*) begin
    seq_state_next = seq_state_q;
    case (seq_state_q)
      S_IDLE: begin
        if (seq_start_job) begin
          seq_state_next = S_LOAD;
        end
      end
      S_LOAD:    seq_state_next = S_ADDR_LO;
      S_ADDR_LO: seq_state_next = S_ADDR_HI;
      S_ADDR_HI: seq_state_next = S_DREQ;
      S_DREQ: begin
        if (cmd_ctl_req_ready_i) begin
          seq_state_next = S_DRECV;
        end
      end
      S_DRECV: begin
        if (ctl_beat && rd_ctl_last_i) begin
          seq_state_next = S_DCHECK;
        end
      end
      S_DCHECK:  seq_state_next = S_DSTATUS;
      S_DSTATUS: begin
        if (seq_abort_now || ctl_err_q || dck_bad_opcode_q || dck_unsupported_q ||
            dck_bad_job_q) begin
          seq_state_next = S_RECORD;
        end else begin
          seq_state_next = S_JREQ;
        end
      end
      S_JREQ: begin
        if (cmd_ctl_req_ready_i) begin
          seq_state_next = S_JRECV;
        end
      end
      S_JRECV: begin
        if (ctl_beat && rd_ctl_last_i) begin
          seq_state_next = sec_count_q[BEAT_W-1] || sec_count_q[BEAT_W-2] ? S_VWAIT : S_ZFILL;
        end
      end
      S_ZFILL: begin
        if (sec_fill_last) begin
          seq_state_next = S_VWAIT;
        end
      end
      S_VWAIT: begin
        if (val_done_i) begin
          if (seq_abort_now || ctl_err_q || (val_status_i != OMQ_ST_OK)) begin
            seq_state_next = S_RECORD;
          end else begin
            seq_state_next = S_CFG;
          end
        end
      end
      S_CFG: begin
        if (cfg_count_q == CFG_LAST) begin
          seq_state_next = S_START;
        end
      end
      S_START: begin
        if (seq_abort_now) begin
          seq_state_next = S_RECORD;
        end else if (cfg_idle) begin
          seq_state_next = S_RUN;
        end
      end
      // Once omq_wr is done the phase is over and no flush is needed
      S_RUN: begin
        if (ph_wr_finished) begin
          seq_state_next = S_RECORD;
        end else if (ph_err_any || seq_abort_now) begin
          seq_state_next = S_FLUSH;
        end
      end
      S_FLUSH:   seq_state_next = S_FACK;
      S_FACK: begin
        if (!ph_flush_q && ph_others_acked) begin
          seq_state_next = S_WFLUSH;
        end
      end
      S_WFLUSH:  seq_state_next = S_WACK;
      S_WACK: begin
        if (!ph_wr_flush_q && ph_ack_q[OMQ_UNIT_WR]) begin
          seq_state_next = S_RECORD;
        end
      end
      S_RECORD:  seq_state_next = S_CMPL;
      S_CMPL: begin
        if (cmd_cmpl_ready_i) begin
          seq_state_next = S_CWAIT;
        end
      end
      S_CWAIT: begin
        if (wr_cmpl_done_i) begin
          seq_state_next = S_END;
        end
      end
      S_END:     seq_state_next = S_IDLE;
      default:   seq_state_next = S_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= S_IDLE;
    end else begin
      seq_state_q <= seq_state_next;
    end
  end

  // ==========================================================================
  // Outputs to the register file
  // ==========================================================================

  assign seq_active_o    = seq_state_q != S_IDLE;
  assign seq_ring_o      = job_ring_q;
  assign seq_opcode_o    = (seq_active_o && desc_read_q) ? desc_opcode : 8'd0;
  assign seq_end_o       = seq_state_q == S_END;
  assign seq_end_ok_o    = end_ok_q;
  assign seq_end_ring_o  = job_ring_q;
  assign seq_end_index_o = job_index_q;
  assign seq_end_code_o  = end_code_q;

endmodule
