// ============================================================================
// omq_agg_cache_res.v : limb resolve and eviction queue
// ============================================================================

module omq_agg_cache_res (
  clk,
  rst_n,
  clear_i,
  pend_i,
  room_o,
  in_valid_i,
  in_group_i,
  in_last_i,
  in_key_i,
  in_null_i,
  in_home_i,
  in_fp_i,
  in_part_i,
  in_seen_i,
  agg_ev_valid_o,
  agg_ev_ready_i,
  agg_ev_group_o,
  agg_ev_key_o,
  agg_ev_null_o,
  agg_ev_home_o,
  agg_ev_fp_o,
  agg_ev_value_o,
  agg_ev_seen_o,
  agg_ev_last_o
);

  `include "omq_cfg.vh"

  // Widths
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer LIMBS = 3;
  localparam integer LIMB_W = OMQ_AGG_ACC_W / LIMBS;
  localparam integer PART_W = OMQ_AGG_ACC_W + LIMBS - 1;
  localparam integer P_LIMB0 = 0;
  localparam integer P_LIMB1 = LIMB_W;
  localparam integer P_LIMB2 = 2 * LIMB_W;
  localparam integer P_CARRY1 = OMQ_AGG_ACC_W;
  localparam integer P_CARRY2 = OMQ_AGG_ACC_W + 1;

  // Queue geometry. The room count covers the resolve register, so the
  // cache reserves a place for every item before it enters the pipeline.
  localparam integer DEPTH = 4;
  localparam integer PTR_W = 2;
  localparam integer LEVEL_W = 3;
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_DEPTH = DEPTH[LEVEL_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;

  // Queue word: {last, group, seen, value, fp, home, null, key}
  localparam integer Q_KEY = 0;
  localparam integer Q_NULL = Q_KEY + OMQ_KEY_W;
  localparam integer Q_HOME = Q_NULL + OMQ_KEY_NULL_W;
  localparam integer Q_FP = Q_HOME + OMQ_GRP_SLOT_W;
  localparam integer Q_VALUE = Q_FP + OMQ_FP_W;
  localparam integer Q_SEEN = Q_VALUE + AGGS * ACC_W;
  localparam integer Q_GROUP = Q_SEEN + AGGS;
  localparam integer Q_LAST = Q_GROUP + 1;
  localparam integer Q_W = Q_LAST + 1;

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire pend_i;
  output wire room_o;
  input wire in_valid_i;
  input wire in_group_i;
  input wire in_last_i;
  input wire [OMQ_KEY_W-1:0] in_key_i;
  input wire [OMQ_KEY_NULL_W-1:0] in_null_i;
  input wire [OMQ_GRP_SLOT_W-1:0] in_home_i;
  input wire [OMQ_FP_W-1:0] in_fp_i;
  input wire [AGGS*PART_W-1:0] in_part_i;
  input wire [AGGS-1:0] in_seen_i;
  output wire agg_ev_valid_o;
  input wire agg_ev_ready_i;
  output wire agg_ev_group_o;
  output wire [OMQ_KEY_W-1:0] agg_ev_key_o;
  output wire [OMQ_KEY_NULL_W-1:0] agg_ev_null_o;
  output wire [OMQ_GRP_SLOT_W-1:0] agg_ev_home_o;
  output wire [OMQ_FP_W-1:0] agg_ev_fp_o;
  output wire [AGGS*ACC_W-1:0] agg_ev_value_o;
  output wire [AGGS-1:0] agg_ev_seen_o;
  output wire agg_ev_last_o;

  // Resolve stage
  reg                       res_valid_s3;
  reg                       res_group_s3;
  reg                       res_last_s3;
  reg  [     OMQ_KEY_W-1:0] res_key_s3;
  reg  [OMQ_KEY_NULL_W-1:0] res_null_s3;
  reg  [OMQ_GRP_SLOT_W-1:0] res_home_s3;
  reg  [      OMQ_FP_W-1:0] res_fp_s3;
  reg  [   AGGS*PART_W-1:0] res_part_s3;
  reg  [          AGGS-1:0] res_seen_s3;
  wire [    AGGS*ACC_W-1:0] res_value_s3;
  wire [           Q_W-1:0] res_word_s3;

  // Queue
  reg  [           Q_W-1:0] res_mem_q    [0:DEPTH-1];
  reg  [         PTR_W-1:0] res_wr_ptr_q;
  reg  [         PTR_W-1:0] res_rd_ptr_q;
  reg  [       LEVEL_W-1:0] res_count_q;
  wire                      res_push;
  wire                      res_pop;
  wire [       LEVEL_W-1:0] res_busy;
  wire [           Q_W-1:0] res_head;

  genvar agg;

  // ==========================================================================
  // Resolve
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_s3 <= 1'b0;
    end else begin
      res_valid_s3 <= in_valid_i && !clear_i;
    end
  end

  always @(posedge clk) begin
    if (in_valid_i) begin
      res_group_s3 <= in_group_i;
      res_last_s3  <= in_last_i;
      res_key_s3   <= in_key_i;
      res_null_s3  <= in_null_i;
      res_home_s3  <= in_home_i;
      res_fp_s3    <= in_fp_i;
      res_part_s3  <= in_part_i;
      res_seen_s3  <= in_seen_i;
    end
  end

  // The middle limb adds its carry, and both versions of the top limb are
  // formed beside it, so no add is longer than one limb.
  generate
    for (agg = 0; agg < AGGS; agg = agg + 1) begin : g_res
      wire [PART_W-1:0] part;
      wire [  LIMB_W:0] middle;
      wire [LIMB_W-1:0] top_plain;
      wire [LIMB_W-1:0] top_carry;

      assign part = res_part_s3[agg*PART_W+:PART_W];
      assign middle = {1'b0, part[P_LIMB1+:LIMB_W]} + {{LIMB_W{1'b0}}, part[P_CARRY1]};
      assign top_plain = part[P_LIMB2+:LIMB_W] + {{(LIMB_W - 1) {1'b0}}, part[P_CARRY2]};
      assign top_carry = part[P_LIMB2+:LIMB_W] + {{(LIMB_W - 2) {1'b0}}, part[P_CARRY2], !part[P_CARRY2]};

      assign res_value_s3[agg*ACC_W+:ACC_W] = {
        middle[LIMB_W] ? top_carry : top_plain, middle[LIMB_W-1:0], part[P_LIMB0+:LIMB_W]
      };
    end
  endgenerate

  assign res_word_s3 = {
    res_last_s3,
    res_group_s3,
    res_seen_s3,
    res_value_s3,
    res_fp_s3,
    res_home_s3,
    res_null_s3,
    res_key_s3
  };

  // ==========================================================================
  // Eviction queue
  // ==========================================================================

  assign res_push = res_valid_s3 && !clear_i;
  assign res_pop = agg_ev_valid_o && agg_ev_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_wr_ptr_q <= {PTR_W{1'b0}};
      res_rd_ptr_q <= {PTR_W{1'b0}};
      res_count_q  <= {LEVEL_W{1'b0}};
    end else if (clear_i) begin
      res_wr_ptr_q <= {PTR_W{1'b0}};
      res_rd_ptr_q <= {PTR_W{1'b0}};
      res_count_q  <= {LEVEL_W{1'b0}};
    end else begin
      if (res_push) begin
        res_wr_ptr_q <= res_wr_ptr_q + PTR_ONE;
      end
      if (res_pop) begin
        res_rd_ptr_q <= res_rd_ptr_q + PTR_ONE;
      end
      if (res_push && !res_pop) begin
        res_count_q <= res_count_q + LEVEL_ONE;
      end else if (!res_push && res_pop) begin
        res_count_q <= res_count_q - LEVEL_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (res_push) begin
      res_mem_q[res_wr_ptr_q] <= res_word_s3;
    end
  end

  // Room for one more item behind the queued, resolving and pending ones
  assign res_busy = res_count_q + {{(LEVEL_W - 1) {1'b0}}, res_valid_s3} +
                    {{(LEVEL_W - 1) {1'b0}}, pend_i};
  assign room_o = res_busy < LEVEL_DEPTH;

  // ==========================================================================
  // Eviction stream
  // ==========================================================================

  assign res_head = res_mem_q[res_rd_ptr_q];

  assign agg_ev_valid_o = (res_count_q != {LEVEL_W{1'b0}});
  assign agg_ev_key_o = res_head[Q_KEY+:OMQ_KEY_W];
  assign agg_ev_null_o = res_head[Q_NULL+:OMQ_KEY_NULL_W];
  assign agg_ev_home_o = res_head[Q_HOME+:OMQ_GRP_SLOT_W];
  assign agg_ev_fp_o = res_head[Q_FP+:OMQ_FP_W];
  assign agg_ev_value_o = res_head[Q_VALUE+:AGGS*ACC_W];
  assign agg_ev_seen_o = res_head[Q_SEEN+:AGGS];
  assign agg_ev_group_o = res_head[Q_GROUP];
  assign agg_ev_last_o = res_head[Q_LAST];

endmodule
