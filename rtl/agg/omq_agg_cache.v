// ============================================================================
// omq_agg_cache.v : group cache in front of the update engine
// ============================================================================

module omq_agg_cache (
  clk,
  rst_n,
  cfg_func_i,
  cfg_used_i,
  cache_start_i,
  cache_flush_i,
  hsh_key_valid_i,
  cache_key_ready_o,
  cache_busy_o,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_agg_i,
  hsh_key_agg_null_i,
  hsh_key_last_i,
  agg_ev_valid_o,
  agg_ev_ready_i,
  agg_ev_group_o,
  agg_ev_key_o,
  agg_ev_null_o,
  agg_ev_home_o,
  agg_ev_fp_o,
  agg_ev_value_o,
  agg_ev_seen_o,
  agg_ev_last_o
);

  `include "omq_cfg.vh"

  // Widths
  localparam integer ENTRIES = OMQ_AGG_CACHE;
  localparam integer INDEX_W = $clog2(OMQ_AGG_CACHE);
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer HOME_W = OMQ_GRP_SLOT_W;
  localparam integer FP_W = OMQ_FP_W;
  localparam integer ROW_AGG_W = OMQ_MAX_AGGS * OMQ_AGG_W;
  localparam integer LIMBS = 3;
  localparam integer PART_W = OMQ_AGG_ACC_W + LIMBS - 1;

  // Home slot: the hash bits of the bank and row, without the bank bit that
  // picks the second entry of a slot
  localparam integer HOME_LOW_W = OMQ_TBL_BANK_W - 1;
  localparam integer HOME_HIGH_W = OMQ_GRP_SLOT_W - HOME_LOW_W;
  localparam integer HOME_LOW_LO = OMQ_HASH_HOME_LO;
  localparam integer HOME_HIGH_LO = OMQ_HASH_HOME_LO + OMQ_TBL_BANK_W;

  // Phase states
  localparam integer ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_RUN = 3'd1;
  localparam [ST_W-1:0] ST_TAIL = 3'd2;
  localparam [ST_W-1:0] ST_DRAIN = 3'd3;
  localparam [ST_W-1:0] ST_END = 3'd4;

  localparam [INDEX_W-1:0] INDEX_ONE = 1;
  localparam [LANES-1:0] LANE0 = 1;
  localparam [LANES-1:0] LANES_BOTH = {LANES{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire cache_start_i;
  input wire cache_flush_i;
  input wire hsh_key_valid_i;
  output wire cache_key_ready_o;
  output wire cache_busy_o;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*OMQ_HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*ROW_AGG_W-1:0] hsh_key_agg_i;
  input wire [LANES*AGGS-1:0] hsh_key_agg_null_i;
  input wire hsh_key_last_i;
  output wire agg_ev_valid_o;
  input wire agg_ev_ready_i;
  output wire agg_ev_group_o;
  output wire [KEY_W-1:0] agg_ev_key_o;
  output wire [NULL_W-1:0] agg_ev_null_o;
  output wire [HOME_W-1:0] agg_ev_home_o;
  output wire [FP_W-1:0] agg_ev_fp_o;
  output wire [AGGS*OMQ_AGG_ACC_W-1:0] agg_ev_value_o;
  output wire [AGGS-1:0] agg_ev_seen_o;
  output wire agg_ev_last_o;

  // Phase
  reg  [           ST_W-1:0] cache_state_q;
  wire                       cache_room;
  wire                       cache_accept;
  wire                       cache_drain_go;
  wire                       cache_drain_end;
  wire                       cache_end_go;

  // Input transfer, issued one row a cycle
  reg                        cache_buf_valid_q;
  reg  [          LANES-1:0] cache_buf_left_q;
  reg  [    LANES*KEY_W-1:0] cache_buf_key_q;
  reg  [   LANES*NULL_W-1:0] cache_buf_null_q;
  reg  [   LANES*HOME_W-1:0] cache_buf_home_q;
  reg  [     LANES*FP_W-1:0] cache_buf_fp_q;
  reg  [LANES*ROW_AGG_W-1:0] cache_buf_agg_q;
  reg  [     LANES*AGGS-1:0] cache_buf_agg_null_q;
  wire [   LANES*HOME_W-1:0] cache_in_home;
  wire [     LANES*FP_W-1:0] cache_in_fp;
  wire                       cache_buf_lane;
  wire                       cache_buf_pair;
  wire                       cache_row_go;
  wire                       cache_buf_done;

  // Row under compare
  wire [          KEY_W-1:0] cache_row_key_s1;
  wire [         NULL_W-1:0] cache_row_null_s1;
  wire [         HOME_W-1:0] cache_row_home_s1;
  wire [           FP_W-1:0] cache_row_fp_s1;
  wire [      ROW_AGG_W-1:0] cache_row_agg_s1;
  wire [           AGGS-1:0] cache_row_agg_null_s1;

  // Entry tags and allocation
  reg  [          KEY_W-1:0] cache_key_q           [0:ENTRIES-1];
  reg  [         NULL_W-1:0] cache_null_q          [0:ENTRIES-1];
  reg  [         HOME_W-1:0] cache_home_q          [0:ENTRIES-1];
  reg  [           FP_W-1:0] cache_fp_q            [0:ENTRIES-1];
  reg  [        ENTRIES-1:0] cache_valid_q;
  reg  [        INDEX_W-1:0] cache_alloc_q;
  wire [        ENTRIES-1:0] cache_hit_s1;
  reg  [        INDEX_W-1:0] cache_hit_index_s1;
  wire                       cache_miss_s1;
  wire                       cache_evict_s1;
  wire [        ENTRIES-1:0] cache_alloc_bit;

  // Update stage
  reg                        cache_row_s2;
  reg                        cache_push_s2;
  reg                        cache_group_s2;
  reg                        cache_last_s2;
  reg  [        INDEX_W-1:0] cache_index_s2;
  reg                        cache_new_s2;
  reg  [      ROW_AGG_W-1:0] cache_agg_s2;
  reg  [           AGGS-1:0] cache_agg_null_s2;
  reg  [          KEY_W-1:0] cache_ev_key_s2;
  reg  [         NULL_W-1:0] cache_ev_null_s2;
  reg  [         HOME_W-1:0] cache_ev_home_s2;
  reg  [           FP_W-1:0] cache_ev_fp_s2;
  wire [    AGGS*PART_W-1:0] cache_ev_part_s2;
  wire [           AGGS-1:0] cache_ev_seen_s2;

  genvar lane;
  genvar ent;
  integer idx;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  // The phase ends with one transfer that has agg_ev_last set and
  // agg_ev_group clear, after the eviction of every entry.
  assign cache_drain_go  = (cache_state_q == ST_DRAIN) && cache_room && (cache_valid_q != {ENTRIES{1'b0}});
  assign cache_drain_end = (cache_state_q == ST_DRAIN) &&
                           ((cache_valid_q & ~cache_alloc_bit) == {ENTRIES{1'b0}}) &&
                           (cache_room || (cache_valid_q == {ENTRIES{1'b0}}));
  assign cache_end_go = (cache_state_q == ST_END) && cache_room;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_state_q <= ST_IDLE;
    end else if (cache_flush_i) begin
      cache_state_q <= ST_IDLE;
    end else begin
      case (cache_state_q)
        ST_IDLE: begin
          if (cache_start_i) begin
            cache_state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (cache_accept && hsh_key_last_i) begin
            cache_state_q <= ST_TAIL;
          end
        end
        ST_TAIL: begin
          if (cache_buf_done) begin
            cache_state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (cache_drain_end) begin
            cache_state_q <= ST_END;
          end
        end
        ST_END: begin
          if (cache_end_go) begin
            cache_state_q <= ST_IDLE;
          end
        end
        default: cache_state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Input transfer
  // ==========================================================================

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // The partition bits and the pair bit of the hash have no use here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [OMQ_HASH_W-1:0] hash;
      /* verilator lint_on UNUSEDSIGNAL */

      assign hash = hsh_key_hash_i[lane*OMQ_HASH_W+:OMQ_HASH_W];
      assign cache_in_home[lane*HOME_W+:HOME_W] = {
        hash[HOME_HIGH_LO+:HOME_HIGH_W], hash[HOME_LOW_LO+:HOME_LOW_W]
      };
      assign cache_in_fp[lane*FP_W+:FP_W] = hash[OMQ_HASH_FP_LO+:FP_W];
    end
  endgenerate

  // Lane 0 goes first, and a pair holds the transfer for a second cycle
  assign cache_buf_lane = !cache_buf_left_q[0];
  assign cache_buf_pair = (cache_buf_left_q == LANES_BOTH);
  assign cache_row_go = cache_buf_valid_q && (cache_buf_left_q != {LANES{1'b0}}) && cache_room;
  assign cache_buf_done    = cache_buf_valid_q &&
                             ((cache_buf_left_q == {LANES{1'b0}}) || (cache_row_go && !cache_buf_pair));

  assign cache_key_ready_o = (cache_state_q == ST_RUN) && (!cache_buf_valid_q || cache_buf_done);
  assign cache_accept = hsh_key_valid_i && cache_key_ready_o;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_buf_valid_q <= 1'b0;
      cache_buf_left_q  <= {LANES{1'b0}};
    end else if (cache_flush_i) begin
      cache_buf_valid_q <= 1'b0;
      cache_buf_left_q  <= {LANES{1'b0}};
    end else if (cache_accept) begin
      cache_buf_valid_q <= 1'b1;
      cache_buf_left_q  <= hsh_key_lanes_i;
    end else if (cache_buf_done) begin
      cache_buf_valid_q <= 1'b0;
      cache_buf_left_q  <= {LANES{1'b0}};
    end else if (cache_row_go) begin
      cache_buf_left_q <= cache_buf_left_q & ~LANE0;
    end
  end

  always @(posedge clk) begin
    if (cache_accept) begin
      cache_buf_key_q      <= hsh_key_data_i;
      cache_buf_null_q     <= hsh_key_null_i;
      cache_buf_home_q     <= cache_in_home;
      cache_buf_fp_q       <= cache_in_fp;
      cache_buf_agg_q      <= hsh_key_agg_i;
      cache_buf_agg_null_q <= hsh_key_agg_null_i;
    end
  end

  assign cache_row_key_s1      = cache_buf_key_q[cache_buf_lane*KEY_W+:KEY_W];
  assign cache_row_null_s1     = cache_buf_null_q[cache_buf_lane*NULL_W+:NULL_W];
  assign cache_row_home_s1     = cache_buf_home_q[cache_buf_lane*HOME_W+:HOME_W];
  assign cache_row_fp_s1       = cache_buf_fp_q[cache_buf_lane*FP_W+:FP_W];
  assign cache_row_agg_s1      = cache_buf_agg_q[cache_buf_lane*ROW_AGG_W+:ROW_AGG_W];
  assign cache_row_agg_null_s1 = cache_buf_agg_null_q[cache_buf_lane*AGGS+:AGGS];

  // ==========================================================================
  // Compare and allocate
  // ==========================================================================

  generate
    for (ent = 0; ent < ENTRIES; ent = ent + 1) begin : g_cmp
      assign cache_hit_s1[ent] = cache_valid_q[ent] && (cache_key_q[ent] == cache_row_key_s1) &&
                                 (cache_null_q[ent] == cache_row_null_s1);
      assign cache_alloc_bit[ent] = (cache_alloc_q == ent);
    end
  endgenerate

  // At most one entry holds a key, so the index is an OR of the hits
  always @(*) begin
    cache_hit_index_s1 = {INDEX_W{1'b0}};
    for (idx = 0; idx < ENTRIES; idx = idx + 1) begin
      if (cache_hit_s1[idx]) begin
        cache_hit_index_s1 = cache_hit_index_s1 | idx[INDEX_W-1:0];
      end
    end
  end

  assign cache_miss_s1  = cache_row_go && (cache_hit_s1 == {ENTRIES{1'b0}});
  assign cache_evict_s1 = (cache_miss_s1 || cache_drain_go) && cache_valid_q[cache_alloc_q];

  // Entries are replaced in the order they were filled, so the allocation
  // pointer always names the oldest group. The drain walks the same pointer
  // from entry 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_valid_q <= {ENTRIES{1'b0}};
      cache_alloc_q <= {INDEX_W{1'b0}};
    end else if (cache_flush_i) begin
      cache_valid_q <= {ENTRIES{1'b0}};
      cache_alloc_q <= {INDEX_W{1'b0}};
    end else begin
      if (cache_miss_s1) begin
        cache_valid_q <= cache_valid_q | cache_alloc_bit;
      end else if (cache_drain_go) begin
        cache_valid_q <= cache_valid_q & ~cache_alloc_bit;
      end

      // The last row may allocate in the cycle the drain is entered
      if ((cache_state_q == ST_IDLE) || ((cache_state_q == ST_TAIL) && cache_buf_done)) begin
        cache_alloc_q <= {INDEX_W{1'b0}};
      end else if (cache_miss_s1 || cache_drain_go) begin
        cache_alloc_q <= cache_alloc_q + INDEX_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (cache_miss_s1) begin
      cache_key_q[cache_alloc_q]  <= cache_row_key_s1;
      cache_null_q[cache_alloc_q] <= cache_row_null_s1;
      cache_home_q[cache_alloc_q] <= cache_row_home_s1;
      cache_fp_q[cache_alloc_q]   <= cache_row_fp_s1;
    end
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  // A miss carries the tag of the group it displaces. The partials of that
  // group are read one cycle later, in the same cycle as the new group is
  // written, so the eviction holds every row applied before it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cache_row_s2  <= 1'b0;
      cache_push_s2 <= 1'b0;
    end else if (cache_flush_i) begin
      cache_row_s2  <= 1'b0;
      cache_push_s2 <= 1'b0;
    end else begin
      cache_row_s2  <= cache_row_go;
      cache_push_s2 <= cache_evict_s1 || cache_end_go;
    end
  end

  always @(posedge clk) begin
    if (cache_row_go || cache_drain_go || cache_end_go) begin
      cache_group_s2    <= cache_evict_s1;
      cache_last_s2     <= cache_end_go;
      cache_index_s2    <= (cache_miss_s1 || cache_drain_go) ? cache_alloc_q : cache_hit_index_s1;
      cache_new_s2      <= cache_miss_s1;
      cache_agg_s2      <= cache_row_agg_s1;
      cache_agg_null_s2 <= cache_row_agg_null_s1;
      cache_ev_key_s2   <= cache_key_q[cache_alloc_q];
      cache_ev_null_s2  <= cache_null_q[cache_alloc_q];
      cache_ev_home_s2  <= cache_home_q[cache_alloc_q];
      cache_ev_fp_s2    <= cache_fp_q[cache_alloc_q];
    end
  end

  omq_agg_cache_ent u_ent (
    .clk        (clk),
    .cfg_func_i (cfg_func_i),
    .cfg_used_i (cfg_used_i),
    .upd_valid_i(cache_row_s2),
    .upd_index_i(cache_index_s2),
    .upd_new_i  (cache_new_s2),
    .upd_value_i(cache_agg_s2),
    .upd_null_i (cache_agg_null_s2),
    .ent_part_o (cache_ev_part_s2),
    .ent_seen_o (cache_ev_seen_s2)
  );

  // ==========================================================================
  // Resolve and eviction stream
  // ==========================================================================

  omq_agg_cache_res u_res (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear_i       (cache_flush_i),
    .pend_i        (cache_push_s2),
    .room_o        (cache_room),
    .in_valid_i    (cache_push_s2),
    .in_group_i    (cache_group_s2),
    .in_last_i     (cache_last_s2),
    .in_key_i      (cache_ev_key_s2),
    .in_null_i     (cache_ev_null_s2),
    .in_home_i     (cache_ev_home_s2),
    .in_fp_i       (cache_ev_fp_s2),
    .in_part_i     (cache_ev_part_s2),
    .in_seen_i     (cache_ev_seen_s2),
    .agg_ev_valid_o(agg_ev_valid_o),
    .agg_ev_ready_i(agg_ev_ready_i),
    .agg_ev_group_o(agg_ev_group_o),
    .agg_ev_key_o  (agg_ev_key_o),
    .agg_ev_null_o (agg_ev_null_o),
    .agg_ev_home_o (agg_ev_home_o),
    .agg_ev_fp_o   (agg_ev_fp_o),
    .agg_ev_value_o(agg_ev_value_o),
    .agg_ev_seen_o (agg_ev_seen_o),
    .agg_ev_last_o (agg_ev_last_o)
  );

  assign cache_busy_o = (cache_state_q != ST_IDLE) || (cache_valid_q != {ENTRIES{1'b0}}) ||
                        cache_buf_valid_q;

endmodule
