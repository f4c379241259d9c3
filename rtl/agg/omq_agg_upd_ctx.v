// ============================================================================
// omq_agg_upd_ctx.v : one group update in flight
// ============================================================================

module omq_agg_upd_ctx (
  clk,
  rst_n,
  stop_i,
  assign_i,
  ev_key_i,
  ev_null_i,
  ev_home_i,
  ev_fp_i,
  idle_o,
  key_o,
  null_o,
  fp_o,
  target_o,
  held_o,
  new_o,
  slot_o,
  lock_req_o,
  lock_held_o,
  new_held_o,
  lock_load_i,
  lock_grant_i,
  raw_valid_i,
  raw_data_i,
  look_valid_i,
  look_rec_i,
  look_eq_i,
  mrg_valid_i,
  mrg_rec_i,
  mrg_value_i,
  mrg_seen_i,
  create_home_o,
  rel_req_o,
  rel_load_i,
  alloc_req_o,
  alloc_next_o,
  alloc_grant_i,
  alloc_slot_i,
  wr_req_o,
  wr_create_o,
  wr_keep_o,
  wr_load_i,
  wr_grant_i,
  home_req_o,
  home_load_i
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer GRD_W = OMQ_AGG_GUARD_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer FP_W = OMQ_FP_W;
  localparam integer SLOT_W = OMQ_GRP_SLOT_W;
  localparam integer PAIR_W = OMQ_TBL_PAIR_W;

  // States
  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_IDLE = 4'd0;
  localparam [ST_W-1:0] ST_LK_SET = 4'd1;
  localparam [ST_W-1:0] ST_LK_REQ = 4'd2;
  localparam [ST_W-1:0] ST_LK_PORT = 4'd3;
  localparam [ST_W-1:0] ST_LK_RSP = 4'd4;
  localparam [ST_W-1:0] ST_MERGE = 4'd5;
  localparam [ST_W-1:0] ST_WR_REQ = 4'd6;
  localparam [ST_W-1:0] ST_RELEASE = 4'd7;
  localparam [ST_W-1:0] ST_ALLOC = 4'd8;
  localparam [ST_W-1:0] ST_NEW_REQ = 4'd9;
  localparam [ST_W-1:0] ST_NEW_PORT = 4'd10;
  localparam [ST_W-1:0] ST_HM_REQ = 4'd11;

  // Kinds of read
  localparam [1:0] READ_HOME = 2'd0;
  localparam [1:0] READ_WALK = 2'd1;
  localparam [1:0] READ_INSERT = 2'd2;

  // Walk steps
  localparam [1:0] STEP_DIR0 = 2'd0;
  localparam [1:0] STEP_DIR1 = 2'd1;
  localparam [1:0] STEP_CHAIN = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire stop_i;
  input wire assign_i;
  input wire [KEY_W-1:0] ev_key_i;
  input wire [NULL_W-1:0] ev_null_i;
  input wire [SLOT_W-1:0] ev_home_i;
  input wire [FP_W-1:0] ev_fp_i;
  output wire idle_o;
  output wire [KEY_W-1:0] key_o;
  output wire [NULL_W-1:0] null_o;
  output wire [FP_W-1:0] fp_o;
  output wire [SLOT_W-1:0] target_o;
  output wire [SLOT_W-1:0] held_o;
  output wire [SLOT_W-1:0] new_o;
  output wire [PAIR_W-1:0] slot_o;
  output wire lock_req_o;
  output wire lock_held_o;
  output wire new_held_o;
  input wire lock_load_i;
  input wire lock_grant_i;
  input wire raw_valid_i;
  input wire [PAIR_W-1:0] raw_data_i;
  input wire look_valid_i;
  input wire look_rec_i;
  input wire look_eq_i;
  input wire mrg_valid_i;
  input wire mrg_rec_i;
  input wire [AGGS*ACC_W-1:0] mrg_value_i;
  input wire [AGGS-1:0] mrg_seen_i;
  output wire create_home_o;
  output wire rel_req_o;
  input wire rel_load_i;
  output wire alloc_req_o;
  output wire alloc_next_o;
  input wire alloc_grant_i;
  input wire [SLOT_W-1:0] alloc_slot_i;
  output wire wr_req_o;
  output wire wr_create_o;
  output wire wr_keep_o;
  input wire wr_load_i;
  input wire wr_grant_i;
  output wire home_req_o;
  input wire home_load_i;

  reg  [  ST_W-1:0] ctx_state_q;
  reg  [       1:0] ctx_read_q;
  reg  [       1:0] ctx_step_q;
  reg               ctx_dir1_go_q;
  reg               ctx_keep_q;
  reg  [ KEY_W-1:0] ctx_key_q;
  reg  [NULL_W-1:0] ctx_null_q;
  reg  [  FP_W-1:0] ctx_fp_q;
  reg  [SLOT_W-1:0] ctx_home_q;
  reg  [SLOT_W-1:0] ctx_target_q;
  reg  [SLOT_W-1:0] ctx_held_q;
  reg  [SLOT_W-1:0] ctx_dir1_q;
  reg  [SLOT_W-1:0] ctx_new_q;
  reg  [PAIR_W-1:0] ctx_slot_q;

  // Slot as read
  wire              dir0_hit;
  wire              dir1_go;
  wire [SLOT_W-1:0] dir0_slot;
  wire [SLOT_W-1:0] dir1_slot;
  wire              next_valid;
  wire [SLOT_W-1:0] next_slot;

  // Decision in the look cycle
  wire              look_take;
  wire              look_merge;
  wire              look_walk;
  wire              walk_dir1;
  wire              walk_next;
  wire              mrg_take;

  // ==========================================================================
  // Slot as read
  // ==========================================================================

  // DIR1 is read without a fingerprint match when MORE says its group
  // carries the rest of the chain
  assign dir0_slot = ctx_slot_q[OMQ_GRP_DIR0_LO+:SLOT_W];
  assign dir1_slot = ctx_slot_q[OMQ_GRP_DIR1_LO+:SLOT_W];
  assign dir0_hit   = ctx_slot_q[OMQ_GRP_DIR0_VALID] &&
                      (ctx_slot_q[OMQ_GRP_DIR0_FP_LO+:FP_W] == ctx_fp_q);
  assign dir1_go    = ctx_slot_q[OMQ_GRP_DIR1_VALID] &&
                      ((ctx_slot_q[OMQ_GRP_DIR1_FP_LO+:FP_W] == ctx_fp_q) ||
                       ctx_slot_q[OMQ_GRP_MORE]);
  assign next_valid = ctx_slot_q[OMQ_GRP_NEXT_VALID];
  assign next_slot = ctx_slot_q[OMQ_GRP_NEXT_LO+:SLOT_W];

  // ==========================================================================
  // Look decision
  // ==========================================================================

  // A home read without a group creates it there. A walk read that misses
  // names the next slot, or the home again for the insert.
  assign look_take = (ctx_state_q == ST_LK_RSP) && look_valid_i;
  assign look_merge = (look_rec_i && look_eq_i) || (!look_rec_i && ctx_read_q != READ_WALK);
  assign look_walk = ctx_read_q == READ_HOME && (dir0_hit || dir1_go);
  assign walk_dir1 = ctx_step_q == STEP_DIR0 && ctx_dir1_go_q;
  assign walk_next = ctx_step_q != STEP_DIR0 && next_valid;

  assign mrg_take = (ctx_state_q == ST_MERGE) && mrg_valid_i;
  assign create_home_o = mrg_take && !mrg_rec_i && !stop_i;

  // ==========================================================================
  // Control
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q   <= ST_IDLE;
      ctx_read_q    <= READ_HOME;
      ctx_step_q    <= STEP_DIR0;
      ctx_dir1_go_q <= 1'b0;
    end else if (stop_i) begin
      ctx_state_q <= ST_IDLE;
    end else begin
      case (ctx_state_q)
        ST_IDLE: begin
          if (assign_i) begin
            ctx_state_q   <= ST_LK_SET;
            ctx_read_q    <= READ_HOME;
            ctx_step_q    <= STEP_DIR0;
            ctx_dir1_go_q <= 1'b0;
          end
        end

        ST_LK_SET:  ctx_state_q <= ST_LK_REQ;
        ST_LK_REQ:  if (lock_load_i) ctx_state_q <= ST_LK_PORT;
        ST_LK_PORT: if (lock_grant_i) ctx_state_q <= ST_LK_RSP;

        ST_LK_RSP: begin
          if (look_valid_i) begin
            if (look_merge) begin
              ctx_state_q <= ST_MERGE;
            end else if (look_walk) begin
              ctx_state_q   <= ST_RELEASE;
              ctx_read_q    <= READ_WALK;
              ctx_step_q    <= dir0_hit ? STEP_DIR0 : STEP_DIR1;
              ctx_dir1_go_q <= dir0_hit && dir1_go;
            end else if (ctx_read_q == READ_WALK) begin
              ctx_state_q <= ST_RELEASE;
              if (walk_dir1) begin
                ctx_step_q <= STEP_DIR1;
              end else if (walk_next) begin
                ctx_step_q <= STEP_CHAIN;
              end else begin
                ctx_read_q <= READ_INSERT;
              end
            end else begin
              ctx_state_q <= ST_ALLOC;
            end
          end
        end

        ST_MERGE:   if (mrg_valid_i) ctx_state_q <= ST_WR_REQ;
        ST_WR_REQ:  if (wr_load_i) ctx_state_q <= ST_IDLE;
        ST_RELEASE: if (rel_load_i) ctx_state_q <= ST_LK_REQ;

        ST_ALLOC:    if (alloc_grant_i) ctx_state_q <= ST_NEW_REQ;
        ST_NEW_REQ:  if (wr_load_i) ctx_state_q <= ST_NEW_PORT;
        ST_NEW_PORT: if (wr_grant_i) ctx_state_q <= ST_HM_REQ;
        ST_HM_REQ:   if (home_load_i) ctx_state_q <= ST_IDLE;

        default: ctx_state_q <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Group and slot data
  // ==========================================================================

  always @(posedge clk) begin
    if (ctx_state_q == ST_IDLE && assign_i) begin
      ctx_key_q    <= ev_key_i;
      ctx_null_q   <= ev_null_i;
      ctx_fp_q     <= ev_fp_i;
      ctx_home_q   <= ev_home_i;
      ctx_target_q <= ev_home_i;
    end

    if (ctx_state_q == ST_LK_REQ && lock_load_i) begin
      ctx_held_q <= ctx_target_q;
    end

    // Next target, named while the held slot is released
    if (look_take && !look_merge && look_walk) begin
      ctx_target_q <= dir0_hit ? dir0_slot : dir1_slot;
      ctx_dir1_q   <= dir1_slot;
    end
    if (look_take && !look_merge && ctx_read_q == READ_WALK) begin
      ctx_target_q <= walk_dir1 ? ctx_dir1_q : walk_next ? next_slot : ctx_home_q;
    end

    if (ctx_state_q == ST_ALLOC && alloc_grant_i) begin
      ctx_new_q <= alloc_slot_i;
    end

    // The slot as read, then the merged group over it
    if (ctx_state_q == ST_LK_RSP && raw_valid_i) begin
      ctx_slot_q <= raw_data_i;
    end
    if (mrg_take) begin
      ctx_keep_q                           <= mrg_rec_i;
      ctx_slot_q[OMQ_GRP_REC]              <= 1'b1;
      ctx_slot_q[OMQ_GRP_KEY_LO+:KEY_W]    <= ctx_key_q;
      ctx_slot_q[OMQ_GRP_NULL_LO+:NULL_W]  <= ctx_null_q;
      ctx_slot_q[OMQ_GRP_SEEN_LO+:AGGS]    <= mrg_seen_i;
      ctx_slot_q[OMQ_GRP_AGG0_LO+:VAL_W]   <= mrg_value_i[0*ACC_W+:VAL_W];
      ctx_slot_q[OMQ_GRP_AGG1_LO+:VAL_W]   <= mrg_value_i[1*ACC_W+:VAL_W];
      ctx_slot_q[OMQ_GRP_AGG2_LO+:VAL_W]   <= mrg_value_i[2*ACC_W+:VAL_W];
      ctx_slot_q[OMQ_GRP_GUARD0_LO+:GRD_W] <= mrg_value_i[0*ACC_W+VAL_W+:GRD_W];
      ctx_slot_q[OMQ_GRP_GUARD1_LO+:GRD_W] <= mrg_value_i[1*ACC_W+VAL_W+:GRD_W];
      ctx_slot_q[OMQ_GRP_GUARD2_LO+:GRD_W] <= mrg_value_i[2*ACC_W+VAL_W+:GRD_W];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign idle_o = ctx_state_q == ST_IDLE;
  assign key_o = ctx_key_q;
  assign null_o = ctx_null_q;
  assign fp_o = ctx_fp_q;
  assign target_o = ctx_target_q;
  assign held_o = ctx_held_q;
  assign new_o = ctx_new_q;
  assign slot_o = ctx_slot_q;

  // The held slot counts from the port register on, so that no second
  // context queues a read of it behind this one
  assign lock_req_o = ctx_state_q == ST_LK_REQ;
  assign lock_held_o = !(ctx_state_q == ST_IDLE || ctx_state_q == ST_LK_SET ||
                         ctx_state_q == ST_LK_REQ);
  assign new_held_o = ctx_state_q == ST_NEW_REQ || ctx_state_q == ST_NEW_PORT;

  assign rel_req_o = ctx_state_q == ST_RELEASE;
  assign alloc_req_o = ctx_state_q == ST_ALLOC;

  // ALLOC in the next cycle, by the transitions into and out of it above
  assign alloc_next_o = !stop_i &&
                        ((look_take && !look_merge && !look_walk && ctx_read_q != READ_WALK) ||
                         (ctx_state_q == ST_ALLOC && !alloc_grant_i));

  assign wr_req_o = ctx_state_q == ST_WR_REQ || ctx_state_q == ST_NEW_REQ;
  assign wr_create_o = ctx_state_q == ST_NEW_REQ;

  // Only a group created at home is new to the occupancy bitmap. A new
  // slot was occupied by its take.
  assign wr_keep_o = ctx_keep_q || ctx_state_q == ST_NEW_REQ;
  assign home_req_o = ctx_state_q == ST_HM_REQ;

endmodule
