// ============================================================================
// omq_like_pat.v : LIKE pattern store and table walk
// ============================================================================

module omq_like_pat (
  clk,
  rst_n,
  cmd_cfg_valid_i,
  cmd_cfg_index_i,
  cmd_cfg_data_i,
  pat_ilike_i,
  pat_flush_i,
  pat_busy_o,
  pat_end_o,
  pat_lit_o,
  pat_any_o,
  pat_loop_o,
  pat_start_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  localparam integer ELEMS = OMQ_MAX_PATTERN;
  localparam integer STATES = ELEMS + 1;
  localparam integer SECTION_W = OMQ_SECTION_BYTES * 8;
  localparam integer HALF_W = SECTION_W;
  localparam integer CLASS_W = 2;
  localparam integer LEN_W = 8;
  localparam integer RAW_W = ELEMS * 8;
  localparam integer RAW_CLS_W = ELEMS * CLASS_W;

  localparam [OMQ_CFG_INDEX_W-1:0] SEC_BYTES_LO = OMQ_SEC_PATTERN0[OMQ_CFG_INDEX_W-1:0];
  localparam integer BYTES_HI = OMQ_SEC_PATTERN0 + 1;
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_BYTES_HI = BYTES_HI[OMQ_CFG_INDEX_W-1:0];
  localparam [OMQ_CFG_INDEX_W-1:0] SEC_CONTROL = OMQ_SEC_LIKE[OMQ_CFG_INDEX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cmd_cfg_valid_i;
  input wire [OMQ_CFG_INDEX_W-1:0] cmd_cfg_index_i;
  input wire [SECTION_W-1:0] cmd_cfg_data_i;
  input wire pat_ilike_i;
  input wire pat_flush_i;
  output wire pat_busy_o;
  output wire pat_end_o;
  output wire [ELEMS*8-1:0] pat_lit_o;
  output wire [ELEMS-1:0] pat_any_o;
  output wire [STATES-1:0] pat_loop_o;
  output wire [STATES-1:0] pat_start_o;

  // Raw store
  reg  [    RAW_W-1:0] pat_raw_q;
  reg  [RAW_CLS_W-1:0] pat_cls_q;
  reg  [    LEN_W-1:0] pat_left_q;
  reg                  pat_busy_q;
  reg                  pat_end_q;
  wire                 pat_load;

  // Tables
  reg  [  ELEMS*8-1:0] pat_lit_q;
  reg  [    ELEMS-1:0] pat_any_q;
  reg  [   STATES-1:0] pat_loop_q;
  reg  [   STATES-1:0] pat_start_q;

  // Walk byte
  wire [          7:0] pat_byte;
  wire [  CLASS_W-1:0] pat_class;
  wire                 pat_seq;
  wire                 pat_one;
  wire [          7:0] pat_folded;

  assign pat_load = cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_CONTROL);

  // ==========================================================================
  // Raw store
  // ==========================================================================

  always @(posedge clk) begin
    if (cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_BYTES_LO)) begin
      pat_raw_q[HALF_W-1:0] <= cmd_cfg_data_i;
    end else if (pat_busy_q) begin
      pat_raw_q[HALF_W-1:0] <= {pat_raw_q[HALF_W+7:HALF_W], pat_raw_q[HALF_W-1:8]};
    end

    if (cmd_cfg_valid_i && (cmd_cfg_index_i == SEC_BYTES_HI)) begin
      pat_raw_q[RAW_W-1:HALF_W] <= cmd_cfg_data_i;
    end else if (pat_busy_q) begin
      pat_raw_q[RAW_W-1:HALF_W] <= {8'd0, pat_raw_q[RAW_W-1:HALF_W+8]};
    end

    if (pat_load) begin
      pat_cls_q <= cmd_cfg_data_i[OMQ_LIKE_CLASSES*8+:RAW_CLS_W];
    end else if (pat_busy_q) begin
      pat_cls_q <= {{CLASS_W{1'b0}}, pat_cls_q[RAW_CLS_W-1:CLASS_W]};
    end
  end

  // ==========================================================================
  // Walk control
  // ==========================================================================

  // A length above 64 never passes validation, so the count is clamped only
  // to keep the walk bounded.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_left_q <= {LEN_W{1'b0}};
      pat_busy_q <= 1'b0;
      pat_end_q  <= 1'b0;
    end else if (pat_flush_i) begin
      pat_left_q <= {LEN_W{1'b0}};
      pat_busy_q <= 1'b0;
      pat_end_q  <= 1'b0;
    end else if (pat_load) begin
      pat_left_q <= (cmd_cfg_data_i[OMQ_LIKE_LENGTH*8+:LEN_W] > ELEMS[LEN_W-1:0]) ?
                    ELEMS[LEN_W-1:0] : cmd_cfg_data_i[OMQ_LIKE_LENGTH*8+:LEN_W];
      pat_busy_q <= (cmd_cfg_data_i[OMQ_LIKE_LENGTH*8+:LEN_W] != {LEN_W{1'b0}});
      pat_end_q <= (cmd_cfg_data_i[OMQ_LIKE_LENGTH*8+:LEN_W] == {LEN_W{1'b0}});
    end else if (pat_busy_q) begin
      pat_left_q <= pat_left_q - 1'b1;
      pat_busy_q <= (pat_left_q != 8'd1);
      pat_end_q  <= (pat_left_q == 8'd1);
    end else begin
      pat_end_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Table walk
  // ==========================================================================

  assign pat_byte = pat_raw_q[7:0];
  assign pat_class = pat_cls_q[CLASS_W-1:0];
  assign pat_seq = (pat_class == OMQ_PAT_ANY_SEQ);
  assign pat_one = (pat_class == OMQ_PAT_ANY_ONE);
  assign pat_folded = (pat_ilike_i && (pat_byte >= 8'h41) && (pat_byte <= 8'h5A)) ?
                      (pat_byte | 8'h20) : pat_byte;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_loop_q  <= {STATES{1'b0}};
      pat_start_q <= {1'b1, {ELEMS{1'b0}}};
    end else if (pat_load) begin
      pat_loop_q  <= {STATES{1'b0}};
      pat_start_q <= {1'b1, {ELEMS{1'b0}}};
    end else if (pat_busy_q && !pat_flush_i) begin
      if (pat_seq) begin
        pat_loop_q[ELEMS] <= 1'b1;
      end else begin
        pat_loop_q  <= {1'b0, pat_loop_q[ELEMS:1]};
        pat_start_q <= {1'b0, pat_start_q[ELEMS:1]};
      end
    end
  end

  always @(posedge clk) begin
    if (pat_busy_q && !pat_seq) begin
      pat_lit_q <= {pat_folded, pat_lit_q[ELEMS*8-1:8]};
      pat_any_q <= {pat_one, pat_any_q[ELEMS-1:1]};
    end
  end

  assign pat_busy_o  = pat_busy_q;
  assign pat_end_o   = pat_end_q;
  assign pat_lit_o   = pat_lit_q;
  assign pat_any_o   = pat_any_q;
  assign pat_loop_o  = pat_loop_q;
  assign pat_start_o = pat_start_q;

endmodule
