// ============================================================================
// omq_agg_upd.v : group update engine for AGGREGATE
// ============================================================================

module omq_agg_upd (
  clk,
  rst_n,
  cfg_func_i,
  cfg_used_i,
  upd_start_i,
  upd_stop_i,
  upd_done_o,
  upd_busy_o,
  upd_err_o,
  upd_groups_o,
  agg_ev_valid_i,
  agg_ev_ready_o,
  agg_ev_group_i,
  agg_ev_key_i,
  agg_ev_null_i,
  agg_ev_home_i,
  agg_ev_fp_i,
  agg_ev_value_i,
  agg_ev_seen_i,
  agg_ev_last_i,
  upd_req_valid_o,
  upd_req_write_o,
  upd_req_pair_o,
  upd_req_lock_o,
  upd_req_unlock_o,
  upd_req_entry_o,
  upd_req_wdata_o,
  upd_req_tag_o,
  tbl_req_ready_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  tbl_alloc_valid_i,
  tbl_alloc_entry_i,
  upd_alloc_take_o
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_tbl.vh"

  // Widths
  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer PAIR_W = OMQ_TBL_PAIR_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer FP_W = OMQ_FP_W;
  localparam integer SLOT_W = OMQ_GRP_SLOT_W;
  localparam integer AGGS = OMQ_MAX_AGGS;
  localparam integer FUNC_W = 3;
  localparam integer ACC_W = OMQ_AGG_ACC_W;
  localparam integer VAL_W = OMQ_AGG_W;
  localparam integer GRD_W = OMQ_AGG_GUARD_W;
  localparam integer CTXS = OMQ_AGG_CTX;
  localparam integer CTX_W = $clog2(CTXS);
  localparam integer COUNT_W = $clog2(OMQ_MAX_GROUPS + 1);
  localparam integer POS_W = OMQ_GRP_POS_W;

  // Context copy fields
  localparam integer CP_KEY_LO = 0;
  localparam integer CP_NULL_LO = CP_KEY_LO + KEY_W;
  localparam integer CP_VALUE_LO = CP_NULL_LO + NULL_W;
  localparam integer CP_SEEN_LO = CP_VALUE_LO + AGGS * ACC_W;
  localparam integer COPY_W = CP_SEEN_LO + AGGS;

  // Ports by request kind
  localparam integer P_LOCK = 0;
  localparam integer P_SECOND = 1;
  localparam integer P_GRP = 2;
  localparam integer P_HOME = 3;

  localparam integer CTX_TOP = CTXS - 1;
  localparam [CTX_W-1:0] CTX_LAST = CTX_TOP[CTX_W-1:0];
  localparam [COUNT_W-1:0] COUNT_MAX = OMQ_MAX_GROUPS[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [AGGS*FUNC_W-1:0] cfg_func_i;
  input wire [AGGS-1:0] cfg_used_i;
  input wire upd_start_i;
  input wire upd_stop_i;
  output wire upd_done_o;
  output wire upd_busy_o;
  output wire upd_err_o;
  output wire [COUNT_W-1:0] upd_groups_o;
  input wire agg_ev_valid_i;
  output wire agg_ev_ready_o;
  input wire agg_ev_group_i;
  input wire [KEY_W-1:0] agg_ev_key_i;
  input wire [NULL_W-1:0] agg_ev_null_i;
  input wire [SLOT_W-1:0] agg_ev_home_i;
  input wire [FP_W-1:0] agg_ev_fp_i;
  input wire [AGGS*ACC_W-1:0] agg_ev_value_i;
  input wire [AGGS-1:0] agg_ev_seen_i;
  input wire agg_ev_last_i;
  output wire [PORTS-1:0] upd_req_valid_o;
  output wire [PORTS-1:0] upd_req_write_o;
  output wire [PORTS-1:0] upd_req_pair_o;
  output wire [PORTS-1:0] upd_req_lock_o;
  output wire [PORTS-1:0] upd_req_unlock_o;
  output wire [PORTS*IDX_W-1:0] upd_req_entry_o;
  output wire [PORTS*PAIR_W-1:0] upd_req_wdata_o;
  output wire [PORTS*TAG_W-1:0] upd_req_tag_o;
  input wire [PORTS-1:0] tbl_req_ready_i;
  input wire [PORTS-1:0] tbl_rsp_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Responses come on ports 0 and 1 only, tagged with a context
  input wire [PORTS*TAG_W-1:0] tbl_rsp_tag_i;
  input wire [PORTS*PAIR_W-1:0] tbl_rsp_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Only lane 0 of the allocator is taken, and it offers first entries
  input wire [LANES-1:0] tbl_alloc_valid_i;
  input wire [LANES*IDX_W-1:0] tbl_alloc_entry_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [LANES-1:0] upd_alloc_take_o;

  // Phase
  reg                        upd_run_q;
  reg                        upd_last_q;
  reg                        upd_err_q;
  reg                        upd_done_q;
  reg                        upd_err_pulse_q;
  reg     [     COUNT_W-1:0] upd_count_q;
  reg                        upd_alloc_open_q;
  reg                        upd_alloc_shut_q;
  reg                        upd_run_d;
  reg                        upd_err_d;
  reg     [     COUNT_W-1:0] upd_count_d;
  wire                       upd_alloc_open_d;
  wire                       upd_finish;
  wire                       upd_stop;
  wire                       upd_go;
  wire                       upd_busy;
  wire                       upd_ev_take;
  wire                       upd_assign;
  wire                       upd_key_busy;
  wire                       upd_room;
  wire                       upd_full;
  wire                       upd_overflow;
  reg     [     COUNT_W-1:0] upd_created;

  // Contexts
  wire    [        CTXS-1:0] ctx_idle;
  wire    [  CTXS*KEY_W-1:0] ctx_key;
  wire    [ CTXS*NULL_W-1:0] ctx_null;
  wire    [   CTXS*FP_W-1:0] ctx_fp;
  wire    [ CTXS*SLOT_W-1:0] ctx_target;
  wire    [ CTXS*SLOT_W-1:0] ctx_held;
  wire    [ CTXS*SLOT_W-1:0] ctx_new;
  wire    [ CTXS*PAIR_W-1:0] ctx_slot;
  wire    [        CTXS-1:0] ctx_lock_req;
  wire    [        CTXS-1:0] ctx_lock_held;
  wire    [        CTXS-1:0] ctx_new_held;
  wire    [        CTXS-1:0] ctx_blocked;
  wire    [        CTXS-1:0] ctx_key_hit;
  wire    [        CTXS-1:0] ctx_create_home;
  wire    [        CTXS-1:0] ctx_rel_req;
  wire    [        CTXS-1:0] ctx_alloc_req;
  wire    [        CTXS-1:0] ctx_alloc_next;
  wire    [        CTXS-1:0] ctx_wr_req;
  wire    [        CTXS-1:0] ctx_wr_create;
  wire    [        CTXS-1:0] ctx_wr_keep;
  wire    [        CTXS-1:0] ctx_home_req;

  // Owner check
  reg     [        CTXS-1:0] own_q;
  reg                        own_take_q;
  reg     [      SLOT_W-1:0] own_take_slot_q;
  wire    [        CTXS-1:0] own_d;

  // Pickers
  wire    [       CTX_W-1:0] idle_pick;
  wire                       idle_any;
  wire    [       CTX_W-1:0] lock_pick;
  wire                       lock_any;
  wire    [        CTXS-1:0] lock_open;
  wire    [        CTXS-1:0] lock_flip;
  wire    [       CTX_W-1:0] lock2_flip;
  wire                       lock2_seen;
  wire    [       CTX_W-1:0] lock2_pick;
  wire                       lock2_any;
  wire    [       CTX_W-1:0] grp_pick;
  wire                       grp_any;
  wire    [       CTX_W-1:0] grp_clear_pick;
  wire                       grp_clear_any;
  wire    [       CTX_W-1:0] grp_any_pick;
  wire    [        CTXS-1:0] grp_clear;
  wire    [             1:0] read0_pair;
  wire    [             1:0] read1_pair;
  wire    [        CTXS-1:0] home_cand;
  wire    [       CTX_W-1:0] home_pick;
  wire                       home_any;
  wire    [        CTXS-1:0] home_grant;
  wire                       home_advance;
  wire    [        CTXS-1:0] spare_cand;
  wire    [        CTXS-1:0] spare_clear;
  wire    [        CTXS-1:0] spare_flip;
  wire    [        CTXS-1:0] clear_flip;
  wire    [       CTX_W-1:0] spare_clear_flip;
  wire                       spare_clear_any;
  wire    [       CTX_W-1:0] spare_any_flip;
  wire                       spare_seen;
  wire                       spare_any;
  wire    [       CTX_W-1:0] spare_pick;
  wire    [       CTX_W-1:0] port3_pick;
  wire                       spare_load;
  wire    [        CTXS-1:0] ctx_wr_pair_clear;
  wire    [       CTX_W-1:0] alloc_pick;
  wire                       alloc_any;
  wire                       alloc_take;
  wire    [      SLOT_W-1:0] alloc_slot;

  // Request registers, one per port. Nothing waits for the grant of port 3,
  // so it keeps no context.
  reg     [       PORTS-1:0] rq_valid_q;
  reg     [       PORTS-1:0] rq_write_q;
  reg     [ PORTS*IDX_W-1:0] rq_entry_q;
  reg     [P_HOME*CTX_W-1:0] rq_ctx_q;
  reg     [      PAIR_W-1:0] rq_grp_data_q;
  reg     [      PAIR_W-1:0] rq_home_data_q;
  reg                        rq_grp_new_q;
  reg                        rq_grp_keep_q;
  reg                        rq_home_keep_q;
  wire    [       PORTS-1:0] rq_grant;
  wire    [       PORTS-1:0] rq_free;
  wire    [       PORTS-1:0] rq_load;
  wire    [      PAIR_W-1:0] grp_data_d;
  wire    [      PAIR_W-1:0] home_data_d;
  wire    [       IDX_W-1:0] grp_entry_d;

  // Context copies
  wire    [      COPY_W-1:0] copy_data;
  wire    [      COPY_W-1:0] create_copy_data;
  wire    [  AGGS*ACC_W-1:0] new_value;
  wire    [        AGGS-1:0] new_seen;
  wire                       create_rd;
  wire    [       CTX_W-1:0] create_ctx;
  wire    [      COPY_W-1:0] create_copy;
  reg     [      PAIR_W-1:0] grp_wdata;

  // Picked context fields for the writes
  wire    [      PAIR_W-1:0] grp_slot;
  wire                       grp_create;
  wire    [      PAIR_W-1:0] home_slot;
  wire    [      SLOT_W-1:0] home_new;
  wire    [        FP_W-1:0] home_fp;
  wire                       home_release;

  // Read responses
  wire    [             1:0] rsp_raw_valid;
  wire    [     2*CTX_W-1:0] rsp_raw_ctx;
  wire    [             1:0] rsp_look_valid;
  wire    [     2*CTX_W-1:0] rsp_look_ctx;
  wire    [             1:0] rsp_look_rec;
  wire    [             1:0] rsp_look_eq;
  wire    [             1:0] rsp_mrg_valid;
  wire    [     2*CTX_W-1:0] rsp_mrg_ctx;
  wire    [             1:0] rsp_mrg_rec;
  /* verilator lint_off UNUSEDSIGNAL */
  // The key comparison is taken from the look stage
  wire    [             1:0] rsp_mrg_eq;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [2*AGGS*ACC_W-1:0] rsp_mrg_value;
  wire    [      2*AGGS-1:0] rsp_mrg_seen;

  integer                    ctx_idx;
  integer                    agg_idx;

  // ==========================================================================
  // Slot and entry numbers
  // ==========================================================================

  // Slot s is entries {s[12:2], 0, s[1:0]} and that entry + 4
  function automatic [IDX_W-1:0] slot_entry;
    input [SLOT_W-1:0] slot;
    begin
      slot_entry = {slot[SLOT_W-1:2], 1'b0, slot[1:0]};
    end
  endfunction

  // ==========================================================================
  // Phase control
  // ==========================================================================

  // The allocator take leaves the unit early, so the stop reaches its gate
  // straight from the port, and every other load takes a kept buffer.
  // Synthesis would otherwise put the take at the end of the stop's buffer
  // tree.
  omq_buf u_stop_keep (
    .data_i(upd_stop_i),
    .data_o(upd_stop)
  );

  assign upd_go   = upd_run_q && !upd_err_q && !upd_stop;
  assign upd_busy = !(&ctx_idle) || (|rq_valid_q);

  assign upd_room = upd_count_q < COUNT_MAX;
  assign upd_full = !upd_room;

  // Both read ports can find an empty home in one cycle
  always @(*) begin
    upd_created = upd_count_q;
    for (ctx_idx = 0; ctx_idx < CTXS; ctx_idx = ctx_idx + 1) begin
      upd_created = upd_created + {{(COUNT_W - 1) {1'b0}}, ctx_create_home[ctx_idx]};
    end
  end
  assign upd_overflow = upd_go && upd_full && alloc_any;
  assign upd_finish   = upd_run_q && !upd_err_q && upd_last_q && !upd_busy;

  always @(*) begin
    upd_run_d   = upd_run_q;
    upd_err_d   = upd_err_q;
    upd_count_d = upd_created + {{(COUNT_W - 1) {1'b0}}, alloc_take};

    // The job ends on the error, so the phase never reports done
    if (upd_overflow) begin
      upd_err_d = 1'b1;
    end
    if (upd_finish) begin
      upd_run_d = 1'b0;
    end

    if (upd_start_i) begin
      upd_run_d   = 1'b1;
      upd_err_d   = 1'b0;
      upd_count_d = {COUNT_W{1'b0}};
    end
    if (upd_stop) begin
      upd_run_d   = 1'b0;
      upd_err_d   = 1'b0;
      upd_count_d = {COUNT_W{1'b0}};
    end
  end

  // The take returns to omq_tbl within the offer cycle, so whether a
  // context can take a slot is registered from the next state, and only
  // the stop and the offer are left in front of the take.
  assign upd_alloc_open_d = upd_run_d && !upd_err_d && upd_count_d < COUNT_MAX && (|ctx_alloc_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_run_q        <= 1'b0;
      upd_last_q       <= 1'b0;
      upd_err_q        <= 1'b0;
      upd_done_q       <= 1'b0;
      upd_err_pulse_q  <= 1'b0;
      upd_count_q      <= {COUNT_W{1'b0}};
      upd_alloc_open_q <= 1'b0;
      upd_alloc_shut_q <= 1'b1;
    end else begin
      upd_run_q        <= upd_run_d;
      upd_err_q        <= upd_err_d;
      upd_count_q      <= upd_count_d;
      upd_alloc_open_q <= upd_alloc_open_d;
      upd_alloc_shut_q <= !upd_alloc_open_d;
      upd_done_q       <= upd_finish;
      upd_err_pulse_q  <= upd_overflow;

      if (upd_ev_take && agg_ev_last_i) begin
        upd_last_q <= 1'b1;
      end
      if (upd_start_i) begin
        upd_last_q <= 1'b0;
      end

      if (upd_stop) begin
        upd_last_q      <= 1'b0;
        upd_done_q      <= 1'b0;
        upd_err_pulse_q <= 1'b0;
      end
    end
  end

  assign upd_done_o   = upd_done_q;
  assign upd_err_o    = upd_err_pulse_q;
  assign upd_groups_o = upd_count_q;

  // ==========================================================================
  // Eviction intake
  // ==========================================================================

  // An eviction waits while another context holds its group, so one group
  // has at most one update in flight
  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_hit
      assign ctx_key_hit[ctx] = !ctx_idle[ctx] &&
                                ctx_key[ctx*KEY_W+:KEY_W] == agg_ev_key_i &&
                                ctx_null[ctx*NULL_W+:NULL_W] == agg_ev_null_i;
    end
  endgenerate

  assign upd_key_busy = |ctx_key_hit;
  assign agg_ev_ready_o = upd_go && !upd_last_q && (!agg_ev_group_i || (idle_any && !upd_key_busy));
  assign upd_ev_take = agg_ev_valid_i && agg_ev_ready_o;
  assign upd_assign = upd_ev_take && agg_ev_group_i;

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_idle_pick (
    .req_i  (ctx_idle),
    .idx_o  (idle_pick),
    .valid_o(idle_any)
  );

  // ==========================================================================
  // Owner check
  // ==========================================================================

  // A locking read waits off the port while another context holds that
  // slot, or holds it from the allocator, or a request of it waits in a
  // port register, so the read ports never stall on a lock of this unit.
  // The context matrix is registered. A target is asked for only from the
  // cycle after it was named, and the ports and the take of the previous
  // cycle enter directly, so the registered flag is never stale.
  genvar row;
  genvar col;
  generate
    for (row = 0; row < CTXS; row = row + 1) begin : g_own
      wire [  CTXS-1:0] held_hit;
      wire [  CTXS-1:0] new_hit;
      wire [SLOT_W-1:0] target;
      wire [ IDX_W-1:0] entry;
      wire [ PORTS-1:0] port_hit;
      wire              take_hit;

      assign target = ctx_target[row*SLOT_W+:SLOT_W];
      assign entry  = slot_entry(target);

      for (col = 0; col < CTXS; col = col + 1) begin : g_col
        if (col == row) begin : g_self
          assign held_hit[col] = 1'b0;
          assign new_hit[col]  = 1'b0;
        end else begin : g_other
          assign held_hit[col] = ctx_lock_held[col] && ctx_held[col*SLOT_W+:SLOT_W] == target;
          assign new_hit[col]  = ctx_new_held[col] && ctx_new[col*SLOT_W+:SLOT_W] == target;
        end
      end

      for (col = 0; col < PORTS; col = col + 1) begin : g_port
        assign port_hit[col] = rq_valid_q[col] && rq_entry_q[col*IDX_W+:IDX_W] == entry;
      end

      assign take_hit         = own_take_q && own_take_slot_q == target;
      assign own_d[row]       = (|held_hit) || (|new_hit);
      assign ctx_blocked[row] = own_q[row] || (|port_hit) || take_hit;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q           <= {CTXS{1'b0}};
      own_take_q      <= 1'b0;
      own_take_slot_q <= {SLOT_W{1'b0}};
    end else if (upd_stop) begin
      own_q           <= {CTXS{1'b0}};
      own_take_q      <= 1'b0;
      own_take_slot_q <= {SLOT_W{1'b0}};
    end else begin
      own_q           <= own_d;
      own_take_q      <= alloc_take;
      own_take_slot_q <= alloc_slot;
    end
  end

  // ==========================================================================
  // Pickers
  // ==========================================================================

  assign lock_open = ctx_lock_req & ~ctx_blocked;

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_lock_pick (
    .req_i  (lock_open),
    .idx_o  (lock_pick),
    .valid_o(lock_any)
  );

  // Port 1 takes the highest candidate, so that it needs no result of the
  // port 0 pick, and it is dropped when it reads the same slot
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_flip
      assign lock_flip[ctx]  = lock_open[CTXS-1-ctx];
      assign spare_flip[ctx] = spare_cand[CTXS-1-ctx];
      assign clear_flip[ctx] = spare_clear[CTXS-1-ctx];
    end
  endgenerate

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_lock2_pick (
    .req_i  (lock_flip),
    .idx_o  (lock2_flip),
    .valid_o(lock2_seen)
  );

  assign lock2_pick = CTX_LAST - lock2_flip;
  assign lock2_any  = lock2_seen &&
                      !(lock_any && ctx_target[lock2_pick*SLOT_W+:SLOT_W] ==
                                    ctx_target[lock_pick*SLOT_W+:SLOT_W]);

  // A group write goes to banks b and b + 4, which the reads on ports 0
  // and 1 win. The write picked is one whose bank pair the next reads are
  // not likely to use, taken from the read about to load or the one held.
  assign read0_pair = lock_any ? ctx_target[lock_pick*SLOT_W+:2] : rq_entry_q[P_LOCK*IDX_W+:2];
  assign read1_pair = lock2_seen ? ctx_target[lock2_pick*SLOT_W+:2] : rq_entry_q[P_SECOND*IDX_W+:2];

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_clear
      wire [1:0] pair;

      assign pair = ctx_wr_create[ctx] ? ctx_new[ctx*SLOT_W+:2] : ctx_held[ctx*SLOT_W+:2];
      assign ctx_wr_pair_clear[ctx] = !((lock_any || rq_valid_q[P_LOCK]) && pair == read0_pair) &&
                                      !((lock2_seen || rq_valid_q[P_SECOND]) &&
                                        pair == read1_pair);
      assign grp_clear[ctx] = ctx_wr_req[ctx] && ctx_wr_pair_clear[ctx];

      // Port 3 carries a merge write when it has no home request. It takes
      // the highest candidate and port 2 the lowest.
      assign spare_cand[ctx] = ctx_wr_req[ctx] && !ctx_wr_create[ctx];
      assign spare_clear[ctx] = spare_cand[ctx] && ctx_wr_pair_clear[ctx];
    end
  endgenerate

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_grp_clear_pick (
    .req_i  (grp_clear),
    .idx_o  (grp_clear_pick),
    .valid_o(grp_clear_any)
  );

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_grp_pick (
    .req_i  (ctx_wr_req),
    .idx_o  (grp_any_pick),
    .valid_o(grp_any)
  );

  assign grp_pick = grp_clear_any ? grp_clear_pick : grp_any_pick;

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_spare_clear_pick (
    .req_i  (clear_flip),
    .idx_o  (spare_clear_flip),
    .valid_o(spare_clear_any)
  );

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_spare_pick (
    .req_i  (spare_flip),
    .idx_o  (spare_any_flip),
    .valid_o(spare_seen)
  );

  assign spare_pick   = CTX_LAST - (spare_clear_any ? spare_clear_flip : spare_any_flip);
  assign spare_any    = spare_seen && !(grp_any && spare_pick == grp_pick);

  // Home writes and unlock requests share port 3 in turn. Port 3 loses
  // its bank to every other port, so a fixed order kept the high contexts
  // waiting while they held their home slots.
  assign home_cand    = ctx_home_req | ctx_rel_req;
  assign home_advance = rq_load[P_HOME] && home_any;

  omq_rr_arb #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_home_pick (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_i        (home_cand),
    .advance_i    (home_advance),
    .grant_o      (home_grant),
    .grant_idx_o  (home_pick),
    .grant_valid_o(home_any)
  );

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_alloc_pick (
    .req_i  (ctx_alloc_req),
    .idx_o  (alloc_pick),
    .valid_o(alloc_any)
  );

  // One slot a cycle from lane 0. The count may lag the home creations by
  // the merge, but an offered slot is free and unlocked, so the take never
  // passes the limit.
  assign alloc_take = upd_alloc_open_q && !upd_stop && tbl_alloc_valid_i[0];

  // The port has its own copy of the flag, so that its gate is not placed
  // behind the buffer tree of the take inside the unit. The copy is held
  // inverted, because synthesis merges two flops with the same input.
  assign upd_alloc_take_o = {
    {(LANES - 1) {1'b0}}, !upd_alloc_shut_q && !upd_stop_i && tbl_alloc_valid_i[0]
  };
  assign alloc_slot = {tbl_alloc_entry_i[IDX_W-1:3], tbl_alloc_entry_i[1:0]};

  assign rq_grant = rq_valid_q & tbl_req_ready_i;
  assign rq_free = ~rq_valid_q | tbl_req_ready_i;

  assign rq_load[P_LOCK] = upd_go && rq_free[P_LOCK] && lock_any;
  assign rq_load[P_SECOND] = upd_go && rq_free[P_SECOND] && lock2_any;
  assign rq_load[P_GRP] = upd_go && rq_free[P_GRP] && grp_any;
  assign rq_load[P_HOME] = upd_go && rq_free[P_HOME] && (home_any || spare_any);
  assign spare_load = rq_load[P_HOME] && !home_any;

  // ==========================================================================
  // Write data
  // ==========================================================================

  assign grp_slot = ctx_slot[grp_pick*PAIR_W+:PAIR_W];
  assign grp_create = ctx_wr_create[grp_pick];

  assign grp_entry_d = slot_entry(
      grp_create ? ctx_new[grp_pick*SLOT_W+:SLOT_W] : ctx_held[grp_pick*SLOT_W+:SLOT_W]
  );

  // A merge write takes port 3 only without a home request, so both share
  // one slot multiplexer
  assign port3_pick = home_any ? home_pick : spare_pick;
  assign home_slot = ctx_slot[port3_pick*PAIR_W+:PAIR_W];
  assign home_new = ctx_new[home_pick*SLOT_W+:SLOT_W];
  assign home_fp = ctx_fp[home_pick*FP_W+:FP_W];
  assign home_release = ctx_rel_req[home_pick];

  omq_agg_upd_wr u_wr (
    .cfg_func_i    (cfg_func_i),
    .cfg_used_i    (cfg_used_i),
    .ev_value_i    (agg_ev_value_i),
    .ev_seen_i     (agg_ev_seen_i),
    .new_value_o   (new_value),
    .new_seen_o    (new_seen),
    .grp_create_i  (grp_create),
    .grp_slot_i    (grp_slot),
    .home_release_i(home_release),
    .home_slot_i   (home_slot),
    .home_new_i    (home_new),
    .home_fp_i     (home_fp),
    .grp_data_o    (grp_data_d),
    .home_data_o   (home_data_d)
  );

  // ==========================================================================
  // Context copies
  // ==========================================================================

  // Every copy is written once, when its context is assigned. The read ports
  // take the partial as evicted, a create takes it as a new group.
  assign copy_data        = {agg_ev_seen_i, agg_ev_value_i, agg_ev_null_i, agg_ev_key_i};
  assign create_copy_data = {new_seen, new_value, agg_ev_null_i, agg_ev_key_i};

  // The macro holds its read data for one cycle only, so the create copy is
  // read again in every cycle in which port register 2 keeps the create
  assign create_rd        = rq_load[P_GRP] ? grp_create : (rq_valid_q[P_GRP] && rq_grp_new_q);
  assign create_ctx       = rq_load[P_GRP] ? grp_pick : rq_ctx_q[P_GRP*CTX_W+:CTX_W];

  omq_ram_1r1w #(
    .WIDTH    (COPY_W),
    .DEPTH    (CTXS),
    .ADDR_W   (CTX_W),
    .FLOP_BITS(0)
  ) u_create (
    .clk      (clk),
    .wr_en_i  (upd_assign),
    .wr_addr_i(idle_pick),
    .wr_data_i(create_copy_data),
    .rd_en_i  (create_rd),
    .rd_addr_i(create_ctx),
    .rd_data_o(create_copy)
  );

  // Create fields over the register's REC and next link
  always @(*) begin
    grp_wdata = rq_grp_data_q;
    agg_idx   = 0;
    if (rq_grp_new_q) begin
      grp_wdata[OMQ_GRP_KEY_LO+:KEY_W]   = create_copy[CP_KEY_LO+:KEY_W];
      grp_wdata[OMQ_GRP_NULL_LO+:NULL_W] = create_copy[CP_NULL_LO+:NULL_W];
      grp_wdata[OMQ_GRP_SEEN_LO+:AGGS]   = create_copy[CP_SEEN_LO+:AGGS];
      for (agg_idx = 0; agg_idx < AGGS; agg_idx = agg_idx + 1) begin
        grp_wdata[OMQ_GRP_AGG_LOS[agg_idx*POS_W+:POS_W]+:VAL_W] =
            create_copy[CP_VALUE_LO+agg_idx*ACC_W+:VAL_W];
        grp_wdata[OMQ_GRP_GUARD_LOS[agg_idx*POS_W+:POS_W]+:GRD_W] =
            create_copy[CP_VALUE_LO+agg_idx*ACC_W+VAL_W+:GRD_W];
      end
    end
  end

  // ==========================================================================
  // Request registers
  // ==========================================================================

  // A request not yet granted is dropped on flush
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q     <= {PORTS{1'b0}};
      rq_write_q     <= {PORTS{1'b0}};
      rq_entry_q     <= {(PORTS * IDX_W) {1'b0}};
      rq_ctx_q       <= {(P_HOME * CTX_W) {1'b0}};
      rq_grp_data_q  <= {PAIR_W{1'b0}};
      rq_home_data_q <= {PAIR_W{1'b0}};
      rq_grp_new_q   <= 1'b0;
      rq_grp_keep_q  <= 1'b0;
      rq_home_keep_q <= 1'b0;
    end else if (upd_stop) begin
      rq_valid_q     <= {PORTS{1'b0}};
      rq_write_q     <= {PORTS{1'b0}};
      rq_entry_q     <= {(PORTS * IDX_W) {1'b0}};
      rq_ctx_q       <= {(P_HOME * CTX_W) {1'b0}};
      rq_grp_data_q  <= {PAIR_W{1'b0}};
      rq_home_data_q <= {PAIR_W{1'b0}};
      rq_grp_new_q   <= 1'b0;
      rq_grp_keep_q  <= 1'b0;
      rq_home_keep_q <= 1'b0;
    end else begin
      if (rq_load[P_LOCK]) begin
        rq_valid_q[P_LOCK]              <= 1'b1;
        rq_entry_q[P_LOCK*IDX_W+:IDX_W] <= slot_entry(ctx_target[lock_pick*SLOT_W+:SLOT_W]);
        rq_ctx_q[P_LOCK*CTX_W+:CTX_W]   <= lock_pick;
      end else if (rq_grant[P_LOCK]) begin
        rq_valid_q[P_LOCK]              <= 1'b0;
        rq_entry_q[P_LOCK*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        rq_ctx_q[P_LOCK*CTX_W+:CTX_W]   <= {CTX_W{1'b0}};
      end

      if (rq_load[P_SECOND]) begin
        rq_valid_q[P_SECOND]              <= 1'b1;
        rq_entry_q[P_SECOND*IDX_W+:IDX_W] <= slot_entry(ctx_target[lock2_pick*SLOT_W+:SLOT_W]);
        rq_ctx_q[P_SECOND*CTX_W+:CTX_W]   <= lock2_pick;
      end else if (rq_grant[P_SECOND]) begin
        rq_valid_q[P_SECOND]              <= 1'b0;
        rq_entry_q[P_SECOND*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        rq_ctx_q[P_SECOND*CTX_W+:CTX_W]   <= {CTX_W{1'b0}};
      end

      if (rq_load[P_GRP]) begin
        rq_valid_q[P_GRP]              <= 1'b1;
        rq_write_q[P_GRP]              <= 1'b1;
        rq_entry_q[P_GRP*IDX_W+:IDX_W] <= grp_entry_d;
        rq_ctx_q[P_GRP*CTX_W+:CTX_W]   <= grp_pick;
        rq_grp_data_q                  <= grp_data_d;
        rq_grp_new_q                   <= grp_create;
        rq_grp_keep_q                  <= ctx_wr_keep[grp_pick];
      end else if (rq_grant[P_GRP]) begin
        rq_grp_new_q                   <= 1'b0;
        rq_grp_keep_q                  <= 1'b0;
        rq_valid_q[P_GRP]              <= 1'b0;
        rq_write_q[P_GRP]              <= 1'b0;
        rq_entry_q[P_GRP*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        rq_ctx_q[P_GRP*CTX_W+:CTX_W]   <= {CTX_W{1'b0}};
        rq_grp_data_q                  <= {PAIR_W{1'b0}};
      end

      if (spare_load) begin
        rq_valid_q[P_HOME]              <= 1'b1;
        rq_write_q[P_HOME]              <= 1'b1;
        rq_entry_q[P_HOME*IDX_W+:IDX_W] <= slot_entry(ctx_held[spare_pick*SLOT_W+:SLOT_W]);
        rq_home_data_q                  <= home_slot;
        rq_home_keep_q                  <= ctx_wr_keep[spare_pick];
      end else if (rq_load[P_HOME]) begin
        rq_valid_q[P_HOME]              <= 1'b1;
        rq_write_q[P_HOME]              <= !home_release;
        rq_home_keep_q                  <= !home_release;
        rq_entry_q[P_HOME*IDX_W+:IDX_W] <= slot_entry(ctx_held[home_pick*SLOT_W+:SLOT_W]);
        rq_home_data_q                  <= home_data_d;
      end else if (rq_grant[P_HOME]) begin
        rq_valid_q[P_HOME]              <= 1'b0;
        rq_write_q[P_HOME]              <= 1'b0;
        rq_home_keep_q                  <= 1'b0;
        rq_entry_q[P_HOME*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        rq_home_data_q                  <= {PAIR_W{1'b0}};
      end
    end
  end

  // Every request is a pair, both reads lock, and the writes and the unlock
  // request release a lock. The lock bit of a write keeps the bitmaps.
  assign upd_req_valid_o = rq_valid_q;
  assign upd_req_write_o = rq_write_q;
  assign upd_req_pair_o = rq_valid_q;
  assign upd_req_lock_o = {rq_home_keep_q, rq_grp_keep_q, rq_valid_q[P_SECOND], rq_valid_q[P_LOCK]};
  assign upd_req_unlock_o = {rq_valid_q[P_HOME], rq_valid_q[P_GRP], {(PORTS - 2) {1'b0}}};
  assign upd_req_entry_o = rq_entry_q;
  assign upd_req_wdata_o = {rq_home_data_q, grp_wdata, {(2 * PAIR_W) {1'b0}}};
  assign upd_req_tag_o = {
    {(2 * TAG_W) {1'b0}},
    {(TAG_W - CTX_W) {1'b0}},
    rq_ctx_q[P_SECOND*CTX_W+:CTX_W],
    {(TAG_W - CTX_W) {1'b0}},
    rq_ctx_q[P_LOCK*CTX_W+:CTX_W]
  };

  // ==========================================================================
  // Read responses
  // ==========================================================================

  omq_agg_upd_rsp u_rsp (
    .clk            (clk),
    .rst_n          (rst_n),
    .stop_i         (upd_stop),
    .own_i          (upd_run_q),
    .cfg_func_i     (cfg_func_i),
    .cfg_used_i     (cfg_used_i),
    .tbl_rsp_valid_i(tbl_rsp_valid_i),
    .tbl_rsp_tag_i  (tbl_rsp_tag_i),
    .tbl_rsp_data_i (tbl_rsp_data_i),
    .copy_wr_i      (upd_assign),
    .copy_ctx_i     (idle_pick),
    .copy_data_i    (copy_data),
    .grant_i        (rq_grant[P_SECOND:P_LOCK]),
    .grant_ctx_i    (rq_ctx_q[P_LOCK*CTX_W+:2*CTX_W]),
    .raw_valid_o    (rsp_raw_valid),
    .raw_ctx_o      (rsp_raw_ctx),
    .look_valid_o   (rsp_look_valid),
    .look_ctx_o     (rsp_look_ctx),
    .look_rec_o     (rsp_look_rec),
    .look_eq_o      (rsp_look_eq),
    .mrg_valid_o    (rsp_mrg_valid),
    .mrg_ctx_o      (rsp_mrg_ctx),
    .mrg_rec_o      (rsp_mrg_rec),
    .mrg_eq_o       (rsp_mrg_eq),
    .mrg_value_o    (rsp_mrg_value),
    .mrg_seen_o     (rsp_mrg_seen)
  );

  // ==========================================================================
  // Contexts
  // ==========================================================================

  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      localparam [CTX_W-1:0] ID = ctx;

      wire raw_sel;
      wire look_sel;
      wire mrg_sel;

      // A context has one read in flight, so the two read ports never
      // answer it together
      assign raw_sel  = rsp_raw_valid[1] && rsp_raw_ctx[CTX_W+:CTX_W] == ID;
      assign look_sel = rsp_look_valid[1] && rsp_look_ctx[CTX_W+:CTX_W] == ID;
      assign mrg_sel  = rsp_mrg_valid[1] && rsp_mrg_ctx[CTX_W+:CTX_W] == ID;

      omq_agg_upd_ctx u_ctx (
        .clk(clk),
        .rst_n(rst_n),
        .stop_i(upd_stop),
        .assign_i(upd_assign && idle_pick == ID),
        .ev_key_i(agg_ev_key_i),
        .ev_null_i(agg_ev_null_i),
        .ev_home_i(agg_ev_home_i),
        .ev_fp_i(agg_ev_fp_i),
        .idle_o(ctx_idle[ctx]),
        .key_o(ctx_key[ctx*KEY_W+:KEY_W]),
        .null_o(ctx_null[ctx*NULL_W+:NULL_W]),
        .fp_o(ctx_fp[ctx*FP_W+:FP_W]),
        .target_o(ctx_target[ctx*SLOT_W+:SLOT_W]),
        .held_o(ctx_held[ctx*SLOT_W+:SLOT_W]),
        .new_o(ctx_new[ctx*SLOT_W+:SLOT_W]),
        .slot_o(ctx_slot[ctx*PAIR_W+:PAIR_W]),
        .lock_req_o(ctx_lock_req[ctx]),
        .lock_held_o(ctx_lock_held[ctx]),
        .new_held_o(ctx_new_held[ctx]),
        .lock_load_i((rq_load[P_LOCK] && lock_pick == ID) ||
                     (rq_load[P_SECOND] && lock2_pick == ID)),
        .lock_grant_i((rq_grant[P_LOCK] && rq_ctx_q[P_LOCK*CTX_W+:CTX_W] == ID) ||
                      (rq_grant[P_SECOND] && rq_ctx_q[P_SECOND*CTX_W+:CTX_W] == ID)),
        .raw_valid_i(raw_sel || (rsp_raw_valid[0] && rsp_raw_ctx[0+:CTX_W] == ID)),
        .raw_data_i(tbl_rsp_data_i[(raw_sel?P_SECOND : P_LOCK)*PAIR_W+:PAIR_W]),
        .look_valid_i(look_sel || (rsp_look_valid[0] && rsp_look_ctx[0+:CTX_W] == ID)),
        .look_rec_i(rsp_look_rec[look_sel]),
        .look_eq_i(rsp_look_eq[look_sel]),
        .mrg_valid_i(mrg_sel || (rsp_mrg_valid[0] && rsp_mrg_ctx[0+:CTX_W] == ID)),
        .mrg_rec_i(rsp_mrg_rec[mrg_sel]),
        .mrg_value_i(rsp_mrg_value[mrg_sel*AGGS*ACC_W+:AGGS*ACC_W]),
        .mrg_seen_i(rsp_mrg_seen[mrg_sel*AGGS+:AGGS]),
        .create_home_o(ctx_create_home[ctx]),
        .rel_req_o(ctx_rel_req[ctx]),
        .rel_load_i(home_advance && home_grant[ctx] && home_release),
        .alloc_req_o(ctx_alloc_req[ctx]),
        .alloc_next_o(ctx_alloc_next[ctx]),
        .alloc_grant_i(alloc_take && alloc_pick == ID),
        .alloc_slot_i(alloc_slot),
        .wr_req_o(ctx_wr_req[ctx]),
        .wr_create_o(ctx_wr_create[ctx]),
        .wr_keep_o(ctx_wr_keep[ctx]),
        .wr_load_i((rq_load[P_GRP] && grp_pick == ID) || (spare_load && spare_pick == ID)),
        .wr_grant_i(rq_grant[P_GRP] && rq_grp_new_q && rq_ctx_q[P_GRP*CTX_W+:CTX_W] == ID),
        .home_req_o(ctx_home_req[ctx]),
        .home_load_i(home_advance && home_grant[ctx] && !home_release)
      );
    end
  endgenerate

  assign upd_busy_o = upd_busy;

endmodule
