// ============================================================================
// omq_like_rows_miter.sv : row count of omq_like against a mutated copy
// ============================================================================

// Only lk_rows_q is compared, in the cycles of a phase start, because the
// unit reads it nowhere else (dv/formal/m54.ys shows that). Every other
// input is free.

module omq_like_rows_miter (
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

  logic started;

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
    .lk_done_o        (),
    .lk_ack_o         (),
    .lk_busy_o        (),
    .rd_str_valid_i   (rd_str_valid_i),
    .rd_str_ready_o   (),
    .rd_str_data_i    (rd_str_data_i),
    .rd_str_byte_i    (rd_str_byte_i),
    .rd_str_end_i     (rd_str_end_i),
    .rd_str_null_i    (rd_str_null_i),
    .lk_valid_o       (),
    .lk_ready_i       (lk_ready_i),
    .lk_true_o        (),
    .lk_null_o        ()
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
    .lk_done_o        (),
    .lk_ack_o         (),
    .lk_busy_o        (),
    .rd_str_valid_i   (rd_str_valid_i),
    .rd_str_ready_o   (),
    .rd_str_data_i    (rd_str_data_i),
    .rd_str_byte_i    (rd_str_byte_i),
    .rd_str_end_i     (rd_str_end_i),
    .rd_str_null_i    (rd_str_null_i),
    .lk_valid_o       (),
    .lk_ready_i       (lk_ready_i),
    .lk_true_o        (),
    .lk_null_o        ()
  );

  // Checks
  always @(*) begin
    if (cmd_phase_start_i) begin
      assert (u_gold.lk_rows_q == u_gate.lk_rows_q);
    end
    cover (cmd_phase_start_i);
    cover (!started && (u_gold.lk_rows_q != u_gate.lk_rows_q));
  end

endmodule
