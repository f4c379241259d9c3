// ============================================================================
// omq_hsh_cfg_miter.sv : omq_hsh_cfg against a mutated copy
// ============================================================================

// omq_hsh reads cfg_part_o and cfg_rows_zero_o only with a phase start, and
// the batch buffer reads the key and aggregate layout only for batches it
// has taken, which needs hsh_open_q, set by a start. The outputs are
// therefore compared in the start cycle and in every cycle after it. The
// phase mode, side and spill flag are left free, so the proof holds for
// every sequence of them.

module omq_hsh_cfg_miter (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_cfg_valid_i,
  input logic [  6:0] cmd_cfg_index_i,
  input logic [255:0] cmd_cfg_data_i,
  input logic [  3:0] cmd_phase_mode_i,
  input logic         cmd_phase_side_i,
  input logic         cmd_phase_spill_i,
  input logic         cmd_phase_start_i,
  input logic         phase_end_i
);

  localparam int OUT_W = 215;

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
  omq_hsh_cfg u_gold (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_cfg_valid_i   (cmd_cfg_valid_i),
    .cmd_cfg_index_i   (cmd_cfg_index_i),
    .cmd_cfg_data_i    (cmd_cfg_data_i),
    .cmd_phase_mode_i  (cmd_phase_mode_i),
    .cmd_phase_side_i  (cmd_phase_side_i),
    .cmd_phase_spill_i (cmd_phase_spill_i),
    .cfg_part_o        (gold_out[0]),
    .cfg_spill_o       (gold_out[213]),
    .cfg_group_o       (gold_out[214]),
    .cfg_rows_zero_o   (gold_out[1]),
    .cfg_key_col_o     (gold_out[2+:32]),
    .cfg_key_beat_o    (gold_out[34+:48]),
    .cfg_key_pos_o     (gold_out[82+:48]),
    .cfg_key_used_o    (gold_out[130+:16]),
    .cfg_null_beat_o   (gold_out[146+:12]),
    .cfg_null_slot_o   (gold_out[158+:12]),
    .cfg_null_used_o   (gold_out[170+:4]),
    .cfg_agg_beat_o    (gold_out[174+:9]),
    .cfg_agg_pos_o     (gold_out[183+:9]),
    .cfg_agg_wclass_o  (gold_out[192+:6]),
    .cfg_agg_slot_o    (gold_out[198+:9]),
    .cfg_agg_nullable_o(gold_out[207+:3]),
    .cfg_agg_used_o    (gold_out[210+:3])
  );

  omq_hsh_cfg_gate u_gate (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_cfg_valid_i   (cmd_cfg_valid_i),
    .cmd_cfg_index_i   (cmd_cfg_index_i),
    .cmd_cfg_data_i    (cmd_cfg_data_i),
    .cmd_phase_mode_i  (cmd_phase_mode_i),
    .cmd_phase_side_i  (cmd_phase_side_i),
    .cmd_phase_spill_i (cmd_phase_spill_i),
    .cfg_part_o        (gate_out[0]),
    .cfg_spill_o       (gate_out[213]),
    .cfg_group_o       (gate_out[214]),
    .cfg_rows_zero_o   (gate_out[1]),
    .cfg_key_col_o     (gate_out[2+:32]),
    .cfg_key_beat_o    (gate_out[34+:48]),
    .cfg_key_pos_o     (gate_out[82+:48]),
    .cfg_key_used_o    (gate_out[130+:16]),
    .cfg_null_beat_o   (gate_out[146+:12]),
    .cfg_null_slot_o   (gate_out[158+:12]),
    .cfg_null_used_o   (gate_out[170+:4]),
    .cfg_agg_beat_o    (gate_out[174+:9]),
    .cfg_agg_pos_o     (gate_out[183+:9]),
    .cfg_agg_wclass_o  (gate_out[192+:6]),
    .cfg_agg_slot_o    (gate_out[198+:9]),
    .cfg_agg_nullable_o(gate_out[207+:3]),
    .cfg_agg_used_o    (gate_out[210+:3])
  );

  // Checks
  always @(*) begin
    if (started) begin
      assert (gold_out == gate_out);
    end
    cover (cmd_phase_start_i);
    cover (!started && (gold_out != gate_out));
  end

endmodule
