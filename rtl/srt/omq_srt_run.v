// ============================================================================
// omq_srt_run.v : pages, groups, sub-runs and runs of run generation
// ============================================================================

module omq_srt_run (
  clk,
  rst_n,
  run_start_i,
  run_stop_i,
  cfg_keep_i,
  blk_valid_i,
  blk_ready_o,
  blk_data_i,
  blk_count_i,
  blk_last_i,
  run_leaf_valid_o,
  run_leaf_data_o,
  tree_leaf_pop_i,
  mrg_push_valid_i,
  mrg_push_way_i,
  mrg_push_data_i,
  mrg_pop_i,
  mrg_clear_i,
  tree_out_valid_i,
  tree_out_data_i,
  run_tree_ready_o,
  run_tree_clear_o,
  run_out_valid_o,
  run_out_data_o,
  run_out_ids_o,
  run_out_last_o,
  out_run_ready_i,
  run_done_o,
  run_runs_o,
  run_recs_o,
  run_ids_o,
  run_idle_o
);

  `include "omq_cfg.vh"

  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer END_BIT = OMQ_SRT_END_BIT;
  localparam integer WAYS = OMQ_SRT_WAYS;
  localparam integer WAY_W = OMQ_SRT_WAY_W;
  localparam integer SUBS = OMQ_SRT_SUBRUNS;
  localparam integer SUB_W = $clog2(SUBS);
  localparam integer PAGE_W = OMQ_SRT_PAGE_W;
  localparam integer SLOT_W = OMQ_SRT_SLOT_W;
  localparam integer IN_PAGE_W = SLOT_W - PAGE_W;
  localparam integer BANKS = OMQ_SRT_BANKS;
  localparam integer BANK_W = OMQ_SRT_BANK_W;
  localparam integer ROW_W = BANKS * REC_W;
  localparam integer COUNT_W = OMQ_SRT_BCOUNT_W;
  localparam integer SUB_LEN_W = $clog2(OMQ_SRT_GROUP * OMQ_SRT_BLOCK + 1);
  localparam integer RUN_LEN_W = OMQ_SRT_RUN_LOG2 + 1;
  localparam integer RUNS_W = OMQ_SRT_RUNS_W;
  localparam integer RECS_W = OMQ_SRT_RECS_W;
  localparam integer A_PORTS = 2;

  // Row buffers hold the key fields and row id, the rest of a record is zero
  localparam integer ROW_KEEP_W = OMQ_SRT_KEY_HI + 1;

  localparam [IN_PAGE_W-1:0] IN_PAGE_ONE = 1;
  localparam [IN_PAGE_W-1:0] IN_PAGE_LAST = {IN_PAGE_W{1'b1}};
  localparam [SUB_LEN_W-1:0] SUB_LEN_ONE = 1;
  localparam [SUB_W:0] SUBS_ONE = 1;
  localparam [SUB_W:0] SUBS_FULL = SUBS[SUB_W:0];
  localparam [RUN_LEN_W-1:0] RUN_LEN_ONE = 1;
  localparam [RUNS_W-1:0] RUNS_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire run_start_i;
  input wire run_stop_i;
  input wire [RECS_W-1:0] cfg_keep_i;
  input wire blk_valid_i;
  output wire blk_ready_o;
  input wire [OMQ_SRT_BLOCK_W-1:0] blk_data_i;
  input wire [COUNT_W-1:0] blk_count_i;
  input wire blk_last_i;
  output wire [WAYS-1:0] run_leaf_valid_o;
  output wire [WAYS*REC_W-1:0] run_leaf_data_o;
  input wire [WAYS-1:0] tree_leaf_pop_i;
  input wire mrg_push_valid_i;
  input wire [WAY_W-1:0] mrg_push_way_i;
  input wire [REC_W-1:0] mrg_push_data_i;
  input wire [WAYS-1:0] mrg_pop_i;
  input wire mrg_clear_i;
  input wire tree_out_valid_i;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the end bit, key fields and row id of the 16-way root are taken
  input wire [REC_W-1:0] tree_out_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire run_tree_ready_o;
  output wire run_tree_clear_o;
  output wire run_out_valid_o;
  output wire [REC_W-1:0] run_out_data_o;
  output wire run_out_ids_o;
  output wire run_out_last_o;
  input wire out_run_ready_i;
  output reg run_done_o;
  output reg [RUNS_W-1:0] run_runs_o;
  output reg [RECS_W-1:0] run_recs_o;
  output reg run_ids_o;
  output wire run_idle_o;

  // Phase
  reg                          run_active_q;
  wire                         run_init;

  // Page manager
  wire                         pf_sub_valid;
  wire [           PAGE_W-1:0] pf_sub_page;
  wire                         pf_blk_valid;
  wire [           PAGE_W-1:0] pf_blk_page;
  wire [          A_PORTS-1:0] free_a_go;
  wire [   A_PORTS*PAGE_W-1:0] free_a_page;
  wire                         free_b_go;
  wire [           PAGE_W-1:0] free_b_page;
  wire                         pf_sub_take;
  wire                         pf_blk_take;
  wire                         link_go;
  wire [      SUBS*PAGE_W-1:0] walk_page;
  wire [      SUBS*PAGE_W-1:0] walk_next;

  // Groups
  wire                         grp_last;
  wire                         in_end;
  wire                         in_multi;
  wire                         grp_idle;

  // Sort buffer requests
  wire                         buf_blk_urgent;
  wire [            BANKS-1:0] buf_blk_mask;
  wire [           PAGE_W-1:0] buf_blk_page;
  wire [            BANKS-1:0] buf_blk_half;
  wire [            ROW_W-1:0] buf_blk_data;
  wire [            BANKS-1:0] buf_blk_grant;
  wire                         buf_rdb_valid;
  wire                         buf_rdb_ready;
  wire [           SLOT_W-1:0] buf_rdb_slot;
  wire [            SUB_W-1:0] buf_rdb_tag;
  wire [          A_PORTS-1:0] buf_rda_valid;
  wire [          A_PORTS-1:0] buf_rda_ready;
  wire [   A_PORTS*SLOT_W-1:0] buf_rda_slot;
  wire [    A_PORTS*WAY_W-1:0] buf_rda_tag;
  wire                         buf_wra_urgent;
  wire [            BANKS-1:0] buf_wra_mask;
  wire [            BANKS-1:0] buf_wra_grant;
  wire                         buf_rsb_valid;
  wire [            SUB_W-1:0] buf_rsb_tag;
  wire [            REC_W-1:0] buf_rsb_data;
  wire [          A_PORTS-1:0] buf_rsa_valid;
  wire [    A_PORTS*WAY_W-1:0] buf_rsa_tag;
  wire [    A_PORTS*REC_W-1:0] buf_rsa_data;

  // 16-way side
  reg                          a_tab_q;
  wire                         a_valid;
  wire                         a_end;

  // Sub-run writer
  wire                         sa_in_ready;
  wire                         sa_valid;
  wire [       ROW_KEEP_W+2:0] sa_data;
  wire                         sa_ready;
  wire                         sa_end;
  wire                         sa_last;
  wire                         sa_tab;
  reg                          w_cur_valid_q;
  reg  [           PAGE_W-1:0] w_cur_page_q;
  reg  [        IN_PAGE_W-1:0] w_idx_q;
  reg  [        SUB_LEN_W-1:0] w_len_q;
  reg  [           PAGE_W-1:0] w_first_q;
  wire [           PAGE_W-1:0] w_page;
  wire                         w_write_go;
  wire                         w_close;
  wire                         w_seal;
  wire [           BANK_W-1:0] w_pos;
  reg                          rb_fill_q;
  reg                          rb_any_q;
  reg  [            BANKS-1:0] rb_pend_q      [        0:1];
  reg  [OMQ_SRT_ROWADDR_W-1:0] rb_row_q       [        0:1];
  reg  [       ROW_KEEP_W-1:0] rb_data_q      [0:2*BANKS-1];
  wire                         rb_drain;
  wire [            ROW_W-1:0] rb_out_data;
  wire [                  1:0] rb_busy;

  // Run tables
  reg  [                  1:0] tab_full_q;
  reg  [                  1:0] tab_wait_q     [        0:1];
  reg  [              SUB_W:0] tab_subs_q     [        0:1];
  reg  [           PAGE_W-1:0] tab_first_q    [ 0:2*SUBS-1];
  reg  [        SUB_LEN_W-1:0] tab_len_q      [ 0:2*SUBS-1];
  wire                         tab_add;
  wire                         tab_close;
  wire                         tab_flush;

  // 8-way side
  reg                          b_tab_q;
  reg                          b_first_q;
  reg                          b_ids_q;
  wire [                  1:0] tab_ready;
  wire                         b_end;
  wire [    2*SUBS*PAGE_W-1:0] b_first;
  wire [ 2*SUBS*SUB_LEN_W-1:0] b_len;
  wire                         b_any;
  wire [           BANK_W-1:0] b_bank;
  wire                         b_tree_valid;
  wire                         b_tree_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The 8-way root gives bits 254:228 as zero
  wire [            REC_W-1:0] b_tree_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output and report
  reg  [        RUN_LEN_W-1:0] o_len_q;
  reg  [           RUNS_W-1:0] o_runs_q;
  reg  [           RECS_W-1:0] o_recs_q;
  reg                          o_empty_sent_q;
  wire                         so_in_valid;
  wire                         so_in_ready;
  wire [       ROW_KEEP_W+2:0] so_in_data;
  wire [       ROW_KEEP_W+2:0] so_out_data;
  wire                         o_nothing_left;
  wire                         o_empty_end;
  wire                         o_take;
  wire                         o_final;
  wire [           RECS_W-1:0] o_len_wide;
  wire [           RECS_W-1:0] o_kept;

  genvar l;

  // Positions below a fill level
  function automatic [BANKS-1:0] row_mask;
    input [BANK_W-1:0] fill;
    integer k;
    begin
      for (k = 0; k < BANKS; k = k + 1) begin
        row_mask[k] = (k < fill);
      end
    end
  endfunction

  // No read leaves in the start or stop cycle, so no stale record can reach
  // a cleared leaf
  assign run_init = run_start_i || run_stop_i;

  // ==========================================================================
  // Pages
  // ==========================================================================

  assign link_go  = pf_sub_take && (w_len_q != {SUB_LEN_W{1'b0}});

  omq_srt_page u_page (
    .clk               (clk),
    .rst_n             (rst_n),
    .page_init_i       (run_init),
    .page_active_i     (run_active_q),
    .page_free_a_i     (free_a_go),
    .page_free_a_page_i(free_a_page),
    .page_free_b_i     (free_b_go),
    .page_free_b_page_i(free_b_page),
    .page_sub_valid_o  (pf_sub_valid),
    .page_sub_page_o   (pf_sub_page),
    .page_sub_take_i   (pf_sub_take),
    .page_blk_valid_o  (pf_blk_valid),
    .page_blk_page_o   (pf_blk_page),
    .page_blk_take_i   (pf_blk_take),
    .page_link_i       (link_go),
    .page_link_from_i  (w_cur_page_q),
    .page_link_to_i    (pf_sub_page),
    .page_walk_i       (walk_page),
    .page_walk_next_o  (walk_next)
  );

  // ==========================================================================
  // Groups and 16-way tree leaves
  // ==========================================================================

  omq_srt_grp u_grp (
    .clk             (clk),
    .rst_n           (rst_n),
    .grp_init_i      (run_init),
    .grp_active_i    (run_active_q),
    .blk_valid_i     (blk_valid_i),
    .blk_ready_o     (blk_ready_o),
    .blk_data_i      (blk_data_i),
    .blk_count_i     (blk_count_i),
    .blk_last_i      (blk_last_i),
    .page_blk_valid_i(pf_blk_valid),
    .page_blk_page_i (pf_blk_page),
    .grp_page_take_o (pf_blk_take),
    .buf_blk_urgent_o(buf_blk_urgent),
    .buf_blk_mask_o  (buf_blk_mask),
    .buf_blk_page_o  (buf_blk_page),
    .buf_blk_half_o  (buf_blk_half),
    .buf_blk_data_o  (buf_blk_data),
    .buf_blk_grant_i (buf_blk_grant),
    .sub_any_i       (b_any),
    .sub_bank_i      (b_bank),
    .buf_rda_valid_o (buf_rda_valid),
    .buf_rda_ready_i (buf_rda_ready),
    .buf_rda_slot_o  (buf_rda_slot),
    .buf_rda_tag_o   (buf_rda_tag),
    .buf_rsa_valid_i (buf_rsa_valid),
    .buf_rsa_tag_i   (buf_rsa_tag),
    .buf_rsa_data_i  (buf_rsa_data),
    .mrg_push_valid_i(mrg_push_valid_i),
    .mrg_push_way_i  (mrg_push_way_i),
    .mrg_push_data_i (mrg_push_data_i),
    .mrg_pop_i       (mrg_pop_i),
    .mrg_clear_i     (mrg_clear_i),
    .grp_free_o      (free_a_go),
    .grp_free_page_o (free_a_page),
    .tree_leaf_pop_i (tree_leaf_pop_i),
    .grp_leaf_valid_o(run_leaf_valid_o),
    .grp_leaf_data_o (run_leaf_data_o),
    .grp_end_i       (a_end),
    .grp_last_o      (grp_last),
    .grp_in_end_o    (in_end),
    .grp_multi_o     (in_multi),
    .grp_idle_o      (grp_idle)
  );

  // ==========================================================================
  // 16-way tree output
  // ==========================================================================

  // The tree is cleared only with the phase. Each group leaves the root as
  // its records and one separator, which releases its slot. The output
  // goes through a register slice to the sub-run writer, with the run-last
  // flag and the run table of the group above the record. It waits while
  // that table still holds a run for the 8-way tree.
  assign run_tree_clear_o = run_init;
  assign a_valid          = run_active_q && tree_out_valid_i && !tab_full_q[a_tab_q];
  assign run_tree_ready_o = run_active_q && sa_in_ready && !tab_full_q[a_tab_q];
  assign a_end            = a_valid && sa_in_ready && tree_out_data_i[END_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_tab_q <= 1'b0;
    end else if (run_init) begin
      a_tab_q <= 1'b0;
    end else if ((a_end && grp_last) || tab_flush) begin
      a_tab_q <= !a_tab_q;
    end
  end

  omq_skid #(
    .WIDTH(ROW_KEEP_W + 3)
  ) u_sub_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (run_init),
    .in_valid_i (a_valid),
    .in_ready_o (sa_in_ready),
    .in_data_i  ({grp_last, a_tab_q, tree_out_data_i[END_BIT], tree_out_data_i[ROW_KEEP_W-1:0]}),
    .out_valid_o(sa_valid),
    .out_ready_i(sa_ready),
    .out_data_o (sa_data)
  );

  // ==========================================================================
  // Sub-run writer
  // ==========================================================================

  // Records go to the current page, or to the prefetched page once the
  // current one is full. The next-page table links the pages of a sub-run.
  // Eight records collect in a row buffer, which is then written a bank at
  // a time while the other buffer fills. The separator seals a part row and
  // closes the sub-run at once. The rows still to be written hold back the
  // 8-way tree instead (tab_wait_q).
  assign sa_end = sa_data[ROW_KEEP_W];
  assign sa_last = sa_data[ROW_KEEP_W+2];
  assign sa_tab = sa_data[ROW_KEEP_W+1];
  assign w_page = w_cur_valid_q ? w_cur_page_q : pf_sub_page;
  assign w_pos = w_idx_q[BANK_W-1:0];
  assign w_write_go   = sa_valid && !sa_end && (w_cur_valid_q || pf_sub_valid) &&
                        (rb_pend_q[rb_fill_q] == {BANKS{1'b0}});
  assign w_close = sa_valid && sa_end;
  assign w_seal = (w_write_go && (w_pos == {BANK_W{1'b1}})) || (w_close && rb_any_q);
  assign sa_ready = w_write_go || w_close;
  assign pf_sub_take = w_write_go && !w_cur_valid_q;

  assign rb_drain = (rb_pend_q[0] == {BANKS{1'b0}});
  assign buf_wra_mask = rb_pend_q[rb_drain];
  assign buf_wra_urgent = (rb_pend_q[0] != {BANKS{1'b0}}) && (rb_pend_q[1] != {BANKS{1'b0}});
  assign rb_busy[0] = (rb_pend_q[0] != {BANKS{1'b0}}) || (w_seal && !rb_fill_q);
  assign rb_busy[1] = (rb_pend_q[1] != {BANKS{1'b0}}) || (w_seal && rb_fill_q);

  generate
    for (l = 0; l < BANKS; l = l + 1) begin : g_rb_bank
      localparam [BANK_W-1:0] BANK_ID = l;

      assign rb_out_data[l*REC_W+:REC_W] = {
        {(REC_W - ROW_KEEP_W) {1'b0}}, rb_data_q[{rb_drain, BANK_ID}]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_fill_q    <= 1'b0;
      rb_any_q     <= 1'b0;
      rb_pend_q[0] <= {BANKS{1'b0}};
      rb_pend_q[1] <= {BANKS{1'b0}};
    end else if (run_init) begin
      rb_fill_q    <= 1'b0;
      rb_any_q     <= 1'b0;
      rb_pend_q[0] <= {BANKS{1'b0}};
      rb_pend_q[1] <= {BANKS{1'b0}};
    end else begin
      rb_pend_q[rb_drain] <= rb_pend_q[rb_drain] & ~buf_wra_grant;
      if (w_seal) begin
        rb_fill_q            <= !rb_fill_q;
        rb_any_q             <= 1'b0;
        rb_pend_q[rb_fill_q] <= w_write_go ? {BANKS{1'b1}} : row_mask(w_pos);
      end else if (w_write_go) begin
        rb_any_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (w_write_go) begin
      rb_data_q[{rb_fill_q, w_pos}] <= sa_data[ROW_KEEP_W-1:0];
      rb_row_q[rb_fill_q]           <= {w_page, w_idx_q[IN_PAGE_W-1]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_cur_valid_q <= 1'b0;
      w_idx_q       <= {IN_PAGE_W{1'b0}};
      w_len_q       <= {SUB_LEN_W{1'b0}};
    end else if (run_init || w_close) begin
      w_cur_valid_q <= 1'b0;
      w_idx_q       <= {IN_PAGE_W{1'b0}};
      w_len_q       <= {SUB_LEN_W{1'b0}};
    end else if (w_write_go) begin
      w_cur_valid_q <= (w_idx_q != IN_PAGE_LAST);
      w_idx_q       <= w_idx_q + IN_PAGE_ONE;
      w_len_q       <= w_len_q + SUB_LEN_ONE;
    end
  end

  always @(posedge clk) begin
    if (pf_sub_take) begin
      w_cur_page_q <= pf_sub_page;
      if (w_len_q == {SUB_LEN_W{1'b0}}) begin
        w_first_q <= pf_sub_page;
      end
    end
  end

  // ==========================================================================
  // Run tables
  // ==========================================================================

  // A run is complete after its eighth sub-run or its last group. When the
  // input ends on a group boundary no group carries the last flag, so the
  // table is closed once everything ahead of it has been merged. A complete
  // table waits for the row buffers that were busy when it closed.
  assign tab_add = w_close && (w_len_q != {SUB_LEN_W{1'b0}});
  assign tab_close = tab_add && (sa_last || (tab_subs_q[sa_tab] + SUBS_ONE == SUBS_FULL));
  assign tab_flush = run_active_q && in_end && grp_idle && !sa_valid && !tab_full_q[a_tab_q] &&
                     (tab_subs_q[a_tab_q] != {(SUB_W + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_full_q    <= 2'b00;
      tab_wait_q[0] <= 2'b00;
      tab_wait_q[1] <= 2'b00;
      tab_subs_q[0] <= {(SUB_W + 1) {1'b0}};
      tab_subs_q[1] <= {(SUB_W + 1) {1'b0}};
    end else if (run_init) begin
      tab_full_q    <= 2'b00;
      tab_wait_q[0] <= 2'b00;
      tab_wait_q[1] <= 2'b00;
      tab_subs_q[0] <= {(SUB_W + 1) {1'b0}};
      tab_subs_q[1] <= {(SUB_W + 1) {1'b0}};
    end else begin
      tab_wait_q[0] <= tab_wait_q[0] & rb_busy;
      tab_wait_q[1] <= tab_wait_q[1] & rb_busy;
      if (tab_add) begin
        tab_subs_q[sa_tab] <= tab_subs_q[sa_tab] + SUBS_ONE;
      end
      if (tab_close) begin
        tab_full_q[sa_tab] <= 1'b1;
        tab_wait_q[sa_tab] <= rb_busy;
      end
      if (tab_flush) begin
        tab_full_q[a_tab_q] <= 1'b1;
        tab_wait_q[a_tab_q] <= rb_busy;
      end
      if (b_end) begin
        tab_full_q[b_tab_q] <= 1'b0;
        tab_subs_q[b_tab_q] <= {(SUB_W + 1) {1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (tab_add) begin
      tab_first_q[{sa_tab, tab_subs_q[sa_tab][SUB_W-1:0]}] <= w_first_q;
      tab_len_q[{sa_tab, tab_subs_q[sa_tab][SUB_W-1:0]}]   <= w_len_q;
    end
  end

  // ==========================================================================
  // 8-way tree
  // ==========================================================================

  // A table is ready for the 8-way tree once it is complete and its rows are
  // written. Run 0 also waits until the input has ended or a record of run 1
  // has come in, so its destination is known before its first record
  // leaves. The tree runs from one run into the next without a clear, and a
  // run's table is released when its separator leaves the root.
  assign tab_ready[0] = run_active_q && tab_full_q[0] && (tab_wait_q[0] == 2'b00) &&
                        (!b_first_q || in_end || in_multi);
  assign tab_ready[1] = run_active_q && tab_full_q[1] && (tab_wait_q[1] == 2'b00);

  generate
    for (l = 0; l < 2 * SUBS; l = l + 1) begin : g_b_load
      localparam [SUB_W+1:0] ENTRY = l;
      localparam [SUB_W:0] LEAF_ID = {1'b0, ENTRY[SUB_W-1:0]};

      assign b_first[l*PAGE_W+:PAGE_W] = tab_first_q[l];
      assign b_len[l*SUB_LEN_W+:SUB_LEN_W] = (LEAF_ID < tab_subs_q[ENTRY[SUB_W]]) ?
                                             tab_len_q[l] : {SUB_LEN_W{1'b0}};
    end
  endgenerate

  omq_srt_sub u_sub (
    .clk             (clk),
    .rst_n           (rst_n),
    .sub_init_i      (run_init),
    .sub_ready_i     (tab_ready),
    .sub_first_i     (b_first),
    .sub_len_i       (b_len),
    .sub_walk_o      (walk_page),
    .page_walk_next_i(walk_next),
    .buf_rdb_valid_o (buf_rdb_valid),
    .buf_rdb_ready_i (buf_rdb_ready),
    .buf_rdb_slot_o  (buf_rdb_slot),
    .buf_rdb_tag_o   (buf_rdb_tag),
    .buf_rsb_valid_i (buf_rsb_valid),
    .buf_rsb_tag_i   (buf_rsb_tag),
    .buf_rsb_data_i  (buf_rsb_data),
    .sub_any_o       (b_any),
    .sub_bank_o      (b_bank),
    .sub_free_o      (free_b_go),
    .sub_free_page_o (free_b_page),
    .sub_out_valid_o (b_tree_valid),
    .sub_out_ready_i (b_tree_ready),
    .sub_out_data_o  (b_tree_data)
  );

  assign b_tree_ready = run_active_q && so_in_ready;
  assign b_end        = run_active_q && b_tree_valid && so_in_ready && b_tree_data[END_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_tab_q   <= 1'b0;
      b_first_q <= 1'b1;
      b_ids_q   <= 1'b0;
    end else if (run_init) begin
      b_tab_q   <= 1'b0;
      b_first_q <= 1'b1;
      b_ids_q   <= 1'b0;
    end else begin
      if (b_first_q && tab_ready[0]) begin
        b_first_q <= 1'b0;
        b_ids_q   <= !in_multi;
      end
      if (b_end) begin
        b_tab_q <= !b_tab_q;
      end
    end
  end

  // ==========================================================================
  // Output and report
  // ==========================================================================

  // Each run leaves as its records and one end marker. The end marker of the
  // last run carries the last flag, and an input without records sends a
  // lone end marker.
  assign o_nothing_left = in_end && grp_idle && !sa_valid && !tab_full_q[!b_tab_q] &&
                          (tab_subs_q[!b_tab_q] == {(SUB_W + 1) {1'b0}});
  assign o_empty_end    = run_active_q && o_nothing_left && !tab_full_q[b_tab_q] && (tab_subs_q[b_tab_q] == {(SUB_W + 1) {1'b0}}) &&
                          (o_runs_q == {RUNS_W{1'b0}}) && !o_empty_sent_q;
  assign o_final = o_empty_end || (b_end && o_nothing_left);

  assign so_in_valid = (run_active_q && b_tree_valid) || o_empty_end;
  assign so_in_data = {
    o_final,
    b_ids_q || o_empty_end,
    o_empty_end || b_tree_data[END_BIT],
    (o_empty_end || b_tree_data[END_BIT]) ? {ROW_KEEP_W{1'b0}} : b_tree_data[ROW_KEEP_W-1:0]
  };
  assign o_take = run_active_q && b_tree_valid && so_in_ready && !b_tree_data[END_BIT];
  assign o_len_wide = {{(RECS_W - RUN_LEN_W) {1'b0}}, o_len_q};
  assign o_kept = (o_len_wide > cfg_keep_i) ? cfg_keep_i : o_len_wide;

  omq_skid #(
    .WIDTH(ROW_KEEP_W + 3)
  ) u_out_skid (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (run_init),
    .in_valid_i (so_in_valid),
    .in_ready_o (so_in_ready),
    .in_data_i  (so_in_data),
    .out_valid_o(run_out_valid_o),
    .out_ready_i(out_run_ready_i),
    .out_data_o (so_out_data)
  );

  assign run_out_last_o = so_out_data[ROW_KEEP_W+2];
  assign run_out_ids_o = so_out_data[ROW_KEEP_W+1];
  assign run_out_data_o = {
    so_out_data[ROW_KEEP_W], {(REC_W - ROW_KEEP_W - 1) {1'b0}}, so_out_data[ROW_KEEP_W-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_active_q   <= 1'b0;
      o_len_q        <= {RUN_LEN_W{1'b0}};
      o_runs_q       <= {RUNS_W{1'b0}};
      o_recs_q       <= {RECS_W{1'b0}};
      o_empty_sent_q <= 1'b0;
      run_done_o     <= 1'b0;
      run_runs_o     <= {RUNS_W{1'b0}};
      run_recs_o     <= {RECS_W{1'b0}};
      run_ids_o      <= 1'b0;
    end else if (run_init) begin
      run_active_q   <= run_start_i;
      o_len_q        <= {RUN_LEN_W{1'b0}};
      o_runs_q       <= {RUNS_W{1'b0}};
      o_recs_q       <= {RECS_W{1'b0}};
      o_empty_sent_q <= 1'b0;
      run_done_o     <= 1'b0;
    end else begin
      run_done_o <= 1'b0;
      if (o_take) begin
        o_len_q <= o_len_q + RUN_LEN_ONE;
      end
      if (b_end) begin
        o_len_q  <= {RUN_LEN_W{1'b0}};
        o_runs_q <= o_runs_q + RUNS_ONE;
        if (!b_ids_q) begin
          o_recs_q <= o_recs_q + o_kept;
        end
      end
      if (o_empty_end) begin
        o_empty_sent_q <= 1'b1;
      end

      // Report once the last end marker has been handed on
      if (run_active_q && run_out_valid_o && out_run_ready_i && run_out_last_o) begin
        run_active_q <= 1'b0;
        run_done_o   <= 1'b1;
        run_runs_o   <= o_runs_q;
        run_recs_o   <= o_recs_q;
        run_ids_o    <= run_out_ids_o;
      end
    end
  end

  assign run_idle_o = !run_active_q;

  // ==========================================================================
  // Sort buffer
  // ==========================================================================

  omq_srt_buf #(
    .TAG_A_W(WAY_W),
    .TAG_B_W(SUB_W)
  ) u_buf (
    .clk             (clk),
    .rst_n           (rst_n),
    .buf_rdb_valid_i (buf_rdb_valid),
    .buf_rdb_ready_o (buf_rdb_ready),
    .buf_rdb_slot_i  (buf_rdb_slot),
    .buf_rdb_tag_i   (buf_rdb_tag),
    .buf_rda_valid_i (buf_rda_valid),
    .buf_rda_ready_o (buf_rda_ready),
    .buf_rda_slot_i  (buf_rda_slot),
    .buf_rda_tag_i   (buf_rda_tag),
    .buf_wra_urgent_i(buf_wra_urgent),
    .buf_wra_mask_i  (buf_wra_mask),
    .buf_wra_row_i   (rb_row_q[rb_drain]),
    .buf_wra_data_i  (rb_out_data),
    .buf_wra_grant_o (buf_wra_grant),
    .buf_blk_urgent_i(buf_blk_urgent),
    .buf_blk_mask_i  (buf_blk_mask),
    .buf_blk_page_i  (buf_blk_page),
    .buf_blk_half_i  (buf_blk_half),
    .buf_blk_data_i  (buf_blk_data),
    .buf_blk_grant_o (buf_blk_grant),
    .buf_rsb_valid_o (buf_rsb_valid),
    .buf_rsb_tag_o   (buf_rsb_tag),
    .buf_rsb_data_o  (buf_rsb_data),
    .buf_rsa_valid_o (buf_rsa_valid),
    .buf_rsa_tag_o   (buf_rsa_tag),
    .buf_rsa_data_o  (buf_rsa_data)
  );

endmodule
