// ============================================================================
// omq_part_hist.v : partition histogram counters
// ============================================================================

module omq_part_hist (
  clk,
  rst_n,
  hist_clear_i,
  hist_flush_i,
  hist_join_i,
  hist_take_i,
  hist_lanes_i,
  hist_hash_i,
  hist_null_i,
  hist_last_i,
  hist_end_o,
  hist_index_i,
  hist_count_o
);

  `include "omq_cfg.vh"

  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer PART_W = OMQ_PART_W;
  localparam integer COUNT_W = OMQ_PART_COUNT_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;

  input wire clk;
  input wire rst_n;
  input wire hist_clear_i;
  input wire hist_flush_i;
  input wire hist_join_i;
  input wire hist_take_i;
  input wire [LANES-1:0] hist_lanes_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the partition bits of each hash are counted
  input wire [LANES*OMQ_HASH_W-1:0] hist_hash_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANES*NULL_W-1:0] hist_null_i;
  input wire hist_last_i;
  output wire hist_end_o;
  input wire [PART_W-1:0] hist_index_i;
  output wire [COUNT_W-1:0] hist_count_o;

  // Registered lanes
  reg [       LANES-1:0] hist_valid_s1;
  reg [LANES*PART_W-1:0] hist_part_s1;
  reg                    hist_last_s1;
  reg                    hist_end_q;
  reg [       LANES-1:0] hist_count_lane;

  // Counters
  reg [     COUNT_W-1:0] hist_count_q    [0:OMQ_PARTS-1];

  // ==========================================================================
  // Lane stage
  // ==========================================================================

  // A join row with a null key column never matches, so it is not counted
  always @(*) begin : lane_filter
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hist_count_lane[lane] = hist_lanes_i[lane] &&
                              !(hist_join_i && (hist_null_i[lane*NULL_W+:NULL_W] != {NULL_W{1'b0}}));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_s1 <= {LANES{1'b0}};
      hist_last_s1  <= 1'b0;
      hist_end_q    <= 1'b0;
    end else if (hist_flush_i) begin
      hist_valid_s1 <= {LANES{1'b0}};
      hist_last_s1  <= 1'b0;
      hist_end_q    <= 1'b0;
    end else begin
      hist_valid_s1 <= hist_take_i ? hist_count_lane : {LANES{1'b0}};
      hist_last_s1  <= hist_take_i && hist_last_i;
      hist_end_q    <= hist_last_s1;
    end
  end

  always @(posedge clk) begin : lane_parts
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      hist_part_s1[lane*PART_W+:PART_W] <= hist_hash_i[lane*OMQ_HASH_W+OMQ_HASH_PART_LO+:PART_W];
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Each counter adds 0, 1 or 2 from the registered lanes. The counters are
  // cleared at every HISTOGRAM start and need no reset.
  genvar part;
  for (part = 0; part < OMQ_PARTS; part = part + 1) begin : g_count
    localparam [PART_W-1:0] PART_ID = part;

    wire hit0;
    wire hit1;

    assign hit0 = hist_valid_s1[0] && (hist_part_s1[0+:PART_W] == PART_ID);
    assign hit1 = hist_valid_s1[1] && (hist_part_s1[PART_W+:PART_W] == PART_ID);

    always @(posedge clk) begin
      if (hist_clear_i) begin
        hist_count_q[part] <= {COUNT_W{1'b0}};
      end else if (hit0 || hit1) begin
        hist_count_q[part] <= hist_count_q[part] + {{(COUNT_W - 2) {1'b0}}, hit0 && hit1, hit0 ^ hit1};
      end
    end
  end

  assign hist_end_o   = hist_end_q;
  assign hist_count_o = hist_count_q[hist_index_i];

endmodule
