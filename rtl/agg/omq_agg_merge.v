// ============================================================================
// omq_agg_merge.v : merge of a partial into a group slot
// ============================================================================

module omq_agg_merge #(
  parameter integer CTX_W = 4
) (
  clk,
  rst_n,
  stop_i,
  cfg_func_i,
  cfg_used_i,
  in_valid_i,
  in_ctx_i,
  in_rec_i,
  in_eq_i,
  in_base_i,
  in_base_seen_i,
  in_delta_i,
  in_delta_seen_i,
  look_valid_o,
  look_ctx_o,
  look_rec_o,
  look_eq_o,
  out_valid_o,
  out_ctx_o,
  out_rec_o,
  out_eq_o,
  out_value_o,
  out_seen_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer LIMB_W = ACC_W / 3;
  localparam integer EXT_W = ACC_W - VAL_W;

  input wire clk;
  input wire rst_n;
  input wire stop_i;
  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire in_valid_i;
  input wire [CTX_W-1:0] in_ctx_i;
  input wire in_rec_i;
  input wire in_eq_i;
  input wire [AGGS*ACC_W-1:0] in_base_i;
  input wire [AGGS-1:0] in_base_seen_i;
  input wire [AGGS*ACC_W-1:0] in_delta_i;
  input wire [AGGS-1:0] in_delta_seen_i;
  output wire look_valid_o;
  output wire [CTX_W-1:0] look_ctx_o;
  output wire look_rec_o;
  output wire look_eq_o;
  output wire out_valid_o;
  output wire [CTX_W-1:0] out_ctx_o;
  output wire out_rec_o;
  output wire out_eq_o;
  output wire [AGGS*ACC_W-1:0] out_value_o;
  output wire [AGGS-1:0] out_seen_o;

  // Stage valids
  reg             mrg_valid_s1;
  reg             mrg_valid_s2;
  reg             mrg_valid_s3;

  // Stage side fields
  reg [CTX_W-1:0] mrg_ctx_s1;
  reg [CTX_W-1:0] mrg_ctx_s2;
  reg [CTX_W-1:0] mrg_ctx_s3;
  reg             mrg_rec_s1;
  reg             mrg_rec_s2;
  reg             mrg_rec_s3;
  reg             mrg_eq_s1;
  reg             mrg_eq_s2;
  reg             mrg_eq_s3;

  // ==========================================================================
  // Control
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_valid_s1 <= 1'b0;
      mrg_valid_s2 <= 1'b0;
      mrg_valid_s3 <= 1'b0;
    end else begin
      mrg_valid_s1 <= in_valid_i && !stop_i;
      mrg_valid_s2 <= mrg_valid_s1 && !stop_i;
      mrg_valid_s3 <= mrg_valid_s2 && !stop_i;
    end
  end

  always @(posedge clk) begin
    mrg_ctx_s1 <= in_ctx_i;
    mrg_rec_s1 <= in_rec_i;
    mrg_eq_s1  <= in_eq_i;
    mrg_ctx_s2 <= mrg_ctx_s1;
    mrg_rec_s2 <= mrg_rec_s1;
    mrg_eq_s2  <= mrg_eq_s1;
    mrg_ctx_s3 <= mrg_ctx_s2;
    mrg_rec_s3 <= mrg_rec_s2;
    mrg_eq_s3  <= mrg_eq_s2;
  end

  // The key comparison is known after the first step
  assign look_valid_o = mrg_valid_s1;
  assign look_ctx_o   = mrg_ctx_s1;
  assign look_rec_o   = mrg_rec_s1;
  assign look_eq_o    = mrg_eq_s1;

  assign out_valid_o  = mrg_valid_s3;
  assign out_ctx_o    = mrg_ctx_s3;
  assign out_rec_o    = mrg_rec_s3;
  assign out_eq_o     = mrg_eq_s3;

  // ==========================================================================
  // Aggregates
  // ==========================================================================

  // Sums and counts take one 32-bit limb a stage with the carry registered.
  // MIN and MAX compare the two halves in the first stage and combine them
  // in the second.
  genvar agg;
  generate
    for (agg = 0; agg < AGGS; agg = agg + 1) begin : g_agg
      wire [FUNC_W-1:0] func;
      wire              is_min;
      wire              is_max;
      wire              is_sum;

      // Stage 1
      reg  [ ACC_W-1:0] base_s1;
      reg  [ ACC_W-1:0] delta_s1;
      reg               bseen_s1;
      reg               dseen_s1;
      wire [  LIMB_W:0] limb0_sum;
      wire              hi_d_lt_b;
      wire              hi_b_lt_d;
      wire              hi_eq;
      wire              lo_d_lt_b;
      wire              lo_b_lt_d;

      // Stage 2
      reg  [ ACC_W-1:0] base_s2;
      reg  [ ACC_W-1:0] delta_s2;
      reg               bseen_s2;
      reg               dseen_s2;
      reg  [LIMB_W-1:0] limb0_s2;
      reg               carry0_s2;
      reg               hi_d_lt_b_s2;
      reg               hi_b_lt_d_s2;
      reg               hi_eq_s2;
      reg               lo_d_lt_b_s2;
      reg               lo_b_lt_d_s2;
      wire [  LIMB_W:0] limb1_sum;

      // Stage 3
      reg  [ VAL_W-1:0] base_s3;
      reg  [ VAL_W-1:0] delta_s3;
      reg  [LIMB_W-1:0] base_top_s3;
      reg  [LIMB_W-1:0] delta_top_s3;
      reg               bseen_s3;
      reg               dseen_s3;
      reg  [LIMB_W-1:0] limb0_s3;
      reg  [LIMB_W-1:0] limb1_s3;
      reg               carry1_s3;
      reg               d_lt_b_s3;
      reg               b_lt_d_s3;
      wire [LIMB_W-1:0] limb2_sum;
      wire              take_delta;
      wire [ VAL_W-1:0] pick;
      reg  [ ACC_W-1:0] result;

      assign func   = cfg_func_i[agg*FUNC_W+:FUNC_W];
      assign is_min = func == OMQ_AGG_MIN;
      assign is_max = func == OMQ_AGG_MAX;
      assign is_sum = !is_min && !is_max;

      // A slot without a group merges as empty. The operands load only for
      // a response of an aggregate in use, so the adders and compares of
      // an idle port or an unused aggregate keep still.
      always @(posedge clk) begin
        if (in_valid_i && cfg_used_i[agg]) begin
          base_s1  <= in_rec_i ? in_base_i[agg*ACC_W+:ACC_W] : {ACC_W{1'b0}};
          bseen_s1 <= in_rec_i && in_base_seen_i[agg];
          delta_s1 <= in_delta_i[agg*ACC_W+:ACC_W];
          dseen_s1 <= in_delta_seen_i[agg];
        end
      end

      // Low limb, half compares
      assign limb0_sum = {1'b0, base_s1[0+:LIMB_W]} + {1'b0, delta_s1[0+:LIMB_W]};
      assign hi_d_lt_b = $signed(delta_s1[LIMB_W+:LIMB_W]) < $signed(base_s1[LIMB_W+:LIMB_W]);
      assign hi_b_lt_d = $signed(base_s1[LIMB_W+:LIMB_W]) < $signed(delta_s1[LIMB_W+:LIMB_W]);
      assign hi_eq     = base_s1[LIMB_W+:LIMB_W] == delta_s1[LIMB_W+:LIMB_W];
      assign lo_d_lt_b = delta_s1[0+:LIMB_W] < base_s1[0+:LIMB_W];
      assign lo_b_lt_d = base_s1[0+:LIMB_W] < delta_s1[0+:LIMB_W];

      always @(posedge clk) begin
        base_s2      <= base_s1;
        delta_s2     <= delta_s1;
        bseen_s2     <= bseen_s1;
        dseen_s2     <= dseen_s1;
        limb0_s2     <= limb0_sum[LIMB_W-1:0];
        carry0_s2    <= limb0_sum[LIMB_W];
        hi_d_lt_b_s2 <= hi_d_lt_b;
        hi_b_lt_d_s2 <= hi_b_lt_d;
        hi_eq_s2     <= hi_eq;
        lo_d_lt_b_s2 <= lo_d_lt_b;
        lo_b_lt_d_s2 <= lo_b_lt_d;
      end

      // Middle limb, signed 64-bit order
      assign limb1_sum = {1'b0, base_s2[LIMB_W+:LIMB_W]} + {1'b0, delta_s2[LIMB_W+:LIMB_W]} +
                         {{LIMB_W{1'b0}}, carry0_s2};

      always @(posedge clk) begin
        base_s3      <= base_s2[0+:VAL_W];
        delta_s3     <= delta_s2[0+:VAL_W];
        base_top_s3  <= base_s2[2*LIMB_W+:LIMB_W];
        delta_top_s3 <= delta_s2[2*LIMB_W+:LIMB_W];
        bseen_s3     <= bseen_s2;
        dseen_s3     <= dseen_s2;
        limb0_s3     <= limb0_s2;
        limb1_s3     <= limb1_sum[LIMB_W-1:0];
        carry1_s3    <= limb1_sum[LIMB_W];
        d_lt_b_s3    <= hi_d_lt_b_s2 || (hi_eq_s2 && lo_d_lt_b_s2);
        b_lt_d_s3    <= hi_b_lt_d_s2 || (hi_eq_s2 && lo_b_lt_d_s2);
      end

      // Top limb and result
      assign limb2_sum  = base_top_s3 + delta_top_s3 + {{(LIMB_W - 1) {1'b0}}, carry1_s3};
      assign take_delta = dseen_s3 && (!bseen_s3 || (is_min ? d_lt_b_s3 : b_lt_d_s3));
      assign pick       = take_delta ? delta_s3 : (bseen_s3 ? base_s3 : {VAL_W{1'b0}});

      always @(*) begin
        result = {ACC_W{1'b0}};
        if (cfg_used_i[agg]) begin
          if (is_sum) begin
            result = {limb2_sum, limb1_s3, limb0_s3};
          end else begin
            result = {{EXT_W{pick[VAL_W-1]}}, pick};
          end
        end
      end

      assign out_value_o[agg*ACC_W+:ACC_W] = result;
      assign out_seen_o[agg]               = cfg_used_i[agg] && (bseen_s3 || dseen_s3);
    end
  endgenerate

endmodule
