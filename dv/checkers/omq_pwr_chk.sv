// ============================================================================
// omq_pwr_chk.sv : clock gate enables in stop and per job
// ============================================================================

module omq_pwr_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic         clk,
  input logic         rst_n,
  input logic         qacceptn,
  input logic [ 10:0] gate_en,
  input logic [ 10:0] gate_test_en,
  input logic [ 10:0] gate_clk,
  input logic         cmd_job,
  input logic         cmd_cfg_valid,
  input logic [  6:0] cmd_cfg_index,
  input logic [255:0] cmd_cfg_data
);

  `include "omq_stream.vh"
  `include "omq_job.vh"
  `include "omq_cfg.vh"

  `include "omq_pwr_gates.svh"

  localparam int LEAVES = 16;

  int                          jobs_seen;
  int                          jobs_configured;
  longint unsigned             stopped_cycles;

  logic                        job_q;
  logic            [GATES-1:0] carry_q;
  logic            [GATES-1:0] raised_q;
  logic            [GATES-1:0] cfg_on_q;
  logic                        cfg_seen_q;
  logic            [      7:0] opcode_q;
  logic            [      7:0] flags_q;
  logic            [     31:0] rows_a_q;
  logic            [      7:0] nleaves_q;
  logic            [      3:0] leaf_oper_q     [LEAVES];

  // Units of a configured job, from its descriptor and job block
  function automatic logic [GATES-1:0] job_units();
    logic [GATES-1:0] members;
    logic             like;
    members = '0;
    like    = 1'b0;
    for (int l = 0; l < LEAVES; l++)
    if (l < nleaves_q && (leaf_oper_q[l] == OMQ_CMP_LIKE || leaf_oper_q[l] == OMQ_CMP_ILIKE))
      like = 1'b1;
    members[OMQ_UNIT_RD]  = 1'b1;
    members[OMQ_UNIT_FLT] = 1'b1;
    members[OMQ_UNIT_WR]  = 1'b1;
    case (opcode_q)
      OMQ_OP_FILTER: members[OMQ_UNIT_LIKE] = like;
      OMQ_OP_JOIN: begin
        members[OMQ_UNIT_HSH]  = 1'b1;
        members[OMQ_UNIT_JOIN] = 1'b1;
        members[GATE_TBL]      = 1'b1;
        members[OMQ_UNIT_PART] = rows_a_q > OMQ_TBL_ENTRIES || flags_q[OMQ_FLAG_PARTITION];
      end
      OMQ_OP_GROUPBY: begin
        members[OMQ_UNIT_HSH]  = 1'b1;
        members[OMQ_UNIT_AGG]  = 1'b1;
        members[GATE_TBL]      = 1'b1;
        members[OMQ_UNIT_PART] = 1'b1;
        members[OMQ_UNIT_LIKE] = like;
      end
      OMQ_OP_SORT: begin
        members[OMQ_UNIT_SRT]  = 1'b1;
        members[OMQ_UNIT_LIKE] = like;
      end
      default:       ;
    endcase
    return members;
  endfunction

  // ==========================================================================
  // Stopped state
  // ==========================================================================

  // The last gated edge ends the decision cycle, so every enable is low in
  // each cycle with QACCEPTn low, reset included
  a_stopped_closed :
  assert property (@(posedge clk) !qacceptn |-> gate_en == '0)
  else report("stopped_closed", gate_list(gate_en));

  a_test_low :
  assert property (@(posedge clk) gate_test_en == '0)
  else report("test_low");

  // Gated clock edges, counted per gate and compared at the falling edge
  // of clk with the state of the cycle that the rising edge ended
  int unsigned edges       [GATES];
  int unsigned edges_seen  [GATES];
  bit          stopped_mid;
  bit          reset_seen;

  // The bench starts the design from random state before the first reset
  always @(negedge rst_n or posedge clk) if (!rst_n) reset_seen = 1'b1;

  for (genvar g = 0; g < GATES; g++) begin : g_edges
    always @(posedge gate_clk[g]) edges[g]++;
  end

  always @(negedge clk) begin
    logic [GATES-1:0] pulsed;
    for (int g = 0; g < GATES; g++) begin
      pulsed[g]     = edges[g] != edges_seen[g];
      edges_seen[g] = edges[g];
    end
    if (stopped_mid && pulsed != '0) report("stopped_edge", gate_list(pulsed));
    stopped_mid = reset_seen && rst_n && !qacceptn;
    if (stopped_mid) stopped_cycles++;
  end

  // ==========================================================================
  // Job members
  // ==========================================================================

  // A unit outside the job may keep an enable that was already high when
  // the job started, for work of its own, but may not raise it again once
  // it has fallen
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_q      <= 1'b0;
      carry_q    <= '0;
      raised_q   <= '0;
      cfg_on_q   <= '0;
      cfg_seen_q <= 1'b0;
      opcode_q   <= '0;
      flags_q    <= '0;
      rows_a_q   <= '0;
      nleaves_q  <= '0;
      for (int l = 0; l < LEAVES; l++) leaf_oper_q[l] <= '0;
    end else begin
      job_q <= cmd_job;

      if (cmd_job && !job_q) begin
        carry_q    <= gate_en;
        raised_q   <= '0;
        cfg_on_q   <= '1;
        cfg_seen_q <= 1'b0;
        opcode_q   <= '0;
        flags_q    <= '0;
        rows_a_q   <= '0;
        nleaves_q  <= '0;
        for (int l = 0; l < LEAVES; l++) leaf_oper_q[l] <= '0;
      end else if (cmd_job) begin
        carry_q  <= carry_q & gate_en;
        raised_q <= raised_q | (gate_en & ~carry_q);
      end

      // Configuration beats
      if (cmd_job && cmd_cfg_valid) begin
        cfg_on_q   <= cfg_on_q & gate_en;
        cfg_seen_q <= 1'b1;
        if (cmd_cfg_index == OMQ_SEC_HEADER) nleaves_q <= cmd_cfg_data[8*OMQ_HDR_NLEAVES+:8];
        if (cmd_cfg_index >= OMQ_SEC_LEAF0 && cmd_cfg_index < OMQ_SEC_LEAF0 + LEAVES)
          leaf_oper_q[cmd_cfg_index-OMQ_SEC_LEAF0] <= cmd_cfg_data[8*OMQ_LEAF_OPER+:4];
        if (cmd_cfg_index == OMQ_CFG_DESC_LO) begin
          opcode_q <= cmd_cfg_data[8*OMQ_DESC_OPCODE+:8];
          flags_q  <= cmd_cfg_data[8*OMQ_DESC_FLAGS+:8];
          rows_a_q <= cmd_cfg_data[8*OMQ_DESC_ROWS_A+:32];
        end
      end

      // Job end
      if (!cmd_job && job_q && reset_seen) begin
        logic [GATES-1:0] allowed;
        logic [GATES-1:0] members;
        jobs_seen++;
        members              = cfg_seen_q ? job_units() : '0;
        allowed              = members;
        allowed[OMQ_UNIT_RD] = 1'b1;
        allowed[OMQ_UNIT_WR] = 1'b1;
        allowed[GATE_CMD]    = 1'b1;
        if ((raised_q & ~allowed) != '0)
          report("job_units", $sformatf(
                 "(opcode %0d configured %0b: %s raised)",
                 opcode_q,
                 cfg_seen_q,
                 gate_list(
                     raised_q & ~allowed
                 )
                 ));
        if (cfg_seen_q) begin
          jobs_configured++;

          // omq_tbl takes no configuration and is not in cmd_job_units
          members[GATE_CMD] = 1'b1;
          members[GATE_TBL] = 1'b0;
          if ((members & ~cfg_on_q) != '0)
            report("cfg_enabled", $sformatf(
                   "(opcode %0d: %s low in a configuration beat)",
                   opcode_q,
                   gate_list(
                       members & ~cfg_on_q
                   )
                   ));
        end
      end
    end
  end

endmodule
