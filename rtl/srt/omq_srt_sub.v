// ============================================================================
// omq_srt_sub.v : sub-run reads and the 8-way merge tree
// ============================================================================

module omq_srt_sub (
  clk,
  rst_n,
  sub_init_i,
  sub_ready_i,
  sub_first_i,
  sub_len_i,
  sub_walk_o,
  page_walk_next_i,
  buf_rdb_valid_o,
  buf_rdb_ready_i,
  buf_rdb_slot_o,
  buf_rdb_tag_o,
  buf_rsb_valid_i,
  buf_rsb_tag_i,
  buf_rsb_data_i,
  sub_any_o,
  sub_bank_o,
  sub_free_o,
  sub_free_page_o,
  sub_out_valid_o,
  sub_out_ready_i,
  sub_out_data_o
);

  `include "omq_cfg.vh"

  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer END_BIT = OMQ_SRT_END_BIT;
  localparam integer SUBS = OMQ_SRT_SUBRUNS;
  localparam integer SUB_W = $clog2(SUBS);
  localparam integer PAGE_W = OMQ_SRT_PAGE_W;
  localparam integer SLOT_W = OMQ_SRT_SLOT_W;
  localparam integer IN_PAGE_W = SLOT_W - PAGE_W;
  localparam integer BANK_W = OMQ_SRT_BANK_W;

  // The read is picked a cycle before it goes to the buffer, so that the
  // 16-way reads and the block writes see a registered bank. The extra
  // cycle of the credit loop takes one more leaf entry.
  localparam integer CREDITS = OMQ_SRT_CREDITS + 1;
  localparam integer CREDIT_W = $clog2(CREDITS + 1);
  localparam integer HALF_CREDITS = CREDITS / 2;
  localparam integer SUB_LEN_W = $clog2(OMQ_SRT_GROUP * OMQ_SRT_BLOCK + 1);

  // Two run tables. A run sequence number of two bits tells the run a
  // table holds from the one two runs later.
  localparam integer TABLES = 2;
  localparam integer SEQ_W = 2;

  localparam [REC_W-1:0] SEP_MARKER = {2'b11, {(REC_W - 2) {1'b0}}};
  localparam [CREDIT_W-1:0] CREDITS_FULL = CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDITS_HALF = HALF_CREDITS[CREDIT_W-1:0];
  localparam [IN_PAGE_W-1:0] IN_PAGE_ONE = 1;
  localparam [IN_PAGE_W-1:0] IN_PAGE_LAST = {IN_PAGE_W{1'b1}};
  localparam [SUB_LEN_W-1:0] SUB_LEN_ONE = 1;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [SEQ_W-1:0] SEQ_AHEAD = 2;

  input wire clk;
  input wire rst_n;
  input wire sub_init_i;
  input wire [TABLES-1:0] sub_ready_i;
  input wire [TABLES*SUBS*PAGE_W-1:0] sub_first_i;
  input wire [TABLES*SUBS*SUB_LEN_W-1:0] sub_len_i;
  output wire [SUBS*PAGE_W-1:0] sub_walk_o;
  input wire [SUBS*PAGE_W-1:0] page_walk_next_i;
  output wire buf_rdb_valid_o;
  input wire buf_rdb_ready_i;
  output wire [SLOT_W-1:0] buf_rdb_slot_o;
  output wire [SUB_W-1:0] buf_rdb_tag_o;
  input wire buf_rsb_valid_i;
  input wire [SUB_W-1:0] buf_rsb_tag_i;
  input wire [REC_W-1:0] buf_rsb_data_i;
  output wire sub_any_o;
  output wire [BANK_W-1:0] sub_bank_o;
  output wire sub_free_o;
  output wire [PAGE_W-1:0] sub_free_page_o;
  output wire sub_out_valid_o;
  input wire sub_out_ready_i;
  output wire [REC_W-1:0] sub_out_data_o;

  reg  [     SEQ_W-1:0] out_seq_q;
  reg  [     SEQ_W-1:0] rd_seq_q      [0:SUBS-1];
  reg  [ SUB_LEN_W-1:0] rd_cnt_q      [0:SUBS-1];
  reg  [ IN_PAGE_W-1:0] rd_idx_q      [0:SUBS-1];
  reg  [    PAGE_W-1:0] rd_page_q     [0:SUBS-1];
  reg  [     SEQ_W-1:0] pop_seq_q     [0:SUBS-1];
  reg  [ SUB_LEN_W-1:0] pop_cnt_q     [0:SUBS-1];
  reg  [  CREDIT_W-1:0] credit_q      [0:SUBS-1];
  wire [    PAGE_W-1:0] rd_page       [0:SUBS-1];
  wire [ SUB_LEN_W-1:0] rd_len        [0:SUBS-1];
  wire [      SUBS-1:0] leaf_want;
  wire [      SUBS-1:0] leaf_low;
  wire [      SUBS-1:0] leaf_req;
  wire [      SUBS-1:0] leaf_grant;
  wire [      SUBS-1:0] leaf_valid;
  wire [SUBS*REC_W-1:0] leaf_data;
  wire [      SUBS-1:0] leaf_pop;
  wire [     SUB_W-1:0] read_pick;
  wire                  read_any;
  wire                  read_go;
  reg                   issue_valid_q;
  reg  [    SLOT_W-1:0] issue_slot_q;
  reg  [     SUB_W-1:0] issue_tag_q;
  wire                  read_last;
  wire                  read_page_end;
  wire                  out_end;

  genvar l;

  // ==========================================================================
  // Leaves
  // ==========================================================================

  // Leaf l reads sub-run l of each run in turn, running ahead of the tree by
  // up to its credits, and goes on into the next run's table once that is
  // ready. It shows its records of the run at the root and then a
  // separator, and shows a separator at once for a run without sub-run l.
  // A run's table holds it from the time it is ready until its separator
  // leaves the root.
  assign out_end = sub_out_valid_o && sub_out_ready_i && sub_out_data_o[END_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_q <= {SEQ_W{1'b0}};
    end else if (sub_init_i) begin
      out_seq_q <= {SEQ_W{1'b0}};
    end else if (out_end) begin
      out_seq_q <= out_seq_q + SEQ_ONE;
    end
  end

  generate
    for (l = 0; l < SUBS; l = l + 1) begin : g_leaf
      localparam [SUB_W:0] LEAF_ID = l;

      wire [    SEQ_W-1:0] rd_ahead;
      wire                 rd_hold;
      wire                 rd_skip;
      wire                 rd_go;
      wire                 rd_done;
      wire [   PAGE_W-1:0] rd_first;
      wire [    SEQ_W-1:0] pop_ahead;
      wire                 pop_hold;
      wire [SUB_LEN_W-1:0] pop_len;
      wire                 pop_sep;
      wire                 pop_more;
      wire                 pop_rec;
      wire                 pop_next;
      wire                 fifo_valid;
      wire [    REC_W-1:0] fifo_data;

      // Read side
      assign rd_ahead = rd_seq_q[l] - out_seq_q;
      assign rd_hold = (rd_ahead != SEQ_AHEAD) && sub_ready_i[rd_seq_q[l][0]];
      assign rd_first = sub_first_i[{rd_seq_q[l][0], LEAF_ID[SUB_W-1:0]}*PAGE_W+:PAGE_W];
      assign rd_len[l] = sub_len_i[{rd_seq_q[l][0], LEAF_ID[SUB_W-1:0]}*SUB_LEN_W+:SUB_LEN_W];
      assign rd_page[l] = (rd_cnt_q[l] == {SUB_LEN_W{1'b0}}) ? rd_first : rd_page_q[l];
      assign rd_skip = rd_hold && (rd_len[l] == {SUB_LEN_W{1'b0}});
      assign rd_go = read_go && leaf_grant[l];
      assign rd_done = (rd_cnt_q[l] + SUB_LEN_ONE == rd_len[l]);

      assign leaf_want[l] = rd_hold && (rd_cnt_q[l] != rd_len[l]) &&
                            (credit_q[l] != {CREDIT_W{1'b0}});
      assign leaf_low[l] = (credit_q[l] > CREDITS_HALF);
      assign sub_walk_o[l*PAGE_W+:PAGE_W] = rd_page[l];

      // Pop side
      assign pop_ahead = pop_seq_q[l] - out_seq_q;
      assign pop_hold = (pop_ahead != SEQ_AHEAD) && sub_ready_i[pop_seq_q[l][0]];
      assign pop_len = sub_len_i[{pop_seq_q[l][0], LEAF_ID[SUB_W-1:0]}*SUB_LEN_W+:SUB_LEN_W];
      assign pop_sep = pop_hold && (pop_cnt_q[l] == pop_len);
      assign pop_more = pop_hold && (pop_cnt_q[l] != pop_len);
      assign pop_rec = leaf_pop[l] && !pop_sep;
      assign pop_next = leaf_pop[l] && pop_sep;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_seq_q[l]  <= {SEQ_W{1'b0}};
          rd_cnt_q[l]  <= {SUB_LEN_W{1'b0}};
          rd_idx_q[l]  <= {IN_PAGE_W{1'b0}};
          pop_seq_q[l] <= {SEQ_W{1'b0}};
          pop_cnt_q[l] <= {SUB_LEN_W{1'b0}};
          credit_q[l]  <= CREDITS_FULL;
        end else if (sub_init_i) begin
          rd_seq_q[l]  <= {SEQ_W{1'b0}};
          rd_cnt_q[l]  <= {SUB_LEN_W{1'b0}};
          rd_idx_q[l]  <= {IN_PAGE_W{1'b0}};
          pop_seq_q[l] <= {SEQ_W{1'b0}};
          pop_cnt_q[l] <= {SUB_LEN_W{1'b0}};
          credit_q[l]  <= CREDITS_FULL;
        end else begin
          if (rd_go && rd_done) begin
            rd_seq_q[l] <= rd_seq_q[l] + SEQ_ONE;
            rd_cnt_q[l] <= {SUB_LEN_W{1'b0}};
            rd_idx_q[l] <= {IN_PAGE_W{1'b0}};
          end else if (rd_go) begin
            rd_cnt_q[l] <= rd_cnt_q[l] + SUB_LEN_ONE;
            rd_idx_q[l] <= rd_idx_q[l] + IN_PAGE_ONE;
          end else if (rd_skip) begin
            rd_seq_q[l] <= rd_seq_q[l] + SEQ_ONE;
          end
          if (pop_next) begin
            pop_seq_q[l] <= pop_seq_q[l] + SEQ_ONE;
            pop_cnt_q[l] <= {SUB_LEN_W{1'b0}};
          end else if (pop_rec) begin
            pop_cnt_q[l] <= pop_cnt_q[l] + SUB_LEN_ONE;
          end
          credit_q[l] <= credit_q[l] + (pop_rec ? CREDIT_ONE : {CREDIT_W{1'b0}}) -
                         (rd_go ? CREDIT_ONE : {CREDIT_W{1'b0}});
        end
      end

      // The page of the next read, which follows the link at a page end
      always @(posedge clk) begin
        if (rd_go) begin
          rd_page_q[l] <= (rd_idx_q[l] == IN_PAGE_LAST) ? page_walk_next_i[l*PAGE_W+:PAGE_W] :
                          rd_page[l];
        end
      end

      omq_srt_leaf #(
        .DEPTH(CREDITS)
      ) u_leaf (
        .clk             (clk),
        .rst_n           (rst_n),
        .leaf_clear_i    (sub_init_i),
        .leaf_push_i     (buf_rsb_valid_i && (buf_rsb_tag_i == LEAF_ID[SUB_W-1:0])),
        .leaf_push_data_i(buf_rsb_data_i),
        .leaf_pop_i      (pop_rec),
        .leaf_valid_o    (fifo_valid),
        .leaf_data_o     (fifo_data)
      );

      assign leaf_valid[l]             = pop_sep || (pop_more && fifo_valid);
      assign leaf_data[l*REC_W+:REC_W] = pop_sep ? SEP_MARKER : fifo_data;
    end
  endgenerate

  // ==========================================================================
  // Read scheduling
  // ==========================================================================

  omq_rr_arb #(
    .N    (SUBS),
    .IDX_W(SUB_W)
  ) u_arb (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_i        (leaf_req),
    .advance_i    (read_go),
    .grant_o      (leaf_grant),
    .grant_idx_o  (read_pick),
    .grant_valid_o(read_any)
  );

  // Leaves holding at most two records read first, since the tree stalls on
  // an empty leaf. A sub-run page is freed after its last slot or the last
  // record of the sub-run has been picked.
  assign leaf_req = ((leaf_want & leaf_low) != {SUBS{1'b0}}) ? (leaf_want & leaf_low) : leaf_want;
  assign read_last = (rd_cnt_q[read_pick] + SUB_LEN_ONE == rd_len[read_pick]);
  assign read_page_end = (rd_idx_q[read_pick] == IN_PAGE_LAST);
  assign read_go = read_any && !sub_init_i && (!issue_valid_q || buf_rdb_ready_i);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (sub_init_i) begin
      issue_valid_q <= 1'b0;
    end else if (read_go) begin
      issue_valid_q <= 1'b1;
    end else if (buf_rdb_ready_i) begin
      issue_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_go) begin
      issue_slot_q <= {rd_page[read_pick], rd_idx_q[read_pick]};
      issue_tag_q  <= read_pick;
    end
  end

  // A pick of the cycle before a phase start or stop is dropped, so that no
  // stale record reaches a cleared leaf
  assign buf_rdb_valid_o = issue_valid_q && !sub_init_i;
  assign buf_rdb_slot_o  = issue_slot_q;
  assign buf_rdb_tag_o   = issue_tag_q;
  assign sub_free_o      = read_go && (read_last || read_page_end);
  assign sub_free_page_o = rd_page[read_pick];
  assign sub_any_o       = issue_valid_q;
  assign sub_bank_o      = issue_slot_q[BANK_W-1:0];

  // ==========================================================================
  // Merge tree
  // ==========================================================================

  omq_srt_tree #(
    .WAYS(SUBS)
  ) u_tree (
    .clk              (clk),
    .rst_n            (rst_n),
    .tree_clear_i     (sub_init_i),
    .tree_leaf_valid_i(leaf_valid),
    .tree_leaf_data_i (leaf_data),
    .tree_leaf_pop_o  (leaf_pop),
    .tree_out_valid_o (sub_out_valid_o),
    .tree_out_ready_i (sub_out_ready_i),
    .tree_out_data_o  (sub_out_data_o)
  );

endmodule
