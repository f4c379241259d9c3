// ============================================================================
// omq_agg_upd_wr.v : slot data of the update engine writes
// ============================================================================

module omq_agg_upd_wr (
  cfg_func_i,
  cfg_used_i,
  ev_value_i,
  ev_seen_i,
  new_value_o,
  new_seen_o,
  grp_create_i,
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
  localparam integer FP_W = OMQ_FP_W;
  localparam integer SLOT_W = OMQ_GRP_SLOT_W;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer EXT_W = ACC_W - VAL_W;

  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire [AGGS*ACC_W-1:0] ev_value_i;
  input wire [AGGS-1:0] ev_seen_i;
  output reg [AGGS*ACC_W-1:0] new_value_o;
  output wire [AGGS-1:0] new_seen_o;
  input wire grp_create_i;
  input wire [PAIR_W-1:0] grp_slot_i;
  input wire home_release_i;
  input wire [PAIR_W-1:0] home_slot_i;
  input wire [SLOT_W-1:0] home_new_i;
  input wire [FP_W-1:0] home_fp_i;
  output reg [PAIR_W-1:0] grp_data_o;
  output reg [PAIR_W-1:0] home_data_o;

  reg     [FUNC_W-1:0] new_func;
  reg     [ ACC_W-1:0] new_init;
  integer              agg;

  // ==========================================================================
  // New group partial
  // ==========================================================================

  // The partial of an eviction as a new group holds it, formed at assignment
  // for the create copy of its context
  always @(*) begin
    new_func = {FUNC_W{1'b0}};
    new_init = {ACC_W{1'b0}};
    for (agg = 0; agg < AGGS; agg = agg + 1) begin
      new_func = cfg_func_i[agg*FUNC_W+:FUNC_W];
      new_init = ev_value_i[agg*ACC_W+:ACC_W];
      if (new_func == OMQ_AGG_MIN || new_func == OMQ_AGG_MAX) begin
        new_init = ev_seen_i[agg] ? {{EXT_W{new_init[VAL_W-1]}}, new_init[VAL_W-1:0]} :
                                    {ACC_W{1'b0}};
      end
      if (!cfg_used_i[agg]) begin
        new_init = {ACC_W{1'b0}};
      end
      new_value_o[agg*ACC_W+:ACC_W] = new_init;
    end
  end

  assign new_seen_o = ev_seen_i & cfg_used_i;

  // ==========================================================================
  // Group write
  // ==========================================================================

  // A create carries REC and the next link here, and its key and partial
  // are placed from the create copy at the port. The slot register of its
  // context still holds the home, whose DIR1 becomes the next link when
  // both directory entries are in use.
  always @(*) begin
    if (grp_create_i) begin
      grp_data_o = {PAIR_W{1'b0}};
      grp_data_o[OMQ_GRP_REC] = 1'b1;
      grp_data_o[OMQ_GRP_NEXT_VALID]      = grp_slot_i[OMQ_GRP_DIR0_VALID] &&
                                            grp_slot_i[OMQ_GRP_DIR1_VALID];
      grp_data_o[OMQ_GRP_NEXT_LO+:SLOT_W] = grp_slot_i[OMQ_GRP_DIR1_LO+:SLOT_W];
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
