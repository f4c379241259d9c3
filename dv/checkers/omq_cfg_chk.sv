// ============================================================================
// omq_cfg_chk.sv : configuration bus order and phase starts
// ============================================================================

module omq_cfg_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic       clk,
  input logic       rst_n,
  input logic       cmd_cfg_valid_o,
  input logic [6:0] cmd_cfg_index_o,
  input logic       cmd_phase_start_o,
  input logic       cmd_phase_drain_o,
  input logic       cmd_phase_flush_o,
  input logic       cmd_wr_flush_o,
  input logic [8:0] unit_done_i,
  input logic [8:0] unit_ack_i
);

  localparam int WR = 2;
  localparam logic [6:0] LAST_SECTION = 7'd31;
  localparam logic [6:0] DESC_LO = 7'd64;
  localparam logic [6:0] DESC_HI = 7'd65;

  int fail_count;
  int caught     [string];

  task automatic report(input string rule, input string detail = "");
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s %s", $time, rule, detail);
    else $error("%m: %s %s", rule, detail);
  endtask

  // ==========================================================================
  // Index sequence
  // ==========================================================================

  logic [6:0] next_index_q;
  logic [6:0] index_after;
  logic       configured_q;

  // Sections 0 to 31, then the descriptor halves 64 and 65. After a beat out
  // of order the sequence continues from the index seen, so that one fault
  // is reported once.
  assign index_after = cmd_cfg_index_o == LAST_SECTION ? DESC_LO :
                       cmd_cfg_index_o == DESC_HI ? 7'd0 : cmd_cfg_index_o + 7'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= 7'd0;
      configured_q <= 1'b0;
    end else if (cmd_cfg_valid_o) begin
      next_index_q <= index_after;
      if (cmd_cfg_index_o == DESC_HI) configured_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Phase tracking
  // ==========================================================================

  logic phase_q;
  logic drained_q;
  logic flushing_q;
  logic wr_flushing_q;

  // A phase ends with the done of omq_wr after the drain, or with the ack of
  // omq_wr after its flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= 1'b0;
      drained_q     <= 1'b0;
      flushing_q    <= 1'b0;
      wr_flushing_q <= 1'b0;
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

      if (cmd_phase_flush_o) flushing_q <= 1'b1;
      else if (cmd_wr_flush_o) flushing_q <= 1'b0;

      if (cmd_wr_flush_o) wr_flushing_q <= 1'b1;
      else if (wr_flushing_q && unit_ack_i[WR]) wr_flushing_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Rules
  // ==========================================================================

  a_cfg_order :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_cfg_valid_o |-> cmd_cfg_index_o == next_index_q)
  else report("cfg_order", $sformatf("index %0d, expected %0d", cmd_cfg_index_o, next_index_q));

  a_cfg_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_cfg_valid_o |-> !phase_q && !cmd_phase_start_o)
  else report("cfg_idle", $sformatf("index %0d", cmd_cfg_index_o));

  a_start_configured :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_phase_start_o |-> configured_q && next_index_q == 7'd0)
  else
    report("start_configured", $sformatf(
           "configured %0d, next index %0d", configured_q, next_index_q));

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_phase_start_o |-> !phase_q)
  else report("start_idle");

  // omq_cmd is not clocked during reset, so in the top level this rule
  // sees few edges or none
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !cmd_cfg_valid_o && !cmd_phase_start_o)
  else report("reset_quiet");

endmodule
