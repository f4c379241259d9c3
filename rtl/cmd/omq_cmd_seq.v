// ============================================================================
// omq_cmd_seq.v : job phases, abort and completion record
// ============================================================================

module omq_cmd_seq (
  clk,
  rst_n,
  seq_run_i,
  seq_enable_i,
  seq_abort_i,
  arb_grant_valid_i,
  arb_grant_ring_i,
  seq_take_o,
  seq_active_o,
  seq_ring_o,
  seq_opcode_o,
  seq_end_o,
  seq_end_ok_o,
  seq_end_ring_o,
  seq_end_index_o,
  seq_end_code_o,
  seq_abort_o,
  seq_fetch_o,
  seq_phase_o,
  seq_record_o,
  fch_end_i,
  fch_run_i,
  fch_status_i,
  fch_desc_read_i,
  fch_opcode_i,
  fch_tag_i,
  fch_rows_in_i,
  fch_index_i,
  fch_cmpl_addr_i,
  fch_part_i,
  fch_restart_code_i,
  cmd_phase_start_o,
  cmd_phase_mode_o,
  cmd_phase_side_o,
  cmd_phase_spill_o,
  cmd_phase_part_o,
  cmd_phase_keep_o,
  cmd_phase_drain_o,
  cmd_phase_flush_o,
  cmd_wr_flush_o,
  unit_done_i,
  unit_ack_i,
  unit_err_i,
  unit_err_code_i,
  srt_more_i,
  cmd_cmpl_valid_o,
  cmd_cmpl_ready_i,
  cmd_cmpl_addr_o,
  cmd_cmpl_data_o,
  wr_cmpl_done_i,
  wr_cmpl_resp_i,
  wr_rows_out_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_regs.vh"
  `include "omq_stream.vh"

  // Widths
  localparam integer IDX_W = OMQ_RING_IDX_W;
  localparam integer CODE_W = 8;
  localparam integer OP_W = 8;
  localparam integer TAG_W = 64;
  localparam integer STATE_W = 4;
  localparam integer HOLD_W = 2;

  // Fixed values
  localparam [OMQ_UNITS-1:0] WR_BIT = 9'd1 << OMQ_UNIT_WR;
  localparam [OMQ_UNITS-1:0] AGG_BIT = 9'd1 << OMQ_UNIT_AGG;
  localparam CAPS_PARTITION = OMQ_CAPS_VALUE[OMQ_CAPS_PARTITION];

  // States
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_FETCH = 4'd1;
  localparam [STATE_W-1:0] S_MODE = 4'd2;
  localparam [STATE_W-1:0] S_START = 4'd3;
  localparam [STATE_W-1:0] S_RUN = 4'd4;
  localparam [STATE_W-1:0] S_FLUSH = 4'd5;
  localparam [STATE_W-1:0] S_FACK = 4'd6;
  localparam [STATE_W-1:0] S_WFLUSH = 4'd7;
  localparam [STATE_W-1:0] S_WACK = 4'd8;
  localparam [STATE_W-1:0] S_RECORD = 4'd9;
  localparam [STATE_W-1:0] S_CMPL = 4'd10;
  localparam [STATE_W-1:0] S_CWAIT = 4'd11;
  localparam [STATE_W-1:0] S_END = 4'd12;
  localparam [STATE_W-1:0] S_REGROUP = 4'd13;

  // A grant is used only after five idle cycles, so that the HEAD update of
  // the last job has passed through every arbiter stage.
  localparam [2:0] SETTLE_CYCLES = 3'd5;

  // The start pulse leaves S_START, so a new mode is on the bus for five
  // cycles before it: four in S_MODE and one in S_START. A unit whose gate
  // opens for the phase is clocked from the second S_MODE cycle, so it still
  // sees the mode at four edges.
  localparam [HOLD_W-1:0] MODE_HOLD = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire seq_run_i;
  input wire [OMQ_RINGS-1:0] seq_enable_i;
  input wire [OMQ_RINGS-1:0] seq_abort_i;
  input wire arb_grant_valid_i;
  input wire [OMQ_RING_W-1:0] arb_grant_ring_i;
  output wire seq_take_o;
  output wire seq_active_o;
  output wire [OMQ_RING_W-1:0] seq_ring_o;
  output wire [OP_W-1:0] seq_opcode_o;
  output wire seq_end_o;
  output wire seq_end_ok_o;
  output wire [OMQ_RING_W-1:0] seq_end_ring_o;
  output wire [IDX_W-1:0] seq_end_index_o;
  output wire [CODE_W-1:0] seq_end_code_o;
  output wire seq_abort_o;
  output wire seq_fetch_o;
  output wire seq_phase_o;
  output wire seq_record_o;
  input wire fch_end_i;
  input wire fch_run_i;
  input wire [CODE_W-1:0] fch_status_i;
  input wire fch_desc_read_i;
  input wire [OP_W-1:0] fch_opcode_i;
  input wire [TAG_W-1:0] fch_tag_i;
  input wire [OMQ_COUNT_W-1:0] fch_rows_in_i;
  input wire [IDX_W-1:0] fch_index_i;
  input wire [OMQ_ADDR_W-1:0] fch_cmpl_addr_i;
  input wire fch_part_i;
  input wire [CODE_W-1:0] fch_restart_code_i;
  output wire cmd_phase_start_o;
  output wire [OMQ_MODE_W-1:0] cmd_phase_mode_o;
  output wire cmd_phase_side_o;
  output wire cmd_phase_spill_o;
  output wire [OMQ_PART_W-1:0] cmd_phase_part_o;
  output wire cmd_phase_keep_o;
  output wire cmd_phase_drain_o;
  output wire cmd_phase_flush_o;
  output wire cmd_wr_flush_o;
  input wire [OMQ_UNITS-1:0] unit_done_i;
  input wire [OMQ_UNITS-1:0] unit_ack_i;
  input wire [OMQ_UNITS-1:0] unit_err_i;
  input wire [OMQ_UNITS*CODE_W-1:0] unit_err_code_i;
  input wire srt_more_i;
  output wire cmd_cmpl_valid_o;
  input wire cmd_cmpl_ready_i;
  output wire [OMQ_ADDR_W-1:0] cmd_cmpl_addr_o;
  output wire [OMQ_DATA_W-1:0] cmd_cmpl_data_o;
  input wire wr_cmpl_done_i;
  input wire [OMQ_RESP_W-1:0] wr_cmpl_resp_i;
  input wire [OMQ_COUNT_W-1:0] wr_rows_out_i;

  reg  [   STATE_W-1:0] seq_state_q;
  reg  [   STATE_W-1:0] seq_state_next;
  reg  [           2:0] seq_settle_q;
  wire                  seq_start_job;
  wire                  seq_committed;
  wire                  seq_abort_hit;
  wire                  seq_abort_now;
  reg                   seq_abort_q;

  // ==========================================================================
  // Job start
  // ==========================================================================

  reg  [OMQ_RING_W-1:0] job_ring_q;

  assign seq_start_job = (seq_state_q == S_IDLE) && (seq_settle_q == SETTLE_CYCLES) &&
                         seq_run_i && arb_grant_valid_i && seq_enable_i[arb_grant_ring_i];
  assign seq_take_o = seq_start_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_settle_q <= 3'd0;
      job_ring_q   <= {OMQ_RING_W{1'b0}};
    end else begin
      if (seq_state_q != S_IDLE) begin
        seq_settle_q <= 3'd0;
      end else if (seq_settle_q != SETTLE_CYCLES) begin
        seq_settle_q <= seq_settle_q + 3'd1;
      end
      if (seq_start_job) begin
        job_ring_q <= arb_grant_ring_i;
      end
    end
  end

  // ==========================================================================
  // Phase program
  // ==========================================================================

  wire ph_last;
  wire ph_regroup;
  wire ph_enter_mode;
  wire ph_restart_go;

  omq_cmd_prog u_prog (
    .clk              (clk),
    .rst_n            (rst_n),
    .prog_load_i      (ph_enter_mode),
    .prog_first_i     (seq_state_q == S_FETCH),
    .prog_restart_i   (ph_restart_go),
    .prog_opcode_i    (fch_opcode_i),
    .prog_part_job_i  (fch_part_i),
    .prog_start_i     (cmd_phase_start_o),
    .srt_done_i       (unit_done_i[OMQ_UNIT_SRT]),
    .srt_more_i       (srt_more_i),
    .prog_last_o      (ph_last),
    .prog_regroup_o   (ph_regroup),
    .cmd_phase_mode_o (cmd_phase_mode_o),
    .cmd_phase_side_o (cmd_phase_side_o),
    .cmd_phase_spill_o(cmd_phase_spill_o),
    .cmd_phase_part_o (cmd_phase_part_o),
    .cmd_phase_keep_o (cmd_phase_keep_o)
  );

  // ==========================================================================
  // Phase control
  // ==========================================================================

  reg                     ph_start_q;
  reg     [   HOLD_W-1:0] ph_hold_q;
  reg                     ph_drain_q;
  reg                     ph_drain_sent_q;
  reg                     ph_flush_q;
  reg                     ph_wr_flush_q;
  reg     [OMQ_UNITS-1:0] ph_done_q;
  reg     [OMQ_UNITS-1:0] ph_ack_q;
  reg     [   CODE_W-1:0] ph_err_code;
  wire                    ph_err_any;
  wire                    ph_wr_finished;
  wire                    ph_producers_done;
  wire                    ph_others_acked;
  wire                    ph_overflow;
  reg                     ph_restart_q;
  integer                 unit;

  assign ph_err_any = |unit_err_i;
  assign ph_wr_finished = ph_drain_sent_q && (ph_done_q[OMQ_UNIT_WR] || unit_done_i[OMQ_UNIT_WR]);
  assign ph_producers_done = &(ph_done_q | WR_BIT);
  assign ph_others_acked = &(ph_ack_q | WR_BIT);
  assign ph_enter_mode = (seq_state_q != S_MODE) && (seq_state_next == S_MODE);
  assign ph_restart_go = seq_state_q == S_REGROUP;

  // The first AGGREGATE of a GROUPBY restarts partitioned on a PART_OVERFLOW
  // of omq_agg, unless another unit fails in the same cycle or an abort is
  // pending. Either of those ends the job as usual.
  assign ph_overflow = CAPS_PARTITION && ph_regroup && (unit_err_i == AGG_BIT) &&
                       (unit_err_code_i[OMQ_UNIT_AGG*CODE_W+:CODE_W] == OMQ_ST_PART_OVERFLOW) &&
                       !seq_abort_now;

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
      ph_hold_q       <= {HOLD_W{1'b0}};
      ph_drain_q      <= 1'b0;
      ph_drain_sent_q <= 1'b0;
      ph_flush_q      <= 1'b0;
      ph_wr_flush_q   <= 1'b0;
      ph_done_q       <= {OMQ_UNITS{1'b0}};
      ph_ack_q        <= {OMQ_UNITS{1'b0}};
      ph_restart_q    <= 1'b0;
    end else begin
      ph_start_q    <= 1'b0;
      ph_drain_q    <= 1'b0;
      ph_flush_q    <= 1'b0;
      ph_wr_flush_q <= 1'b0;

      // The mode changes only between phases
      if (ph_enter_mode) begin
        ph_hold_q <= {HOLD_W{1'b0}};
      end else if (seq_state_q == S_MODE) begin
        ph_hold_q <= ph_hold_q + 2'd1;
      end

      // Start clears the done bits, later cycles collect them
      if ((seq_state_q == S_START) && (seq_state_next == S_RUN)) begin
        ph_start_q      <= 1'b1;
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

      // Each flush step clears the acks it waits for. The phase flush is
      // registered on the way into S_FLUSH, because omq_wr may end the phase
      // in the next cycle and a flush one cycle later would follow that end.
      if (seq_state_next == S_FLUSH) begin
        ph_flush_q   <= 1'b1;
        ph_ack_q     <= {OMQ_UNITS{1'b0}};
        ph_restart_q <= ph_overflow;
      end else if (seq_state_q == S_WFLUSH) begin
        ph_wr_flush_q <= 1'b1;
        ph_ack_q      <= {OMQ_UNITS{1'b0}};
      end else begin
        ph_ack_q <= ph_ack_q | unit_ack_i;
      end

      if (seq_state_q == S_REGROUP) begin
        ph_restart_q <= 1'b0;
      end
    end
  end

  assign cmd_phase_start_o = ph_start_q;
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
  assign seq_abort_o       = seq_abort_now;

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
      end_ok_q     <= 1'b0;
      end_code_q   <= OMQ_ST_OK;
    end else begin
      case (seq_state_q)
        S_FETCH: begin
          job_status_q <= fch_status_i;
        end
        // A restart leaves the status at OK until its scratch checks
        S_RUN: begin
          if (ph_err_any && !ph_wr_finished && !ph_overflow) begin
            job_status_q <= ph_err_code;
          end
        end
        S_REGROUP: begin
          job_status_q <= fch_restart_code_i;
        end
        S_CWAIT: begin
          if (wr_cmpl_done_i) begin
            end_ok_q <= wr_cmpl_resp_i == OMQ_RESP_OKAY;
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
      rec_q[OMQ_CMPL_STATUS*8+:CODE_W]        <= job_status_q;
      rec_q[OMQ_CMPL_OPCODE*8+:OP_W]          <= fch_desc_read_i ? fch_opcode_i : 8'd0;
      rec_q[OMQ_CMPL_RING*8+:OMQ_RING_W]      <= job_ring_q;
      rec_q[OMQ_CMPL_TAG*8+:TAG_W]            <= fch_desc_read_i ? fch_tag_i : 64'd0;
      rec_q[OMQ_CMPL_ROWS_IN*8+:OMQ_COUNT_W]  <= rec_ok ? fch_rows_in_i : {OMQ_COUNT_W{1'b0}};
      rec_q[OMQ_CMPL_ROWS_OUT*8+:OMQ_COUNT_W] <= rec_ok ? wr_rows_out_i : {OMQ_COUNT_W{1'b0}};
    end
  end

  // An abort before the handshake turns the waiting record into ABORTED
  assign cmd_cmpl_valid_o = seq_state_q == S_CMPL;
  assign cmd_cmpl_addr_o = fch_cmpl_addr_i;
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
          seq_state_next = S_FETCH;
        end
      end
      S_FETCH: begin
        if (fch_end_i) begin
          seq_state_next = fch_run_i ? S_MODE : S_RECORD;
        end
      end
      // An abort between phases flushes too, because omq_wr may still hold
      // the kept primary stream of the last phase
      S_MODE: begin
        if (seq_abort_now) begin
          seq_state_next = S_FLUSH;
        end else if (ph_hold_q == MODE_HOLD) begin
          seq_state_next = S_START;
        end
      end
      S_START: begin
        if (seq_abort_now) begin
          seq_state_next = S_FLUSH;
        end else begin
          seq_state_next = S_RUN;
        end
      end
      // Once omq_wr is done the phase is over and no flush is needed
      S_RUN: begin
        if (ph_wr_finished) begin
          seq_state_next = ph_last ? S_RECORD : S_MODE;
        end else if (ph_err_any || seq_abort_now) begin
          seq_state_next = S_FLUSH;
        end
      end
      S_FLUSH:  seq_state_next = S_FACK;
      S_FACK: begin
        if (!ph_flush_q && ph_others_acked) begin
          seq_state_next = S_WFLUSH;
        end
      end
      S_WFLUSH: seq_state_next = S_WACK;
      S_WACK: begin
        if (!ph_wr_flush_q && ph_ack_q[OMQ_UNIT_WR]) begin
          seq_state_next = ph_restart_q ? S_REGROUP : S_RECORD;
        end
      end

      // Scratch checks of the restart, then HISTOGRAM. An abort up to the
      // start of HISTOGRAM ends the job with ABORTED. The restart flush has
      // just emptied every unit, so an end here needs no second flush.
      S_REGROUP: begin
        if (seq_abort_now || (fch_restart_code_i != OMQ_ST_OK)) begin
          seq_state_next = S_RECORD;
        end else begin
          seq_state_next = S_MODE;
        end
      end
      S_RECORD: seq_state_next = S_CMPL;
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
      S_END:    seq_state_next = S_IDLE;
      default:  seq_state_next = S_IDLE;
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
  assign seq_opcode_o    = (seq_active_o && fch_desc_read_i) ? fch_opcode_i : 8'd0;
  assign seq_end_o       = seq_state_q == S_END;
  assign seq_end_ok_o    = end_ok_q;
  assign seq_end_ring_o  = job_ring_q;
  assign seq_end_index_o = fch_index_i;
  assign seq_end_code_o  = end_code_q;

  // Windows of the clock enables
  assign seq_fetch_o     = seq_state_q == S_FETCH;
  assign seq_phase_o     = (seq_state_q >= S_MODE) && (seq_state_q <= S_WACK);
  assign seq_record_o    = (seq_state_q >= S_RECORD) && (seq_state_q <= S_END);

endmodule
