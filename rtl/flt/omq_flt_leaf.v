// ============================================================================
// omq_flt_leaf.v : one predicate leaf on eight lanes
// ============================================================================

module omq_flt_leaf (
  clk,
  leaf_data_s2_i,
  leaf_null_s2_i,
  leaf_beat_s2_i,
  leaf_valid_s3_i,
  leaf_last_s3_i,
  leaf_beat_i,
  leaf_slot_i,
  leaf_bytes_i,
  leaf_oper_i,
  leaf_const_a_i,
  leaf_const_b_i,
  leaf_above_a_i,
  leaf_below_a_i,
  leaf_above_b_i,
  leaf_below_b_i,
  leaf_value_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  input wire clk;
  input wire [OMQ_BATCH_W-1:0] leaf_data_s2_i;
  input wire [OMQ_NULL_W-1:0] leaf_null_s2_i;
  input wire [OMQ_BEAT_IDX_W-1:0] leaf_beat_s2_i;
  input wire leaf_valid_s3_i;
  input wire leaf_last_s3_i;
  input wire [OMQ_BEAT_IDX_W-1:0] leaf_beat_i;
  input wire [OMQ_SLOT_W-1:0] leaf_slot_i;
  input wire [OMQ_SLOTS-1:0] leaf_bytes_i;
  input wire [OMQ_OPER_W-1:0] leaf_oper_i;
  input wire [OMQ_LANE_W-1:0] leaf_const_a_i;
  input wire [OMQ_LANE_W-1:0] leaf_const_b_i;
  input wire leaf_above_a_i;
  input wire leaf_below_a_i;
  input wire leaf_above_b_i;
  input wire leaf_below_b_i;
  output reg [OMQ_FLT_VAL_W-1:0] leaf_value_o;

  wire    [ 7:0] leaf_lt_a;
  wire    [ 7:0] leaf_eq_a;
  wire    [ 7:0] leaf_lt_b;
  wire    [ 7:0] leaf_eq_b;
  wire    [ 7:0] leaf_null;

  reg     [ 7:0] leaf_lt_a_s3;
  reg     [ 7:0] leaf_eq_a_s3;
  reg     [ 7:0] leaf_lt_b_s3;
  reg     [ 7:0] leaf_eq_b_s3;
  reg     [ 7:0] leaf_null_s3;
  reg            leaf_hit_s3;

  reg     [ 7:0] leaf_cmp;
  reg     [ 7:0] leaf_true;
  reg     [ 7:0] leaf_false;
  reg     [15:0] leaf_acc_q;
  wire    [15:0] leaf_beat_value;
  integer        lane;

  genvar lane_idx;

  // ==========================================================================
  // Stage 2: compare the field in place
  // ==========================================================================

  for (lane_idx = 0; lane_idx < OMQ_LANES; lane_idx = lane_idx + 1) begin : g_lane
    wire [63:0] lane_field;
    wire [ 7:0] lane_null;

    assign lane_field          = leaf_data_s2_i[lane_idx*OMQ_LANE_W+:OMQ_LANE_W];
    assign lane_null           = leaf_null_s2_i[lane_idx*OMQ_SLOTS+:OMQ_SLOTS];
    assign leaf_null[lane_idx] = lane_null[leaf_slot_i];

    omq_flt_cmp u_cmp_a (
      .cmp_a_i    (lane_field),
      .cmp_b_i    (leaf_const_a_i),
      .cmp_bytes_i(leaf_bytes_i),
      .cmp_lt_o   (leaf_lt_a[lane_idx]),
      .cmp_eq_o   (leaf_eq_a[lane_idx])
    );

    omq_flt_cmp u_cmp_b (
      .cmp_a_i    (lane_field),
      .cmp_b_i    (leaf_const_b_i),
      .cmp_bytes_i(leaf_bytes_i),
      .cmp_lt_o   (leaf_lt_b[lane_idx]),
      .cmp_eq_o   (leaf_eq_b[lane_idx])
    );
  end

  // The compare sees only the field's bytes of a constant. A constant
  // outside the field's range lies above or below every field, so the
  // result is forced.
  always @(posedge clk) begin
    leaf_lt_a_s3 <= (leaf_lt_a & ~{OMQ_LANES{leaf_below_a_i}}) | {OMQ_LANES{leaf_above_a_i}};
    leaf_eq_a_s3 <= leaf_eq_a & ~{OMQ_LANES{leaf_above_a_i || leaf_below_a_i}};
    leaf_lt_b_s3 <= (leaf_lt_b & ~{OMQ_LANES{leaf_below_b_i}}) | {OMQ_LANES{leaf_above_b_i}};
    leaf_eq_b_s3 <= leaf_eq_b & ~{OMQ_LANES{leaf_above_b_i || leaf_below_b_i}};
    leaf_null_s3 <= leaf_null;
    leaf_hit_s3  <= (leaf_beat_s2_i == leaf_beat_i);
  end

  // ==========================================================================
  // Stage 3: three-valued result, held until the last beat
  // ==========================================================================

  always @(*) begin
    for (lane = 0; lane < OMQ_LANES; lane = lane + 1) begin
      case (leaf_oper_i)
        OMQ_CMP_EQ: leaf_cmp[lane] = leaf_eq_a_s3[lane];
        OMQ_CMP_NE: leaf_cmp[lane] = !leaf_eq_a_s3[lane];
        OMQ_CMP_LT: leaf_cmp[lane] = leaf_lt_a_s3[lane];
        OMQ_CMP_LE: leaf_cmp[lane] = leaf_lt_a_s3[lane] || leaf_eq_a_s3[lane];
        OMQ_CMP_GT: leaf_cmp[lane] = !leaf_lt_a_s3[lane] && !leaf_eq_a_s3[lane];
        OMQ_CMP_GE: leaf_cmp[lane] = !leaf_lt_a_s3[lane];
        OMQ_CMP_BETWEEN:
        leaf_cmp[lane] = !leaf_lt_a_s3[lane] && (leaf_lt_b_s3[lane] || leaf_eq_b_s3[lane]);
        default: leaf_cmp[lane] = 1'b0;
      endcase
      case (leaf_oper_i)
        OMQ_CMP_IS_NULL: begin
          leaf_true[lane]  = leaf_null_s3[lane];
          leaf_false[lane] = !leaf_null_s3[lane];
        end
        OMQ_CMP_NOT_NULL: begin
          leaf_true[lane]  = !leaf_null_s3[lane];
          leaf_false[lane] = leaf_null_s3[lane];
        end
        default: begin
          leaf_true[lane]  = leaf_cmp[lane] && !leaf_null_s3[lane];
          leaf_false[lane] = !leaf_cmp[lane] && !leaf_null_s3[lane];
        end
      endcase
    end
  end

  assign leaf_beat_value = (leaf_valid_s3_i && leaf_hit_s3) ? {leaf_false, leaf_true} : leaf_acc_q;

  always @(posedge clk) begin
    leaf_acc_q <= leaf_beat_value;
    if (leaf_valid_s3_i && leaf_last_s3_i) begin
      leaf_value_o <= leaf_beat_value;
    end
  end

endmodule
