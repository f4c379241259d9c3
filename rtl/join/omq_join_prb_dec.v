// ============================================================================
// omq_join_prb_dec.v : probe step decision for one table response
// ============================================================================

module omq_join_prb_dec (
  kind_i,
  stop_first_i,
  key_i,
  fp_i,
  dir1_pend_i,
  dir1_ptr_i,
  entry_i,
  match_o,
  build_o,
  end_o,
  read_o,
  read_entry_o,
  read_kind_o,
  dir1_set_o,
  dir1_pend_o,
  dir1_ptr_o
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam [1:0] KIND_HOME = 2'd0;
  localparam [1:0] KIND_DIR0 = 2'd1;
  localparam [1:0] KIND_CHAIN = 2'd2;
  localparam [1:0] KIND_DUP = 2'd3;

  input  wire                 [1:0] kind_i;
  input  wire                       stop_first_i;
  input  wire       [OMQ_KEY_W-1:0] key_i;
  input  wire        [OMQ_FP_W-1:0] fp_i;
  input  wire                       dir1_pend_i;
  input  wire           [IDX_W-1:0] dir1_ptr_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // The epoch, PARKED and the NEXT fingerprint play no part in a probe
  input  wire [OMQ_TBL_ENTRY_W-1:0] entry_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg                        match_o;
  output wire       [OMQ_ROW_W-1:0] build_o;
  output reg                        end_o;
  output reg                        read_o;
  output reg            [IDX_W-1:0] read_entry_o;
  output reg                  [1:0] read_kind_o;
  output reg                        dir1_set_o;
  output reg                        dir1_pend_o;
  output reg            [IDX_W-1:0] dir1_ptr_o;

  // Entry fields
  wire                 dec_rec;
  wire [OMQ_KEY_W-1:0] dec_key;
  wire                 dec_dup_valid;
  wire [    IDX_W-1:0] dec_dup_ptr;
  wire                 dec_next_valid;
  wire [    IDX_W-1:0] dec_next_ptr;
  wire                 dec_dir0_valid;
  wire [    IDX_W-1:0] dec_dir0_ptr;
  wire [ OMQ_FP_W-1:0] dec_dir0_fp;
  wire                 dec_dir1_valid;
  wire [    IDX_W-1:0] dec_dir1_ptr;
  wire [ OMQ_FP_W-1:0] dec_dir1_fp;
  wire                 dec_more;

  assign dec_rec        = entry_i[OMQ_ENT_REC];
  assign dec_key        = entry_i[OMQ_ENT_KEY_LO+:OMQ_KEY_W];
  assign build_o        = entry_i[OMQ_ENT_ROW_LO+:OMQ_ROW_W];
  assign dec_dup_valid  = entry_i[OMQ_ENT_DUP_VALID];
  assign dec_dup_ptr    = entry_i[OMQ_ENT_DUP_LO+:IDX_W];
  assign dec_next_valid = entry_i[OMQ_ENT_NEXT_VALID];
  assign dec_next_ptr   = entry_i[OMQ_ENT_NEXT_LO+:IDX_W];
  assign dec_dir0_valid = entry_i[OMQ_ENT_DIR0_VALID];
  assign dec_dir0_ptr   = entry_i[OMQ_ENT_DIR0_LO+:IDX_W];
  assign dec_dir0_fp    = entry_i[OMQ_ENT_DIR0_FP_LO+:OMQ_FP_W];
  assign dec_dir1_valid = entry_i[OMQ_ENT_DIR1_VALID];
  assign dec_dir1_ptr   = entry_i[OMQ_ENT_DIR1_LO+:IDX_W];
  assign dec_dir1_fp    = entry_i[OMQ_ENT_DIR1_FP_LO+:OMQ_FP_W];
  assign dec_more       = entry_i[OMQ_ENT_DIR1_MORE];

  // Directory hits
  wire dec_key_equal;
  wire dec_dir0_hit;
  wire dec_dir1_hit;

  assign dec_key_equal = dec_rec && (dec_key == key_i);
  assign dec_dir0_hit  = dec_dir0_valid && (dec_dir0_fp == fp_i);
  assign dec_dir1_hit  = dec_dir1_valid && ((dec_dir1_fp == fp_i) || dec_more);

  // Next step
  always @(*) begin
    match_o      = 1'b0;
    end_o        = 1'b0;
    read_o       = 1'b0;
    read_entry_o = dec_dup_ptr;
    read_kind_o  = KIND_DUP;
    dir1_set_o   = 1'b0;
    dir1_pend_o  = 1'b0;
    dir1_ptr_o   = dec_dir1_ptr;

    if (dec_key_equal) begin
      match_o = 1'b1;
      if (dec_dup_valid && !stop_first_i) begin
        read_o = 1'b1;
      end else begin
        end_o = 1'b1;
      end
    end else begin
      case (kind_i)
        KIND_HOME: begin
          if (dec_dir0_hit) begin
            read_o       = 1'b1;
            read_entry_o = dec_dir0_ptr;
            read_kind_o  = KIND_DIR0;
            dir1_set_o   = 1'b1;
            dir1_pend_o  = dec_dir1_hit;
          end else if (dec_dir1_hit) begin
            read_o       = 1'b1;
            read_entry_o = dec_dir1_ptr;
            read_kind_o  = KIND_CHAIN;
          end else begin
            end_o = 1'b1;
          end
        end
        KIND_DIR0: begin
          if (dir1_pend_i) begin
            read_o       = 1'b1;
            read_entry_o = dir1_ptr_i;
            read_kind_o  = KIND_CHAIN;
          end else begin
            end_o = 1'b1;
          end
        end
        KIND_CHAIN: begin
          if (dec_next_valid) begin
            read_o       = 1'b1;
            read_entry_o = dec_next_ptr;
            read_kind_o  = KIND_CHAIN;
          end else begin
            end_o = 1'b1;
          end
        end
        default: begin
          end_o = 1'b1;
        end
      endcase
    end
  end

endmodule
