// ============================================================================
// omq_agg_upd_chk.sv : update context copies, allocator flag and port 3 turns
// ============================================================================

module omq_agg_upd_chk (
  input logic          clk,
  input logic          rst_n,
  input logic          run_i,
  input logic          stop_i,
  input logic          err_i,
  input logic [  13:0] count_i,
  input logic [  23:0] alloc_req_i,
  input logic          alloc_open_i,
  input logic          alloc_shut_i,
  input logic [   8:0] cfg_func_i,
  input logic [   2:0] cfg_used_i,
  input logic          assign_i,
  input logic [   4:0] assign_ctx_i,
  input logic [  23:0] ctx_idle_i,
  input logic [ 127:0] ev_key_i,
  input logic [   3:0] ev_null_i,
  input logic [ 287:0] ev_value_i,
  input logic [   2:0] ev_seen_i,
  input logic [   3:0] rq_valid_i,
  input logic [   3:0] rq_grant_i,
  input logic [  14:0] rq_ctx_i,
  input logic          rq_grp_new_i,
  input logic [   3:0] tbl_rsp_valid_i,
  input logic [  31:0] tbl_rsp_tag_i,
  input logic [ 422:0] copy0_i,
  input logic [ 422:0] copy1_i,
  input logic [2047:0] req_wdata_i,
  input logic [  23:0] home_cand_i,
  input logic [  23:0] home_grant_i,
  input logic          home_load_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_tbl.vh"

  localparam int CTXS = OMQ_AGG_CTX;
  localparam int KEY_W = OMQ_KEY_W;
  localparam int NULL_W = OMQ_KEY_NULL_W;
  localparam int AGGS = OMQ_MAX_AGGS;
  localparam int ACC_W = OMQ_AGG_ACC_W;
  localparam int VAL_W = OMQ_AGG_W;
  localparam int GRD_W = OMQ_AGG_GUARD_W;
  localparam int PAIR_W = OMQ_TBL_PAIR_W;
  localparam int TAG_W = OMQ_TBL_TAG_W;
  localparam int RD_LAT = OMQ_TBL_RD_LAT;
  localparam int P_GRP = 2;

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  // ==========================================================================
  // Shadow of every assignment
  // ==========================================================================

  logic [     KEY_W-1:0] shadow_key  [CTXS];
  logic [    NULL_W-1:0] shadow_null [CTXS];
  logic [AGGS*ACC_W-1:0] shadow_value[CTXS];
  logic [      AGGS-1:0] shadow_seen [CTXS];

  always_ff @(posedge clk) begin
    if (assign_i) begin
      shadow_key[assign_ctx_i]   <= ev_key_i;
      shadow_null[assign_ctx_i]  <= ev_null_i;
      shadow_value[assign_ctx_i] <= ev_value_i;
      shadow_seen[assign_ctx_i]  <= ev_seen_i;
    end
  end

  a_assign_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    assign_i |-> ctx_idle_i[assign_ctx_i])
  else $error("omq_agg_upd_chk: context %0d assigned while busy", assign_ctx_i);

  // ==========================================================================
  // Allocator take
  // ==========================================================================

  // The registered flag in front of the take must match the phase state and
  // the context states it was computed ahead of
  a_alloc_open :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    alloc_open_i == (run_i && !err_i && count_i < OMQ_MAX_GROUPS && (|alloc_req_i)))
  else $error("omq_agg_upd_chk: allocator flag %0b differs from the context states", alloc_open_i);

  // The port copy of the flag is held inverted and must never agree with it
  a_alloc_shut :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_shut_i != alloc_open_i)
  else $error("omq_agg_upd_chk: port copy %0b of the allocator flag differs", !alloc_shut_i);

  // ==========================================================================
  // Read port copies
  // ==========================================================================

  // Reads granted on ports 0 and 1, by context
  logic [1:0] chk_read_pipe[RD_LAT];
  logic [9:0] chk_ctx_pipe [RD_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_pipe <= '{default: '0};
    end else begin
      chk_read_pipe[0] <= rq_grant_i[1:0];
      for (int stage = 1; stage < RD_LAT; stage++) chk_read_pipe[stage] <= chk_read_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    chk_ctx_pipe[0] <= rq_ctx_i[9:0];
    for (int stage = 1; stage < RD_LAT; stage++) chk_ctx_pipe[stage] <= chk_ctx_pipe[stage-1];
  end

  function automatic logic [422:0] expected_copy(input int ctx);
    return {shadow_seen[ctx], shadow_value[ctx], shadow_null[ctx], shadow_key[ctx]};
  endfunction

  for (genvar port = 0; port < 2; port++) begin : g_port
    logic [  4:0] ctx;
    logic [422:0] copy;

    assign ctx  = chk_ctx_pipe[RD_LAT-1][port*5+:5];
    assign copy = (port == 0) ? copy0_i : copy1_i;

    a_rsp_tag :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      chk_read_pipe[RD_LAT-1][port] |->
        tbl_rsp_valid_i[port] && tbl_rsp_tag_i[port*TAG_W+:5] == ctx)
    else $error("omq_agg_upd_chk: port %0d response is not the read of context %0d", port, ctx);

    a_rsp_copy :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      chk_read_pipe[RD_LAT-1][port] && run_i |-> copy == expected_copy(
        ctx
    ))
    else $error("omq_agg_upd_chk: port %0d copy of context %0d is not its assignment", port, ctx);
  end

  // ==========================================================================
  // Create write
  // ==========================================================================

  // A new group holds the partial as evicted, MIN and MAX sign-extended or
  // zero without a value, and unused aggregates zero
  logic [       4:0] grp_ctx;
  logic [PAIR_W-1:0] grp_wdata;
  logic [PAIR_W-1:0] grp_model;

  assign grp_ctx   = rq_ctx_i[P_GRP*5+:5];
  assign grp_wdata = req_wdata_i[P_GRP*PAIR_W+:PAIR_W];

  always_comb begin
    logic [ACC_W-1:0] init;
    logic [      2:0] func;
    grp_model                          = grp_wdata;
    grp_model[OMQ_GRP_KEY_LO+:KEY_W]   = shadow_key[grp_ctx];
    grp_model[OMQ_GRP_NULL_LO+:NULL_W] = shadow_null[grp_ctx];
    grp_model[OMQ_GRP_SEEN_LO+:AGGS]   = shadow_seen[grp_ctx] & cfg_used_i;
    for (int agg = 0; agg < AGGS; agg++) begin
      func = cfg_func_i[agg*3+:3];
      init = shadow_value[grp_ctx][agg*ACC_W+:ACC_W];
      if (func == OMQ_AGG_MIN || func == OMQ_AGG_MAX) begin
        init = shadow_seen[grp_ctx][agg] ? ACC_W'($signed(init[VAL_W-1:0])) : '0;
      end
      if (!cfg_used_i[agg]) init = '0;
      grp_model[OMQ_GRP_AGG_LOS[agg*32+:32]+:VAL_W]   = init[VAL_W-1:0];
      grp_model[OMQ_GRP_GUARD_LOS[agg*32+:32]+:GRD_W] = init[VAL_W+:GRD_W];
    end
  end

  a_create_data :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rq_valid_i[P_GRP] && rq_grp_new_i |-> grp_wdata == grp_model)
  else $error("omq_agg_upd_chk: create write of context %0d is not its assignment", grp_ctx);

  // ==========================================================================
  // Port 3 turn order
  // ==========================================================================

  // Loads of other contexts on port 3 while a context asks for it
  int unsigned home_passed[CTXS];
  logic        home_one;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_passed <= '{default: 0};
    end else begin
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        if (stop_i || !home_cand_i[ctx] || (home_load_i && home_grant_i[ctx])) begin
          home_passed[ctx] <= 0;
        end else if (home_load_i) begin
          home_passed[ctx] <= home_passed[ctx] + 1;
        end
      end
    end
  end

  assign home_one = $onehot(home_grant_i & home_cand_i);

  a_home_one :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) home_load_i |-> home_one)
  else $error("omq_agg_upd_chk: port 3 load without exactly one asking context");

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_home
    a_home_ask_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      home_cand_i[ctx] && !(home_load_i && home_grant_i[ctx]) && !stop_i |=> home_cand_i[ctx])
    else $error("omq_agg_upd_chk: context %0d stopped asking for port 3 before its load", ctx);

    a_home_turn :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      home_passed[ctx] <= CTXS - 1)
    else
      $error("omq_agg_upd_chk: context %0d passed over by %0d port 3 loads", ctx, home_passed[ctx]);
  end

endmodule
