// ============================================================================
// omq_agg_upd_wr.v : slot data of the update engine writes
// ============================================================================

module omq_agg_upd_wr (
  cfg_func_i,
  cfg_used_i,
  grp_create_i,
  grp_key_i,
  grp_null_i,
  grp_value_i,
  grp_seen_i,
  grp_slot_i,
  home_release_i,
  home_slot_i,
  home_new_i,
  home_fp_i,
  grp_data_o,
  home_data_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_tbl.vh"

  localparam integer PAIR_W = OMQ_TBL_PAIR_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer FP_W = OMQ_FP_W;
  localparam integer SLOT_W = OMQ_GRP_SLOT_W;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer GRD_W = OMQ_AGG_GUARD_W;
  localparam integer POS_W = OMQ_GRP_POS_W;
  localparam integer EXT_W = ACC_W - VAL_W;

  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire grp_create_i;
  input wire [KEY_W-1:0] grp_key_i;
  input wire [NULL_W-1:0] grp_null_i;
  input wire [AGGS*ACC_W-1:0] grp_value_i;
  input wire [AGGS-1:0] grp_seen_i;
  input wire [PAIR_W-1:0] grp_slot_i;
  input wire home_release_i;
  input wire [PAIR_W-1:0] home_slot_i;
  input wire [SLOT_W-1:0] home_new_i;
  input wire [FP_W-1:0] home_fp_i;
  output reg [PAIR_W-1:0] grp_data_o;
  output reg [PAIR_W-1:0] home_data_o;

  reg     [FUNC_W-1:0] grp_func;
  reg     [ ACC_W-1:0] grp_init;
  integer              agg;

  // ==========================================================================
  // Group write
  // ==========================================================================

  // A new group takes the partial as it is. The slot register of its
  // context still holds the home, whose DIR1 becomes the next link when both
  // directory entries are in use.
  always @(*) begin
    grp_func = {FUNC_W{1'b0}};
    grp_init = {ACC_W{1'b0}};
    agg      = 0;
    if (grp_create_i) begin
      grp_data_o = {PAIR_W{1'b0}};
      grp_data_o[OMQ_GRP_REC] = 1'b1;
      grp_data_o[OMQ_GRP_KEY_LO+:KEY_W] = grp_key_i;
      grp_data_o[OMQ_GRP_NULL_LO+:NULL_W] = grp_null_i;
      grp_data_o[OMQ_GRP_SEEN_LO+:AGGS] = grp_seen_i & cfg_used_i;
      grp_data_o[OMQ_GRP_NEXT_VALID]      = grp_slot_i[OMQ_GRP_DIR0_VALID] &&
                                            grp_slot_i[OMQ_GRP_DIR1_VALID];
      grp_data_o[OMQ_GRP_NEXT_LO+:SLOT_W] = grp_slot_i[OMQ_GRP_DIR1_LO+:SLOT_W];
      for (agg = 0; agg < AGGS; agg = agg + 1) begin
        grp_func = cfg_func_i[agg*FUNC_W+:FUNC_W];
        grp_init = grp_value_i[agg*ACC_W+:ACC_W];
        if (grp_func == OMQ_AGG_MIN || grp_func == OMQ_AGG_MAX) begin
          grp_init = grp_seen_i[agg] ? {{EXT_W{grp_init[VAL_W-1]}}, grp_init[VAL_W-1:0]} :
                                       {ACC_W{1'b0}};
        end
        if (!cfg_used_i[agg]) begin
          grp_init = {ACC_W{1'b0}};
        end
        grp_data_o[OMQ_GRP_AGG_LOS[agg*POS_W+:POS_W]+:VAL_W]   = grp_init[VAL_W-1:0];
        grp_data_o[OMQ_GRP_GUARD_LOS[agg*POS_W+:POS_W]+:GRD_W] = grp_init[VAL_W+:GRD_W];
      end
    end else begin
      grp_data_o = grp_slot_i;
    end
  end

  // ==========================================================================
  // Home write
  // ==========================================================================

  // Directory insert: DIR0, then DIR1, then DIR1 again at the chain head. An
  // unlock request carries no data.
  always @(*) begin
    home_data_o = home_slot_i;
    if (home_release_i) begin
      home_data_o = {PAIR_W{1'b0}};
    end else if (!home_slot_i[OMQ_GRP_DIR0_VALID]) begin
      home_data_o[OMQ_GRP_DIR0_VALID]       = 1'b1;
      home_data_o[OMQ_GRP_DIR0_LO+:SLOT_W]  = home_new_i;
      home_data_o[OMQ_GRP_DIR0_FP_LO+:FP_W] = home_fp_i;
    end else begin
      home_data_o[OMQ_GRP_DIR1_VALID]       = 1'b1;
      home_data_o[OMQ_GRP_DIR1_LO+:SLOT_W]  = home_new_i;
      home_data_o[OMQ_GRP_DIR1_FP_LO+:FP_W] = home_fp_i;
      home_data_o[OMQ_GRP_MORE]             = home_slot_i[OMQ_GRP_DIR1_VALID];
    end
  end

endmodule
