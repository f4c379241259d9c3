// ============================================================================
// omq_agg_out.v : group records for GROUP_OUT
// ============================================================================

module omq_agg_out (
  clk,
  rst_n,
  cfg_keys_i,
  cfg_func_i,
  cfg_used_i,
  out_start_i,
  out_stop_i,
  out_groups_i,
  out_done_o,
  out_idle_o,
  out_req_valid_o,
  out_req_entry_o,
  tbl_req_ready_i,
  tbl_rsp_valid_i,
  tbl_rsp_data_i,
  tbl_park_valid_i,
  tbl_park_entry_i,
  out_park_take_o,
  snk_rec_valid_o,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o,
  snk_rec_ready_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"
  `include "omq_tbl.vh"

  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer PAIR_W = OMQ_TBL_PAIR_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer GRD_W = OMQ_AGG_GUARD_W;
  localparam integer KEYS_W = $clog2(OMQ_MAX_KEY_COLS + 1);
  localparam integer COUNT_W = $clog2(OMQ_MAX_GROUPS + 1);
  localparam integer REC_W = 2 * OMQ_DATA_W;
  localparam integer HALF_W = OMQ_DATA_W;

  // Record bytes (Interface Specification, section 6.5)
  localparam integer R_KEY = 0;
  localparam integer R_KEY_NULL = 16 * 8;
  localparam integer R_AGG_NULL = 17 * 8;
  localparam integer R_OVERFLOW = 18 * 8;
  localparam integer R_AGG0 = 32 * 8;

  // Records between the walk take and the last transfer
  localparam integer DEPTH = 6;
  localparam integer LEVEL_W = 3;
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_DEPTH = DEPTH[LEVEL_W-1:0];

  localparam [OMQ_REC_BYTES_W-1:0] HALF_BYTES = OMQ_BEAT_BYTES[OMQ_REC_BYTES_W-1:0];
  localparam [OMQ_REC_COUNT_W-1:0] COUNT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [KEYS_W-1:0] cfg_keys_i;
  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire out_start_i;
  input wire out_stop_i;
  input wire [COUNT_W-1:0] out_groups_i;
  output wire out_done_o;
  output wire out_idle_o;
  output wire out_req_valid_o;
  output wire [IDX_W-1:0] out_req_entry_o;
  input wire tbl_req_ready_i;
  input wire tbl_rsp_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Links, directory and epoch bits do not reach the record
  input wire [PAIR_W-1:0] tbl_rsp_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tbl_park_valid_i;
  input wire [IDX_W-1:0] tbl_park_entry_i;
  output wire out_park_take_o;
  output wire snk_rec_valid_o;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;
  input wire snk_rec_ready_i;

  // Phase
  reg                   out_run_q;
  reg                   out_done_q;
  reg                   out_drain_q;
  reg     [COUNT_W-1:0] out_taken_q;
  reg     [LEVEL_W-1:0] out_flight_q;
  wire                  out_take;
  wire                  out_drop;

  // Read requests, the port register and one waiting entry
  reg                   rq_valid_q;
  reg     [  IDX_W-1:0] rq_entry_q;
  reg                   wait_valid_q;
  reg     [  IDX_W-1:0] wait_entry_q;
  wire                  rq_free;

  // Records
  wire                  rec_valid;
  wire    [ NULL_W-1:0] rec_key_mask;
  reg     [  REC_W-1:0] rec_data;
  wire                  fifo_valid;
  wire                  fifo_pop;
  wire    [  REC_W-1:0] fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Room is kept by the flight count
  wire                  fifo_ready;
  wire    [LEVEL_W-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                   half_q;
  wire                  half_send;
  wire                  rec_sent;

  integer               agg;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_run_q    <= 1'b0;
      out_done_q   <= 1'b0;
      out_drain_q  <= 1'b0;
      out_taken_q  <= {COUNT_W{1'b0}};
      out_flight_q <= {LEVEL_W{1'b0}};
    end else begin
      out_done_q <= 1'b0;

      if (out_take) begin
        out_taken_q <= out_taken_q + 1'b1;
      end
      out_flight_q <= out_flight_q + (out_take ? LEVEL_ONE : {LEVEL_W{1'b0}}) -
                      (rec_sent ? LEVEL_ONE : {LEVEL_W{1'b0}}) -
                      (out_drop ? LEVEL_ONE : {LEVEL_W{1'b0}});

      if (out_run_q && out_taken_q == out_groups_i && out_flight_q == {LEVEL_W{1'b0}}) begin
        out_run_q  <= 1'b0;
        out_done_q <= 1'b1;
      end

      if (out_start_i) begin
        out_run_q   <= 1'b1;
        out_taken_q <= {COUNT_W{1'b0}};
      end

      if (out_drain_q && !fifo_valid) begin
        out_drain_q <= 1'b0;
      end

      if (out_stop_i) begin
        out_run_q    <= 1'b0;
        out_done_q   <= 1'b0;
        out_drain_q  <= 1'b1;
        out_taken_q  <= {COUNT_W{1'b0}};
        out_flight_q <= {LEVEL_W{1'b0}};
      end
    end
  end

  assign out_done_o = out_done_q;
  assign out_idle_o = !out_drain_q && !fifo_valid;

  // ==========================================================================
  // Walk and reads
  // ==========================================================================

  // The take never waits on a grant, since ready follows the requests. The
  // waiting entry covers the cycle of the grant.
  assign out_take        = out_run_q && !out_stop_i && tbl_park_valid_i && !wait_valid_q &&
                           out_taken_q != out_groups_i && out_flight_q != LEVEL_DEPTH;
  assign out_park_take_o = out_take;
  assign rq_free = !rq_valid_q || tbl_req_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q   <= 1'b0;
      rq_entry_q   <= {IDX_W{1'b0}};
      wait_valid_q <= 1'b0;
      wait_entry_q <= {IDX_W{1'b0}};
    end else if (out_stop_i) begin
      rq_valid_q   <= 1'b0;
      rq_entry_q   <= {IDX_W{1'b0}};
      wait_valid_q <= 1'b0;
      wait_entry_q <= {IDX_W{1'b0}};
    end else if (rq_free) begin
      rq_valid_q   <= wait_valid_q || out_take;
      rq_entry_q   <= wait_valid_q ? wait_entry_q : (out_take ? tbl_park_entry_i : {IDX_W{1'b0}});
      wait_valid_q <= wait_valid_q && out_take;
      wait_entry_q <= (wait_valid_q && out_take) ? tbl_park_entry_i : {IDX_W{1'b0}};
    end else if (out_take) begin
      wait_valid_q <= 1'b1;
      wait_entry_q <= tbl_park_entry_i;
    end
  end

  assign out_req_valid_o = rq_valid_q;
  assign out_req_entry_o = rq_entry_q;

  // ==========================================================================
  // Record
  // ==========================================================================

  // Only a slot with a group makes a record
  assign rec_valid       = tbl_rsp_valid_i && out_run_q && tbl_rsp_data_i[OMQ_GRP_REC];
  assign out_drop        = tbl_rsp_valid_i && out_run_q && !tbl_rsp_data_i[OMQ_GRP_REC];

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < NULL_W; bit_idx = bit_idx + 1) begin : g_mask
      localparam [KEYS_W-1:0] COLUMN = bit_idx;

      assign rec_key_mask[bit_idx] = cfg_keys_i > COLUMN;
    end
  endgenerate

  always @(*) begin : p_record
    reg [FUNC_W-1:0] func;
    reg [ VAL_W-1:0] value;
    reg [ GRD_W-1:0] guard;
    reg              can_null;
    reg              agg_null;

    rec_data                     = {REC_W{1'b0}};
    rec_data[R_KEY+:KEY_W]       = tbl_rsp_data_i[OMQ_GRP_KEY_LO+:KEY_W];
    rec_data[R_KEY_NULL+:NULL_W] = tbl_rsp_data_i[OMQ_GRP_NULL_LO+:NULL_W] & rec_key_mask;
    func                         = {FUNC_W{1'b0}};
    value                        = {VAL_W{1'b0}};
    guard                        = {GRD_W{1'b0}};
    can_null                     = 1'b0;
    agg_null                     = 1'b0;
    for (agg = 0; agg < AGGS; agg = agg + 1) begin
      func = cfg_func_i[agg*FUNC_W+:FUNC_W];
      case (agg)
        0: begin
          value = tbl_rsp_data_i[OMQ_GRP_AGG0_LO+:VAL_W];
          guard = tbl_rsp_data_i[OMQ_GRP_GUARD0_LO+:GRD_W];
        end
        1: begin
          value = tbl_rsp_data_i[OMQ_GRP_AGG1_LO+:VAL_W];
          guard = tbl_rsp_data_i[OMQ_GRP_GUARD1_LO+:GRD_W];
        end
        default: begin
          value = tbl_rsp_data_i[OMQ_GRP_AGG2_LO+:VAL_W];
          guard = tbl_rsp_data_i[OMQ_GRP_GUARD2_LO+:GRD_W];
        end
      endcase
      can_null = func == OMQ_AGG_SUM || func == OMQ_AGG_MIN || func == OMQ_AGG_MAX;
      agg_null = can_null && !tbl_rsp_data_i[OMQ_GRP_SEEN_LO+agg];
      if (cfg_used_i[agg]) begin
        rec_data[R_AGG_NULL+agg] = agg_null;
        rec_data[R_OVERFLOW+agg] = func == OMQ_AGG_SUM &&
                                   {guard, value[VAL_W-1]} != {(GRD_W + 1) {1'b0}} &&
                                   {guard, value[VAL_W-1]} != {(GRD_W + 1) {1'b1}};
        if (!agg_null) begin
          rec_data[R_AGG0+agg*VAL_W+:VAL_W] = value;
        end
      end
    end
  end

  // ==========================================================================
  // Record buffer and sink port
  // ==========================================================================

  omq_fifo #(
    .WIDTH  (REC_W),
    .DEPTH  (DEPTH),
    .LEVEL_W(LEVEL_W)
  ) u_fifo (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid_i (rec_valid),
    .in_ready_o (fifo_ready),
    .in_data_i  (rec_data),
    .out_valid_o(fifo_valid),
    .out_ready_i(fifo_pop),
    .out_data_o (fifo_data),
    .level_o    (fifo_level)
  );

  // The second half completes the record. A flush empties the buffer
  // without sending it.
  assign half_send = fifo_valid && !out_drain_q && snk_rec_ready_i;
  assign rec_sent  = half_send && half_q;
  assign fifo_pop  = rec_sent || (fifo_valid && out_drain_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (out_stop_i || out_drain_q) begin
      half_q <= 1'b0;
    end else if (half_send) begin
      half_q <= !half_q;
    end
  end

  assign snk_rec_valid_o = fifo_valid && !out_drain_q;
  assign snk_rec_data_o  = snk_rec_valid_o ? (half_q ? fifo_data[HALF_W+:HALF_W] :
                                                       fifo_data[0+:HALF_W]) :
                                             {HALF_W{1'b0}};
  assign snk_rec_bytes_o = snk_rec_valid_o ? HALF_BYTES : {OMQ_REC_BYTES_W{1'b0}};
  assign snk_rec_count_o = (snk_rec_valid_o && half_q) ? COUNT_ONE : {OMQ_REC_COUNT_W{1'b0}};

endmodule
