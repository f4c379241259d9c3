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
  copy_wr_i,
  copy_ctx_i,
  copy_data_i,
  grant_i,
  grant_ctx_i,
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

  // Context copy fields
  localparam integer CP_KEY_LO = 0;
  localparam integer CP_NULL_LO = CP_KEY_LO + KEY_W;
  localparam integer CP_VALUE_LO = CP_NULL_LO + NULL_W;
  localparam integer CP_SEEN_LO = CP_VALUE_LO + AGGS * ACC_W;
  localparam integer COPY_W = CP_SEEN_LO + AGGS;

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
  input wire copy_wr_i;
  input wire [CTX_W-1:0] copy_ctx_i;
  input wire [COPY_W-1:0] copy_data_i;
  input wire [RD_PORTS-1:0] grant_i;
  input wire [RD_PORTS*CTX_W-1:0] grant_ctx_i;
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

  // Every read of the engine locks, so both ports feed a merge pipeline.
  // The copy of a granted context is read two cycles after the grant, so it
  // arrives with the response, which omq_tbl gives exactly three cycles
  // after the grant (OMQ_TBL_RD_LAT). A different latency needs another
  // pipe depth.
  genvar port;
  genvar agg;
  generate
    for (port = 0; port < RD_PORTS; port = port + 1) begin : g_lock
      reg                   pend_valid_s1;
      reg                   pend_valid_s2;
      reg  [     CTX_W-1:0] pend_ctx_s1;
      reg  [     CTX_W-1:0] pend_ctx_s2;
      wire [    COPY_W-1:0] copy;
      wire                  valid;
      wire [     CTX_W-1:0] ctx;
      wire [    PAIR_W-1:0] data;
      wire                  eq;
      wire [AGGS*ACC_W-1:0] base;

      // Granted reads
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_valid_s1 <= 1'b0;
          pend_valid_s2 <= 1'b0;
        end else begin
          pend_valid_s1 <= grant_i[port];
          pend_valid_s2 <= pend_valid_s1;
        end
      end

      always @(posedge clk) begin
        pend_ctx_s1 <= grant_ctx_i[port*CTX_W+:CTX_W];
        pend_ctx_s2 <= pend_ctx_s1;
      end

      // Context copy
      omq_ram_1r1w #(
        .WIDTH    (COPY_W),
        .DEPTH    (CTXS),
        .ADDR_W   (CTX_W),
        .FLOP_BITS(0)
      ) u_copy (
        .clk      (clk),
        .wr_en_i  (copy_wr_i),
        .wr_addr_i(copy_ctx_i),
        .wr_data_i(copy_data_i),
        .rd_en_i  (pend_valid_s2),
        .rd_addr_i(pend_ctx_s2),
        .rd_data_o(copy)
      );

      assign data = tbl_rsp_data_i[port*PAIR_W+:PAIR_W];
      assign ctx = tbl_rsp_tag_i[port*TAG_W+:CTX_W];
      assign valid = tbl_rsp_valid_i[port] && own_i;
      assign eq    = data[OMQ_GRP_KEY_LO+:KEY_W] == copy[CP_KEY_LO+:KEY_W] &&
                     data[OMQ_GRP_NULL_LO+:NULL_W] == copy[CP_NULL_LO+:NULL_W];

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
        .in_delta_i     (copy[CP_VALUE_LO+:AGGS*ACC_W]),
        .in_delta_seen_i(copy[CP_SEEN_LO+:AGGS]),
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
