// ============================================================================
// omq_wr_snk.v : sink records into the primary stream
// ============================================================================

module omq_wr_snk (
  clk,
  rst_n,
  snk_run_i,
  snk_drop_i,
  snk_clear_i,
  snk_adv_i,
  snk_cap_load_i,
  snk_cap_i,
  snk_rows_clear_i,
  snk_rec_valid_i,
  snk_rec_ready_o,
  snk_rec_data_i,
  snk_rec_bytes_i,
  snk_rec_count_i,
  snk_en_o,
  snk_data_o,
  snk_bytes_o,
  snk_rows_o,
  snk_cap_err_o,
  snk_empty_o
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  localparam integer REC_W = OMQ_DATA_W + OMQ_REC_BYTES_W + OMQ_REC_COUNT_W;
  localparam integer HIGH_W = OMQ_ROW_W - OMQ_REC_COUNT_W;

  input  wire                       clk;
  input  wire                       rst_n;
  input  wire                       snk_run_i;
  input  wire                       snk_drop_i;
  input  wire                       snk_clear_i;
  input  wire                       snk_adv_i;
  input  wire                       snk_cap_load_i;
  input  wire [      OMQ_ROW_W-1:0] snk_cap_i;
  input  wire                       snk_rows_clear_i;
  input  wire                       snk_rec_valid_i;
  output wire                       snk_rec_ready_o;
  input  wire [     OMQ_DATA_W-1:0] snk_rec_data_i;
  input  wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_i;
  input  wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_i;
  output wire                       snk_en_o;
  output wire [     OMQ_DATA_W-1:0] snk_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_bytes_o;
  output wire [      OMQ_ROW_W-1:0] snk_rows_o;
  output wire                       snk_cap_err_o;
  output wire                       snk_empty_o;

  // ==========================================================================
  // Input register
  // ==========================================================================

  wire                       in_valid;
  wire                       in_ready;
  wire                       in_take;
  wire [     OMQ_DATA_W-1:0] in_data;
  wire [OMQ_REC_BYTES_W-1:0] in_bytes;
  wire [OMQ_REC_COUNT_W-1:0] in_count;
  wire                       skid_ready;

  omq_skid #(
    .WIDTH(REC_W)
  ) u_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (snk_clear_i),
    .in_valid_i (snk_rec_valid_i && snk_run_i),
    .in_ready_o (skid_ready),
    .in_data_i  ({snk_rec_data_i, snk_rec_bytes_i, snk_rec_count_i}),
    .out_valid_o(in_valid),
    .out_ready_i(in_ready),
    .out_data_o ({in_data, in_bytes, in_count})
  );

  assign snk_rec_ready_o = skid_ready && snk_run_i;

  // ==========================================================================
  // Capacity in records
  // ==========================================================================

  reg                        snk_stage_valid_q;
  reg  [     OMQ_DATA_W-1:0] snk_stage_data_q;
  reg  [OMQ_REC_BYTES_W-1:0] snk_stage_bytes_q;
  reg  [      OMQ_ROW_W-1:0] snk_remain_q;
  reg  [      OMQ_ROW_W-1:0] snk_rows_q;
  reg                        snk_cap_err_q;
  reg                        snk_stop_q;
  wire                       snk_over;
  wire                       snk_write;

  // After the first refused transfer every later one is dropped as well
  assign in_ready = snk_drop_i || snk_stop_q || !snk_stage_valid_q || snk_adv_i;
  assign in_take = in_valid && in_ready;
  // A record split over transfers starts with a count of zero, so no bytes at
  // all go out once CAPACITY records are complete
  assign snk_over  = (snk_remain_q[OMQ_ROW_W-1:OMQ_REC_COUNT_W] == {HIGH_W{1'b0}}) &&
                     ((in_count > snk_remain_q[OMQ_REC_COUNT_W-1:0]) ||
                      (snk_remain_q[OMQ_REC_COUNT_W-1:0] == {OMQ_REC_COUNT_W{1'b0}}));
  assign snk_write = in_take && !snk_drop_i && !snk_stop_q && !snk_over;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snk_stage_valid_q <= 1'b0;
      snk_remain_q      <= {OMQ_ROW_W{1'b0}};
      snk_rows_q        <= {OMQ_ROW_W{1'b0}};
      snk_cap_err_q     <= 1'b0;
      snk_stop_q        <= 1'b0;
    end else begin
      snk_cap_err_q <= in_take && !snk_drop_i && !snk_stop_q && snk_over;

      if (snk_clear_i) begin
        snk_stage_valid_q <= 1'b0;
      end else if (snk_write) begin
        snk_stage_valid_q <= 1'b1;
      end else if (snk_adv_i) begin
        snk_stage_valid_q <= 1'b0;
      end

      if (snk_cap_load_i) begin
        snk_remain_q <= snk_cap_i;
      end else if (snk_write) begin
        snk_remain_q <= snk_remain_q - {{HIGH_W{1'b0}}, in_count};
      end

      if (snk_rows_clear_i) begin
        snk_rows_q <= {OMQ_ROW_W{1'b0}};
      end else if (snk_write) begin
        snk_rows_q <= snk_rows_q + {{HIGH_W{1'b0}}, in_count};
      end

      if (snk_rows_clear_i || snk_clear_i) begin
        snk_stop_q <= 1'b0;
      end else if (in_take && snk_over) begin
        snk_stop_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (snk_write) begin
      snk_stage_data_q  <= in_data;
      snk_stage_bytes_q <= in_bytes;
    end
  end

  assign snk_en_o      = snk_stage_valid_q;
  assign snk_data_o    = snk_stage_data_q;
  assign snk_bytes_o   = snk_stage_bytes_q;
  assign snk_rows_o    = snk_rows_q;
  assign snk_cap_err_o = snk_cap_err_q;
  assign snk_empty_o   = !in_valid && !snk_stage_valid_q;

endmodule
