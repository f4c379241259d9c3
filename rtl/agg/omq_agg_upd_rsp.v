// ============================================================================
// omq_agg_upd_rsp.v : read responses of the update engine
// ============================================================================

module omq_agg_upd_rsp (
  clk,
  rst_n,
  stop_i,
  own_i,
  cfg_func_i,
  cfg_used_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  ctx_key_i,
  ctx_null_i,
  ctx_value_i,
  ctx_seen_i,
  raw_valid_o,
  raw_ctx_o,
  look_valid_o,
  look_ctx_o,
  look_rec_o,
  look_eq_o,
  mrg_valid_o,
  mrg_ctx_o,
  mrg_rec_o,
  mrg_eq_o,
  mrg_value_o,
  mrg_seen_o
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer RD_PORTS = 2;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer PAIR_W = OMQ_TBL_PAIR_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer GRD_W = OMQ_AGG_GUARD_W;
  localparam integer POS_W = OMQ_GRP_POS_W;
  localparam integer CTXS = OMQ_AGG_CTX;
  localparam integer CTX_W = $clog2(CTXS);

  input wire clk;
  input wire rst_n;
  input wire stop_i;
  input wire own_i;
  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reads use ports 0 and 1, and a tag holds a context
  input wire [PORTS-1:0] tbl_rsp_valid_i;
  input wire [PORTS*TAG_W-1:0] tbl_rsp_tag_i;
  input wire [PORTS*PAIR_W-1:0] tbl_rsp_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CTXS*KEY_W-1:0] ctx_key_i;
  input wire [CTXS*NULL_W-1:0] ctx_null_i;
  input wire [CTXS*AGGS*ACC_W-1:0] ctx_value_i;
  input wire [CTXS*AGGS-1:0] ctx_seen_i;
  output wire [RD_PORTS-1:0] raw_valid_o;
  output wire [RD_PORTS*CTX_W-1:0] raw_ctx_o;
  output wire [RD_PORTS-1:0] look_valid_o;
  output wire [RD_PORTS*CTX_W-1:0] look_ctx_o;
  output wire [RD_PORTS-1:0] look_rec_o;
  output wire [RD_PORTS-1:0] look_eq_o;
  output wire [RD_PORTS-1:0] mrg_valid_o;
  output wire [RD_PORTS*CTX_W-1:0] mrg_ctx_o;
  output wire [RD_PORTS-1:0] mrg_rec_o;
  output wire [RD_PORTS-1:0] mrg_eq_o;
  output wire [RD_PORTS*AGGS*ACC_W-1:0] mrg_value_o;
  output wire [RD_PORTS*AGGS-1:0] mrg_seen_o;

  // ==========================================================================
  // Locking reads
  // ==========================================================================

  // Every read of the engine locks, so both ports feed a merge pipeline
  genvar port;
  genvar agg;
  generate
    for (port = 0; port < RD_PORTS; port = port + 1) begin : g_lock
      wire                  valid;
      wire [     CTX_W-1:0] ctx;
      wire [    PAIR_W-1:0] data;
      wire                  eq;
      wire [AGGS*ACC_W-1:0] base;

      assign data = tbl_rsp_data_i[port*PAIR_W+:PAIR_W];
      assign ctx = tbl_rsp_tag_i[port*TAG_W+:CTX_W];
      assign valid = tbl_rsp_valid_i[port] && own_i;
      assign eq    = data[OMQ_GRP_KEY_LO+:KEY_W] == ctx_key_i[ctx*KEY_W+:KEY_W] &&
                     data[OMQ_GRP_NULL_LO+:NULL_W] == ctx_null_i[ctx*NULL_W+:NULL_W];

      for (agg = 0; agg < AGGS; agg = agg + 1) begin : g_base
        localparam integer AGG_LO = OMQ_GRP_AGG_LOS[agg*POS_W+:POS_W];
        localparam integer GUARD_LO = OMQ_GRP_GUARD_LOS[agg*POS_W+:POS_W];

        assign base[agg*ACC_W+:ACC_W] = {data[GUARD_LO+:GRD_W], data[AGG_LO+:VAL_W]};
      end

      assign raw_valid_o[port]            = valid;
      assign raw_ctx_o[port*CTX_W+:CTX_W] = ctx;

      omq_agg_merge #(
        .CTX_W(CTX_W)
      ) u_merge (
        .clk            (clk),
        .rst_n          (rst_n),
        .stop_i         (stop_i),
        .cfg_func_i     (cfg_func_i),
        .cfg_used_i     (cfg_used_i),
        .in_valid_i     (valid),
        .in_ctx_i       (ctx),
        .in_rec_i       (data[OMQ_GRP_REC]),
        .in_eq_i        (eq),
        .in_base_i      (base),
        .in_base_seen_i (data[OMQ_GRP_SEEN_LO+:AGGS]),
        .in_delta_i     (ctx_value_i[ctx*AGGS*ACC_W+:AGGS*ACC_W]),
        .in_delta_seen_i(ctx_seen_i[ctx*AGGS+:AGGS]),
        .look_valid_o   (look_valid_o[port]),
        .look_ctx_o     (look_ctx_o[port*CTX_W+:CTX_W]),
        .look_rec_o     (look_rec_o[port]),
        .look_eq_o      (look_eq_o[port]),
        .out_valid_o    (mrg_valid_o[port]),
        .out_ctx_o      (mrg_ctx_o[port*CTX_W+:CTX_W]),
        .out_rec_o      (mrg_rec_o[port]),
        .out_eq_o       (mrg_eq_o[port]),
        .out_value_o    (mrg_value_o[port*AGGS*ACC_W+:AGGS*ACC_W]),
        .out_seen_o     (mrg_seen_o[port*AGGS+:AGGS])
      );
    end
  endgenerate

endmodule
