// ============================================================================
// omq_join_bld.v : join build engine for BUILD_A and BUILD_B
// ============================================================================

module omq_join_bld (
  clk,
  rst_n,
  bld_start_i,
  bld_mode_b_i,
  bld_flush_i,
  bld_done_o,
  bld_ack_o,
  bld_busy_o,
  hsh_key_valid_i,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_row_i,
  hsh_key_last_i,
  bld_key_ready_o,
  bld_req_valid_o,
  bld_req_write_o,
  bld_req_lock_o,
  bld_req_unlock_o,
  bld_req_entry_o,
  bld_req_wdata_o,
  bld_req_tag_o,
  tbl_req_ready_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  tbl_alloc_valid_i,
  tbl_alloc_entry_i,
  bld_alloc_take_o,
  tbl_park_valid_i,
  tbl_park_entry_i,
  bld_park_take_o
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer ENT_W = OMQ_TBL_ENTRY_W;
  localparam integer SLOT_W = OMQ_TBL_PAIR_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer HASH_W = OMQ_HASH_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer ROW_W = OMQ_ROW_W;

  // Half the lock places go to homes, so every context can still take an
  // allocator entry while the others hold theirs.
  localparam integer CTXS = OMQ_TBL_LOCKS / 2;
  localparam integer CTX_W = $clog2(CTXS);
  localparam integer COUNT_W = OMQ_TBL_IDX_W + 1;
  localparam [CTXS-1:0] CTX_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_ZERO = 0;

  // Ports 0 and 1 carry reads, ports 2 and 3 writes
  localparam integer RD_PORTS = 2;
  localparam integer WR_PORTS = 2;
  localparam integer WR_BASE = 2;

  localparam integer TAKE_W = OMQ_JOIN_TAKE_W;

  input wire clk;
  input wire rst_n;
  input wire bld_start_i;
  input wire bld_mode_b_i;
  input wire bld_flush_i;
  output wire bld_done_o;
  output wire bld_ack_o;
  output wire bld_busy_o;
  input wire hsh_key_valid_i;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*ROW_W-1:0] hsh_key_row_i;
  input wire hsh_key_last_i;
  output wire bld_key_ready_o;
  output wire [PORTS-1:0] bld_req_valid_o;
  output wire [PORTS-1:0] bld_req_write_o;
  output wire [PORTS-1:0] bld_req_lock_o;
  output wire [PORTS-1:0] bld_req_unlock_o;
  output wire [PORTS*IDX_W-1:0] bld_req_entry_o;
  output wire [PORTS*SLOT_W-1:0] bld_req_wdata_o;
  output wire [PORTS*TAG_W-1:0] bld_req_tag_o;
  input wire [PORTS-1:0] tbl_req_ready_i;
  input wire [PORTS-1:0] tbl_rsp_valid_i;
  input wire [PORTS*TAG_W-1:0] tbl_rsp_tag_i;
  input wire [PORTS*SLOT_W-1:0] tbl_rsp_data_i;
  input wire [LANES-1:0] tbl_alloc_valid_i;
  input wire [LANES*IDX_W-1:0] tbl_alloc_entry_i;
  output wire [LANES-1:0] bld_alloc_take_o;
  input wire tbl_park_valid_i;
  input wire [IDX_W-1:0] tbl_park_entry_i;
  output wire bld_park_take_o;

  // Phase
  reg                           bld_run_a_q;
  reg                           bld_run_b_q;
  reg                           bld_mode_b_q;
  reg                           bld_last_q;
  reg                           bld_drain_q;
  reg                           bld_done_q;
  reg                           bld_ack_q;
  reg     [        COUNT_W-1:0] bld_parked_q;
  wire                          bld_stop;
  wire                          bld_busy;
  wire                          bld_key_take;
  wire    [          LANES-1:0] bld_row_keep;
  wire                          bld_park_take;
  reg     [        COUNT_W-1:0] bld_parked_new;

  // Contexts
  wire    [           CTXS-1:0] ctx_idle;
  wire    [           CTXS-1:0] ctx_parked;
  wire    [           CTXS-1:0] ctx_rd_req;
  wire    [           CTXS-1:0] ctx_rd_lock;
  wire    [     CTXS*IDX_W-1:0] ctx_rd_entry;
  wire    [           CTXS-1:0] ctx_alloc_req;
  wire    [           CTXS-1:0] ctx_alloc_next;
  wire    [           CTXS-1:0] ctx_wr_req;
  wire    [     CTXS*IDX_W-1:0] ctx_wr_entry;
  wire    [     CTXS*ENT_W-1:0] ctx_wr_data;
  wire    [    CTXS*TAKE_W-1:0] ctx_wr_take;
  wire    [           CTXS-1:0] ctx_wr_file;
  wire    [           CTXS-1:0] ctx_keep;
  wire    [           CTXS-1:0] ctx_wr_unlock;
  wire    [     CTXS*KEY_W-1:0] ctx_key;
  wire    [     CTXS*IDX_W-1:0] ctx_home;
  wire    [     CTXS*IDX_W-1:0] ctx_entry;
  wire    [           CTXS-1:0] ctx_home_wait;
  wire    [           CTXS-1:0] ctx_home_busy;
  wire    [           CTXS-1:0] ctx_entry_held;
  reg     [           CTXS-1:0] ctx_blocked_q;
  wire    [      CTXS*CTXS-1:0] ctx_older;
  wire    [           CTXS-1:0] ctx_assign_row;
  wire    [           CTXS-1:0] ctx_assign_park;
  wire    [           CTXS-1:0] ctx_rd_load;
  wire    [           CTXS-1:0] ctx_rd_grant;
  wire    [           CTXS-1:0] ctx_rsp_valid;
  wire    [           CTXS-1:0] ctx_alloc_grant;
  wire    [           CTXS-1:0] ctx_wr_load;
  wire    [           CTXS-1:0] ctx_wr_grant;

  // Free contexts, lowest and highest
  wire    [          CTX_W-1:0] idle_low;
  wire    [          CTX_W-1:0] idle_high;
  wire                          idle_any;
  wire                          idle_two;

  // Read ports
  reg     [       RD_PORTS-1:0] rq_valid_q;
  reg     [       RD_PORTS-1:0] rq_lock_q;
  reg     [ RD_PORTS*IDX_W-1:0] rq_entry_q;
  reg     [ RD_PORTS*CTX_W-1:0] rq_ctx_q;
  wire    [       RD_PORTS-1:0] rq_grant;
  wire                          rq_same;
  wire                          rq_load0_ready;
  wire                          rq_load0_wait;
  wire    [                3:0] rq_load1_plan;
  wire    [       RD_PORTS-1:0] rq_clear;
  wire    [           CTXS-1:0] rq_lock_b;
  wire    [           CTXS-1:0] rq_cand0;
  wire    [           CTXS-1:0] rq_cand1;
  wire    [          CTX_W-1:0] rq_pick0;
  wire    [          CTX_W-1:0] rq_pick1;
  wire                          rq_any0;
  wire                          rq_any1;
  wire    [       RD_PORTS-1:0] rq_load;

  // Write ports
  reg     [       WR_PORTS-1:0] wq_valid_q;
  reg     [       WR_PORTS-1:0] wq_unlock_q;
  reg     [ WR_PORTS*IDX_W-1:0] wq_entry_q;
  reg     [ WR_PORTS*ENT_W-1:0] wq_data_q;
  reg     [ WR_PORTS*CTX_W-1:0] wq_ctx_q;
  reg     [WR_PORTS*TAKE_W-1:0] wq_take_q;
  reg     [       WR_PORTS-1:0] wq_file_q;
  wire    [       WR_PORTS-1:0] wq_grant;
  wire    [       WR_PORTS-1:0] wq_free;
  wire    [          CTX_W-1:0] wq_pick0;
  wire    [          CTX_W-1:0] wq_pick1;
  wire                          wq_any;
  wire    [       WR_PORTS-1:0] wq_load;
  wire    [ WR_PORTS*ENT_W-1:0] wq_wdata;

  // Entry files, one per read port
  wire    [       RD_PORTS-1:0] ent_wr_en;
  wire    [ RD_PORTS*CTX_W-1:0] ent_wr_ctx;

  // Allocator
  wire    [          CTX_W-1:0] alloc_low;
  wire    [          CTX_W-1:0] alloc_high;
  wire                          alloc_any;
  wire                          alloc_two;
  wire                          alloc_open;
  reg                           alloc_next_any;
  reg                           alloc_next_two;
  reg                           alloc_early_any_q;
  reg                           alloc_early_two_q;
  integer                       alloc_idx;
  wire    [          LANES-1:0] alloc_take;

  // Responses
  wire                          rsp_busy;
  wire    [       RD_PORTS-1:0] rsp_valid;
  wire    [ RD_PORTS*CTX_W-1:0] rsp_ctx;
  wire    [ RD_PORTS*ENT_W-1:0] rsp_data;
  wire    [       RD_PORTS-1:0] rsp_eq;

  integer                       bit_idx;

  // Kept copies of the flush and the offer
  wire                          bld_flush;
  wire    [          LANES-1:0] bld_offer;

  // ==========================================================================
  // Phase control
  // ==========================================================================

  // The allocator take leaves the unit early, so the flush and the offer
  // reach its gate straight from the ports, and every other load takes a
  // kept buffer. Synthesis would otherwise put the take at the end of the
  // buffer tree of these nets.
  omq_buf u_flush_keep (
    .data_i(bld_flush_i),
    .data_o(bld_flush)
  );

  omq_buf #(
    .WIDTH(LANES)
  ) u_offer_keep (
    .data_i(tbl_alloc_valid_i),
    .data_o(bld_offer)
  );

  assign bld_stop = bld_flush || bld_drain_q;
  assign bld_busy = !(&ctx_idle) || (|rq_valid_q) || (|wq_valid_q) || rsp_busy;

  always @(*) begin
    bld_parked_new = COUNT_ZERO;
    for (bit_idx = 0; bit_idx < CTXS; bit_idx = bit_idx + 1) begin
      bld_parked_new = bld_parked_new + {{(COUNT_W - 1) {1'b0}}, ctx_parked[bit_idx]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bld_run_a_q  <= 1'b0;
      bld_run_b_q  <= 1'b0;
      bld_mode_b_q <= 1'b0;
      bld_last_q   <= 1'b0;
      bld_drain_q  <= 1'b0;
      bld_done_q   <= 1'b0;
      bld_ack_q    <= 1'b0;
      bld_parked_q <= COUNT_ZERO;
    end else begin
      bld_done_q <= 1'b0;
      bld_ack_q  <= 1'b0;

      if (bld_key_take && hsh_key_last_i) begin
        bld_last_q <= 1'b1;
      end

      // Parked records are counted in BUILD_A and taken back in BUILD_B
      if (bld_park_take) begin
        bld_parked_q <= bld_parked_q - COUNT_ONE;
      end else begin
        bld_parked_q <= bld_parked_q + bld_parked_new;
      end

      if (bld_run_a_q && bld_last_q && !bld_busy) begin
        bld_run_a_q <= 1'b0;
        bld_done_q  <= 1'b1;
      end
      if (bld_run_b_q && bld_parked_q == COUNT_ZERO && !bld_busy) begin
        bld_run_b_q <= 1'b0;
        bld_done_q  <= 1'b1;
      end

      if (bld_drain_q && !bld_busy) begin
        bld_drain_q <= 1'b0;
        bld_ack_q   <= 1'b1;
      end

      if (bld_start_i) begin
        bld_mode_b_q <= bld_mode_b_i;
        bld_run_a_q  <= !bld_mode_b_i;
        bld_run_b_q  <= bld_mode_b_i;
        bld_last_q   <= 1'b0;
        if (!bld_mode_b_i) begin
          bld_parked_q <= COUNT_ZERO;
        end
      end

      if (bld_flush) begin
        bld_run_a_q  <= 1'b0;
        bld_run_b_q  <= 1'b0;
        bld_last_q   <= 1'b0;
        bld_drain_q  <= 1'b1;
        bld_done_q   <= 1'b0;
        bld_parked_q <= COUNT_ZERO;
      end
    end
  end

  assign bld_done_o = bld_done_q;
  assign bld_ack_o  = bld_ack_q;

  // ==========================================================================
  // Row and parked entry intake
  // ==========================================================================

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_idle_low (
    .req_i  (ctx_idle),
    .idx_o  (idle_low),
    .valid_o(idle_any)
  );

  omq_join_bld_high #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_idle_high (
    .req_i(ctx_idle),
    .idx_o(idle_high)
  );

  assign idle_two        = |(ctx_idle & (ctx_idle - CTX_ONE));

  assign bld_key_ready_o = bld_run_a_q && !bld_last_q && idle_two;
  assign bld_key_take    = hsh_key_valid_i && bld_key_ready_o;

  // Rows with a null key column never reach the table
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_keep
      assign bld_row_keep[lane] = hsh_key_lanes_i[lane] && !(|hsh_key_null_i[lane*NULL_W+:NULL_W]);
    end
  endgenerate

  assign bld_park_take   = bld_run_b_q && !bld_stop && tbl_park_valid_i && idle_any &&
                           (bld_parked_q != COUNT_ZERO);
  assign bld_park_take_o = bld_park_take;

  // ==========================================================================
  // Home order
  // ==========================================================================

  // A context asks for its home lock only when no other context holds that
  // home or waits for it with an earlier row, so a row waiting for a lock
  // does not sit on a read port. The decision is registered, so a context
  // holds its home read for one cycle after the home becomes known. Bit
  // i * CTXS + j of ctx_older is set when context i took its row or parked
  // entry before context j.
  genvar row_ctx;
  genvar col_ctx;
  generate
    for (row_ctx = 0; row_ctx < CTXS; row_ctx = row_ctx + 1) begin : g_order
      wire [CTXS-1:0] ahead;

      for (col_ctx = 0; col_ctx < CTXS; col_ctx = col_ctx + 1) begin : g_col
        if (col_ctx == row_ctx) begin : g_self
          assign ahead[col_ctx]                  = 1'b0;
          assign ctx_older[row_ctx*CTXS+col_ctx] = 1'b0;
        end else begin : g_other
          reg  older_q;
          wire same_home;
          wire home_is_entry;

          assign same_home = ctx_home[col_ctx*IDX_W+:IDX_W] == ctx_home[row_ctx*IDX_W+:IDX_W];
          assign home_is_entry = ctx_entry[col_ctx*IDX_W+:IDX_W] == ctx_home[row_ctx*IDX_W+:IDX_W];
          assign ahead[col_ctx]                  = (same_home && (ctx_home_busy[col_ctx] ||
                                                    (ctx_home_wait[col_ctx] && ctx_older[col_ctx*CTXS+row_ctx]))) ||
                                                   (home_is_entry && ctx_entry_held[col_ctx]);
          assign ctx_older[row_ctx*CTXS+col_ctx] = older_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              older_q <= 1'b0;
            end else if (ctx_assign_row[row_ctx] && ctx_assign_row[col_ctx]) begin
              older_q <= row_ctx < col_ctx;
            end else if (ctx_assign_row[row_ctx] || ctx_assign_park[row_ctx]) begin
              older_q <= 1'b0;
            end else if (ctx_assign_row[col_ctx] || ctx_assign_park[col_ctx]) begin
              older_q <= 1'b1;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_blocked_q[row_ctx] <= 1'b0;
        end else begin
          ctx_blocked_q[row_ctx] <= ctx_home_wait[row_ctx] && (|ahead);
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Port arbitration
  // ==========================================================================

  // Port 0 takes locking reads. In BUILD_B, port 1 takes the unlocked reads so
  // that a home waiting for its lock never holds up a context that owns one.
  assign rq_cand0  = ctx_rd_req & ctx_rd_lock & ~ctx_blocked_q;
  assign rq_lock_b = bld_mode_b_q ? ctx_rd_lock : {CTXS{1'b0}};
  assign rq_cand1  = ctx_rd_req & ~ctx_blocked_q & ~rq_lock_b;

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_rq_pick0 (
    .req_i  (rq_cand0),
    .idx_o  (rq_pick0),
    .valid_o(rq_any0)
  );

  omq_join_bld_high #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_rq_pick1 (
    .req_i(rq_cand1),
    .idx_o(rq_pick1)
  );

  assign rq_any1          = |rq_cand1;
  assign rq_grant         = rq_valid_q & tbl_req_ready_i[RD_PORTS-1:0];

  // The ready of omq_tbl arrives late in the cycle, so the loads are worked
  // out for each ready pattern and the ready bits only select among them.
  // Plan bit {ready1, ready0} of rq_load1_plan is the port 1 load.
  assign rq_same          = rq_pick0 == rq_pick1;
  assign rq_load0_ready   = rq_any0 && !bld_stop;
  assign rq_load0_wait    = !rq_valid_q[0] && rq_load0_ready;
  assign rq_load1_plan[0] = !rq_valid_q[1] && rq_any1 && !bld_stop && !(rq_load0_wait && rq_same);
  assign rq_load1_plan[1] = !rq_valid_q[1] && rq_any1 && !bld_stop && !(rq_load0_ready && rq_same);
  assign rq_load1_plan[2] = rq_any1 && !bld_stop && !(rq_load0_wait && rq_same);
  assign rq_load1_plan[3] = rq_any1 && !bld_stop && !(rq_load0_ready && rq_same);
  assign rq_load[0]       = tbl_req_ready_i[0] ? rq_load0_ready : rq_load0_wait;
  assign rq_load[1]       = rq_load1_plan[tbl_req_ready_i[RD_PORTS-1:0]];
  assign rq_clear         = rq_grant | {RD_PORTS{bld_stop}};

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_wq_pick0 (
    .req_i  (ctx_wr_req),
    .idx_o  (wq_pick0),
    .valid_o(wq_any)
  );

  omq_join_bld_high #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_wq_pick1 (
    .req_i(ctx_wr_req),
    .idx_o(wq_pick1)
  );

  assign wq_grant   = wq_valid_q & tbl_req_ready_i[WR_BASE+:WR_PORTS];
  assign wq_free    = ~wq_valid_q | tbl_req_ready_i[WR_BASE+:WR_PORTS];
  assign wq_load[0] = wq_free[0] && wq_any;
  assign wq_load[1] = wq_free[1] && wq_any && !(wq_load[0] && wq_pick0 == wq_pick1);

  omq_prio_enc #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_alloc_low (
    .req_i  (ctx_alloc_req),
    .idx_o  (alloc_low),
    .valid_o(alloc_any)
  );

  omq_join_bld_high #(
    .N    (CTXS),
    .IDX_W(CTX_W)
  ) u_alloc_high (
    .req_i(ctx_alloc_req),
    .idx_o(alloc_high)
  );

  // The take must leave early for omq_tbl. It is gated straight from the
  // offer and from two flags registered from the contexts' next ALLOC
  // states, one or more and two or more, and drives only the port, while
  // the contexts decode their grants from their state.
  assign alloc_two  = |(ctx_alloc_req & (ctx_alloc_req - CTX_ONE));
  assign alloc_open = alloc_any && !bld_stop;
  always @(*) begin
    alloc_next_any = 1'b0;
    alloc_next_two = 1'b0;
    for (alloc_idx = 0; alloc_idx < CTXS; alloc_idx = alloc_idx + 1) begin
      alloc_next_two = alloc_next_two || (alloc_next_any && ctx_alloc_next[alloc_idx]);
      alloc_next_any = alloc_next_any || ctx_alloc_next[alloc_idx];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_early_any_q <= 1'b0;
      alloc_early_two_q <= 1'b0;
    end else begin
      alloc_early_any_q <= alloc_next_any;
      alloc_early_two_q <= alloc_next_two;
    end
  end

  assign alloc_take[0] = alloc_early_any_q && !bld_flush_i && !bld_drain_q && tbl_alloc_valid_i[0];
  assign alloc_take[1] = alloc_early_two_q && !bld_flush_i && !bld_drain_q &&
                         tbl_alloc_valid_i[0] && tbl_alloc_valid_i[1];
  assign bld_alloc_take_o = alloc_take;

  // ==========================================================================
  // Contexts
  // ==========================================================================

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTXS; ctx = ctx + 1) begin : g_ctx
      localparam [CTX_W-1:0] ID = ctx;

      wire              lane1;
      wire              rsp_port1;
      wire              alloc_lane1;
      wire              alloc_low_open;
      wire              alloc_high_open;
      wire [ KEY_W-1:0] row_key;
      wire [ ROW_W-1:0] row_id;
      wire [HASH_W-1:0] row_hash;
      wire [ ENT_W-1:0] rsp_entry;
      wire [ IDX_W-1:0] alloc_entry;

      // Lane 1 goes to the highest free context, lane 0 to the lowest
      assign lane1 = bld_row_keep[1] && idle_high == ID;
      assign row_key = lane1 ? hsh_key_data_i[KEY_W+:KEY_W] : hsh_key_data_i[0+:KEY_W];
      assign row_id = lane1 ? hsh_key_row_i[ROW_W+:ROW_W] : hsh_key_row_i[0+:ROW_W];
      assign row_hash = lane1 ? hsh_key_hash_i[HASH_W+:HASH_W] : hsh_key_hash_i[0+:HASH_W];

      assign ctx_assign_row[ctx] = bld_key_take && ((bld_row_keep[0] && idle_low == ID) || lane1);
      assign ctx_assign_park[ctx] = bld_park_take && idle_low == ID;

      // Port handshakes
      assign ctx_rd_load[ctx] = (rq_load[0] && rq_pick0 == ID) || (rq_load[1] && rq_pick1 == ID);
      assign ctx_rd_grant[ctx] = (rq_grant[0] && rq_ctx_q[0+:CTX_W] == ID) ||
                                 (rq_grant[1] && rq_ctx_q[CTX_W+:CTX_W] == ID);
      assign ctx_wr_load[ctx] = (wq_load[0] && wq_pick0 == ID) || (wq_load[1] && wq_pick1 == ID);
      assign ctx_wr_grant[ctx] = (wq_grant[0] && wq_ctx_q[0+:CTX_W] == ID) ||
                                 (wq_grant[1] && wq_ctx_q[CTX_W+:CTX_W] == ID);

      // Allocator lanes. The highest context selects the lane 1 entry
      // whenever two ask, offered or not, because a context uses the entry
      // only with its grant.
      assign alloc_lane1 = alloc_two && alloc_high == ID;
      assign alloc_entry = alloc_lane1 ? tbl_alloc_entry_i[IDX_W+:IDX_W] :
                                         tbl_alloc_entry_i[0+:IDX_W];
      assign alloc_low_open = alloc_open && alloc_low == ID;
      assign alloc_high_open = alloc_open && alloc_lane1;
      assign ctx_alloc_grant[ctx] = bld_offer[0] &&
                                    (alloc_low_open || (alloc_high_open && bld_offer[1]));

      // One read in flight per context, so at most one response port matches
      assign rsp_port1 = rsp_valid[1] && rsp_ctx[CTX_W+:CTX_W] == ID;
      assign rsp_entry = rsp_port1 ? rsp_data[ENT_W+:ENT_W] : rsp_data[0+:ENT_W];
      assign ctx_rsp_valid[ctx] = (rsp_valid[0] && rsp_ctx[0+:CTX_W] == ID) || rsp_port1;

      omq_join_bld_ctx u_ctx (
        .clk          (clk),
        .rst_n        (rst_n),
        .mode_b_i     (bld_mode_b_q),
        .stop_i       (bld_stop),
        .assign_row_i (ctx_assign_row[ctx]),
        .assign_park_i(ctx_assign_park[ctx]),
        .row_key_i    (row_key),
        .row_id_i     (row_id),
        .row_hash_i   (row_hash),
        .park_entry_i (tbl_park_entry_i),
        .key_o        (ctx_key[ctx*KEY_W+:KEY_W]),
        .home_o       (ctx_home[ctx*IDX_W+:IDX_W]),
        .entry_o      (ctx_entry[ctx*IDX_W+:IDX_W]),
        .home_wait_o  (ctx_home_wait[ctx]),
        .home_busy_o  (ctx_home_busy[ctx]),
        .entry_held_o (ctx_entry_held[ctx]),
        .idle_o       (ctx_idle[ctx]),
        .parked_o     (ctx_parked[ctx]),
        .rd_req_o     (ctx_rd_req[ctx]),
        .rd_lock_o    (ctx_rd_lock[ctx]),
        .rd_entry_o   (ctx_rd_entry[ctx*IDX_W+:IDX_W]),
        .rd_load_i    (ctx_rd_load[ctx]),
        .rd_grant_i   (ctx_rd_grant[ctx]),
        .rsp_valid_i  (ctx_rsp_valid[ctx]),
        .rsp_port_i   (rsp_port1),
        .rsp_data_i   (rsp_entry),
        .rsp_eq_i     (rsp_eq[rsp_port1]),
        .keep_o       (ctx_keep[ctx]),
        .alloc_req_o  (ctx_alloc_req[ctx]),
        .alloc_next_o (ctx_alloc_next[ctx]),
        .alloc_grant_i(ctx_alloc_grant[ctx]),
        .alloc_entry_i(alloc_entry),
        .wr_req_o     (ctx_wr_req[ctx]),
        .wr_entry_o   (ctx_wr_entry[ctx*IDX_W+:IDX_W]),
        .wr_data_o    (ctx_wr_data[ctx*ENT_W+:ENT_W]),
        .wr_take_o    (ctx_wr_take[ctx*TAKE_W+:TAKE_W]),
        .wr_file_o    (ctx_wr_file[ctx]),
        .wr_unlock_o  (ctx_wr_unlock[ctx]),
        .wr_load_i    (ctx_wr_load[ctx]),
        .wr_grant_i   (ctx_wr_grant[ctx])
      );
    end
  endgenerate

  // ==========================================================================
  // Request registers
  // ==========================================================================

  // An ungranted read is withdrawn on flush. Writes always complete because
  // every write of the build releases a lock or orders one that does.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q  <= {RD_PORTS{1'b0}};
      rq_lock_q   <= {RD_PORTS{1'b0}};
      rq_entry_q  <= {(RD_PORTS * IDX_W) {1'b0}};
      rq_ctx_q    <= {(RD_PORTS * CTX_W) {1'b0}};
      wq_valid_q  <= {WR_PORTS{1'b0}};
      wq_unlock_q <= {WR_PORTS{1'b0}};
      wq_entry_q  <= {(WR_PORTS * IDX_W) {1'b0}};
      wq_data_q   <= {(WR_PORTS * ENT_W) {1'b0}};
      wq_ctx_q    <= {(WR_PORTS * CTX_W) {1'b0}};
      wq_take_q   <= {(WR_PORTS * TAKE_W) {1'b0}};
      wq_file_q   <= {WR_PORTS{1'b0}};
    end else begin
      if (rq_load[0]) begin
        rq_valid_q[0]        <= 1'b1;
        rq_lock_q[0]         <= ctx_rd_lock[rq_pick0];
        rq_entry_q[0+:IDX_W] <= ctx_rd_entry[rq_pick0*IDX_W+:IDX_W];
        rq_ctx_q[0+:CTX_W]   <= rq_pick0;
      end else if (rq_clear[0]) begin
        rq_valid_q[0]        <= 1'b0;
        rq_lock_q[0]         <= 1'b0;
        rq_entry_q[0+:IDX_W] <= {IDX_W{1'b0}};
        rq_ctx_q[0+:CTX_W]   <= {CTX_W{1'b0}};
      end

      if (rq_load[1]) begin
        rq_valid_q[1]            <= 1'b1;
        rq_lock_q[1]             <= ctx_rd_lock[rq_pick1];
        rq_entry_q[IDX_W+:IDX_W] <= ctx_rd_entry[rq_pick1*IDX_W+:IDX_W];
        rq_ctx_q[CTX_W+:CTX_W]   <= rq_pick1;
      end else if (rq_clear[1]) begin
        rq_valid_q[1]            <= 1'b0;
        rq_lock_q[1]             <= 1'b0;
        rq_entry_q[IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        rq_ctx_q[CTX_W+:CTX_W]   <= {CTX_W{1'b0}};
      end

      if (wq_load[0]) begin
        wq_valid_q[0]        <= 1'b1;
        wq_unlock_q[0]       <= ctx_wr_unlock[wq_pick0];
        wq_entry_q[0+:IDX_W] <= ctx_wr_entry[wq_pick0*IDX_W+:IDX_W];
        wq_data_q[0+:ENT_W]  <= ctx_wr_data[wq_pick0*ENT_W+:ENT_W];
        wq_ctx_q[0+:CTX_W]   <= wq_pick0;
        wq_take_q[0+:TAKE_W] <= ctx_wr_take[wq_pick0*TAKE_W+:TAKE_W];
        wq_file_q[0]         <= ctx_wr_file[wq_pick0];
      end else if (wq_grant[0]) begin
        wq_valid_q[0]        <= 1'b0;
        wq_unlock_q[0]       <= 1'b0;
        wq_entry_q[0+:IDX_W] <= {IDX_W{1'b0}};
        wq_data_q[0+:ENT_W]  <= {ENT_W{1'b0}};
        wq_ctx_q[0+:CTX_W]   <= {CTX_W{1'b0}};
        wq_take_q[0+:TAKE_W] <= {TAKE_W{1'b0}};
        wq_file_q[0]         <= 1'b0;
      end

      if (wq_load[1]) begin
        wq_valid_q[1]             <= 1'b1;
        wq_unlock_q[1]            <= ctx_wr_unlock[wq_pick1];
        wq_entry_q[IDX_W+:IDX_W]  <= ctx_wr_entry[wq_pick1*IDX_W+:IDX_W];
        wq_data_q[ENT_W+:ENT_W]   <= ctx_wr_data[wq_pick1*ENT_W+:ENT_W];
        wq_ctx_q[CTX_W+:CTX_W]    <= wq_pick1;
        wq_take_q[TAKE_W+:TAKE_W] <= ctx_wr_take[wq_pick1*TAKE_W+:TAKE_W];
        wq_file_q[1]              <= ctx_wr_file[wq_pick1];
      end else if (wq_grant[1]) begin
        wq_valid_q[1]             <= 1'b0;
        wq_unlock_q[1]            <= 1'b0;
        wq_entry_q[IDX_W+:IDX_W]  <= {IDX_W{1'b0}};
        wq_data_q[ENT_W+:ENT_W]   <= {ENT_W{1'b0}};
        wq_ctx_q[CTX_W+:CTX_W]    <= {CTX_W{1'b0}};
        wq_take_q[TAKE_W+:TAKE_W] <= {TAKE_W{1'b0}};
        wq_file_q[1]              <= 1'b0;
      end
    end
  end

  // Table port fields, zero while no request is held
  assign bld_req_valid_o = {wq_valid_q, rq_valid_q};
  assign bld_req_write_o = {wq_valid_q, {RD_PORTS{1'b0}}};
  assign bld_req_lock_o = {{WR_PORTS{1'b0}}, rq_lock_q};
  assign bld_req_unlock_o = {wq_unlock_q, {RD_PORTS{1'b0}}};
  assign bld_req_entry_o = {wq_entry_q, rq_entry_q};
  assign bld_req_tag_o = {
    {(WR_PORTS * TAG_W) {1'b0}},
    {(TAG_W - CTX_W) {1'b0}},
    rq_ctx_q[CTX_W+:CTX_W],
    {(TAG_W - CTX_W) {1'b0}},
    rq_ctx_q[0+:CTX_W]
  };
  assign bld_req_wdata_o = {
    {(SLOT_W - ENT_W) {1'b0}},
    wq_wdata[ENT_W+:ENT_W],
    {(SLOT_W - ENT_W) {1'b0}},
    wq_wdata[0+:ENT_W],
    {(RD_PORTS * SLOT_W) {1'b0}}
  };

  // ==========================================================================
  // Entry files
  // ==========================================================================

  assign ent_wr_ctx = rsp_ctx;

  genvar file;
  generate
    for (file = 0; file < RD_PORTS; file = file + 1) begin : g_ent_wr
      assign ent_wr_en[file] = rsp_valid[file] && ctx_keep[rsp_ctx[file*CTX_W+:CTX_W]];
    end
  endgenerate

  omq_join_bld_ent u_ent (
    .clk       (clk),
    .wr_en_i   (ent_wr_en),
    .wr_ctx_i  (ent_wr_ctx),
    .wr_data_i (rsp_data),
    .wq_any_i  (wq_any),
    .wq_valid_i(wq_valid_q),
    .wq_grant_i(wq_grant),
    .wq_ctx_i  (wq_ctx_q),
    .wq_pick_i ({wq_pick1, wq_pick0}),
    .wq_take_i (wq_take_q),
    .wq_file_i (wq_file_q),
    .wq_data_i (wq_data_q),
    .wq_wdata_o(wq_wdata)
  );

  // ==========================================================================
  // Responses
  // ==========================================================================

  omq_join_bld_rsp u_rsp (
    .clk            (clk),
    .rst_n          (rst_n),
    .own_i          (bld_run_a_q || bld_run_b_q || bld_drain_q),
    .tbl_rsp_valid_i(tbl_rsp_valid_i),
    .tbl_rsp_tag_i  (tbl_rsp_tag_i),
    .tbl_rsp_data_i (tbl_rsp_data_i),
    .ctx_key_i      (ctx_key),
    .busy_o         (rsp_busy),
    .rsp_valid_o    (rsp_valid),
    .rsp_ctx_o      (rsp_ctx),
    .rsp_data_o     (rsp_data),
    .rsp_eq_o       (rsp_eq)
  );

  assign bld_busy_o = bld_busy;

endmodule
