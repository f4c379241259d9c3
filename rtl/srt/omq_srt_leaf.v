// ============================================================================
// omq_srt_leaf.v : credit FIFO in front of a merge tree leaf
// ============================================================================

module omq_srt_leaf (
  clk,
  rst_n,
  leaf_clear_i,
  leaf_push_i,
  leaf_push_data_i,
  leaf_pop_i,
  leaf_valid_o,
  leaf_data_o
);

  `include "omq_cfg.vh"

  parameter integer DEPTH = OMQ_SRT_CREDITS;

  input wire clk;
  input wire rst_n;
  input wire leaf_clear_i;
  input wire leaf_push_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // A leaf holds bits 227:0 of a record. The rest are zero in every record,
  // and separators and end markers are made beside the leaf.
  input wire [OMQ_SRT_REC_W-1:0] leaf_push_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire leaf_pop_i;
  output wire leaf_valid_o;
  output wire [OMQ_SRT_REC_W-1:0] leaf_data_o;

  // The head record sits in a register of its own and the other DEPTH - 1
  // entries in a small array behind it
  localparam integer KEEP_W = OMQ_SRT_KEY_HI + 1;
  localparam integer ARRAY_DEPTH = DEPTH - 1;
  localparam integer PTR_W = (ARRAY_DEPTH > 1) ? $clog2(ARRAY_DEPTH) : 1;
  localparam integer USED_W = $clog2(DEPTH);
  localparam integer LAST_ENTRY = ARRAY_DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_ENTRY[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [USED_W-1:0] USED_ONE = 1;

  reg  [KEEP_W-1:0] leaf_mem_q        [0:ARRAY_DEPTH-1];
  reg  [ PTR_W-1:0] leaf_wr_ptr_q;
  reg  [ PTR_W-1:0] leaf_rd_ptr_q;
  reg  [USED_W-1:0] leaf_used_q;
  reg               leaf_head_valid_q;
  reg  [KEEP_W-1:0] leaf_head_q;

  wire              leaf_pop;
  wire              leaf_array_empty;
  wire              leaf_load_push;
  wire              leaf_load_array;
  wire              leaf_array_write;

  // Entry routing
  assign leaf_pop         = leaf_pop_i && leaf_head_valid_q;
  assign leaf_array_empty = (leaf_used_q == {USED_W{1'b0}});
  assign leaf_load_push   = leaf_push_i && leaf_array_empty && (!leaf_head_valid_q || leaf_pop);
  assign leaf_load_array  = leaf_pop && !leaf_array_empty;
  assign leaf_array_write = leaf_push_i && !leaf_load_push;

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_wr_ptr_q     <= {PTR_W{1'b0}};
      leaf_rd_ptr_q     <= {PTR_W{1'b0}};
      leaf_used_q       <= {USED_W{1'b0}};
      leaf_head_valid_q <= 1'b0;
    end else if (leaf_clear_i) begin
      leaf_wr_ptr_q     <= {PTR_W{1'b0}};
      leaf_rd_ptr_q     <= {PTR_W{1'b0}};
      leaf_used_q       <= {USED_W{1'b0}};
      leaf_head_valid_q <= 1'b0;
    end else begin
      if (leaf_array_write) begin
        leaf_wr_ptr_q <= (leaf_wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : leaf_wr_ptr_q + PTR_ONE;
      end
      if (leaf_load_array) begin
        leaf_rd_ptr_q <= (leaf_rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : leaf_rd_ptr_q + PTR_ONE;
      end
      if (leaf_array_write && !leaf_load_array) begin
        leaf_used_q <= leaf_used_q + USED_ONE;
      end else if (!leaf_array_write && leaf_load_array) begin
        leaf_used_q <= leaf_used_q - USED_ONE;
      end
      if (leaf_load_push || leaf_load_array) begin
        leaf_head_valid_q <= 1'b1;
      end else if (leaf_pop) begin
        leaf_head_valid_q <= 1'b0;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (leaf_array_write) begin
      leaf_mem_q[leaf_wr_ptr_q] <= leaf_push_data_i[KEEP_W-1:0];
    end
    if (leaf_load_push) begin
      leaf_head_q <= leaf_push_data_i[KEEP_W-1:0];
    end else if (leaf_load_array) begin
      leaf_head_q <= leaf_mem_q[leaf_rd_ptr_q];
    end
  end

  // An empty leaf keeps showing its last head, so that the tree compares
  // above it hold
  assign leaf_valid_o = leaf_head_valid_q;
  assign leaf_data_o  = {{(OMQ_SRT_REC_W - KEEP_W) {1'b0}}, leaf_head_q};

endmodule
