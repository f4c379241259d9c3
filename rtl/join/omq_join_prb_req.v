// ============================================================================
// omq_join_prb_req.v : home queue and table read slots
// ============================================================================

module omq_join_prb_req (
  clk,
  rst_n,
  clear_i,
  home_push_i,
  home_ctx_i,
  home_entry_i,
  fu_valid_i,
  fu_ctx_i,
  fu_entry_i,
  fu_take_o,
  tbl_req_ready_i,
  req_valid_o,
  req_entry_o,
  req_tag_o,
  grant_o,
  busy_o
);

  `include "omq_cfg.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer CTX_W = OMQ_PROBE_CTX_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer DEPTH = OMQ_PROBE_CTX;
  localparam integer CNT_W = CTX_W + 1;
  localparam integer ITEM_W = CTX_W + IDX_W;

  input  wire                   clk;
  input  wire                   rst_n;
  input  wire                   clear_i;
  input  wire       [LANES-1:0] home_push_i;
  input  wire [LANES*CTX_W-1:0] home_ctx_i;
  input  wire [LANES*IDX_W-1:0] home_entry_i;
  input  wire       [LANES-1:0] fu_valid_i;
  input  wire [LANES*CTX_W-1:0] fu_ctx_i;
  input  wire [LANES*IDX_W-1:0] fu_entry_i;
  output wire       [LANES-1:0] fu_take_o;
  input  wire       [PORTS-1:0] tbl_req_ready_i;
  output wire       [PORTS-1:0] req_valid_o;
  output wire [PORTS*IDX_W-1:0] req_entry_o;
  output wire [PORTS*TAG_W-1:0] req_tag_o;
  output wire                   grant_o;
  output wire                   busy_o;

  // --------------------------------------------------------------------------
  // Home queue
  // --------------------------------------------------------------------------

  reg  [ITEM_W-1:0] home_mem_q    [0:DEPTH-1];
  reg  [ CTX_W-1:0] home_wr_ptr_q;
  reg  [ CTX_W-1:0] home_rd_ptr_q;
  reg  [ CNT_W-1:0] home_count_q;
  wire [ CNT_W-1:0] home_pushes;
  reg  [ CNT_W-1:0] home_pops;
  wire [ITEM_W-1:0] home_head     [0:PORTS-1];

  genvar h;
  generate
    for (h = 0; h < PORTS; h = h + 1) begin : g_head
      wire [CTX_W-1:0] head_ptr;
      assign head_ptr     = home_rd_ptr_q + h[CTX_W-1:0];
      assign home_head[h] = home_mem_q[head_ptr];
    end
  endgenerate

  assign home_pushes = {{(CNT_W - 1) {1'b0}}, home_push_i[0]} +
                       {{(CNT_W - 1) {1'b0}}, home_push_i[1]};

  always @(posedge clk) begin
    if (home_push_i[0]) begin
      home_mem_q[home_wr_ptr_q] <= {home_ctx_i[0+:CTX_W], home_entry_i[0+:IDX_W]};
    end
    if (home_push_i[1]) begin
      home_mem_q[home_wr_ptr_q+1'b1] <= {home_ctx_i[CTX_W+:CTX_W], home_entry_i[IDX_W+:IDX_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_wr_ptr_q <= {CTX_W{1'b0}};
      home_rd_ptr_q <= {CTX_W{1'b0}};
      home_count_q  <= {CNT_W{1'b0}};
    end else if (clear_i) begin
      home_wr_ptr_q <= {CTX_W{1'b0}};
      home_rd_ptr_q <= {CTX_W{1'b0}};
      home_count_q  <= {CNT_W{1'b0}};
    end else begin
      home_wr_ptr_q <= home_wr_ptr_q + home_pushes[CTX_W-1:0];
      home_rd_ptr_q <= home_rd_ptr_q + home_pops[CTX_W-1:0];
      home_count_q  <= home_count_q + home_pushes - home_pops;
    end
  end

  // --------------------------------------------------------------------------
  // Slot filling
  // --------------------------------------------------------------------------

  // Follow-up reads go to ports 0 and 1, which win every bank conflict, so
  // open contexts drain first. Home reads fill ports 2 and 3, then any of
  // ports 0 and 1 left over, so a home read that loses its bank never holds
  // up the other.
  reg     [ PORTS-1:0] slot_valid_q;
  reg     [ IDX_W-1:0] slot_entry_q [0:PORTS-1];
  reg     [ CTX_W-1:0] slot_ctx_q   [0:PORTS-1];
  wire    [ PORTS-1:0] slot_free;
  reg     [ PORTS-1:0] slot_fu;
  reg     [ PORTS-1:0] slot_load;
  reg     [ITEM_W-1:0] slot_item    [0:PORTS-1];
  reg     [       1:0] fu_used;
  reg     [ CNT_W-1:0] home_rank;
  integer              p;
  integer              order;
  integer              slot;

  assign slot_free = ~slot_valid_q | tbl_req_ready_i;

  always @(*) begin
    slot_fu   = {PORTS{1'b0}};
    slot_load = {PORTS{1'b0}};
    fu_used   = 2'd0;
    home_rank = {CNT_W{1'b0}};
    home_pops = {CNT_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      slot_item[p] = {ITEM_W{1'b0}};
    end

    // Follow-ups on ports 0 and 1
    for (p = 0; p < LANES; p = p + 1) begin
      if (slot_free[p] && fu_valid_i[fu_used[0]] && (fu_used < 2'd2)) begin
        slot_fu[p]   = 1'b1;
        slot_load[p] = 1'b1;
        slot_item[p] = {fu_ctx_i[fu_used[0]*CTX_W+:CTX_W], fu_entry_i[fu_used[0]*IDX_W+:IDX_W]};
        fu_used      = fu_used + 2'd1;
      end
    end

    // Home reads in port order 2, 3, 0, 1
    for (order = 0; order < PORTS; order = order + 1) begin
      p = (order + LANES) % PORTS;
      if (slot_free[p] && !slot_fu[p] && (home_rank < home_count_q)) begin
        slot_load[p] = 1'b1;
        slot_item[p] = home_head[home_rank[1:0]];
        home_rank    = home_rank + 1'b1;
      end
    end
    home_pops = home_rank;
  end

  assign fu_take_o = {fu_used == 2'd2, fu_used != 2'd0};

  // A flush keeps every request until its grant, because the table holds it
  // in arbitration and does not see the flush.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {PORTS{1'b0}};
    end else if (clear_i) begin
      slot_valid_q <= slot_valid_q & ~slot_free;
    end else begin
      slot_valid_q <= slot_load | (slot_valid_q & ~slot_free);
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < PORTS; slot = slot + 1) begin
      if (slot_load[slot] && !clear_i) begin
        slot_ctx_q[slot]   <= slot_item[slot][IDX_W+:CTX_W];
        slot_entry_q[slot] <= slot_item[slot][0+:IDX_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Table requests
  // --------------------------------------------------------------------------

  genvar q;
  generate
    for (q = 0; q < PORTS; q = q + 1) begin : g_port
      assign req_entry_o[q*IDX_W+:IDX_W] = slot_valid_q[q] ? slot_entry_q[q] : {IDX_W{1'b0}};
      assign req_tag_o[q*TAG_W+:TAG_W]   = slot_valid_q[q] ?
          {{(TAG_W - CTX_W) {1'b0}}, slot_ctx_q[q]} : {TAG_W{1'b0}};
    end
  endgenerate

  assign req_valid_o = slot_valid_q;
  assign grant_o     = |(slot_valid_q & tbl_req_ready_i);
  assign busy_o      = |slot_valid_q;

endmodule
