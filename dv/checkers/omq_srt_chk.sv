// ============================================================================
// omq_srt_chk.sv : merge order, run contexts and record counts
// ============================================================================

// Rule counts and activity of every bound instance, so that a bench can see
// that the checker ran
package omq_srt_chk_pkg;
  int caught[string];
  longint merged = 0;
  longint phases = 0;
  longint leaf_pushes = 0;
  longint entries = 0;
endpackage

module omq_srt_chk (
  input logic          clk,
  input logic          rst_n,
  input logic          cmd_phase_start_i,
  input logic          cmd_phase_flush_i,
  input logic          srt_done_o,
  input logic          srt_run_gen_q,
  input logic          srt_merge_q,
  input logic          srt_sel_mrg_q,
  input logic [  15:0] tree_leaf_valid,
  input logic [4095:0] tree_leaf_data,
  input logic [  15:0] tree_leaf_pop,
  input logic [  15:0] run_leaf_valid,
  input logic          tree_out_valid,
  input logic          tree_out_ready,
  input logic [ 255:0] tree_out_data,
  input logic          tree_clear,
  input logic          rd_rec_valid_i,
  input logic [   3:0] rd_rec_ctx_i,
  input logic [ 255:0] rd_rec_data_i,
  input logic          rd_rec_last_i,
  input logic [  15:0] srt_rec_pop_o,
  input logic [  15:0] mrg_tree_pop,
  input logic          mrg_tree_clear,
  input logic          rec_valid,
  input logic          rec_ready,
  input logic          rec_one,
  input logic [ 255:0] rec_data,
  input logic          run_out_valid,
  input logic          out_run_ready,
  input logic [ 255:0] run_out_data,
  input logic          srt_ctx_valid_o,
  input logic          srt_ctx_ready_i,
  input logic [   3:0] srt_ctx_idx_o,
  input logic [  47:0] srt_ctx_addr_o,
  input logic [  37:0] srt_ctx_bytes_o,
  input logic          srt_ctx_last_o,
  input logic          srt_ctx_end_o,
  input logic          srt_scr_valid_o,
  input logic          srt_scr_ready_i,
  input logic [ 255:0] srt_scr_data_o,
  input logic [  47:0] srt_scr_base_o,
  input logic          snk_rec_valid_o,
  input logic          snk_rec_ready_i,
  input logic [ 255:0] snk_rec_data_o,
  input logic [   5:0] snk_rec_bytes_o,
  input logic [   3:0] snk_rec_count_o
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  `include "omq_cfg.vh"

  localparam int CMP_W = OMQ_SRT_KEY_HI + 2;
  localparam int SEP_BIT = OMQ_SRT_END_BIT - 1;
  localparam int WAYS = OMQ_SRT_WAYS;
  localparam int CREDITS = OMQ_SRT_RD_DEPTH;

  int fail_count = 0;

  // A bench may run the design from its random initial state before the
  // first reset, so nothing is tracked until a reset has been seen
  bit chk_armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_armed <= 1'b1;
  end

  task automatic report(input string rule, input string detail);
    if (!chk_armed) return;
    fail_count++;
    omq_srt_chk_pkg::caught[rule]++;
    $error("%m: %s: %s", rule, detail);
  endtask

  // Records compare as one unsigned number, end marker bit on top
  function automatic logic [CMP_W-1:0] order_key(input logic [255:0] record);
    return {record[OMQ_SRT_END_BIT], record[OMQ_SRT_KEY_HI:0]};
  endfunction

  // ==========================================================================
  // Merge tree order
  // ==========================================================================

  logic             root_take;
  logic [CMP_W-1:0] root_key;
  logic             root_seen_q;
  logic [CMP_W-1:0] root_last_q;

  assign root_take = tree_out_valid && tree_out_ready;
  assign root_key  = order_key(tree_out_data);

  // Order holds from one tree clear to the next, which is one group of runs
  // in a merge pass. In RUN_GEN the groups of blocks follow each other
  // without a clear, each closed by a separator.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_seen_q <= 1'b0;
      root_last_q <= '0;
    end else if (tree_clear || cmd_phase_flush_i) begin
      root_seen_q <= 1'b0;
    end else if (root_take) begin
      root_seen_q <= !(tree_out_data[OMQ_SRT_END_BIT] && tree_out_data[SEP_BIT]);
      root_last_q <= root_key;
      if (!tree_out_data[OMQ_SRT_END_BIT]) omq_srt_chk_pkg::merged++;
    end
  end

  a_tree_order :
  assert property (@(posedge clk) disable iff (!rst_n || tree_clear || cmd_phase_flush_i)
    root_take && root_seen_q |-> root_key >= root_last_q)
  else report("tree_order", $sformatf("root gave %h after %h", root_key, root_last_q));

  // A leaf is popped only while it shows a record or a separator, never an
  // end marker
  for (genvar leaf = 0; leaf < WAYS; leaf++) begin : g_leaf_pop
    a_pop_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      tree_leaf_pop[leaf] |-> tree_leaf_valid[leaf] &&
                              (!tree_leaf_data[leaf*OMQ_SRT_REC_W+OMQ_SRT_END_BIT] ||
                               tree_leaf_data[leaf*OMQ_SRT_REC_W+SEP_BIT]))
    else report("pop_valid", $sformatf("leaf %0d popped with no record", leaf));
  end

  // The merge passes read their leaves through the leaf FIFOs of run
  // generation, which must show no separator while a MERGE phase is selected
  a_merge_leaf_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) srt_sel_mrg_q |-> run_leaf_valid == '0)
  else report("merge_leaf_quiet", $sformatf("run leaves %h valid in MERGE", run_leaf_valid));

  // Operand isolation: a leaf waiting for records keeps showing its last
  // record, so once a leaf has shown a record it shows no end marker while
  // it is not valid. The leaf FIFOs hold records only.
  logic [WAYS-1:0] leaf_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_seen_q <= '0;
    end else begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (tree_leaf_valid[leaf] && !tree_leaf_data[leaf*OMQ_SRT_REC_W+OMQ_SRT_END_BIT])
          leaf_seen_q[leaf] <= 1'b1;
      end
    end
  end

  for (genvar leaf = 0; leaf < WAYS; leaf++) begin : g_leaf_hold
    a_leaf_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      leaf_seen_q[leaf] && !tree_leaf_valid[leaf] |->
        !tree_leaf_data[leaf*OMQ_SRT_REC_W+OMQ_SRT_END_BIT])
    else report("leaf_hold", $sformatf("leaf %0d shows an end marker while it waits", leaf));
  end

  // ==========================================================================
  // Run contexts
  // ==========================================================================

  // Credits of each context as omq_rd holds them, from the ports alone. An
  // entry sets a full leaf of credits, every record takes one and every pop
  // pulse returns one.
  logic             ctx_take;
  logic             ctx_entry;
  logic [CMP_W-1:0] rec_key;
  logic             rec_merge;
  logic [ WAYS-1:0] ctx_open_q;
  logic [ WAYS-1:0] ctx_fresh_q;
  logic [ WAYS-1:0] mrg_pop_q;
  logic             ctx_end_q;
  logic [      3:0] ctx_next_q;
  logic [ WAYS-1:0] ctx_order_seen_q;
  int               ctx_credit_q     [WAYS];
  int               leaf_used_q      [WAYS];
  logic [CMP_W-1:0] ctx_order_last_q [WAYS];

  assign ctx_take  = srt_ctx_valid_o && srt_ctx_ready_i;
  assign ctx_entry = ctx_take && !srt_ctx_end_o;
  assign rec_key   = order_key(rd_rec_data_i);

  // The record stream also carries partition records to omq_hsh in the
  // second pass of a partitioned job, which omq_srt ignores, so only the
  // records of a MERGE phase are followed
  assign rec_merge = rd_rec_valid_i && srt_merge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_open_q       <= '0;
      ctx_fresh_q      <= '0;
      ctx_end_q        <= 1'b0;
      ctx_next_q       <= '0;
      ctx_order_seen_q <= '0;
      mrg_pop_q        <= '0;
      for (int way = 0; way < WAYS; way++) begin
        ctx_credit_q[way]     <= 0;
        leaf_used_q[way]      <= 0;
        ctx_order_last_q[way] <= '0;
      end
    end else if (cmd_phase_flush_i || cmd_phase_start_i) begin
      ctx_open_q       <= '0;
      ctx_fresh_q      <= '0;
      ctx_end_q        <= 1'b0;
      ctx_next_q       <= '0;
      ctx_order_seen_q <= '0;
      mrg_pop_q        <= '0;
      for (int way = 0; way < WAYS; way++) begin
        ctx_credit_q[way] <= 0;
        leaf_used_q[way]  <= 0;
      end
    end else begin
      if (ctx_take && srt_ctx_end_o) ctx_end_q <= 1'b1;
      if (ctx_entry) ctx_next_q <= srt_ctx_last_o ? 4'd0 : srt_ctx_idx_o + 4'd1;
      ctx_fresh_q <= '0;
      mrg_pop_q   <= mrg_tree_pop;
      for (int way = 0; way < WAYS; way++) begin
        int credit;
        int used;
        credit = ctx_credit_q[way] + int'(srt_rec_pop_o[way]);
        used   = leaf_used_q[way];
        if (rec_merge && int'(rd_rec_ctx_i) == way) begin
          credit--;
          used++;
          omq_srt_chk_pkg::leaf_pushes++;
          ctx_order_seen_q[way] <= 1'b1;
          ctx_order_last_q[way] <= rec_key;
          if (rd_rec_last_i) ctx_open_q[way] <= 1'b0;
        end
        if (srt_sel_mrg_q && mrg_tree_pop[way]) used--;
        if (mrg_tree_clear) used = 0;
        if (ctx_entry && int'(srt_ctx_idx_o) == way) begin
          credit = CREDITS;
          ctx_open_q[way]       <= 1'b1;
          ctx_fresh_q[way]      <= 1'b1;
          ctx_order_seen_q[way] <= 1'b0;
          omq_srt_chk_pkg::entries++;
        end
        ctx_credit_q[way] <= credit;
        leaf_used_q[way]  <= used;
      end
    end
  end

  for (genvar way = 0; way < WAYS; way++) begin : g_ctx
    // Credit never above its maximum, nor below zero
    a_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      ctx_credit_q[way] <= CREDITS && ctx_credit_q[way] >= 0)
    else report("credit_max", $sformatf("context %0d holds %0d credits", way, ctx_credit_q[way]));

    // The leaf never holds more records than its credits allow
    a_leaf_room :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) leaf_used_q[way] <= CREDITS)
    else report("leaf_room", $sformatf("leaf %0d holds %0d records", way, leaf_used_q[way]));

    // A pop pulse stands for a record taken from the leaf
    a_pop_record :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
      srt_rec_pop_o[way] |-> mrg_pop_q[way])
    else report("pop_record", $sformatf("context %0d pop pulse with no record taken", way));

    // omq_rd sets the credits of an entry in the cycle after it, so a pop
    // pulse of the group before must not reach that cycle
    a_pop_entry :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
      ctx_entry && int'(srt_ctx_idx_o) == way |-> !srt_rec_pop_o[way])
    else report("pop_entry", $sformatf("context %0d pop pulse with its entry", way));

    a_pop_fresh :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
      ctx_fresh_q[way] |-> !srt_rec_pop_o[way])
    else report("pop_entry", $sformatf("context %0d pop pulse after its entry", way));
  end

  // The leaf FIFOs and merge tree nodes keep bits 227:0 of a record and the
  // end and separator bits, so a record entering the unit with any of bits
  // 255:228 set would lose them
  a_rec_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rec_valid && rec_ready && rec_one |-> rec_data[255:228] == '0)
  else report("rec_high_zero", $sformatf("record %h with bits 255:228 set", rec_data));

  a_merge_high_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rec_merge |-> rd_rec_data_i[255:228] == '0)
  else
    report("merge_high_zero", $sformatf(
           "context %0d record %h with bits 255:228 set", rd_rec_ctx_i, rd_rec_data_i));

  // Records come only with a credit, only for a context with an entry, and
  // never after the last record of its run
  a_rec_credit :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    rec_merge |-> ctx_credit_q[rd_rec_ctx_i] > 0)
  else report("rec_credit", $sformatf("context %0d record with no credit", rd_rec_ctx_i));

  a_rec_open :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    rec_merge |-> ctx_open_q[rd_rec_ctx_i])
  else report("rec_open", $sformatf("context %0d record after the end of its run", rd_rec_ctx_i));

  // Records of one run arrive in order
  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    rec_merge && ctx_order_seen_q[rd_rec_ctx_i] |->
      rec_key >= ctx_order_last_q[rd_rec_ctx_i])
  else report("rec_order", $sformatf("context %0d record out of order", rd_rec_ctx_i));

  // Entries of a group count up from context 0, and none follows the end
  a_ctx_idle :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    ctx_entry |-> !ctx_open_q[srt_ctx_idx_o] && !ctx_end_q && srt_merge_q)
  else report("ctx_idle", $sformatf("context %0d entry while open or ended", srt_ctx_idx_o));

  a_ctx_index :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    ctx_entry |-> srt_ctx_idx_o == ctx_next_q)
  else report("ctx_index", $sformatf("context %0d entry, %0d expected", srt_ctx_idx_o, ctx_next_q));

  a_ctx_end :
  assert property (@(posedge clk) disable iff (!rst_n || cmd_phase_flush_i)
    ctx_take && srt_ctx_end_o |-> ctx_open_q == '0 && !ctx_end_q)
  else report("ctx_end", "end entry with a run still open");

  // ==========================================================================
  // Records in and out of each phase
  // ==========================================================================

  longint count_in;
  longint count_out;
  logic   live_q;

  // The phase flags fall in the cycle of the done pulse, so the check uses
  // their state of the cycle before
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= srt_run_gen_q || srt_merge_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_in  <= 0;
      count_out <= 0;
    end else if (cmd_phase_start_i || cmd_phase_flush_i) begin
      count_in  <= 0;
      count_out <= 0;
    end else begin
      if (srt_run_gen_q) begin
        if (rec_valid && rec_ready && rec_one) count_in <= count_in + 1;
        if (run_out_valid && out_run_ready && !run_out_data[OMQ_SRT_END_BIT])
          count_out <= count_out + 1;
      end
      if (srt_merge_q) begin
        if (rd_rec_valid_i) count_in <= count_in + 1;
        if (tree_out_valid && tree_out_ready && !tree_out_data[OMQ_SRT_END_BIT])
          count_out <= count_out + 1;
      end
      if (srt_done_o && live_q) omq_srt_chk_pkg::phases++;
    end
  end

  a_records_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    srt_done_o && live_q |-> count_in == count_out)
  else report("records_lost", $sformatf("%0d records in, %0d out", count_in, count_out));

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  // A flush may drop a stream, so each check takes the flush as a transfer
  omq_stream_chk #(
    .WIDTH(4 + 48 + 38 + 2)
  ) u_ctx_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(srt_ctx_valid_o),
    .ready_i(srt_ctx_ready_i || cmd_phase_flush_i),
    .data_i ({srt_ctx_idx_o, srt_ctx_addr_o, srt_ctx_bytes_o, srt_ctx_last_o, srt_ctx_end_o})
  );

  omq_stream_chk #(
    .WIDTH(256 + 48)
  ) u_scr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(srt_scr_valid_o),
    .ready_i(srt_scr_ready_i || cmd_phase_flush_i),
    .data_i ({srt_scr_data_o, srt_scr_base_o})
  );

  omq_stream_chk #(
    .WIDTH(256 + 6 + 4)
  ) u_snk_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(snk_rec_valid_o),
    .ready_i(snk_rec_ready_i || cmd_phase_flush_i),
    .data_i ({snk_rec_data_o, snk_rec_bytes_o, snk_rec_count_o})
  );

endmodule
