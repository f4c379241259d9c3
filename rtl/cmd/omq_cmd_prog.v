// ============================================================================
// omq_cmd_prog.v : phase program of a job
// ============================================================================

module omq_cmd_prog (
  clk,
  rst_n,
  prog_load_i,
  prog_first_i,
  prog_restart_i,
  prog_opcode_i,
  prog_part_job_i,
  prog_start_i,
  srt_done_i,
  srt_more_i,
  prog_last_o,
  prog_regroup_o,
  cmd_phase_mode_o,
  cmd_phase_side_o,
  cmd_phase_spill_o,
  cmd_phase_part_o,
  cmd_phase_keep_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam integer OP_W = 8;
  localparam integer LAST_PART = OMQ_PARTS - 1;
  localparam [OMQ_PART_W-1:0] PART_LAST = LAST_PART[OMQ_PART_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire prog_load_i;
  input wire prog_first_i;
  input wire prog_restart_i;
  input wire [OP_W-1:0] prog_opcode_i;
  input wire prog_part_job_i;
  input wire prog_start_i;
  input wire srt_done_i;
  input wire srt_more_i;
  output wire prog_last_o;
  output wire prog_regroup_o;
  output wire [OMQ_MODE_W-1:0] cmd_phase_mode_o;
  output wire cmd_phase_side_o;
  output wire cmd_phase_spill_o;
  output wire [OMQ_PART_W-1:0] cmd_phase_part_o;
  output wire cmd_phase_keep_o;

  wire prog_join;
  wire prog_group;
  wire prog_sort;

  assign prog_join  = prog_opcode_i == OMQ_OP_JOIN;
  assign prog_group = prog_opcode_i == OMQ_OP_GROUPBY;
  assign prog_sort  = prog_opcode_i == OMQ_OP_SORT;

  // ==========================================================================
  // Current phase
  // ==========================================================================

  reg  [OMQ_MODE_W-1:0] mode_q;
  reg                   side_q;
  reg                   spill_q;
  reg  [OMQ_PART_W-1:0] part_q;
  reg                   keep_q;
  reg                   part_job_q;
  reg                   more_q;

  // ==========================================================================
  // Next phase
  // ==========================================================================

  reg  [OMQ_MODE_W-1:0] next_mode;
  reg                   next_side;
  reg                   next_spill;
  reg  [OMQ_PART_W-1:0] next_part;
  reg                   next_part_job;
  wire                  next_final;

  always @(*) begin
    next_mode     = mode_q;
    next_side     = 1'b0;
    next_spill    = spill_q;
    next_part     = part_q;
    next_part_job = part_job_q;

    if (prog_first_i) begin
      next_spill    = 1'b0;
      next_part     = {OMQ_PART_W{1'b0}};
      next_part_job = prog_part_job_i;
      if (prog_join) begin
        next_mode = prog_part_job_i ? OMQ_MODE_HISTOGRAM : OMQ_MODE_BUILD_A;
      end else if (prog_group) begin
        next_mode = OMQ_MODE_AGGREGATE;
      end else if (prog_sort) begin
        next_mode = OMQ_MODE_RUN_GEN;
      end else begin
        next_mode = OMQ_MODE_SCAN;
      end

    end else if (prog_restart_i) begin
      next_mode     = OMQ_MODE_HISTOGRAM;
      next_spill    = 1'b0;
      next_part     = {OMQ_PART_W{1'b0}};
      next_part_job = 1'b1;

    end else begin
      case (mode_q)
        OMQ_MODE_HISTOGRAM: begin
          next_mode = OMQ_MODE_SCATTER;
          next_side = side_q;
        end

        // The probe side follows the build side, then partition 0
        OMQ_MODE_SCATTER: begin
          if (prog_join && !side_q) begin
            next_mode = OMQ_MODE_HISTOGRAM;
            next_side = 1'b1;
          end else begin
            next_mode  = prog_join ? OMQ_MODE_BUILD_A : OMQ_MODE_AGGREGATE;
            next_spill = 1'b1;
            next_part  = {OMQ_PART_W{1'b0}};
          end
        end

        OMQ_MODE_BUILD_A:   next_mode = OMQ_MODE_BUILD_B;
        OMQ_MODE_BUILD_B:   next_mode = OMQ_MODE_PROBE;
        OMQ_MODE_AGGREGATE: next_mode = OMQ_MODE_GROUP_OUT;

        // Next partition
        OMQ_MODE_PROBE: begin
          next_mode = OMQ_MODE_BUILD_A;
          next_part = part_q + 6'd1;
        end
        OMQ_MODE_GROUP_OUT: begin
          next_mode = OMQ_MODE_AGGREGATE;
          next_part = part_q + 6'd1;
        end

        OMQ_MODE_RUN_GEN: next_mode = OMQ_MODE_MERGE;
        OMQ_MODE_MERGE:   next_mode = OMQ_MODE_MERGE;
        default:          next_mode = OMQ_MODE_SCAN;
      endcase
    end
  end

  // The PROBE or GROUP_OUT of the last partition ends the primary stream
  assign next_final = next_spill && (next_part == PART_LAST) &&
                      ((next_mode == OMQ_MODE_PROBE) || (next_mode == OMQ_MODE_GROUP_OUT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q     <= OMQ_MODE_SCAN;
      side_q     <= 1'b0;
      spill_q    <= 1'b0;
      part_q     <= {OMQ_PART_W{1'b0}};
      keep_q     <= 1'b0;
      part_job_q <= 1'b0;
    end else if (prog_load_i) begin
      mode_q     <= next_mode;
      side_q     <= next_side;
      spill_q    <= next_spill;
      part_q     <= next_part;
      keep_q     <= next_part_job && !next_final;
      part_job_q <= next_part_job;
    end
  end

  // srt_more is valid only with the done pulse of omq_srt, and the drain
  // waits for that pulse, so the flag is settled before omq_wr ends the phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      more_q <= 1'b0;
    end else if (prog_start_i) begin
      more_q <= 1'b0;
    end else if (srt_done_i) begin
      more_q <= srt_more_i;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign prog_last_o = prog_join  ? (mode_q == OMQ_MODE_PROBE) && (!spill_q || (part_q == PART_LAST)) :
                       prog_group ? (mode_q == OMQ_MODE_GROUP_OUT) &&
                                    (!spill_q || (part_q == PART_LAST)) :
                       prog_sort  ? !more_q : 1'b1;

  // Only the first AGGREGATE of a GROUPBY may restart it partitioned
  assign prog_regroup_o = prog_group && !part_job_q && (mode_q == OMQ_MODE_AGGREGATE);

  assign cmd_phase_mode_o = mode_q;
  assign cmd_phase_side_o = side_q;
  assign cmd_phase_spill_o = spill_q;
  assign cmd_phase_part_o = part_q;
  assign cmd_phase_keep_o = keep_q;

endmodule
