// ============================================================================
// omq_srt_cfg_miter.sv : omq_srt_cfg against a mutated copy
// ============================================================================

// omq_srt reads the configuration only from its first phase start on. The
// record former takes batches only while a RUN_GEN phase is open and is
// cleared at the run start, the merge takes its sizes at the merge start,
// and the registers that copy the outputs every cycle (cfg_cut_q) hold
// nothing older than one cycle. The outputs are therefore compared in the
// start cycle and in every cycle after it. Before the first start they can
// differ, which is why eqy fails on the module alone.

module omq_srt_cfg_miter (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_cfg_valid_i,
  input logic [  6:0] cmd_cfg_index_i,
  input logic [255:0] cmd_cfg_data_i,
  input logic         cmd_phase_start_i,
  input logic         phase_end_i
);

  localparam int OUT_W = 294;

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
  omq_srt_cfg u_gold (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_cfg_valid_i       (cmd_cfg_valid_i),
    .cmd_cfg_index_i       (cmd_cfg_index_i),
    .cmd_cfg_data_i        (cmd_cfg_data_i),
    .srt_cfg_keys_o        (gold_out[0+:3]),
    .srt_cfg_key_used_o    (gold_out[3+:4]),
    .srt_cfg_key_col_o     (gold_out[7+:12]),
    .srt_cfg_key_bytes_o   (gold_out[19+:16]),
    .srt_cfg_key_type_o    (gold_out[35+:16]),
    .srt_cfg_key_desc_o    (gold_out[51+:4]),
    .srt_cfg_key_nfirst_o  (gold_out[55+:4]),
    .srt_cfg_key_nullable_o(gold_out[59+:4]),
    .srt_cfg_key_beat_o    (gold_out[63+:12]),
    .srt_cfg_key_slot_o    (gold_out[75+:12]),
    .srt_cfg_key_pos_o     (gold_out[87+:12]),
    .srt_cfg_key_msb_o     (gold_out[99+:32]),
    .srt_cfg_topn_o        (gold_out[131+:32]),
    .srt_cfg_rows_a_o      (gold_out[163+:32]),
    .srt_cfg_rows_zero_o   (gold_out[195]),
    .srt_cfg_scratch_addr_o(gold_out[196+:48]),
    .srt_cfg_half_o        (gold_out[244+:38]),
    .srt_cfg_run_len_o     (gold_out[282+:12])
  );

  omq_srt_cfg_gate u_gate (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .cmd_cfg_valid_i       (cmd_cfg_valid_i),
    .cmd_cfg_index_i       (cmd_cfg_index_i),
    .cmd_cfg_data_i        (cmd_cfg_data_i),
    .srt_cfg_keys_o        (gate_out[0+:3]),
    .srt_cfg_key_used_o    (gate_out[3+:4]),
    .srt_cfg_key_col_o     (gate_out[7+:12]),
    .srt_cfg_key_bytes_o   (gate_out[19+:16]),
    .srt_cfg_key_type_o    (gate_out[35+:16]),
    .srt_cfg_key_desc_o    (gate_out[51+:4]),
    .srt_cfg_key_nfirst_o  (gate_out[55+:4]),
    .srt_cfg_key_nullable_o(gate_out[59+:4]),
    .srt_cfg_key_beat_o    (gate_out[63+:12]),
    .srt_cfg_key_slot_o    (gate_out[75+:12]),
    .srt_cfg_key_pos_o     (gate_out[87+:12]),
    .srt_cfg_key_msb_o     (gate_out[99+:32]),
    .srt_cfg_topn_o        (gate_out[131+:32]),
    .srt_cfg_rows_a_o      (gate_out[163+:32]),
    .srt_cfg_rows_zero_o   (gate_out[195]),
    .srt_cfg_scratch_addr_o(gate_out[196+:48]),
    .srt_cfg_half_o        (gate_out[244+:38]),
    .srt_cfg_run_len_o     (gate_out[282+:12])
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
