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
  localparam integer PLANS = 1 << PORTS;
  localparam integer PICKS = PORTS + 1;
  localparam integer PICK_W = $clog2(PICKS);

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire [LANES-1:0] home_push_i;
  input wire [LANES*CTX_W-1:0] home_ctx_i;
  input wire [LANES*IDX_W-1:0] home_entry_i;
  input wire [LANES-1:0] fu_valid_i;
  input wire [LANES*CTX_W-1:0] fu_ctx_i;
  input wire [LANES*IDX_W-1:0] fu_entry_i;
  input wire [PORTS-1:0] tbl_req_ready_i;
  output wire [PORTS-1:0] req_valid_o;
  output wire [PORTS*IDX_W-1:0] req_entry_o;
  output wire [PORTS*TAG_W-1:0] req_tag_o;
  output wire grant_o;
  output wire busy_o;

  // --------------------------------------------------------------------------
  // Home queue
  // --------------------------------------------------------------------------

  reg  [ITEM_W-1:0] home_mem_q    [0:DEPTH-1];
  reg  [ CTX_W-1:0] home_wr_ptr_q;
  reg  [ CTX_W-1:0] home_rd_ptr_q;
  reg  [ CNT_W-1:0] home_count_q;
  wire [ CNT_W-1:0] home_pushes;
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

  // --------------------------------------------------------------------------
  // Slot filling
  // --------------------------------------------------------------------------

  // Follow-up reads go to ports 0 and 1, which win every bank conflict, so
  // open contexts drain first. Home reads fill ports 2 and 3, then any of
  // ports 0 and 1 left over, so a home read that loses its bank never holds
  // up the other.
  //
  // tbl_req_ready arrives late in the cycle, so the fill is planned for each
  // of the 16 patterns of port readiness from the other inputs, and the ready
  // only selects the planned next state of the slots and the queue pointers.
  reg     [       PORTS-1:0] slot_valid_q;
  reg     [       IDX_W-1:0] slot_entry_q   [0:PORTS-1];
  reg     [       CTX_W-1:0] slot_ctx_q     [0:PORTS-1];
  wire    [PORTS*ITEM_W-1:0] slot_held;
  wire    [       PORTS-1:0] slot_load;
  wire    [PORTS*ITEM_W-1:0] slot_next;
  wire    [       PORTS-1:0] home_avail;
  wire    [       CNT_W-1:0] home_base;
  wire    [       CNT_W-1:0] home_count_less[0:PICKS-1];
  wire    [       CTX_W-1:0] home_rd_more   [0:PICKS-1];
  wire    [       PORTS-1:0] plan_load      [0:PLANS-1];
  wire    [PORTS*ITEM_W-1:0] plan_slot      [0:PLANS-1];
  wire    [       CNT_W-1:0] plan_count     [0:PLANS-1];
  wire    [       CTX_W-1:0] plan_rd_ptr    [0:PLANS-1];
  integer                    slot;

  genvar j;
  generate
    for (j = 0; j < PORTS; j = j + 1) begin : g_held
      assign slot_held[j*ITEM_W+:ITEM_W] = {slot_ctx_q[j], slot_entry_q[j]};
    end
  endgenerate

  // Queue count and read pointer for each number of home reads placed
  assign home_base = home_count_q + home_pushes;

  generate
    for (j = 0; j < PORTS; j = j + 1) begin : g_avail
      assign home_avail[j] = home_count_q > j[CNT_W-1:0];
    end

    for (j = 0; j < PICKS; j = j + 1) begin : g_pops
      assign home_count_less[j] = home_base - j[CNT_W-1:0];
      assign home_rd_more[j]    = home_rd_ptr_q + j[CTX_W-1:0];
    end
  endgenerate

  genvar k;
  generate
    for (k = 0; k < PLANS; k = k + 1) begin : g_plan
      localparam [PORTS-1:0] READY = k;

      wire    [       PORTS-1:0] free;
      reg     [       PORTS-1:0] fu;
      reg     [       PORTS-1:0] load;
      reg     [PORTS*ITEM_W-1:0] item;
      reg     [             1:0] used;
      reg     [      PICK_W-1:0] rank;
      integer                    p;
      integer                    order;

      assign free = ~slot_valid_q | READY;

      always @(*) begin
        fu   = {PORTS{1'b0}};
        load = {PORTS{1'b0}};
        item = slot_held;
        used = 2'd0;
        rank = {PICK_W{1'b0}};

        // Follow-ups on ports 0 and 1
        for (p = 0; p < LANES; p = p + 1) begin
          if (free[p] && fu_valid_i[used[0]] && (used < 2'd2)) begin
            fu[p] = 1'b1;
            load[p] = 1'b1;
            item[p*ITEM_W+:ITEM_W] = {
              fu_ctx_i[used[0]*CTX_W+:CTX_W], fu_entry_i[used[0]*IDX_W+:IDX_W]
            };
            used = used + 2'd1;
          end
        end

        // Home reads in port order 2, 3, 0, 1
        for (order = 0; order < PORTS; order = order + 1) begin
          p = (order + LANES) % PORTS;
          if (free[p] && !fu[p] && home_avail[rank[1:0]]) begin
            load[p]                = 1'b1;
            item[p*ITEM_W+:ITEM_W] = home_head[rank[1:0]];
            rank                   = rank + 1'b1;
          end
        end

        if (clear_i) begin
          item = slot_held;
        end
      end

      assign plan_load[k]   = load;
      assign plan_slot[k]   = item;
      assign plan_count[k]  = clear_i ? {CNT_W{1'b0}} : home_count_less[rank];
      assign plan_rd_ptr[k] = clear_i ? {CTX_W{1'b0}} : home_rd_more[rank];
    end
  endgenerate

  // Late ready
  assign slot_load = plan_load[tbl_req_ready_i];
  assign slot_next = plan_slot[tbl_req_ready_i];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_wr_ptr_q <= {CTX_W{1'b0}};
      home_rd_ptr_q <= {CTX_W{1'b0}};
      home_count_q  <= {CNT_W{1'b0}};
    end else begin
      home_wr_ptr_q <= clear_i ? {CTX_W{1'b0}} : home_wr_ptr_q + home_pushes[CTX_W-1:0];
      home_rd_ptr_q <= plan_rd_ptr[tbl_req_ready_i];
      home_count_q  <= plan_count[tbl_req_ready_i];
    end
  end

  // A flush keeps every request until its grant, because the table holds it
  // in arbitration and does not see the flush.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {PORTS{1'b0}};
    end else if (clear_i) begin
      slot_valid_q <= slot_valid_q & ~tbl_req_ready_i;
    end else begin
      slot_valid_q <= slot_load | (slot_valid_q & ~tbl_req_ready_i);
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < PORTS; slot = slot + 1) begin
      slot_ctx_q[slot]   <= slot_next[slot*ITEM_W+IDX_W+:CTX_W];
      slot_entry_q[slot] <= slot_next[slot*ITEM_W+:IDX_W];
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
