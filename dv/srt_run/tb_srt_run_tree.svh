// ============================================================================
// tb_srt_run_tree.svh : merge tree tests with credit leaves
// ============================================================================

// ============================================================================
// Harness
// ============================================================================

// Tree 0 is 16-way and tree 1 is 8-way. Each leaf is an omq_srt_leaf fed by
// the bench with the credit rule: a record is pushed only while fewer than
// four are held or in flight. As in omq_srt_grp and omq_srt_sub, the leaf
// holds records only. The bench shows a separator beside it once the
// records ahead of the separator have been popped, and an end marker once
// its stream is done and the leaf is empty.
rec_q_t tr_stream   [2][WAYS];
rec_q_t tr_got      [2];
bit     tr_go       [2];
bit     tr_ended    [2];
bit     tr_clear    [2];
int     tr_ready_pct[2];
int     tr_push_pct [2];
longint tr_first    [2];
longint tr_last     [2];

genvar tree_idx;
for (tree_idx = 0; tree_idx < 2; tree_idx++) begin : g_tree
  localparam int TW = (tree_idx == 0) ? WAYS : SUBS;

  logic [     TW-1:0] push;
  rec_t               push_data [TW];
  wire  [     TW-1:0] fifo_valid;
  wire  [TW*REC_W-1:0] fifo_data;
  wire  [     TW-1:0] fifo_pop;
  wire  [     TW-1:0] leaf_valid;
  wire  [TW*REC_W-1:0] leaf_data;
  wire  [     TW-1:0] pop;
  wire                out_valid;
  logic               out_ready;
  wire  [  REC_W-1:0] out_data;
  int                 used      [TW];

  // Items of each leaf from the first one not yet popped, a separator as 1
  // and a record as 0, and what the leaf shows for the first of them
  bit                 view      [TW][$];
  logic [     TW-1:0] show_sep;
  logic [     TW-1:0] show_rec;
  logic [     TW-1:0] show_end;

  initial begin
    push      = '0;
    out_ready = 1'b0;
    show_sep  = '0;
    show_rec  = '0;
    show_end  = '0;
    for (int l = 0; l < TW; l++) begin
      push_data[l] = '0;
      used[l]      = 0;
    end
  end

  for (genvar l = 0; l < TW; l++) begin : g_leaf
    omq_srt_leaf u_leaf (
      .clk             (clk),
      .rst_n           (rst_n),
      .leaf_clear_i    (tr_clear[tree_idx]),
      .leaf_push_i     (push[l]),
      .leaf_push_data_i(push_data[l]),
      .leaf_pop_i      (fifo_pop[l]),
      .leaf_valid_o    (fifo_valid[l]),
      .leaf_data_o     (fifo_data[l*REC_W+:REC_W])
    );

    assign fifo_pop[l]   = pop[l] && show_rec[l];
    assign leaf_valid[l] = show_sep[l] || show_end[l] || (show_rec[l] && fifo_valid[l]);
    assign leaf_data[l*REC_W+:REC_W] = show_sep[l] ? SEP_MARKER :
                                       show_end[l] ? END_MARKER : fifo_data[l*REC_W+:REC_W];
  end

  omq_srt_tree #(
    .WAYS(TW)
  ) u_tree (
    .clk              (clk),
    .rst_n            (rst_n),
    .tree_clear_i     (tr_clear[tree_idx]),
    .tree_leaf_valid_i(leaf_valid),
    .tree_leaf_data_i (leaf_data),
    .tree_leaf_pop_o  (pop),
    .tree_out_valid_o (out_valid),
    .tree_out_ready_i (out_ready),
    .tree_out_data_o  (out_data)
  );

  // Credits, pops and output. A pop takes the first item of the leaf, and
  // only a record pop frees a credit.
  always @(posedge clk) begin
    for (int l = 0; l < TW; l++) begin
      if (tr_clear[tree_idx]) begin
        used[l] = 0;
        view[l].delete();
      end else begin
        if (push[l]) used[l]++;
        if (pop[l]) begin
          if (view[l].size() == 0) begin
            fail($sformatf("tree %0d leaf %0d popped with nothing to pop", tree_idx, l));
          end else begin
            if (!view[l][0]) used[l]--;
            void'(view[l].pop_front());
          end
          if (used[l] < 0) fail($sformatf("tree %0d leaf %0d popped while empty", tree_idx, l));
        end
      end
    end
    if (out_valid && out_ready && tr_go[tree_idx] && !tr_ended[tree_idx]) begin
      if (tr_got[tree_idx].size() == 0) tr_first[tree_idx] = cycle;
      tr_last[tree_idx] = cycle;
      if (out_data[OMQ_SRT_END_BIT] && !out_data[SEP_BIT]) tr_ended[tree_idx] = 1'b1;
      else tr_got[tree_idx].push_back(out_data);
    end
  end

  // Separators ahead of the next record join the leaf's items at once, and
  // a record when it is pushed. The end marker stays until the clear.
  always @(negedge clk) begin
    for (int l = 0; l < TW; l++) begin
      push[l] = 1'b0;
      if (tr_clear[tree_idx]) begin
        show_end[l] = 1'b0;
      end else if (tr_go[tree_idx]) begin
        while (tr_stream[tree_idx][l].size() != 0 &&
               tr_stream[tree_idx][l][0][OMQ_SRT_END_BIT]) begin
          void'(tr_stream[tree_idx][l].pop_front());
          view[l].push_back(1'b1);
        end
        if (tr_stream[tree_idx][l].size() != 0 && used[l] < CREDITS &&
            chance(tr_push_pct[tree_idx])) begin
          push[l]      = 1'b1;
          push_data[l] = tr_stream[tree_idx][l].pop_front();
          view[l].push_back(1'b0);
        end
        if (tr_stream[tree_idx][l].size() == 0 && view[l].size() == 0) show_end[l] = 1'b1;
      end
      show_sep[l] = (view[l].size() != 0) && view[l][0];
      show_rec[l] = (view[l].size() != 0) && !view[l][0];
    end
    out_ready = chance(tr_ready_pct[tree_idx]);
  end
end

// ============================================================================
// Tests
// ============================================================================

// One merge on tree t: random sorted streams, some empty, checked against a
// stable sort of all records by compare key, ties going to the lower leaf.
// Each record carries a tag in bits 253:228, which the compare ignores and
// the tree does not carry, so every record must leave with those bits zero.
// With groups above zero every leaf sends that many groups, each closed by
// a separator, and the root must give each group merged on its own followed
// by exactly one separator.
task automatic tree_merge(input int t, input int key_mode, input int max_len,
                          input int groups = 0);
  int          ways = (t == 0) ? WAYS : SUBS;
  logic [CMP_W+15:0] order[$];
  rec_t        expect_q[$];
  rec_t        all_recs[logic [CMP_W+15:0]];
  int          total = 0;
  longint      start;
  bit          all_empty = chance(5);
  int          sections = (groups == 0) ? 1 : groups;

  tr_go[t]    = 1'b0;
  tr_clear[t] = 1'b1;
  step();
  tr_clear[t] = 1'b0;
  tr_ended[t] = 1'b0;
  tr_got[t].delete();

  for (int l = 0; l < ways; l++) tr_stream[t][l].delete();
  for (int g = 0; g < sections; g++) begin
    order.delete();
    all_recs.delete();
    for (int l = 0; l < ways; l++) begin
      rec_t q[$];
      int   len = (all_empty || chance(15)) ? 0 : $urandom_range(max_len);
      for (int i = 0; i < len; i++) q.push_back(make_rec(rand_key(key_mode), $urandom_range(50)));
      q.sort();
      for (int i = 0; i < len; i++) begin
        logic [CMP_W+15:0] ord;
        ord = {cmp_key(q[i]), 4'(l), 12'(i)};
        q[i][253:228] = {10'(l), 16'(i)};
        tr_stream[t][l].push_back(q[i]);
        order.push_back(ord);
        all_recs[ord] = q[i];
        all_recs[ord][253:228] = '0;
        total++;
      end
      if (groups != 0) tr_stream[t][l].push_back(SEP_MARKER);
    end
    order.sort();
    foreach (order[i]) expect_q.push_back(all_recs[order[i]]);
    if (groups != 0) begin
      expect_q.push_back(SEP_MARKER);
      total++;
    end
  end

  tr_ready_pct[t] = chance(30) ? 100 : $urandom_range(30, 100);
  tr_push_pct[t]  = chance(30) ? 100 : $urandom_range(30, 100);
  tr_go[t]        = 1'b1;
  start           = cycle;
  while (!tr_ended[t]) begin
    step();
    if (cycle - start > IDLE_LIMIT) begin
      fail($sformatf("tree %0d merge of %0d records did not end", t, total));
      break;
    end
  end
  tr_go[t] = 1'b0;

  if (tr_got[t].size() != expect_q.size())
    fail($sformatf("tree %0d: %0d records out, %0d expected", t, tr_got[t].size(), expect_q.size()));
  for (int i = 0; i < tr_got[t].size() && i < expect_q.size(); i++) begin
    if (tr_got[t][i] !== expect_q[i]) begin
      fail($sformatf("tree %0d record %0d: got %h expected %h", t, i, tr_got[t][i], expect_q[i]));
      break;
    end
  end

  // With every leaf kept full and the root always ready, one record leaves
  // every cycle up to the end marker
  if (tr_ready_pct[t] == 100 && tr_push_pct[t] == 100 && total != 0 &&
      tr_last[t] - tr_first[t] != total)
    fail($sformatf("tree %0d: %0d records and end marker took %0d cycles", t, total,
                   tr_last[t] - tr_first[t] + 1));

  // Root keeps its end marker until the clear
  step(3);
  if (!(g_tree[0].out_valid && g_tree[0].out_data[OMQ_SRT_END_BIT]) && t == 0)
    fail("16-way root does not hold its end marker");
  if (!(g_tree[1].out_valid && g_tree[1].out_data[OMQ_SRT_END_BIT]) && t == 1)
    fail("8-way root does not hold its end marker");
endtask

task automatic test_tree(input int t, input int key_mode, input int merges, input int groups = 0);
  // A merge that fails leaves the tree in an unknown state, so stop there
  for (int m = 0; m < merges && errors == 0; m++) tree_merge(t, key_mode, m < 4 ? 3 : 60, groups);
  $display("tree %0d: %0d merges, key mode %0d, %0d groups a merge", t, merges, key_mode, groups);
endtask
