// ============================================================================
// omq_pwr_phase_chk.sv : enables at gate close and phase start
// ============================================================================

module omq_pwr_phase_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic        clk,
  input logic        rst_n,
  input logic        qacceptn,
  input logic [ 8:0] cmd_job_units,
  input logic        cmd_phase_start,
  input logic [ 3:0] cmd_phase_mode,
  input logic        cmd_phase_spill,
  input logic [ 9:0] unit_busy,
  input logic [10:0] pwr_en
);

  `include "omq_stream.vh"

  `include "omq_pwr_gates.svh"

  localparam int MODE_EDGES = 4;

  longint unsigned                  closes;
  longint unsigned                  starts;
  longint unsigned                  unit_starts[ GATES-1:0];

  logic            [     GATES-1:0] en_q;
  logic                             qacceptn_q;
  logic            [     GATES-1:0] hist_en    [MODE_EDGES];
  logic            [OMQ_MODE_W-1:0] hist_mode  [MODE_EDGES];
  logic                             hist_spill [MODE_EDGES];
  logic                             hist_valid [MODE_EDGES];

  // Units that take part in a phase, x and L entries of the participation
  // table (L only with omq_like among the job's units). listed is clear for
  // a mode and spill pair the table does not give.
  function automatic logic [GATES-1:0] takes_part(
      input logic [OMQ_MODE_W-1:0] mode, input logic spill, input logic like, output logic listed);
    logic [GATES-1:0] parts;
    parts  = '0;
    listed = 1'b1;
    case (mode)
      OMQ_MODE_SCAN: begin
        listed               = !spill;
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = 1'b1;
        parts[OMQ_UNIT_WR]   = 1'b1;
        parts[OMQ_UNIT_LIKE] = like;
      end
      OMQ_MODE_BUILD_A: begin
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = !spill;
        parts[OMQ_UNIT_HSH]  = 1'b1;
        parts[OMQ_UNIT_JOIN] = 1'b1;
        parts[OMQ_UNIT_PART] = spill;
        parts[GATE_TBL]      = 1'b1;
      end
      OMQ_MODE_BUILD_B: begin
        parts[OMQ_UNIT_JOIN] = 1'b1;
        parts[GATE_TBL]      = 1'b1;
      end
      OMQ_MODE_PROBE: begin
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = !spill;
        parts[OMQ_UNIT_WR]   = 1'b1;
        parts[OMQ_UNIT_HSH]  = 1'b1;
        parts[OMQ_UNIT_JOIN] = 1'b1;
        parts[OMQ_UNIT_PART] = spill;
        parts[GATE_TBL]      = 1'b1;
      end
      OMQ_MODE_AGGREGATE: begin
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = !spill;
        parts[OMQ_UNIT_LIKE] = like && !spill;
        parts[OMQ_UNIT_HSH]  = 1'b1;
        parts[OMQ_UNIT_AGG]  = 1'b1;
        parts[OMQ_UNIT_PART] = spill;
        parts[GATE_TBL]      = 1'b1;
      end
      OMQ_MODE_GROUP_OUT: begin
        parts[OMQ_UNIT_WR]  = 1'b1;
        parts[OMQ_UNIT_AGG] = 1'b1;
        parts[GATE_TBL]     = 1'b1;
      end
      OMQ_MODE_RUN_GEN: begin
        listed               = !spill;
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = 1'b1;
        parts[OMQ_UNIT_WR]   = 1'b1;
        parts[OMQ_UNIT_LIKE] = like;
        parts[OMQ_UNIT_SRT]  = 1'b1;
      end
      OMQ_MODE_MERGE: begin
        listed              = !spill;
        parts[OMQ_UNIT_RD]  = 1'b1;
        parts[OMQ_UNIT_WR]  = 1'b1;
        parts[OMQ_UNIT_SRT] = 1'b1;
      end
      OMQ_MODE_HISTOGRAM: begin
        listed               = !spill;
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = 1'b1;
        parts[OMQ_UNIT_LIKE] = like;
        parts[OMQ_UNIT_HSH]  = 1'b1;
        parts[OMQ_UNIT_PART] = 1'b1;
      end
      OMQ_MODE_SCATTER: begin
        listed               = !spill;
        parts[OMQ_UNIT_RD]   = 1'b1;
        parts[OMQ_UNIT_FLT]  = 1'b1;
        parts[OMQ_UNIT_WR]   = 1'b1;
        parts[OMQ_UNIT_LIKE] = like;
        parts[OMQ_UNIT_HSH]  = 1'b1;
        parts[OMQ_UNIT_PART] = 1'b1;
      end
      default: listed = 1'b0;
    endcase
    return parts;
  endfunction

  // The bench starts the design from random state before the first reset
  bit reset_seen;

  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen = 1'b1;

  // ==========================================================================
  // Idle on close
  // ==========================================================================

  // The move to STOPPED clears every enable at the edge that lowers
  // qacceptn, and may stop a unit in the middle of its work
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q       <= '0;
      qacceptn_q <= 1'b0;
    end else begin
      logic [GATES-1:0] fell;
      fell          = en_q & ~pwr_en;
      fell[GATES-1] = 1'b0;
      if (reset_seen && fell != '0 && !(qacceptn_q && !qacceptn)) begin
        closes += $countones(fell);
        if ((fell & GATES'(unit_busy)) != '0)
          report("idle_on_close", $sformatf(
                 "(%s busy as its enable fell)", gate_list(fell & GATES'(unit_busy))));
      end
      en_q       <= pwr_en;
      qacceptn_q <= qacceptn;
    end
  end

  // ==========================================================================
  // Mode edges
  // ==========================================================================

  // The last four cycles before this one, newest first. The start pulse
  // ends the cycle it is high in, so the unit must be clocked at the four
  // edges ahead of it with the mode and spill of the start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < MODE_EDGES; k++) begin
        hist_en[k]    <= '0;
        hist_mode[k]  <= '0;
        hist_spill[k] <= 1'b0;
        hist_valid[k] <= 1'b0;
      end
    end else begin
      if (reset_seen && cmd_phase_start) begin
        logic [GATES-1:0] parts;
        logic [GATES-1:0] late;
        logic             listed;
        parts = takes_part(cmd_phase_mode, cmd_phase_spill, cmd_job_units[OMQ_UNIT_LIKE], listed);
        starts++;
        for (int g = 0; g < GATES; g++) if (parts[g]) unit_starts[g]++;
        if (!listed)
          report("mode_listed", $sformatf(
                 "(start with mode %0d spill %0b)", cmd_phase_mode, cmd_phase_spill));
        if ((parts & ~pwr_en) != '0)
          report("mode_start", $sformatf(
                 "(mode %0d spill %0b: %s gated at the start)",
                 cmd_phase_mode,
                 cmd_phase_spill,
                 gate_list(
                     parts & ~pwr_en
                 )
                 ));
        late = '0;
        for (int k = 0; k < MODE_EDGES; k++) begin
          if (!hist_valid[k] || hist_mode[k] != cmd_phase_mode || hist_spill[k] != cmd_phase_spill)
            late = parts;
          else late |= parts & ~hist_en[k];
        end
        if (late != '0)
          report("mode_edges", $sformatf(
                 "(mode %0d spill %0b: %s under four clocked edges)",
                 cmd_phase_mode,
                 cmd_phase_spill,
                 gate_list(
                     late
                 )
                 ));
      end
      hist_en[0]    <= pwr_en;
      hist_mode[0]  <= cmd_phase_mode;
      hist_spill[0] <= cmd_phase_spill;
      hist_valid[0] <= 1'b1;
      for (int k = 1; k < MODE_EDGES; k++) begin
        hist_en[k]    <= hist_en[k-1];
        hist_mode[k]  <= hist_mode[k-1];
        hist_spill[k] <= hist_spill[k-1];
        hist_valid[k] <= hist_valid[k-1];
      end
    end
  end

endmodule
