// ============================================================================
// omq_join_prb.v : join probe engine and output stage
// ============================================================================

module omq_join_prb (
  clk,
  rst_n,
  prb_jtype_i,
  prb_start_i,
  prb_flush_i,
  prb_done_o,
  prb_ack_o,
  prb_busy_o,
  hsh_key_valid_i,
  hsh_key_lanes_i,
  hsh_key_hash_i,
  hsh_key_data_i,
  hsh_key_null_i,
  hsh_key_row_i,
  hsh_key_last_i,
  prb_key_ready_o,
  prb_req_valid_o,
  prb_req_entry_o,
  prb_req_tag_o,
  tbl_req_ready_i,
  tbl_rsp_valid_i,
  tbl_rsp_tag_i,
  tbl_rsp_data_i,
  snk_rec_valid_o,
  snk_rec_data_o,
  snk_rec_bytes_o,
  snk_rec_count_o,
  snk_rec_ready_i
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer CTX = OMQ_PROBE_CTX;
  localparam integer CTX_W = OMQ_PROBE_CTX_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer ENT_W = OMQ_TBL_ENTRY_W;
  localparam integer KEY_W = OMQ_KEY_W;
  localparam integer ROW_W = OMQ_ROW_W;
  localparam integer FP_W = OMQ_FP_W;
  localparam integer NULL_W = OMQ_KEY_NULL_W;
  localparam integer LAT = OMQ_TBL_RD_LAT;
  localparam integer NULL_DEPTH = 4;
  localparam integer NULL_PTR_W = 2;
  localparam integer NULL_CNT_W = 3;
  localparam integer NULL_ROOM = NULL_DEPTH - OMQ_KEY_LANES;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  localparam [1:0] KIND_HOME = 2'd0;

  input wire clk;
  input wire rst_n;
  input wire [1:0] prb_jtype_i;
  input wire prb_start_i;
  input wire prb_flush_i;
  output wire prb_done_o;
  output wire prb_ack_o;
  output wire prb_busy_o;
  input wire hsh_key_valid_i;
  input wire [LANES-1:0] hsh_key_lanes_i;
  input wire [LANES*OMQ_HASH_W-1:0] hsh_key_hash_i;
  input wire [LANES*KEY_W-1:0] hsh_key_data_i;
  input wire [LANES*NULL_W-1:0] hsh_key_null_i;
  input wire [LANES*ROW_W-1:0] hsh_key_row_i;
  input wire hsh_key_last_i;
  output wire prb_key_ready_o;
  output wire [PORTS-1:0] prb_req_valid_o;
  output wire [PORTS*IDX_W-1:0] prb_req_entry_o;
  output wire [PORTS*TAG_W-1:0] prb_req_tag_o;
  input wire [PORTS-1:0] tbl_req_ready_i;
  input wire [PORTS-1:0] tbl_rsp_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Tags carry the context in their low bits
  input wire [PORTS*TAG_W-1:0] tbl_rsp_tag_i;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // Probe reads never ask for a pair, so only the first entry is used
  input wire [PORTS*OMQ_TBL_PAIR_W-1:0] tbl_rsp_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire snk_rec_valid_o;
  output wire [OMQ_DATA_W-1:0] snk_rec_data_o;
  output wire [OMQ_REC_BYTES_W-1:0] snk_rec_bytes_o;
  output wire [OMQ_REC_COUNT_W-1:0] snk_rec_count_o;
  input wire snk_rec_ready_i;

  // --------------------------------------------------------------------------
  // Phase state
  // --------------------------------------------------------------------------

  reg  [    1:0] prb_state_q;
  reg            prb_done_q;
  reg            prb_ack_q;
  reg  [LAT-1:0] prb_grant_hist_q;
  wire           prb_grant;
  wire           prb_req_busy;
  wire           prb_engine_idle;
  wire           prb_out_idle;
  wire           prb_key_take;
  wire           prb_clear;

  assign prb_clear = prb_flush_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_state_q      <= ST_IDLE;
      prb_done_q       <= 1'b0;
      prb_ack_q        <= 1'b0;
      prb_grant_hist_q <= {LAT{1'b0}};
    end else begin
      prb_done_q       <= 1'b0;
      prb_ack_q        <= 1'b0;
      prb_grant_hist_q <= {prb_grant_hist_q[LAT-2:0], prb_grant};
      if (prb_flush_i) begin
        prb_state_q <= ST_FLUSH;
      end else begin
        case (prb_state_q)
          ST_IDLE: begin
            if (prb_start_i) prb_state_q <= ST_RUN;
          end
          ST_RUN: begin
            if (prb_key_take && hsh_key_last_i) prb_state_q <= ST_DRAIN;
          end
          ST_DRAIN: begin
            if (prb_engine_idle && prb_out_idle) begin
              prb_state_q <= ST_IDLE;
              prb_done_q  <= 1'b1;
            end
          end
          default: begin
            // Reads granted before the flush still return data
            if ((prb_grant_hist_q == {LAT{1'b0}}) && !prb_req_busy) begin
              prb_state_q <= ST_IDLE;
              prb_ack_q   <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign prb_done_o = prb_done_q;
  assign prb_ack_o  = prb_ack_q;

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------

  reg  [        CTX-1:0] ctx_free_q;
  reg  [        CTX-1:0] ctx_match_q;
  reg  [        CTX-1:0] ctx_end_q;
  reg  [        CTX-1:0] ctx_hit_q;
  reg  [        CTX-1:0] ctx_read_q;
  reg  [        CTX-1:0] ctx_dir1_pend_q;
  reg  [            1:0] ctx_kind_q         [  0:CTX-1];
  reg  [      KEY_W-1:0] ctx_key_q          [  0:CTX-1];
  reg  [       FP_W-1:0] ctx_fp_q           [  0:CTX-1];
  reg  [      ROW_W-1:0] ctx_row_q          [  0:CTX-1];
  reg  [      ROW_W-1:0] ctx_build_q        [  0:CTX-1];
  reg  [      IDX_W-1:0] ctx_read_entry_q   [  0:CTX-1];
  reg  [      IDX_W-1:0] ctx_dir1_ptr_q     [  0:CTX-1];

  // --------------------------------------------------------------------------
  // Key stream intake
  // --------------------------------------------------------------------------

  wire [      CTX_W-1:0] alloc_first;
  wire                   alloc_first_valid;
  wire [      CTX_W-1:0] alloc_second;
  wire                   alloc_second_valid;
  wire [      LANES-1:0] in_null;
  wire [      LANES-1:0] in_probe;
  wire [      LANES-1:0] in_bypass;
  wire [      CTX_W-1:0] in_ctx             [0:LANES-1];
  wire [      LANES-1:0] home_push;
  wire [LANES*CTX_W-1:0] home_ctx;
  wire [LANES*IDX_W-1:0] home_entry;
  wire                   null_room;

  omq_join_prb_pick u_alloc_pick (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_i         (ctx_free_q),
    .take_i        (2'b00),
    .first_idx_o   (alloc_first),
    .first_valid_o (alloc_first_valid),
    .second_idx_o  (alloc_second),
    .second_valid_o(alloc_second_valid)
  );

  assign prb_key_ready_o = (prb_state_q == ST_RUN) && alloc_first_valid && alloc_second_valid &&
                           null_room;
  assign prb_key_take = hsh_key_valid_i && prb_key_ready_o;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign in_null[g]   = |hsh_key_null_i[g*NULL_W+:NULL_W];
      assign in_probe[g]  = prb_key_take && hsh_key_lanes_i[g] && !in_null[g];
      assign in_bypass[g] = prb_key_take && hsh_key_lanes_i[g] && in_null[g];
    end
  endgenerate

  assign in_ctx[0] = alloc_first;
  assign in_ctx[1] = in_probe[0] ? alloc_second : alloc_first;

  // Home reads in row order, packed to the low push lane
  assign home_push = {&in_probe, |in_probe};
  assign home_ctx[0+:CTX_W] = in_probe[0] ? in_ctx[0] : in_ctx[1];
  assign home_ctx[CTX_W+:CTX_W] = in_ctx[1];
  assign home_entry[0+:IDX_W]      = in_probe[0] ?
      hsh_key_hash_i[OMQ_HASH_HOME_LO+:IDX_W] :
      hsh_key_hash_i[OMQ_HASH_W+OMQ_HASH_HOME_LO+:IDX_W];
  assign home_entry[IDX_W+:IDX_W] = hsh_key_hash_i[OMQ_HASH_W+OMQ_HASH_HOME_LO+:IDX_W];

  // --------------------------------------------------------------------------
  // Null-key rows
  // --------------------------------------------------------------------------

  reg  [     ROW_W-1:0] null_mem_q    [0:NULL_DEPTH-1];
  reg  [NULL_PTR_W-1:0] null_wr_ptr_q;
  reg  [NULL_PTR_W-1:0] null_rd_ptr_q;
  reg  [NULL_CNT_W-1:0] null_count_q;
  wire [NULL_CNT_W-1:0] null_pushes;
  wire [NULL_CNT_W-1:0] null_pops;
  wire [     ROW_W-1:0] null_head0;
  wire [     ROW_W-1:0] null_head1;
  wire [     ROW_W-1:0] null_row0;

  assign null_room = null_count_q <= NULL_ROOM[NULL_CNT_W-1:0];
  assign null_pushes = {{(NULL_CNT_W - 1) {1'b0}}, in_bypass[0]} +
                       {{(NULL_CNT_W - 1) {1'b0}}, in_bypass[1]};
  assign null_head0 = null_mem_q[null_rd_ptr_q];
  assign null_head1 = null_mem_q[null_rd_ptr_q+1'b1];
  assign null_row0 = in_bypass[0] ? hsh_key_row_i[0+:ROW_W] : hsh_key_row_i[ROW_W+:ROW_W];

  always @(posedge clk) begin
    if (|in_bypass) begin
      null_mem_q[null_wr_ptr_q] <= null_row0;
    end
    if (&in_bypass) begin
      null_mem_q[null_wr_ptr_q+1'b1] <= hsh_key_row_i[ROW_W+:ROW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      null_wr_ptr_q <= {NULL_PTR_W{1'b0}};
      null_rd_ptr_q <= {NULL_PTR_W{1'b0}};
      null_count_q  <= {NULL_CNT_W{1'b0}};
    end else if (prb_clear) begin
      null_wr_ptr_q <= {NULL_PTR_W{1'b0}};
      null_rd_ptr_q <= {NULL_PTR_W{1'b0}};
      null_count_q  <= {NULL_CNT_W{1'b0}};
    end else begin
      null_wr_ptr_q <= null_wr_ptr_q + null_pushes[NULL_PTR_W-1:0];
      null_rd_ptr_q <= null_rd_ptr_q + null_pops[NULL_PTR_W-1:0];
      null_count_q  <= null_count_q + null_pushes - null_pops;
    end
  end

  // --------------------------------------------------------------------------
  // Table reads
  // --------------------------------------------------------------------------

  wire [CTX_W-1:0] fu_first;
  wire             fu_first_valid;
  wire [CTX_W-1:0] fu_second;
  wire             fu_second_valid;
  wire [LANES-1:0] fu_take;
  wire [LANES-1:0] fu_free;

  // A chain read after a match waits until that match has left the context
  omq_join_prb_pick u_read_pick (
    .clk           (clk),
    .rst_n         (rst_n),
    .req_i         (ctx_read_q & ~ctx_match_q),
    .take_i        (fu_take),
    .first_idx_o   (fu_first),
    .first_valid_o (fu_first_valid),
    .second_idx_o  (fu_second),
    .second_valid_o(fu_second_valid)
  );

  omq_join_prb_req u_req (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear_i        (prb_clear),
    .home_push_i    (home_push),
    .home_ctx_i     (home_ctx),
    .home_entry_i   (home_entry),
    .fu_valid_i     ({fu_first_valid && fu_second_valid, fu_first_valid}),
    .fu_ctx_i       ({fu_second, fu_first}),
    .fu_entry_i     ({ctx_read_entry_q[fu_second], ctx_read_entry_q[fu_first]}),
    .tbl_req_ready_i(tbl_req_ready_i),
    .req_valid_o    (prb_req_valid_o),
    .req_entry_o    (prb_req_entry_o),
    .req_tag_o      (prb_req_tag_o),
    .grant_o        (prb_grant),
    .busy_o         (prb_req_busy)
  );

  // Follow-ups load on ports 0 and 1 in order wherever the slot is free. The
  // take is decoded here from the ready rather than in u_req, so that it does
  // not wait on the buffering of the ready inside u_req.
  assign fu_free    = ~prb_req_valid_o[LANES-1:0] | tbl_req_ready_i[LANES-1:0];
  assign fu_take[0] = fu_first_valid && (|fu_free);
  assign fu_take[1] = fu_first_valid && fu_second_valid && (&fu_free);

  // --------------------------------------------------------------------------
  // Table responses
  // --------------------------------------------------------------------------

  wire [PORTS-1:0] rsp_take;
  reg  [PORTS-1:0] rsp_valid_q;
  reg  [CTX_W-1:0] rsp_ctx_q      [0:PORTS-1];
  reg  [ENT_W-1:0] rsp_entry_q    [0:PORTS-1];
  wire [PORTS-1:0] dec_match;
  wire [PORTS-1:0] dec_end;
  wire [PORTS-1:0] dec_read;
  wire [PORTS-1:0] dec_dir1_set;
  wire [PORTS-1:0] dec_dir1_pend;
  wire [ROW_W-1:0] dec_build      [0:PORTS-1];
  wire [IDX_W-1:0] dec_entry      [0:PORTS-1];
  wire [      1:0] dec_kind       [0:PORTS-1];
  wire [IDX_W-1:0] dec_dir1_ptr   [0:PORTS-1];
  wire             dec_stop_first;

  // Semi and anti joins only need to know whether a row matched
  assign dec_stop_first = prb_jtype_i[1];

  assign rsp_take = tbl_rsp_valid_i &
                    {PORTS{!prb_clear && (prb_state_q != ST_FLUSH) && (prb_state_q != ST_IDLE)}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= {PORTS{1'b0}};
    end else begin
      rsp_valid_q <= rsp_take;
    end
  end

  // The key compare of a port keeps its inputs outside PROBE, where the
  // build reads answer on the same ports
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_rsp
      always @(posedge clk) begin
        if (rsp_take[g]) begin
          rsp_ctx_q[g]   <= tbl_rsp_tag_i[g*TAG_W+:CTX_W];
          rsp_entry_q[g] <= tbl_rsp_data_i[g*OMQ_TBL_PAIR_W+:ENT_W];
        end
      end

      omq_join_prb_dec u_dec (
        .kind_i      (ctx_kind_q[rsp_ctx_q[g]]),
        .stop_first_i(dec_stop_first),
        .key_i       (ctx_key_q[rsp_ctx_q[g]]),
        .fp_i        (ctx_fp_q[rsp_ctx_q[g]]),
        .dir1_pend_i (ctx_dir1_pend_q[rsp_ctx_q[g]]),
        .dir1_ptr_i  (ctx_dir1_ptr_q[rsp_ctx_q[g]]),
        .entry_i     (rsp_entry_q[g]),
        .match_o     (dec_match[g]),
        .build_o     (dec_build[g]),
        .end_o       (dec_end[g]),
        .read_o      (dec_read[g]),
        .read_entry_o(dec_entry[g]),
        .read_kind_o (dec_kind[g]),
        .dir1_set_o  (dec_dir1_set[g]),
        .dir1_pend_o (dec_dir1_pend[g]),
        .dir1_ptr_o  (dec_dir1_ptr[g])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Match stream
  // --------------------------------------------------------------------------

  wire    [      LANES-1:0] join_mt_valid;
  wire                      join_mt_ready;
  wire    [      LANES-1:0] join_mt_match;
  wire    [      LANES-1:0] join_mt_end;
  wire    [      LANES-1:0] join_mt_hit;
  wire    [LANES*ROW_W-1:0] join_mt_probe;
  wire    [LANES*ROW_W-1:0] join_mt_build;

  reg     [      LANES-1:0] sel_valid_q;
  reg     [      LANES-1:0] sel_match_q;
  reg     [      LANES-1:0] sel_end_q;
  reg     [      LANES-1:0] sel_hit_q;
  reg     [      LANES-1:0] sel_null_q;
  reg     [LANES*CTX_W-1:0] sel_ctx_q;
  reg     [LANES*ROW_W-1:0] sel_row_q;
  reg     [      CTX_W-1:0] sel_ptr_q;
  reg     [        CTX-1:0] sel_mask;
  wire    [        CTX-1:0] sel_req;
  wire    [      CTX_W-1:0] sel_first;
  wire                      sel_first_valid;
  wire    [      CTX_W-1:0] sel_second;
  wire                      sel_second_valid;
  wire                      sel_load;
  reg     [      LANES-1:0] sel_valid_d;
  reg     [      LANES-1:0] sel_match_d;
  reg     [      LANES-1:0] sel_end_d;
  reg     [      LANES-1:0] sel_hit_d;
  reg     [      LANES-1:0] sel_null_d;
  reg     [LANES*CTX_W-1:0] sel_ctx_d;
  reg     [LANES*ROW_W-1:0] sel_row_d;
  reg     [ NULL_CNT_W-1:0] sel_null_pops;
  reg                       sel_take_second;

  reg     [      LANES-1:0] mt_valid_q;
  reg     [      LANES-1:0] mt_match_q;
  reg     [      LANES-1:0] mt_end_q;
  reg     [      LANES-1:0] mt_hit_q;
  reg     [LANES*ROW_W-1:0] mt_probe_q;
  reg     [LANES*ROW_W-1:0] mt_build_q;
  reg     [LANES*ROW_W-1:0] mt_probe_d;
  reg     [LANES*ROW_W-1:0] mt_build_d;
  wire                      mt_load;
  integer                   lane_sel;
  integer                   lane_mt;

  // Items are picked one cycle and read out of the contexts the next. A
  // context stays untouched while it sits in the select stage, so it is
  // masked from the pick and its flags change only when its lanes move on.
  always @(*) begin
    sel_mask = {CTX{1'b0}};
    for (lane_sel = 0; lane_sel < LANES; lane_sel = lane_sel + 1) begin
      if (sel_valid_q[lane_sel] && !sel_null_q[lane_sel]) begin
        sel_mask[sel_ctx_q[lane_sel*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  assign sel_req = ~ctx_free_q & (ctx_match_q | ctx_end_q) & ~sel_mask;

  omq_join_prb_two #(
    .N    (CTX),
    .IDX_W(CTX_W)
  ) u_sel_pick (
    .req_i         (sel_req),
    .ptr_i         (sel_ptr_q),
    .first_idx_o   (sel_first),
    .first_valid_o (sel_first_valid),
    .second_idx_o  (sel_second),
    .second_valid_o(sel_second_valid)
  );

  assign mt_load  = (mt_valid_q == {LANES{1'b0}}) || join_mt_ready;
  assign sel_load = (sel_valid_q == {LANES{1'b0}}) || mt_load;

  // One lane per context. A context that holds its last match sends the
  // end marker on the same lane. End markers of null-key rows fill what is
  // left.
  always @(*) begin
    sel_valid_d     = {LANES{1'b0}};
    sel_match_d     = {LANES{1'b0}};
    sel_end_d       = {LANES{1'b0}};
    sel_hit_d       = {LANES{1'b0}};
    sel_null_d      = {LANES{1'b0}};
    sel_ctx_d       = {sel_second, sel_first};
    sel_row_d       = {null_head0, null_head0};
    sel_null_pops   = {NULL_CNT_W{1'b0}};
    sel_take_second = 1'b0;

    if (sel_first_valid) begin
      sel_valid_d[0] = 1'b1;
      sel_match_d[0] = ctx_match_q[sel_first];
      sel_end_d[0]   = ctx_end_q[sel_first];
      sel_hit_d[0]   = ctx_hit_q[sel_first];
      if (sel_second_valid) begin
        sel_take_second = 1'b1;
        sel_valid_d[1]  = 1'b1;
        sel_match_d[1]  = ctx_match_q[sel_second];
        sel_end_d[1]    = ctx_end_q[sel_second];
        sel_hit_d[1]    = ctx_hit_q[sel_second];
      end else if (null_count_q != {NULL_CNT_W{1'b0}}) begin
        sel_null_pops  = 1;
        sel_valid_d[1] = 1'b1;
        sel_end_d[1]   = 1'b1;
        sel_null_d[1]  = 1'b1;
      end
    end else if (null_count_q != {NULL_CNT_W{1'b0}}) begin
      sel_null_pops  = 1;
      sel_valid_d[0] = 1'b1;
      sel_end_d[0]   = 1'b1;
      sel_null_d[0]  = 1'b1;
      if (null_count_q != 1) begin
        sel_null_pops           = 2;
        sel_valid_d[1]          = 1'b1;
        sel_end_d[1]            = 1'b1;
        sel_null_d[1]           = 1'b1;
        sel_row_d[ROW_W+:ROW_W] = null_head1;
      end
    end
  end

  assign null_pops = sel_load ? sel_null_pops : {NULL_CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= {LANES{1'b0}};
      sel_ptr_q   <= {CTX_W{1'b0}};
    end else if (prb_clear) begin
      sel_valid_q <= {LANES{1'b0}};
    end else if (sel_load) begin
      sel_valid_q <= sel_valid_d;
      if (sel_take_second) begin
        sel_ptr_q <= sel_second + 1'b1;
      end else if (sel_first_valid) begin
        sel_ptr_q <= sel_first + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sel_load) begin
      sel_match_q <= sel_match_d;
      sel_end_q   <= sel_end_d;
      sel_hit_q   <= sel_hit_d;
      sel_null_q  <= sel_null_d;
      sel_ctx_q   <= sel_ctx_d;
      sel_row_q   <= sel_row_d;
    end
  end

  // Stream register
  always @(*) begin
    for (lane_mt = 0; lane_mt < LANES; lane_mt = lane_mt + 1) begin
      if (sel_null_q[lane_mt]) begin
        mt_probe_d[lane_mt*ROW_W+:ROW_W] = sel_row_q[lane_mt*ROW_W+:ROW_W];
        mt_build_d[lane_mt*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      end else begin
        mt_probe_d[lane_mt*ROW_W+:ROW_W] = ctx_row_q[sel_ctx_q[lane_mt*CTX_W+:CTX_W]];
        mt_build_d[lane_mt*ROW_W+:ROW_W] = ctx_build_q[sel_ctx_q[lane_mt*CTX_W+:CTX_W]];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_valid_q <= {LANES{1'b0}};
    end else if (prb_clear) begin
      mt_valid_q <= {LANES{1'b0}};
    end else if (mt_load) begin
      mt_valid_q <= sel_valid_q;
    end
  end

  always @(posedge clk) begin
    if (mt_load) begin
      mt_match_q <= sel_match_q;
      mt_end_q   <= sel_end_q;
      mt_hit_q   <= sel_hit_q;
      mt_probe_q <= mt_probe_d;
      mt_build_q <= mt_build_d;
    end
  end

  assign join_mt_valid = mt_valid_q;
  assign join_mt_match = mt_match_q;
  assign join_mt_end   = mt_end_q;
  assign join_mt_hit   = mt_hit_q;
  assign join_mt_probe = mt_probe_q;
  assign join_mt_build = mt_build_q;

  // --------------------------------------------------------------------------
  // Context updates
  // --------------------------------------------------------------------------

  integer port;
  integer lane;
  integer port_wr;
  integer lane_wr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_free_q      <= {CTX{1'b1}};
      ctx_match_q     <= {CTX{1'b0}};
      ctx_end_q       <= {CTX{1'b0}};
      ctx_hit_q       <= {CTX{1'b0}};
      ctx_read_q      <= {CTX{1'b0}};
      ctx_dir1_pend_q <= {CTX{1'b0}};
    end else if (prb_clear) begin
      ctx_free_q      <= {CTX{1'b1}};
      ctx_match_q     <= {CTX{1'b0}};
      ctx_end_q       <= {CTX{1'b0}};
      ctx_read_q      <= {CTX{1'b0}};
      ctx_dir1_pend_q <= {CTX{1'b0}};
    end else begin
      // Items sent on the match stream
      for (port = 0; port < LANES; port = port + 1) begin
        if (mt_load && sel_valid_q[port] && !sel_null_q[port]) begin
          ctx_match_q[sel_ctx_q[port*CTX_W+:CTX_W]] <= 1'b0;
          if (sel_end_q[port]) begin
            ctx_end_q[sel_ctx_q[port*CTX_W+:CTX_W]]  <= 1'b0;
            ctx_free_q[sel_ctx_q[port*CTX_W+:CTX_W]] <= 1'b1;
          end
        end
      end

      // Reads placed on a table port
      if (fu_take[0]) ctx_read_q[fu_first] <= 1'b0;
      if (fu_take[1]) ctx_read_q[fu_second] <= 1'b0;

      // Responses
      for (port = 0; port < PORTS; port = port + 1) begin
        if (rsp_valid_q[port]) begin
          if (dec_match[port]) begin
            ctx_match_q[rsp_ctx_q[port]] <= 1'b1;
            ctx_hit_q[rsp_ctx_q[port]]   <= 1'b1;
          end
          if (dec_end[port]) ctx_end_q[rsp_ctx_q[port]] <= 1'b1;
          if (dec_read[port]) ctx_read_q[rsp_ctx_q[port]] <= 1'b1;
          if (dec_dir1_set[port]) ctx_dir1_pend_q[rsp_ctx_q[port]] <= dec_dir1_pend[port];
        end
      end

      // New rows
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (in_probe[lane]) begin
          ctx_free_q[in_ctx[lane]]      <= 1'b0;
          ctx_hit_q[in_ctx[lane]]       <= 1'b0;
          ctx_dir1_pend_q[in_ctx[lane]] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (port_wr = 0; port_wr < PORTS; port_wr = port_wr + 1) begin
      if (rsp_valid_q[port_wr]) begin
        if (dec_match[port_wr]) ctx_build_q[rsp_ctx_q[port_wr]] <= dec_build[port_wr];
        if (dec_read[port_wr]) begin
          ctx_read_entry_q[rsp_ctx_q[port_wr]] <= dec_entry[port_wr];
          ctx_kind_q[rsp_ctx_q[port_wr]]       <= dec_kind[port_wr];
        end
        if (dec_dir1_set[port_wr]) ctx_dir1_ptr_q[rsp_ctx_q[port_wr]] <= dec_dir1_ptr[port_wr];
      end
    end
    for (lane_wr = 0; lane_wr < LANES; lane_wr = lane_wr + 1) begin
      if (in_probe[lane_wr]) begin
        ctx_key_q[in_ctx[lane_wr]]  <= hsh_key_data_i[lane_wr*KEY_W+:KEY_W];
        ctx_fp_q[in_ctx[lane_wr]]   <= hsh_key_hash_i[lane_wr*OMQ_HASH_W+OMQ_HASH_FP_LO+:FP_W];
        ctx_row_q[in_ctx[lane_wr]]  <= hsh_key_row_i[lane_wr*ROW_W+:ROW_W];
        ctx_kind_q[in_ctx[lane_wr]] <= KIND_HOME;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output stage
  // --------------------------------------------------------------------------

  assign prb_engine_idle = (&ctx_free_q) && (null_count_q == {NULL_CNT_W{1'b0}}) &&
                           (sel_valid_q == {LANES{1'b0}}) && (mt_valid_q == {LANES{1'b0}});

  omq_join_out u_out (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear_i        (prb_clear),
    .jtype_i        (prb_jtype_i),
    .mt_valid_i     (join_mt_valid),
    .mt_ready_o     (join_mt_ready),
    .mt_match_i     (join_mt_match),
    .mt_end_i       (join_mt_end),
    .mt_hit_i       (join_mt_hit),
    .mt_probe_i     (join_mt_probe),
    .mt_build_i     (join_mt_build),
    .drain_i        ((prb_state_q == ST_DRAIN) && prb_engine_idle),
    .idle_o         (prb_out_idle),
    .snk_rec_valid_o(snk_rec_valid_o),
    .snk_rec_data_o (snk_rec_data_o),
    .snk_rec_bytes_o(snk_rec_bytes_o),
    .snk_rec_count_o(snk_rec_count_o),
    .snk_rec_ready_i(snk_rec_ready_i)
  );

  assign prb_busy_o = !prb_engine_idle || !prb_out_idle;

endmodule
