// ============================================================================
// omq_like_miter.sv : omq_like against a mutated copy
// ============================================================================

// omq_like is the whole unit, so its outputs are compared in every cycle,
// reset included. The verdicts are compared while lk_valid_o is asserted,
// because the FIFO and pipeline data have no reset and start at different
// values in the two copies. The string stream, the verdict ready, the phase
// mode, the spill flag and the flush are left free.

module omq_like_miter (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_cfg_valid_i,
  input logic [  6:0] cmd_cfg_index_i,
  input logic [255:0] cmd_cfg_data_i,
  input logic         cmd_phase_start_i,
  input logic [  3:0] cmd_phase_mode_i,
  input logic         cmd_phase_spill_i,
  input logic         cmd_phase_flush_i,
  input logic         phase_end_i,
  input logic         rd_str_valid_i,
  input logic [127:0] rd_str_data_i,
  input logic [ 15:0] rd_str_byte_i,
  input logic [ 15:0] rd_str_end_i,
  input logic [ 15:0] rd_str_null_i,
  input logic         lk_ready_i
);

  localparam int OUT_W = 20;

  logic             started;
  logic [OUT_W-1:0] gold_out;
  logic [OUT_W-1:0] gate_out;

  omq_cfg_protocol u_protocol (
    .clk            (clk),
    .rst_n          (rst_n),
    .cmd_cfg_valid  (cmd_cfg_valid_i),
    .cmd_cfg_index  (cmd_cfg_index_i),
    .cmd_phase_start(cmd_phase_start_i),
    .phase_end      (phase_end_i),
    .started        (started)
  );

  // Original and mutated copy
  omq_like u_gold (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_cfg_valid_i  (cmd_cfg_valid_i),
    .cmd_cfg_index_i  (cmd_cfg_index_i),
    .cmd_cfg_data_i   (cmd_cfg_data_i),
    .cmd_phase_start_i(cmd_phase_start_i),
    .cmd_phase_mode_i (cmd_phase_mode_i),
    .cmd_phase_spill_i(cmd_phase_spill_i),
    .cmd_phase_flush_i(cmd_phase_flush_i),
    .lk_done_o        (gold_out[0]),
    .lk_ack_o         (gold_out[1]),
    .rd_str_valid_i   (rd_str_valid_i),
    .rd_str_ready_o   (gold_out[2]),
    .rd_str_data_i    (rd_str_data_i),
    .rd_str_byte_i    (rd_str_byte_i),
    .rd_str_end_i     (rd_str_end_i),
    .rd_str_null_i    (rd_str_null_i),
    .lk_valid_o       (gold_out[3]),
    .lk_ready_i       (lk_ready_i),
    .lk_true_o        (gold_out[4+:8]),
    .lk_null_o        (gold_out[12+:8])
  );

  omq_like_gate u_gate (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_cfg_valid_i  (cmd_cfg_valid_i),
    .cmd_cfg_index_i  (cmd_cfg_index_i),
    .cmd_cfg_data_i   (cmd_cfg_data_i),
    .cmd_phase_start_i(cmd_phase_start_i),
    .cmd_phase_mode_i (cmd_phase_mode_i),
    .cmd_phase_spill_i(cmd_phase_spill_i),
    .cmd_phase_flush_i(cmd_phase_flush_i),
    .lk_done_o        (gate_out[0]),
    .lk_ack_o         (gate_out[1]),
    .rd_str_valid_i   (rd_str_valid_i),
    .rd_str_ready_o   (gate_out[2]),
    .rd_str_data_i    (rd_str_data_i),
    .rd_str_byte_i    (rd_str_byte_i),
    .rd_str_end_i     (rd_str_end_i),
    .rd_str_null_i    (rd_str_null_i),
    .lk_valid_o       (gate_out[3]),
    .lk_ready_i       (lk_ready_i),
    .lk_true_o        (gate_out[4+:8]),
    .lk_null_o        (gate_out[12+:8])
  );

  // Checks
  always @(*) begin
    assert (gold_out[3:0] == gate_out[3:0]);
    if (gold_out[3]) begin
      assert (gold_out[19:4] == gate_out[19:4]);
    end
    cover (cmd_phase_start_i);
    cover (started && gold_out[2]);
  end

endmodule
