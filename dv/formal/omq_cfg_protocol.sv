// ============================================================================
// omq_cfg_protocol.sv : configuration bus and phase start assumptions
// ============================================================================

module omq_cfg_protocol (
  input  logic       clk,
  input  logic       rst_n,
  input  logic       cmd_cfg_valid,
  input  logic [6:0] cmd_cfg_index,
  input  logic       cmd_phase_start,
  input  logic       phase_end,
  output logic       started
);

  localparam logic [6:0] LAST_SECTION = 7'd31;
  localparam logic [6:0] DESC_LO = 7'd64;
  localparam logic [6:0] DESC_HI = 7'd65;

  logic [6:0] next_index_q;
  logic [6:0] next_index_after;
  logic       configured_q;
  logic       run_q;
  logic       started_q;
  logic       first_cycle_q = 1'b1;

  // Sections 0 to 31, then both descriptor halves, in index order
  assign next_index_after = (next_index_q == LAST_SECTION) ? DESC_LO :
                            (next_index_q == DESC_HI) ? 7'd0 : next_index_q + 7'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_index_q <= 7'd0;
      configured_q <= 1'b0;
      run_q        <= 1'b0;
      started_q    <= 1'b0;
    end else begin
      if (cmd_cfg_valid) begin
        next_index_q <= next_index_after;
      end
      if (cmd_cfg_valid && (cmd_cfg_index == DESC_HI)) begin
        configured_q <= 1'b1;
      end
      if (cmd_phase_start) begin
        run_q     <= 1'b1;
        started_q <= 1'b1;
      end else if (phase_end) begin
        run_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Environment
  always @(*) begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (cmd_cfg_valid) begin
      assume (rst_n && (cmd_cfg_index == next_index_q) && !run_q && !cmd_phase_start);
    end
    if (cmd_phase_start) begin
      assume (rst_n && configured_q && (next_index_q == 7'd0) && !run_q);
    end
    if (phase_end) begin
      assume (run_q);
    end
  end

  assign started = rst_n && (cmd_phase_start || started_q);

endmodule
