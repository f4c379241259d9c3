// ============================================================================
// omq_cmd_chk.sv : phase, record and ring index checks of omq_cmd
// ============================================================================

module omq_cmd_chk (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_ctl_req_valid_o,
  input logic         cmd_cfg_valid_o,
  input logic         cmd_phase_start_o,
  input logic [  3:0] cmd_phase_mode_o,
  input logic         cmd_phase_side_o,
  input logic         cmd_phase_spill_o,
  input logic [  5:0] cmd_phase_part_o,
  input logic         cmd_phase_keep_o,
  input logic         cmd_phase_drain_o,
  input logic         cmd_phase_flush_o,
  input logic         cmd_wr_flush_o,
  input logic [  8:0] unit_done_i,
  input logic [  8:0] unit_ack_i,
  input logic [  8:0] unit_err_i,
  input logic [ 71:0] unit_err_code_i,
  input logic         srt_more_i,
  input logic [  7:0] fch_opcode,
  input logic [  7:0] fch_status,
  input logic         fch_run,
  input logic         cmd_cmpl_valid_o,
  input logic         cmd_cmpl_ready_i,
  input logic [ 47:0] cmd_cmpl_addr_o,
  input logic [255:0] cmd_cmpl_data_o,
  input logic         seq_take,
  input logic [  1:0] arb_grant_ring,
  input logic         seq_active,
  input logic [  3:0] seq_state,
  input logic         seq_end,
  input logic         seq_end_ok,
  input logic [  1:0] seq_end_ring,
  input logic [ 15:0] seq_end_index,
  input logic [  3:0] regs_enable,
  input logic [ 15:0] regs_log2,
  input logic [ 63:0] regs_head,
  input logic [171:0] regs_cmpl,
  input logic [  7:0] seq_opcode,
  input logic         rd_ctl_valid_i,
  input logic         rd_ctl_ready_o,
  input logic [255:0] rd_ctl_data_i,
  input logic         rd_ctl_last_i,
  input logic [  1:0] rd_ctl_resp_i,
  input logic         fch_desc_read,
  input logic [  8:0] cmd_job_units_o,
  input logic         cmd_cfg_open_o,
  input logic [  3:0] fch_state
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int WR = 2;
  localparam logic [8:0] WR_BIT = 9'd1 << WR;
  localparam int SRT = 7;
  localparam int AGG = 6;
  localparam logic [7:0] OP_JOIN = 8'h02;
  localparam logic [7:0] OP_GROUPBY = 8'h03;
  localparam logic [7:0] OP_SORT = 8'h04;
  localparam logic [7:0] ST_PART_OVERFLOW = 8'h11;
  localparam logic [3:0] MODE_BUILD_A = 4'd1;
  localparam logic [3:0] MODE_BUILD_B = 4'd2;
  localparam logic [3:0] MODE_PROBE = 4'd3;
  localparam logic [3:0] MODE_HISTOGRAM = 4'd4;
  localparam logic [3:0] MODE_SCATTER = 4'd5;
  localparam logic [3:0] MODE_AGGREGATE = 4'd6;
  localparam logic [3:0] MODE_GROUP_OUT = 4'd7;
  localparam logic [3:0] MODE_RUN_GEN = 4'd8;
  localparam logic [3:0] MODE_MERGE = 4'd9;

  // ==========================================================================
  // Phase tracking
  // ==========================================================================

  logic       phase_q;
  logic       drained_q;
  logic       flushing_q;
  logic       wr_flushing_q;
  logic [8:0] acks_q;

  // A phase ends with the done of omq_wr after the drain, or with the ack of
  // omq_wr after its flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= 1'b0;
      drained_q     <= 1'b0;
      flushing_q    <= 1'b0;
      wr_flushing_q <= 1'b0;
      acks_q        <= '0;
    end else begin
      if (cmd_phase_start_o) begin
        phase_q   <= 1'b1;
        drained_q <= 1'b0;
      end else if (phase_q && drained_q && unit_done_i[WR] && !flushing_q) begin
        phase_q <= 1'b0;
      end else if (wr_flushing_q && unit_ack_i[WR]) begin
        phase_q <= 1'b0;
      end

      if (cmd_phase_drain_o) drained_q <= 1'b1;

      if (cmd_phase_flush_o) begin
        flushing_q <= 1'b1;
        acks_q     <= '0;
      end else begin
        acks_q <= acks_q | unit_ack_i;
      end

      if (cmd_wr_flush_o) begin
        flushing_q    <= 1'b0;
        wr_flushing_q <= 1'b1;
      end else if (wr_flushing_q && unit_ack_i[WR]) begin
        wr_flushing_q <= 1'b0;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o |-> !phase_q && !flushing_q && !wr_flushing_q);

  a_cfg_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cfg_valid_o |-> !phase_q && !cmd_phase_start_o);

  a_ctl_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_ctl_req_valid_o |-> !phase_q);

  a_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_drain_o |-> phase_q && !drained_q && !flushing_q);

  // An abort between two phases flushes as well, because omq_wr may hold
  // the kept primary stream of the last phase. A flush therefore leaves
  // S_RUN, S_MODE or S_START and no other sequencer state.
  localparam logic [3:0] S_MODE = 4'd2;
  localparam logic [3:0] S_START = 4'd3;
  localparam logic [3:0] S_RUN = 4'd4;
  localparam logic [3:0] S_FLUSH = 4'd5;

  a_flush_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_flush_o |-> seq_active && !flushing_q && !wr_flushing_q &&
                          (seq_state == S_FLUSH) &&
                          ($past(
      seq_state
  ) inside {S_MODE, S_START, S_RUN}));

  a_wr_flush_after_acks :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_wr_flush_o |-> flushing_q && !cmd_phase_flush_o && ((acks_q | WR_BIT) == 9'h1ff));

  // A job whose checks found a fault (SORT_KEY_WIDE, SCRATCH_SMALL and the
  // rest) gets no configuration and no phase, so it writes only its record
  a_cfg_after_checks :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_cfg_valid_o |-> fch_status == 8'h00)
  else $error("omq_cmd_chk: configuration sent for a job with status %0h", fch_status);

  a_start_after_checks :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o |-> fch_run && (fch_status == 8'h00))
  else $error("omq_cmd_chk: phase started for a job with status %0h", fch_status);

  a_pulses_single :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_phase_start_o |=> !cmd_phase_start_o);

  // Age in cycles of the mode and the attributes held with it, saturating
  // at four
  logic [12:0] mode;
  logic [12:0] mode_q;
  logic [ 2:0] mode_age_q;

  assign mode = {
    cmd_phase_mode_o, cmd_phase_side_o, cmd_phase_spill_o, cmd_phase_part_o, cmd_phase_keep_o
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q     <= mode;
      mode_age_q <= 3'd4;
    end else if (mode != mode_q) begin
      mode_q     <= mode;
      mode_age_q <= 3'd1;
    end else if (mode_age_q != 3'd4) begin
      mode_age_q <= mode_age_q + 3'd1;
    end
  end

  a_mode_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    mode != mode_q |-> !phase_q && !cmd_phase_start_o)
  else $error("omq_cmd_chk: mode, side, spill, partition or keep changed in a phase");

  a_mode_before_start :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o |-> mode == mode_q && mode_age_q == 3'd4)
  else $error("omq_cmd_chk: phase attributes held for less than four cycles before the start");

  // ==========================================================================
  // Partitioned jobs
  // ==========================================================================

  // Side only in the first pass, spill and partition only in the second
  a_side_modes :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && cmd_phase_side_o |->
      cmd_phase_mode_o inside {MODE_HISTOGRAM, MODE_SCATTER} && fch_opcode == OP_JOIN)
  else $error("omq_cmd_chk: side 1 in mode %0d", cmd_phase_mode_o);

  a_spill_modes :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && cmd_phase_spill_o |->
      cmd_phase_mode_o inside {MODE_BUILD_A, MODE_BUILD_B, MODE_PROBE, MODE_AGGREGATE,
                               MODE_GROUP_OUT})
  else $error("omq_cmd_chk: spill set in mode %0d", cmd_phase_mode_o);

  a_part_spill :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && (cmd_phase_part_o != 6'd0) |-> cmd_phase_spill_o)
  else $error("omq_cmd_chk: partition %0d outside the second pass", cmd_phase_part_o);

  // Previous phase of the job, and whether omq_agg overflowed in this job
  logic       prev_valid_q;
  logic [3:0] prev_mode_q;
  logic       prev_side_q;
  logic       prev_spill_q;
  logic [5:0] prev_part_q;
  logic       prev_keep_q;
  logic       overflow_q;
  logic       next_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      prev_mode_q  <= '0;
      prev_side_q  <= 1'b0;
      prev_spill_q <= 1'b0;
      prev_part_q  <= '0;
      prev_keep_q  <= 1'b0;
      overflow_q   <= 1'b0;
    end else begin
      if (seq_take) begin
        prev_valid_q <= 1'b0;
        prev_keep_q  <= 1'b0;
      end else if (cmd_phase_start_o) begin
        prev_valid_q <= 1'b1;
        prev_mode_q  <= cmd_phase_mode_o;
        prev_side_q  <= cmd_phase_side_o;
        prev_spill_q <= cmd_phase_spill_o;
        prev_part_q  <= cmd_phase_part_o;
        prev_keep_q  <= cmd_phase_keep_o;
      end
      if (seq_take) overflow_q <= 1'b0;
      else if (unit_err_i[AGG] && (unit_err_code_i[AGG*8+:8] == ST_PART_OVERFLOW))
        overflow_q <= 1'b1;
    end
  end

  // Successor of the previous phase in a JOIN or GROUPBY
  always_comb begin
    next_ok = 1'b0;
    if (!prev_valid_q) begin
      next_ok = !cmd_phase_spill_o && !cmd_phase_side_o &&
                (fch_opcode == OP_JOIN ? cmd_phase_mode_o inside {MODE_BUILD_A, MODE_HISTOGRAM} :
                                         cmd_phase_mode_o == MODE_AGGREGATE);
    end else begin
      case (prev_mode_q)
        MODE_HISTOGRAM:
        next_ok = cmd_phase_mode_o == MODE_SCATTER && cmd_phase_side_o == prev_side_q;
        MODE_SCATTER:
        next_ok = (fch_opcode == OP_JOIN && !prev_side_q) ?
            cmd_phase_mode_o == MODE_HISTOGRAM && cmd_phase_side_o :
            cmd_phase_mode_o == (fch_opcode == OP_JOIN ? MODE_BUILD_A : MODE_AGGREGATE) &&
            cmd_phase_spill_o && cmd_phase_part_o == 6'd0;
        MODE_BUILD_A:
        next_ok = cmd_phase_mode_o == MODE_BUILD_B && cmd_phase_spill_o == prev_spill_q &&
            cmd_phase_part_o == prev_part_q;
        MODE_BUILD_B:
        next_ok = cmd_phase_mode_o == MODE_PROBE && cmd_phase_spill_o == prev_spill_q &&
            cmd_phase_part_o == prev_part_q;
        MODE_PROBE:
        next_ok = cmd_phase_mode_o == MODE_BUILD_A && prev_spill_q && cmd_phase_spill_o &&
            prev_part_q != 6'd63 && cmd_phase_part_o == prev_part_q + 6'd1;
        // A restart follows the first AGGREGATE once omq_agg overflowed
        MODE_AGGREGATE:
        next_ok = (cmd_phase_mode_o == MODE_GROUP_OUT && cmd_phase_spill_o == prev_spill_q &&
                   cmd_phase_part_o == prev_part_q) ||
            (cmd_phase_mode_o == MODE_HISTOGRAM && !prev_spill_q && overflow_q &&
             !cmd_phase_side_o);
        MODE_GROUP_OUT:
        next_ok = cmd_phase_mode_o == MODE_AGGREGATE && prev_spill_q && cmd_phase_spill_o &&
            prev_part_q != 6'd63 && cmd_phase_part_o == prev_part_q + 6'd1;
        default: next_ok = 1'b0;
      endcase
    end
  end

  a_phase_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && (fch_opcode inside {OP_JOIN, OP_GROUPBY}) |-> next_ok)
  else
    $error(
        "omq_cmd_chk: phase %0d side %0d spill %0d partition %0d after phase %0d partition %0d",
        cmd_phase_mode_o,
        cmd_phase_side_o,
        cmd_phase_spill_o,
        cmd_phase_part_o,
        prev_mode_q,
        prev_part_q
    );

  // Keep is set in every phase of a partitioned job but its last, so an OK
  // record follows a phase without it, and only a partitioned job sets it
  a_keep_partitioned :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && cmd_phase_keep_o |->
      cmd_phase_spill_o || cmd_phase_mode_o inside {MODE_HISTOGRAM, MODE_SCATTER})
  else $error("omq_cmd_chk: keep set in a job without partitioning");

  a_keep_until_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && (cmd_phase_spill_o || cmd_phase_mode_o inside {MODE_HISTOGRAM,
                                                                        MODE_SCATTER}) |->
      cmd_phase_keep_o == !(cmd_phase_spill_o && cmd_phase_part_o == 6'd63 &&
                            cmd_phase_mode_o inside {MODE_PROBE, MODE_GROUP_OUT}))
  else
    $error(
        "omq_cmd_chk: keep %0d in mode %0d partition %0d",
        cmd_phase_keep_o,
        cmd_phase_mode_o,
        cmd_phase_part_o
    );

  a_ok_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o && (cmd_cmpl_data_o[15:8] == 8'h00) && (fch_opcode inside {OP_JOIN,
                                                                                 OP_GROUPBY}) |->
      prev_valid_q && !prev_keep_q &&
      prev_mode_q == (fch_opcode == OP_JOIN ? MODE_PROBE : MODE_GROUP_OUT) &&
      (!prev_spill_q || prev_part_q == 6'd63))
  else $error("omq_cmd_chk: OK record after phase %0d partition %0d", prev_mode_q, prev_part_q);

  // ==========================================================================
  // Sort phases
  // ==========================================================================

  // A SORT runs RUN_GEN first and then one MERGE phase for every done of
  // omq_srt that came with srt_more. Its OK record follows a done without it.
  logic job_first_q;
  logic srt_more_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_first_q <= 1'b0;
      srt_more_q  <= 1'b0;
    end else begin
      if (seq_take) job_first_q <= 1'b1;
      else if (cmd_phase_start_o) job_first_q <= 1'b0;
      if (seq_take || cmd_phase_start_o) srt_more_q <= 1'b0;
      else if (unit_done_i[SRT]) srt_more_q <= srt_more_i;
    end
  end

  a_sort_modes :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && (cmd_phase_mode_o inside {MODE_RUN_GEN, MODE_MERGE}) |->
      fch_opcode == OP_SORT)
  else $error("omq_cmd_chk: sort phase in a job of opcode %0d", fch_opcode);

  a_sort_first :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && (fch_opcode == OP_SORT) && job_first_q |->
      cmd_phase_mode_o == MODE_RUN_GEN)
  else $error("omq_cmd_chk: SORT does not start with RUN_GEN");

  a_sort_merge :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_start_o && (fch_opcode == OP_SORT) && !job_first_q |->
      (cmd_phase_mode_o == MODE_MERGE) && srt_more_q)
  else $error("omq_cmd_chk: MERGE phase without srt_more, or another mode after RUN_GEN");

  a_sort_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o && (fch_opcode == OP_SORT) && !job_first_q &&
      (cmd_cmpl_data_o[15:8] == 8'h00) |-> !srt_more_q)
  else $error("omq_cmd_chk: SORT completed while omq_srt asked for another MERGE");

  // One done of omq_srt per phase, none after a flush, and the drain only
  // after it
  logic srt_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      srt_done_q <= 1'b0;
    end else if (cmd_phase_start_o) begin
      srt_done_q <= 1'b0;
    end else if (unit_done_i[SRT]) begin
      srt_done_q <= 1'b1;
    end
  end

  a_srt_more_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) srt_more_i |-> unit_done_i[SRT])
  else $error("omq_cmd_chk: srt_more without the done of omq_srt");

  a_srt_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    unit_done_i[SRT] |-> phase_q && !srt_done_q && !flushing_q && !wr_flushing_q)
  else $error("omq_cmd_chk: done of omq_srt outside a phase, twice or after a flush");

  a_srt_ack_once :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    unit_ack_i[SRT] |-> flushing_q && !acks_q[SRT])
  else $error("omq_cmd_chk: ack of omq_srt without a flush, or twice");

  a_srt_drain_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_phase_drain_o |-> srt_done_q)
  else $error("omq_cmd_chk: drain before the done of omq_srt");

  // ==========================================================================
  // Completion record
  // ==========================================================================

  logic [1:0] records_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q <= '0;
    end else if (seq_take) begin
      records_q <= '0;
    end else if (cmd_cmpl_valid_o && cmd_cmpl_ready_i && records_q != 2'd3) begin
      records_q <= records_q + 2'd1;
    end
  end

  a_cmpl_after_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_cmpl_valid_o |-> !phase_q);

  a_cmpl_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o && !cmd_cmpl_ready_i |=> cmd_cmpl_valid_o && $stable(
      cmd_cmpl_addr_o
  ));

  a_cmpl_valid_byte :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o |-> cmd_cmpl_data_o[7:0] == 8'd1);

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o |-> seq_active && records_q == 2'd0);

  a_end_after_record :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) seq_end |-> records_q == 2'd1);

  // ==========================================================================
  // Running opcode and descriptor fields
  // ==========================================================================

  // The first control read of a job is its descriptor, two beats. The STATUS
  // opcode is zero until both beats have arrived without error, then the
  // descriptor's opcode; the record carries the opcode and USER_TAG of this
  // job's descriptor, or zeros if it could not be read.
  logic        desc_wait_q;
  logic        desc_beat_q;
  logic        desc_bad_q;
  logic        desc_in_q;
  logic [ 7:0] desc_op_q;
  logic [63:0] desc_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wait_q <= 1'b0;
      desc_beat_q <= 1'b0;
      desc_bad_q  <= 1'b0;
      desc_in_q   <= 1'b0;
    end else if (seq_take) begin
      desc_wait_q <= 1'b1;
      desc_beat_q <= 1'b0;
      desc_bad_q  <= 1'b0;
      desc_in_q   <= 1'b0;
    end else if (desc_wait_q && rd_ctl_valid_i && rd_ctl_ready_o) begin
      desc_beat_q <= 1'b1;
      desc_bad_q  <= desc_bad_q || (rd_ctl_resp_i != 2'b00);
      if (rd_ctl_last_i) begin
        desc_wait_q <= 1'b0;
        desc_in_q   <= !desc_bad_q && (rd_ctl_resp_i == 2'b00);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (desc_wait_q && rd_ctl_valid_i && rd_ctl_ready_o) begin
      if (!desc_beat_q) desc_op_q <= rd_ctl_data_i[7:0];
      else desc_tag_q <= rd_ctl_data_i[127:64];
    end
  end

  // Row counts of this job's descriptor
  logic [31:0] desc_rows_a_q;
  logic [31:0] desc_rows_b_q;

  always_ff @(posedge clk) begin
    if (desc_wait_q && rd_ctl_valid_i && rd_ctl_ready_o && !desc_beat_q) begin
      desc_rows_a_q <= rd_ctl_data_i[159:128];
      desc_rows_b_q <= rd_ctl_data_i[191:160];
    end
  end

  // No flag, status or unit set of the last job while this job waits for
  // its descriptor
  a_job_flags_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    seq_active && desc_wait_q |-> !fch_desc_read && !fch_run && (fch_status == 8'h00) &&
                                  (cmd_job_units_o == 9'd0) && !cmd_cfg_open_o)
  else $error("omq_cmd_chk: flags of the last job seen before this job's descriptor");

  a_desc_read_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    seq_active && fch_desc_read |-> desc_in_q)
  else $error("omq_cmd_chk: descriptor flag set without this job's descriptor");

  // The clears of omq_cmd_fetch are tied to its own take
  a_take_fetch_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    seq_take |-> fch_state == 4'd0)
  else $error("omq_cmd_chk: job taken while the fetch is in state %0d", fch_state);

  a_cmpl_rows_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o && (cmd_cmpl_data_o[15:8] != 8'h00) |-> cmd_cmpl_data_o[255:128] == '0)
  else $error("omq_cmd_chk: rows in a record of status %0h", cmd_cmpl_data_o[15:8]);

  a_cmpl_rows_in :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o && (cmd_cmpl_data_o[15:8] == 8'h00) |->
      cmd_cmpl_data_o[191:128] == {32'd0, desc_rows_a_q} +
                                  {32'd0, (desc_op_q == OP_JOIN) ? desc_rows_b_q : 32'd0})
  else $error("omq_cmd_chk: ROWS_IN %0d not of this job's descriptor", cmd_cmpl_data_o[191:128]);

  a_status_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    seq_opcode != 8'h00 |-> seq_active && desc_in_q && (seq_opcode == desc_op_q))
  else $error("omq_cmd_chk: STATUS opcode %0h before or beside this job's descriptor", seq_opcode);

  a_cmpl_desc_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o |-> (cmd_cmpl_data_o[23:16] == (desc_in_q ? desc_op_q : 8'h00)) &&
                         (cmd_cmpl_data_o[127:64] == (desc_in_q ? desc_tag_q : 64'd0)))
  else $error("omq_cmd_chk: record opcode or tag not of this job's descriptor");

  // ==========================================================================
  // Ring indices
  // ==========================================================================

  logic [ 1:0] job_ring_q;
  logic [15:0] job_index_q;
  logic [15:0] job_mask_q;
  logic [47:0] job_cmpl_addr_q;
  logic [15:0] take_head;
  logic [15:0] take_mask;
  logic [42:0] take_cmpl;

  assign take_head = regs_head[arb_grant_ring*16+:16];
  assign take_mask = ~(16'hffff << regs_log2[arb_grant_ring*4+:4]);
  assign take_cmpl = regs_cmpl[arb_grant_ring*43+:43];

  always_ff @(posedge clk) begin
    if (seq_take) begin
      job_ring_q      <= arb_grant_ring;
      job_index_q     <= take_head & take_mask;
      job_mask_q      <= take_mask;
      job_cmpl_addr_q <= {take_cmpl, 5'd0} + {27'd0, take_head & take_mask, 5'd0};
    end
  end

  a_take_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    seq_take |-> regs_enable[arb_grant_ring] && !seq_active);

  a_cmpl_addr :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o |-> cmd_cmpl_addr_o == job_cmpl_addr_q);

  a_cmpl_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_o |-> cmd_cmpl_data_o[25:24] == job_ring_q);

  a_end_index :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    seq_end |-> seq_end_ring == job_ring_q && seq_end_index == job_index_q);

  for (genvar ring = 0; ring < 4; ring++) begin : g_ring
    // HEAD moves by one past the finished job, modulo the ring size taken
    // with the job, or by software while disabled
    a_head_moves :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) regs_head[ring*16+:16] != $past(
        regs_head[ring*16+:16]
    ) |-> !$past(
        regs_enable[ring]
    ) || ($past(
        seq_end && seq_end_ok && seq_end_ring == ring
    ) && regs_head[ring*16+:16] == (($past(
        seq_end_index
    ) + 16'd1) & job_mask_q)));

    a_end_advances :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      seq_end && seq_end_ok && seq_end_ring == ring |=>
        regs_head[ring*16+:16] == (($past(
        seq_end_index
    ) + 16'd1) & job_mask_q));
  end

endmodule
