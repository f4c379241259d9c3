// ============================================================================
// omq_join_bld_rsp.v : build read responses and key compare
// ============================================================================

module omq_join_bld_rsp (
  clk,
  rst_n,
  own_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  ctx_key_i,
  busy_o,
  rsp_valid_o,
  rsp_ctx_o,
  rsp_data_o,
  rsp_eq_o
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  localparam integer PORTS    = OMQ_TBL_PORTS;
  localparam integer TAG_W    = OMQ_TBL_TAG_W;
  localparam integer ENT_W    = OMQ_TBL_ENTRY_W;
  localparam integer SLOT_W   = OMQ_TBL_PAIR_W;
  localparam integer KEY_W    = OMQ_KEY_W;
  localparam integer CTXS     = OMQ_TBL_LOCKS / 2;
  localparam integer CTX_W    = $clog2(CTXS);
  localparam integer RD_PORTS = 2;
  localparam integer F_KEY    = OMQ_ENT_KEY_LO;

  input  wire                      clk;
  input  wire                      rst_n;
  input  wire                      own_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Build reads use ports 0 and 1 only, and never a pair
  input  wire [         PORTS-1:0] tbl_rsp_valid_i;
  input  wire [   PORTS*TAG_W-1:0] tbl_rsp_tag_i;
  input  wire [  PORTS*SLOT_W-1:0] tbl_rsp_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input  wire [    CTXS*KEY_W-1:0] ctx_key_i;
  output wire                      busy_o;
  output wire [      RD_PORTS-1:0] rsp_valid_o;
  output wire [RD_PORTS*CTX_W-1:0] rsp_ctx_o;
  output wire [RD_PORTS*ENT_W-1:0] rsp_data_o;
  output wire [      RD_PORTS-1:0] rsp_eq_o;

  reg [      RD_PORTS-1:0] rsp_valid_s1;
  reg [RD_PORTS*CTX_W-1:0] rsp_ctx_s1;
  reg [RD_PORTS*ENT_W-1:0] rsp_data_s1;
  reg [      RD_PORTS-1:0] rsp_valid_s2;
  reg [RD_PORTS*CTX_W-1:0] rsp_ctx_s2;
  reg [RD_PORTS*ENT_W-1:0] rsp_data_s2;
  reg [      RD_PORTS-1:0] rsp_eq_s2;

  // ==========================================================================
  // Response stages
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_s1 <= {RD_PORTS{1'b0}};
      rsp_valid_s2 <= {RD_PORTS{1'b0}};
    end else begin
      rsp_valid_s1 <= tbl_rsp_valid_i[RD_PORTS-1:0] & {RD_PORTS{own_i}};
      rsp_valid_s2 <= rsp_valid_s1;
    end
  end

  genvar port;
  generate
    for (port = 0; port < RD_PORTS; port = port + 1) begin : g_port
      always @(posedge clk) begin
        if (tbl_rsp_valid_i[port]) begin
          rsp_ctx_s1[port*CTX_W+:CTX_W]  <= tbl_rsp_tag_i[port*TAG_W+:CTX_W];
          rsp_data_s1[port*ENT_W+:ENT_W] <= tbl_rsp_data_i[port*SLOT_W+:ENT_W];
        end
      end

      // Key compare
      always @(posedge clk) begin
        if (rsp_valid_s1[port]) begin
          rsp_ctx_s2[port*CTX_W+:CTX_W] <= rsp_ctx_s1[port*CTX_W+:CTX_W];
          rsp_data_s2[port*ENT_W+:ENT_W] <= rsp_data_s1[port*ENT_W+:ENT_W];
          rsp_eq_s2[port]                <= rsp_data_s1[port*ENT_W+F_KEY+:KEY_W] ==
                                            ctx_key_i[rsp_ctx_s1[port*CTX_W+:CTX_W]*KEY_W+:KEY_W];
        end
      end
    end
  endgenerate

  assign busy_o      = |{rsp_valid_s1, rsp_valid_s2};
  assign rsp_valid_o = rsp_valid_s2;
  assign rsp_ctx_o   = rsp_ctx_s2;
  assign rsp_data_o  = rsp_data_s2;
  assign rsp_eq_o    = rsp_eq_s2;

endmodule
