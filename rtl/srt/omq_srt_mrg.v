// ============================================================================
// omq_srt_mrg.v : pass plan and run contexts of merge passes
// ============================================================================

module omq_srt_mrg (
  clk,
  rst_n,
  mrg_start_i,
  mrg_stop_i,
  cfg_scratch_i,
  cfg_half_i,
  cfg_cut_i,
  plan_load_i,
  plan_runs_i,
  plan_len_i,
  plan_recs_i,
  mrg_keep_o,
  mrg_scr_base_o,
  mrg_done_o,
  mrg_more_o,
  mrg_idle_o,
  out_scr_count_i,
  out_done_i,
  srt_ctx_valid_o,
  srt_ctx_ready_i,
  srt_ctx_idx_o,
  srt_ctx_addr_o,
  srt_ctx_bytes_o,
  srt_ctx_last_o,
  srt_ctx_end_o,
  rd_rec_valid_i,
  rd_rec_ctx_i,
  rd_rec_data_i,
  rd_rec_last_i,
  srt_rec_pop_o,
  mrg_leaf_valid_o,
  mrg_leaf_end_o,
  mrg_push_valid_o,
  mrg_push_way_o,
  mrg_push_data_o,
  mrg_leaf_clear_o,
  tree_leaf_pop_i,
  tree_out_valid_i,
  tree_out_data_i,
  mrg_tree_ready_o,
  mrg_tree_clear_o,
  mrg_out_valid_o,
  mrg_out_data_o,
  mrg_out_ids_o,
  mrg_out_last_o,
  out_mrg_ready_i
);

  `include "omq_cfg.vh"

  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer WAYS = OMQ_SRT_WAYS;
  localparam integer WAY_W = OMQ_SRT_WAY_W;
  localparam integer RUNS_W = OMQ_SRT_RUNS_W;
  localparam integer RECS_W = OMQ_SRT_RECS_W;
  localparam integer BYTES_W = OMQ_SRT_BYTES_W;
  localparam integer ADDR_W = OMQ_ADDR_W;
  localparam integer REC_SHIFT = 5;
  localparam integer GROUP_SHIFT = 4;

  // Next run length before the cut, wide enough for 16 x L
  localparam integer GROW_W = RECS_W + GROUP_SHIFT;

  localparam [WAY_W-1:0] WAY_ONE = 1;
  localparam integer LAST_WAY = WAYS - 1;
  localparam [WAY_W-1:0] WAY_LAST = LAST_WAY[WAY_W-1:0];
  localparam [RUNS_W-1:0] RUNS_ONE = 1;
  localparam [RUNS_W-1:0] RUNS_GROUP = WAYS[RUNS_W-1:0];

  // Leaf storage: a body of OMQ_SRT_RD_DEPTH records per leaf in one RAM and
  // a stage of four records in front of the tree. The stage is the leaf FIFO
  // of run generation in omq_srt_grp, which this module fills through
  // omq_srt_run and keeps the counts of. A body read takes three cycles from
  // the pop that frees a stage entry to the record in the stage, so three
  // entries keep one leaf moving at one record a cycle.
  localparam integer BODY = OMQ_SRT_RD_DEPTH;
  localparam integer BODY_W = $clog2(BODY);
  localparam integer BODY_CNT_W = BODY_W + 1;
  localparam integer BODY_ADDR_W = WAY_W + BODY_W;
  localparam integer STAGE = OMQ_SRT_CREDITS;
  localparam integer STAGE_CNT_W = 3;
  localparam integer STAGE_LOW = 2;

  localparam [BODY_W-1:0] BODY_PTR_ONE = 1;
  localparam [BODY_CNT_W-1:0] BODY_CNT_ONE = 1;
  localparam [STAGE_CNT_W-1:0] STAGE_CNT_ONE = 1;
  localparam [STAGE_CNT_W-1:0] STAGE_FULL = STAGE[STAGE_CNT_W-1:0];
  localparam [STAGE_CNT_W-1:0] STAGE_URGENT = STAGE_LOW[STAGE_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire mrg_start_i;
  input wire mrg_stop_i;
  input wire [ADDR_W-1:0] cfg_scratch_i;
  input wire [BYTES_W-1:0] cfg_half_i;
  input wire [RECS_W-1:0] cfg_cut_i;
  input wire plan_load_i;
  input wire [RUNS_W-1:0] plan_runs_i;
  input wire [RECS_W-1:0] plan_len_i;
  input wire [RECS_W-1:0] plan_recs_i;
  output wire [RECS_W-1:0] mrg_keep_o;
  output wire [ADDR_W-1:0] mrg_scr_base_o;
  output wire mrg_done_o;
  output wire mrg_more_o;
  output wire mrg_idle_o;
  input wire [RECS_W-1:0] out_scr_count_i;
  input wire out_done_i;
  output wire srt_ctx_valid_o;
  input wire srt_ctx_ready_i;
  output wire [WAY_W-1:0] srt_ctx_idx_o;
  output wire [ADDR_W-1:0] srt_ctx_addr_o;
  output wire [BYTES_W-1:0] srt_ctx_bytes_o;
  output wire srt_ctx_last_o;
  output wire srt_ctx_end_o;
  input wire rd_rec_valid_i;
  input wire [WAY_W-1:0] rd_rec_ctx_i;
  input wire [REC_W-1:0] rd_rec_data_i;
  input wire rd_rec_last_i;
  output wire [WAYS-1:0] srt_rec_pop_o;
  output wire [WAYS-1:0] mrg_leaf_valid_o;
  output wire [WAYS-1:0] mrg_leaf_end_o;
  output wire mrg_push_valid_o;
  output wire [WAY_W-1:0] mrg_push_way_o;
  output wire [REC_W-1:0] mrg_push_data_o;
  output wire mrg_leaf_clear_o;
  input wire [WAYS-1:0] tree_leaf_pop_i;
  input wire tree_out_valid_i;
  input wire [REC_W-1:0] tree_out_data_i;
  output wire mrg_tree_ready_o;
  output wire mrg_tree_clear_o;
  output wire mrg_out_valid_o;
  output wire [REC_W-1:0] mrg_out_data_o;
  output wire mrg_out_ids_o;
  output wire mrg_out_last_o;
  input wire out_mrg_ready_i;

  // Pass plan
  reg     [     RUNS_W-1:0] plan_runs_q;
  reg     [     RECS_W-1:0] plan_len_q;
  reg     [     RECS_W-1:0] plan_recs_q;
  reg                       plan_half_q;
  reg     [     RECS_W-1:0] plan_next_len_q;
  reg                       plan_final_q;
  reg     [     RUNS_W-1:0] plan_groups_q;
  wire    [     GROW_W-1:0] plan_grow;
  wire    [     RUNS_W-1:0] plan_groups;

  // Pass state
  reg                       pass_run_q;
  reg     [     RECS_W-1:0] pass_rem_q;
  reg     [     ADDR_W-1:0] pass_addr_q;
  reg     [      WAY_W-1:0] pass_idx_q;
  reg                       pass_sent_q;
  reg                       pass_end_sent_q;
  reg                       pass_out_done_q;
  reg                       pass_done_q;
  reg                       group_sent_q;
  reg                       group_merge_q;
  reg                       group_clear_q;
  wire    [    BYTES_W-1:0] pass_run_bytes;
  wire    [     ADDR_W-1:0] pass_in_base;
  wire    [     ADDR_W-1:0] pass_out_base;
  wire                      pass_short;

  // Context port
  reg                       ctx_valid_q;
  reg     [      WAY_W-1:0] ctx_idx_q;
  reg     [     ADDR_W-1:0] ctx_addr_q;
  reg     [    BYTES_W-1:0] ctx_bytes_q;
  reg                       ctx_last_q;
  reg                       ctx_end_q;
  wire                      ctx_free;
  wire                      ctx_load;
  wire                      ctx_load_end;

  // Leaves
  reg     [       WAYS-1:0] leaf_done_q;
  reg     [       WAYS-1:0] leaf_pop_q;
  wire    [       WAYS-1:0] leaf_push;
  wire    [       WAYS-1:0] leaf_pop;
  wire                      leaf_clear;
  wire                      out_take;

  // Leaf bodies and their reads
  wire    [       WAYS-1:0] body_cand;
  wire    [       WAYS-1:0] body_urgent;
  wire    [       WAYS-1:0] body_pick;
  wire                      body_read;
  reg     [      WAY_W-1:0] body_read_way;
  reg     [     BODY_W-1:0] body_read_ptr;
  reg     [      WAY_W-1:0] body_write_way;
  reg     [     BODY_W-1:0] body_write_ptr;
  wire    [WAYS*BODY_W-1:0] body_rd_ptr;
  wire    [WAYS*BODY_W-1:0] body_wr_ptr;
  reg                       ret_valid_q;
  reg     [      WAY_W-1:0] ret_way_q;
  wire    [      REC_W-1:0] ret_data;
  integer                   sel;

  // ==========================================================================
  // Pass plan
  // ==========================================================================

  // Groups of the pass, ceil(R / 16)
  assign plan_groups = (plan_runs_q >> GROUP_SHIFT) +
                       ((plan_runs_q[GROUP_SHIFT-1:0] != {GROUP_SHIFT{1'b0}}) ? RUNS_ONE :
                        {RUNS_W{1'b0}});
  assign plan_grow = {plan_len_q, {GROUP_SHIFT{1'b0}}};

  // The plan of the next pass is taken at the end of each pass from the pass
  // itself, and from RUN_GEN through plan_load_i
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_runs_q <= {RUNS_W{1'b0}};
      plan_len_q  <= {RECS_W{1'b0}};
      plan_recs_q <= {RECS_W{1'b0}};
      plan_half_q <= 1'b0;
    end else if (plan_load_i) begin
      plan_runs_q <= plan_runs_i;
      plan_len_q  <= plan_len_i;
      plan_recs_q <= plan_recs_i;
      plan_half_q <= 1'b0;
    end else if (pass_done_q) begin
      plan_runs_q <= plan_groups_q;
      plan_len_q  <= plan_next_len_q;
      plan_recs_q <= out_scr_count_i;
      plan_half_q <= !plan_half_q;
    end
  end

  // Derived figures are registered, since the plan settles long before the
  // next phase starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_next_len_q <= {RECS_W{1'b0}};
      plan_final_q    <= 1'b0;
      plan_groups_q   <= {RUNS_W{1'b0}};
    end else begin
      plan_next_len_q <= (plan_grow < {{GROUP_SHIFT{1'b0}}, cfg_cut_i}) ?
                         plan_grow[RECS_W-1:0] : cfg_cut_i;
      plan_final_q <= plan_runs_q <= RUNS_GROUP;
      plan_groups_q <= plan_groups;
    end
  end

  assign mrg_keep_o = plan_next_len_q;
  assign pass_in_base   = cfg_scratch_i + (plan_half_q ? {{(ADDR_W - BYTES_W) {1'b0}}, cfg_half_i} :
                                           {ADDR_W{1'b0}});
  assign pass_out_base  = cfg_scratch_i + (plan_half_q ? {ADDR_W{1'b0}} :
                                           {{(ADDR_W - BYTES_W) {1'b0}}, cfg_half_i});
  assign mrg_scr_base_o = pass_out_base;

  // ==========================================================================
  // Context entries
  // ==========================================================================

  // Entries of a group go out back to back. The next group waits for the
  // tree clear, because omq_rd grants a full leaf of fresh credits with each
  // entry and the leaf must be empty by then.
  assign ctx_free = !ctx_valid_q || srt_ctx_ready_i;
  assign ctx_load = pass_run_q && ctx_free && !group_sent_q && !pass_sent_q;
  assign ctx_load_end   = pass_run_q && ctx_free && pass_sent_q && !group_merge_q &&
                          !group_clear_q && !pass_end_sent_q;
  assign pass_short = pass_rem_q <= plan_len_q;
  assign pass_run_bytes = pass_short ? {pass_rem_q, {REC_SHIFT{1'b0}}} :
                                       {plan_len_q, {REC_SHIFT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      ctx_idx_q   <= {WAY_W{1'b0}};
      ctx_addr_q  <= {ADDR_W{1'b0}};
      ctx_bytes_q <= {BYTES_W{1'b0}};
      ctx_last_q  <= 1'b0;
      ctx_end_q   <= 1'b0;
    end else if (mrg_stop_i) begin
      ctx_valid_q <= 1'b0;
      ctx_idx_q   <= {WAY_W{1'b0}};
      ctx_addr_q  <= {ADDR_W{1'b0}};
      ctx_bytes_q <= {BYTES_W{1'b0}};
      ctx_last_q  <= 1'b0;
      ctx_end_q   <= 1'b0;
    end else if (ctx_load) begin
      ctx_valid_q <= 1'b1;
      ctx_idx_q   <= pass_idx_q;
      ctx_addr_q  <= pass_addr_q;
      ctx_bytes_q <= pass_run_bytes;
      ctx_last_q  <= pass_short || pass_idx_q == WAY_LAST;
      ctx_end_q   <= 1'b0;
    end else if (ctx_load_end) begin
      ctx_valid_q <= 1'b1;
      ctx_idx_q   <= {WAY_W{1'b0}};
      ctx_addr_q  <= {ADDR_W{1'b0}};
      ctx_bytes_q <= {BYTES_W{1'b0}};
      ctx_last_q  <= 1'b0;
      ctx_end_q   <= 1'b1;
    end else if (srt_ctx_ready_i) begin
      ctx_valid_q <= 1'b0;
    end
  end

  assign srt_ctx_valid_o = ctx_valid_q;
  assign srt_ctx_idx_o   = ctx_idx_q;
  assign srt_ctx_addr_o  = ctx_addr_q;
  assign srt_ctx_bytes_o = ctx_bytes_q;
  assign srt_ctx_last_o  = ctx_last_q;
  assign srt_ctx_end_o   = ctx_end_q;

  // ==========================================================================
  // Pass and group sequence
  // ==========================================================================

  assign out_take        = group_merge_q && tree_out_valid_i && out_mrg_ready_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_run_q      <= 1'b0;
      pass_rem_q      <= {RECS_W{1'b0}};
      pass_addr_q     <= {ADDR_W{1'b0}};
      pass_idx_q      <= {WAY_W{1'b0}};
      pass_sent_q     <= 1'b0;
      pass_end_sent_q <= 1'b0;
      pass_out_done_q <= 1'b0;
      pass_done_q     <= 1'b0;
      group_sent_q    <= 1'b0;
      group_merge_q   <= 1'b0;
      group_clear_q   <= 1'b0;
    end else if (mrg_stop_i) begin
      pass_run_q      <= 1'b0;
      pass_rem_q      <= {RECS_W{1'b0}};
      pass_addr_q     <= {ADDR_W{1'b0}};
      pass_idx_q      <= {WAY_W{1'b0}};
      pass_sent_q     <= 1'b0;
      pass_end_sent_q <= 1'b0;
      pass_out_done_q <= 1'b0;
      pass_done_q     <= 1'b0;
      group_sent_q    <= 1'b0;
      group_merge_q   <= 1'b0;
      group_clear_q   <= 1'b0;
    end else if (mrg_start_i) begin
      pass_run_q      <= 1'b1;
      pass_rem_q      <= plan_recs_q;
      pass_addr_q     <= pass_in_base;
      pass_idx_q      <= {WAY_W{1'b0}};
      pass_sent_q     <= 1'b0;
      pass_end_sent_q <= 1'b0;
      pass_out_done_q <= 1'b0;
      pass_done_q     <= 1'b0;
      group_sent_q    <= 1'b0;
      group_merge_q   <= 1'b1;
      group_clear_q   <= 1'b0;
    end else begin
      pass_done_q   <= 1'b0;
      group_clear_q <= 1'b0;

      // Run walk, subtract and add only
      if (ctx_load) begin
        pass_rem_q <= pass_short ? {RECS_W{1'b0}} : pass_rem_q - plan_len_q;
        pass_addr_q <= pass_addr_q + {{(ADDR_W - RECS_W - REC_SHIFT) {1'b0}}, plan_len_q,
                                      {REC_SHIFT{1'b0}}};
        pass_idx_q <= pass_idx_q + WAY_ONE;
        if (pass_short || pass_idx_q == WAY_LAST) begin
          group_sent_q <= 1'b1;
          pass_idx_q   <= {WAY_W{1'b0}};
        end
        if (pass_short) begin
          pass_sent_q <= 1'b1;
        end
      end

      // The end marker at the root closes the group
      if (out_take && tree_out_data_i[OMQ_SRT_END_BIT]) begin
        group_merge_q <= 1'b0;
        group_clear_q <= 1'b1;
      end

      if (group_clear_q) begin
        group_sent_q  <= 1'b0;
        group_merge_q <= !pass_sent_q;
      end

      if (ctx_load_end) begin
        pass_end_sent_q <= 1'b1;
      end

      if (out_done_i) begin
        pass_out_done_q <= 1'b1;
      end

      if (pass_run_q && pass_out_done_q && pass_end_sent_q && ctx_free) begin
        pass_run_q  <= 1'b0;
        pass_done_q <= 1'b1;
      end
    end
  end

  assign mrg_done_o = pass_done_q;
  assign mrg_more_o = !plan_final_q;
  assign mrg_idle_o = !pass_run_q;

  // ==========================================================================
  // Leaves
  // ==========================================================================

  // A context left out of a short group has no source, so its leaf is done
  // from the group's last entry on
  always @(posedge clk or negedge rst_n) begin : p_done
    integer way;
    if (!rst_n) begin
      leaf_done_q <= {WAYS{1'b0}};
    end else if (mrg_stop_i || mrg_start_i || group_clear_q) begin
      leaf_done_q <= {WAYS{1'b0}};
    end else begin
      for (way = 0; way < WAYS; way = way + 1) begin
        if ((leaf_push[way] && rd_rec_last_i) || (ctx_load && pass_short && way > pass_idx_q)) begin
          leaf_done_q[way] <= 1'b1;
        end
      end
    end
  end

  // Credit return is registered, which the entries of a leaf cover
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_pop_q <= {WAYS{1'b0}};
    end else if (mrg_stop_i) begin
      leaf_pop_q <= {WAYS{1'b0}};
    end else begin
      leaf_pop_q <= leaf_pop;
    end
  end

  assign srt_rec_pop_o = leaf_pop_q;
  assign leaf_pop = tree_leaf_pop_i;
  assign leaf_clear = mrg_stop_i || mrg_start_i || group_clear_q;

  // Body read pick, a leaf with at most one staged record first. The pick
  // sees registered counts only, so it stays off the tree's pop chain.
  assign body_pick = (|body_urgent) ? (body_urgent & ~(body_urgent - {{(WAYS - 1) {1'b0}}, 1'b1})) :
                                      (body_cand & ~(body_cand - {{(WAYS - 1) {1'b0}}, 1'b1}));
  assign body_read = |body_cand && !leaf_clear;

  always @(*) begin
    body_read_way  = {WAY_W{1'b0}};
    body_read_ptr  = {BODY_W{1'b0}};
    body_write_way = rd_rec_ctx_i;
    body_write_ptr = {BODY_W{1'b0}};
    for (sel = 0; sel < WAYS; sel = sel + 1) begin
      if (body_pick[sel]) begin
        body_read_way = body_read_way | sel[WAY_W-1:0];
        body_read_ptr = body_read_ptr | body_rd_ptr[sel*BODY_W+:BODY_W];
      end
      if (rd_rec_ctx_i == sel[WAY_W-1:0]) begin
        body_write_ptr = body_write_ptr | body_wr_ptr[sel*BODY_W+:BODY_W];
      end
    end
  end

  omq_ram_1r1w #(
    .WIDTH (REC_W),
    .DEPTH (WAYS * BODY),
    .ADDR_W(BODY_ADDR_W)
  ) u_body (
    .clk      (clk),
    .wr_en_i  (|leaf_push),
    .wr_addr_i({body_write_way, body_write_ptr}),
    .wr_data_i(rd_rec_data_i),
    .rd_en_i  (body_read),
    .rd_addr_i({body_read_way, body_read_ptr}),
    .rd_data_o(ret_data)
  );

  // Read data lands in the leaf FIFO one cycle after the read, in read order
  // per leaf. A clear drops a read still on its way.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_way_q   <= {WAY_W{1'b0}};
    end else begin
      ret_valid_q <= body_read;
      ret_way_q   <= body_read_way;
    end
  end

  genvar way_idx;
  generate
    for (way_idx = 0; way_idx < WAYS; way_idx = way_idx + 1) begin : g_leaf
      localparam [WAY_W-1:0] WAY = way_idx;

      reg  [     BODY_W-1:0] body_wr_q;
      reg  [     BODY_W-1:0] body_rd_q;
      reg  [ BODY_CNT_W-1:0] body_count_q;
      reg  [STAGE_CNT_W-1:0] stage_held_q;
      reg  [STAGE_CNT_W-1:0] stage_ready_q;
      wire                   read;
      wire                   land;
      wire                   empty;

      assign leaf_push[way_idx] = rd_rec_valid_i && rd_rec_ctx_i == WAY && pass_run_q;
      assign read = body_read && body_pick[way_idx];
      assign land = ret_valid_q && ret_way_q == WAY && !leaf_clear;

      // Held counts staged records and reads on their way, ready the staged
      // records alone
      assign body_cand[way_idx] = (body_count_q != {BODY_CNT_W{1'b0}}) &&
                                  (stage_held_q != STAGE_FULL);
      assign body_urgent[way_idx] = body_cand[way_idx] && (stage_held_q < STAGE_URGENT);
      assign body_rd_ptr[way_idx*BODY_W+:BODY_W] = body_rd_q;
      assign body_wr_ptr[way_idx*BODY_W+:BODY_W] = body_wr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          body_wr_q     <= {BODY_W{1'b0}};
          body_rd_q     <= {BODY_W{1'b0}};
          body_count_q  <= {BODY_CNT_W{1'b0}};
          stage_held_q  <= {STAGE_CNT_W{1'b0}};
          stage_ready_q <= {STAGE_CNT_W{1'b0}};
        end else if (leaf_clear) begin
          body_wr_q     <= {BODY_W{1'b0}};
          body_rd_q     <= {BODY_W{1'b0}};
          body_count_q  <= {BODY_CNT_W{1'b0}};
          stage_held_q  <= {STAGE_CNT_W{1'b0}};
          stage_ready_q <= {STAGE_CNT_W{1'b0}};
        end else begin
          if (leaf_push[way_idx]) begin
            body_wr_q <= body_wr_q + BODY_PTR_ONE;
          end
          if (read) begin
            body_rd_q <= body_rd_q + BODY_PTR_ONE;
          end
          if (leaf_push[way_idx] && !read) begin
            body_count_q <= body_count_q + BODY_CNT_ONE;
          end else if (!leaf_push[way_idx] && read) begin
            body_count_q <= body_count_q - BODY_CNT_ONE;
          end

          if (read && !leaf_pop[way_idx]) begin
            stage_held_q <= stage_held_q + STAGE_CNT_ONE;
          end else if (!read && leaf_pop[way_idx]) begin
            stage_held_q <= stage_held_q - STAGE_CNT_ONE;
          end

          if (land && !leaf_pop[way_idx]) begin
            stage_ready_q <= stage_ready_q + STAGE_CNT_ONE;
          end else if (!land && leaf_pop[way_idx]) begin
            stage_ready_q <= stage_ready_q - STAGE_CNT_ONE;
          end
        end
      end

      // An empty leaf whose run has ended shows an end marker
      assign empty = (body_count_q == {BODY_CNT_W{1'b0}}) && (stage_held_q == {STAGE_CNT_W{1'b0}});
      assign mrg_leaf_valid_o[way_idx] = (stage_ready_q != {STAGE_CNT_W{1'b0}}) ||
                                         (leaf_done_q[way_idx] && empty);
      assign mrg_leaf_end_o[way_idx] = (stage_ready_q == {STAGE_CNT_W{1'b0}});
    end
  endgenerate

  assign mrg_push_valid_o = ret_valid_q && !leaf_clear;
  assign mrg_push_way_o   = ret_way_q;
  assign mrg_push_data_o  = ret_data;
  assign mrg_leaf_clear_o = leaf_clear;

  // ==========================================================================
  // Tree root to the output
  // ==========================================================================

  assign mrg_tree_ready_o = group_merge_q && out_mrg_ready_i;
  assign mrg_tree_clear_o = group_clear_q || mrg_stop_i || mrg_start_i;
  assign mrg_out_valid_o  = group_merge_q && tree_out_valid_i;
  assign mrg_out_data_o   = tree_out_data_i;
  assign mrg_out_ids_o    = plan_final_q;
  assign mrg_out_last_o   = pass_sent_q;

endmodule
