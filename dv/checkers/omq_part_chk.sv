// ============================================================================
// omq_part_chk.sv : partitioning unit port and scatter assertions
// ============================================================================

module omq_part_chk (
  input logic         clk,
  input logic         rst_n,
  input logic         cmd_phase_start_i,
  input logic         cmd_phase_flush_i,
  input logic         prt_done_o,
  input logic         prt_ack_o,
  input logic         prt_err_o,
  input logic         hsh_key_valid_i,
  input logic [  1:0] hsh_key_lanes_i,
  input logic [127:0] hsh_key_hash_i,
  input logic [255:0] hsh_key_data_i,
  input logic [  7:0] hsh_key_null_i,
  input logic [ 63:0] hsh_key_row_i,
  input logic [383:0] hsh_key_agg_i,
  input logic [  5:0] hsh_key_agg_null_i,
  input logic         hsh_key_last_i,
  input logic         prt_key_ready_o,
  input logic         prt_wr_valid_o,
  input logic         prt_wr_ready_i,
  input logic [  5:0] prt_wr_stream_o,
  input logic [ 40:0] prt_wr_block_o,
  input logic [  1:0] prt_wr_beat_o,
  input logic [255:0] prt_wr_data_o,
  input logic         snk_rec_valid_o,
  input logic         snk_rec_ready_i,
  input logic [255:0] snk_rec_data_o,
  input logic [  5:0] snk_rec_bytes_o,
  input logic [  3:0] snk_rec_count_o,
  input logic         prt_ctx_valid_o,
  input logic         prt_ctx_ready_i,
  input logic [  3:0] prt_ctx_idx_o,
  input logic [ 47:0] prt_ctx_addr_o,
  input logic [ 37:0] prt_ctx_bytes_o,
  input logic         prt_ctx_last_o,
  input logic         prt_ctx_end_o,
  input logic         sel_scat_q,
  input logic         sel_side_q,
  input logic         cfg_join_q,
  input logic         tbl_wr_en,
  input logic [  6:0] tbl_wr_addr,
  input logic [ 72:0] tbl_wr_data
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int PARTS = 64;
  localparam int KEY_W = 849;
  localparam int WR_W = 305;
  localparam int SNK_W = 266;
  localparam int CTX_W = 92;

  logic [KEY_W-1:0] chk_key_pay;
  logic [ WR_W-1:0] chk_wr_pay;
  logic [SNK_W-1:0] chk_snk_pay;
  logic [CTX_W-1:0] chk_ctx_pay;
  logic             chk_flush_q;
  logic             chk_stream_rst_n;
  logic             chk_key_mine_q;
  logic             chk_wr_take;

  assign chk_key_pay = {
    hsh_key_last_i,
    hsh_key_lanes_i,
    hsh_key_agg_null_i,
    hsh_key_agg_i,
    hsh_key_row_i,
    hsh_key_null_i,
    hsh_key_data_i,
    hsh_key_hash_i
  };
  assign chk_wr_pay = {prt_wr_stream_o, prt_wr_block_o, prt_wr_beat_o, prt_wr_data_o};
  assign chk_snk_pay = {snk_rec_count_o, snk_rec_bytes_o, snk_rec_data_o};
  assign chk_ctx_pay = {
    prt_ctx_end_o, prt_ctx_last_o, prt_ctx_bytes_o, prt_ctx_addr_o, prt_ctx_idx_o
  };
  assign chk_wr_take = prt_wr_valid_o && prt_wr_ready_i;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // A flush ends every stream, so the hold rules rest in the flush cycle
  // and the one after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_flush_q <= 1'b0;
    else chk_flush_q <= cmd_phase_flush_i;
  end

  assign chk_stream_rst_n = rst_n && !cmd_phase_flush_i && !chk_flush_q;

  // The key stream also feeds omq_join and omq_agg, so its hold rules apply
  // only once this unit has raised ready in the phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_key_mine_q <= 1'b0;
    else if (cmd_phase_start_i || cmd_phase_flush_i) chk_key_mine_q <= 1'b0;
    else if (prt_key_ready_o) chk_key_mine_q <= 1'b1;
  end

  omq_stream_chk #(
    .WIDTH(KEY_W)
  ) u_key_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n && chk_key_mine_q),
    .valid_i(hsh_key_valid_i),
    .ready_i(prt_key_ready_o),
    .data_i (chk_key_pay)
  );

  omq_stream_chk #(
    .WIDTH(WR_W)
  ) u_wr_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n),
    .valid_i(prt_wr_valid_o),
    .ready_i(prt_wr_ready_i),
    .data_i (chk_wr_pay)
  );

  omq_stream_chk #(
    .WIDTH(SNK_W)
  ) u_snk_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n),
    .valid_i(snk_rec_valid_o),
    .ready_i(snk_rec_ready_i),
    .data_i (chk_snk_pay)
  );

  omq_stream_chk #(
    .WIDTH(CTX_W)
  ) u_ctx_chk (
    .clk    (clk),
    .rst_n  (chk_stream_rst_n),
    .valid_i(prt_ctx_valid_o),
    .ready_i(prt_ctx_ready_i),
    .data_i (chk_ctx_pay)
  );

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !$isunknown(
      {
        prt_key_ready_o,
        prt_wr_valid_o,
        snk_rec_valid_o,
        prt_ctx_valid_o,
        prt_done_o,
        prt_ack_o,
        prt_err_o
      }
  ));

  // The run context port is ORed with that of omq_srt
  a_ctx_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !prt_ctx_valid_o |-> (chk_ctx_pay == '0))
  else $error("omq_part_chk: run context fields not zero without valid");

  a_snk_count :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    snk_rec_valid_o |-> (snk_rec_count_o inside {4'd1, 4'd2}) && (snk_rec_bytes_o != 6'd0))
  else $error("omq_part_chk: sink transfer without one or two records");

  // ==========================================================================
  // Regions and scatter
  // ==========================================================================

  logic [40:0] chk_region_block[2*PARTS];
  logic [31:0] chk_region_count[2*PARTS];
  logic [42:0] chk_next        [  PARTS];
  int          chk_beats       [  PARTS];
  logic        chk_scat_q;
  logic        chk_side_q;
  logic        chk_join_q;
  logic [42:0] chk_wr_addr;
  int          chk_expected;

  assign chk_wr_addr = {prt_wr_block_o, prt_wr_beat_o};

  // The walk's table writes give each region its start and record count
  always_ff @(posedge clk) begin
    if (tbl_wr_en) begin
      chk_region_block[tbl_wr_addr] <= tbl_wr_data[72:32];
      chk_region_count[tbl_wr_addr] <= tbl_wr_data[31:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_scat_q <= 1'b0;
      chk_side_q <= 1'b0;
      chk_join_q <= 1'b0;
    end else if (cmd_phase_flush_i) begin
      chk_scat_q <= 1'b0;
    end else if (cmd_phase_start_i) begin
      chk_scat_q <= sel_scat_q;
      chk_side_q <= sel_side_q;
      chk_join_q <= cfg_join_q;
    end else if (prt_done_o) begin
      chk_scat_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_phase_start_i && sel_scat_q) begin
      for (int part = 0; part < PARTS; part++) begin
        chk_next[part]  <= {chk_region_block[{sel_side_q, part[5:0]}], 2'b00};
        chk_beats[part] <= 0;
      end
    end else if (chk_wr_take) begin
      chk_next[prt_wr_stream_o]  <= chk_wr_addr + 43'd1;
      chk_beats[prt_wr_stream_o] <= chk_beats[prt_wr_stream_o] + 1;
    end
  end

  a_wr_in_scatter :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    prt_wr_valid_o && !cmd_phase_flush_i |-> chk_scat_q)
  else $error("omq_part_chk: partition write outside SCATTER");

  a_wr_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    chk_wr_take && chk_scat_q |-> (chk_wr_addr == chk_next[prt_wr_stream_o]))
  else
    $error(
        "omq_part_chk: beat of partition %0d at block %h beat %0d, expected block %h beat %0d",
        prt_wr_stream_o,
        prt_wr_block_o,
        prt_wr_beat_o,
        chk_next[prt_wr_stream_o][42:2],
        chk_next[prt_wr_stream_o][1:0]
    );

  // Every partition receives exactly the records HISTOGRAM counted
  always @(posedge clk) begin
    if (rst_n && chk_scat_q && prt_done_o && !cmd_phase_flush_i) begin
      for (int part = 0; part < PARTS; part++) begin
        chk_expected = int'(chk_region_count[{chk_side_q, part[5:0]}]) * (chk_join_q ? 1 : 2);
        a_scatter_count :
        assert (chk_beats[part] == chk_expected)
        else
          $error(
              "omq_part_chk: partition %0d received %0d beats in SCATTER, its count gives %0d",
              part,
              chk_beats[part],
              chk_expected
          );
      end
    end
  end

endmodule
