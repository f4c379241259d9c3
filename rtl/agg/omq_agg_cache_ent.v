// ============================================================================
// omq_agg_cache_ent.v : partial aggregates of the group cache
// ============================================================================

module omq_agg_cache_ent (
  clk,
  cfg_func_i,
  cfg_used_i,
  upd_valid_i,
  upd_index_i,
  upd_new_i,
  upd_value_i,
  upd_null_i,
  ent_part_o,
  ent_seen_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  // Widths
  localparam integer ENTRIES = OMQ_AGG_CACHE;
  localparam integer INDEX_W = $clog2(OMQ_AGG_CACHE);
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer VALUE_W = OMQ_AGG_W;
  localparam integer LIMBS = 3;
  localparam integer LIMB_W = OMQ_AGG_ACC_W / LIMBS;
  localparam integer PART_W = OMQ_AGG_ACC_W + LIMBS - 1;

  // Partial layout: three limbs, then the carries into limbs 1 and 2
  localparam integer P_LIMB0 = 0;
  localparam integer P_LIMB1 = LIMB_W;
  localparam integer P_LIMB2 = 2 * LIMB_W;
  localparam integer P_CARRY1 = OMQ_AGG_ACC_W;
  localparam integer P_CARRY2 = OMQ_AGG_ACC_W + 1;

  input wire clk;
  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire upd_valid_i;
  input wire [INDEX_W-1:0] upd_index_i;
  input wire upd_new_i;
  input wire [AGGS*VALUE_W-1:0] upd_value_i;
  input wire [AGGS-1:0] upd_null_i;
  output wire [AGGS*PART_W-1:0] ent_part_o;
  output wire [AGGS-1:0] ent_seen_o;

  genvar agg;

  generate
    for (agg = 0; agg < AGGS; agg = agg + 1) begin : g_agg

      reg  [ PART_W-1:0] part_q     [0:ENTRIES-1];
      reg  [ENTRIES-1:0] seen_q;

      wire [ FUNC_W-1:0] func;
      wire               used;
      wire               count_star;
      wire               count_col;
      wire               sum;
      wire               min;
      wire               max;
      wire               present;

      wire [ PART_W-1:0] old_part;
      wire               old_seen;
      wire [ LIMB_W-1:0] old_limb0;
      wire [ LIMB_W-1:0] old_limb1;
      wire [ LIMB_W-1:0] old_limb2;
      wire               old_carry1;
      wire               old_carry2;

      wire [VALUE_W-1:0] value;
      wire [ LIMB_W-1:0] add_limb0;
      wire [ LIMB_W-1:0] add_limb1;
      wire [ LIMB_W-1:0] add_limb2;
      wire [   LIMB_W:0] sum_limb0;
      wire [   LIMB_W:0] sum_limb1;
      wire [ LIMB_W-1:0] sum_limb2;
      wire [ PART_W-1:0] sum_part;

      wire               high_lt;
      wire               high_gt;
      wire               high_eq;
      wire               low_lt;
      wire               low_gt;
      wire               less;
      wire               greater;
      wire               take;
      wire [ PART_W-1:0] take_part;

      wire [ PART_W-1:0] new_part;
      wire               new_seen;

      // Function decode
      assign func = cfg_func_i[agg*FUNC_W+:FUNC_W];
      assign used = cfg_used_i[agg];
      assign count_star = used && (func == OMQ_AGG_COUNT_STAR);
      assign count_col = used && (func == OMQ_AGG_COUNT);
      assign sum = used && (func == OMQ_AGG_SUM);
      assign min = used && (func == OMQ_AGG_MIN);
      assign max = used && (func == OMQ_AGG_MAX);
      assign present = !upd_null_i[agg];

      // Entry read, empty for a new group
      assign ent_part_o[agg*PART_W+:PART_W] = part_q[upd_index_i];
      assign ent_seen_o[agg] = seen_q[upd_index_i];

      assign old_part = upd_new_i ? {PART_W{1'b0}} : part_q[upd_index_i];
      assign old_seen = !upd_new_i && seen_q[upd_index_i];
      assign old_limb0 = old_part[P_LIMB0+:LIMB_W];
      assign old_limb1 = old_part[P_LIMB1+:LIMB_W];
      assign old_limb2 = old_part[P_LIMB2+:LIMB_W];
      assign old_carry1 = old_part[P_CARRY1];
      assign old_carry2 = old_part[P_CARRY2];

      // Limb adds
      assign value = upd_value_i[agg*VALUE_W+:VALUE_W];

      assign add_limb0  = sum ? (present ? value[LIMB_W-1:0] : {LIMB_W{1'b0}}) :
                          {{(LIMB_W - 1) {1'b0}}, count_star || (count_col && present)};
      assign add_limb1 = (sum && present) ? value[VALUE_W-1:LIMB_W] : {LIMB_W{1'b0}};
      assign add_limb2 = {LIMB_W{sum && present && value[VALUE_W-1]}};

      // Each limb takes the carry registered by the previous update, so no
      // carry crosses a limb boundary within the loop.
      assign sum_limb0 = {1'b0, old_limb0} + {1'b0, add_limb0};
      assign sum_limb1 = {1'b0, old_limb1} + {1'b0, add_limb1} + {{LIMB_W{1'b0}}, old_carry1};
      assign sum_limb2 = old_limb2 + add_limb2 + {{(LIMB_W - 1) {1'b0}}, old_carry2};
      assign sum_part = {
        sum_limb1[LIMB_W],
        sum_limb0[LIMB_W],
        sum_limb2,
        sum_limb1[LIMB_W-1:0],
        sum_limb0[LIMB_W-1:0]
      };

      // Signed compare in two halves
      assign high_lt = $signed(value[VALUE_W-1:LIMB_W]) < $signed(old_limb1);
      assign high_gt = $signed(value[VALUE_W-1:LIMB_W]) > $signed(old_limb1);
      assign high_eq = value[VALUE_W-1:LIMB_W] == old_limb1;
      assign low_lt = value[LIMB_W-1:0] < old_limb0;
      assign low_gt = value[LIMB_W-1:0] > old_limb0;
      assign less = high_lt || (high_eq && low_lt);
      assign greater = high_gt || (high_eq && low_gt);

      assign take = present && (!old_seen || (min && less) || (max && greater));
      assign take_part = take ? {{(LIMBS - 1) {1'b0}}, {LIMB_W{value[VALUE_W-1]}}, value} : old_part;

      // Next partial
      assign new_part = (min || max) ? take_part : sum_part;
      assign new_seen = old_seen || count_star || count_col || ((sum || min || max) && present);

      always @(posedge clk) begin
        if (upd_valid_i) begin
          part_q[upd_index_i] <= new_part;
          seen_q[upd_index_i] <= new_seen;
        end
      end

    end
  endgenerate

endmodule
