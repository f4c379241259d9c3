// ============================================================================
// omq_agg_cfg.v : group-by operator section capture
// ============================================================================

module omq_agg_cfg (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  cfg_keys_o,
  cfg_func_o,
  cfg_used_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  localparam integer CFG_W = OMQ_SECTION_BYTES * 8;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer KEYS_W = $clog2(OMQ_MAX_KEY_COLS + 1);
  localparam integer KEYS_LO = OMQ_OPER_KEYS * 8;
  localparam integer NAGGS_LO = OMQ_OPER_NAGGS * 8;
  localparam integer AGG0_LO = OMQ_OPER_AGG0 * 8;

  localparam [OMQ_CFG_INDEX_W-1:0] SEC_OPER = OMQ_SEC_OPER[OMQ_CFG_INDEX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only KEYS, NAGGS and the function bits of each aggregate byte are used
  input wire [CFG_W-1:0] cmd_cfg_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [KEYS_W-1:0] cfg_keys_o;
  output reg [AGGS*FUNC_W-1:0] cfg_func_o;
  output reg [AGGS-1:0] cfg_used_o;

  wire    [            7:0] cfg_naggs;
  reg     [       AGGS-1:0] cfg_used_d;
  reg     [AGGS*FUNC_W-1:0] cfg_func_d;
  integer                   agg;

  // ==========================================================================
  // Operator section
  // ==========================================================================

  assign cfg_naggs = cmd_cfg_data_i[NAGGS_LO+:8];

  always @(*) begin
    for (agg = 0; agg < AGGS; agg = agg + 1) begin
      cfg_used_d[agg]                = cfg_naggs > agg[7:0];
      cfg_func_d[agg*FUNC_W+:FUNC_W] = cmd_cfg_data_i[AGG0_LO+agg*8+:FUNC_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_keys_o <= {KEYS_W{1'b0}};
      cfg_func_o <= {(AGGS * FUNC_W) {1'b0}};
      cfg_used_o <= {AGGS{1'b0}};
    end else if (cmd_cfg_valid_i && cmd_cfg_index_i == SEC_OPER) begin
      cfg_keys_o <= cmd_cfg_data_i[KEYS_LO+:KEYS_W];
      cfg_func_o <= cfg_func_d;
      cfg_used_o <= cfg_used_d;
    end
  end

endmodule
