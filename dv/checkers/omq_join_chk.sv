// ============================================================================
// omq_join_chk.sv : match stream and key stream invariants of omq_join_prb
// ============================================================================

// Rule counts of every bound instance, so that a bench can score a planted
// violation without knowing where the probe engine sits in the hierarchy.
package omq_join_chk_pkg;
  bit quiet = 1'b0;
  int caught[string];
  int takes = 0;
  int ends = 0;
  int hits = 0;
  int hit_rows = 0;
  int lanes = 0;
endpackage

module omq_join_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic        clk,
  input logic        rst_n,
  input logic [ 1:0] prb_jtype_i,
  input logic        prb_start_i,
  input logic        prb_flush_i,
  input logic        prb_done_o,
  input logic        prb_ack_o,
  input logic        hsh_key_valid_i,
  input logic [ 1:0] hsh_key_lanes_i,
  input logic [ 7:0] hsh_key_null_i,
  input logic [63:0] hsh_key_row_i,
  input logic        hsh_key_last_i,
  input logic        prb_key_ready_o,
  input logic        prb_key_take,
  input logic [ 1:0] join_mt_valid,
  input logic        join_mt_ready,
  input logic [ 1:0] join_mt_match,
  input logic [ 1:0] join_mt_end,
  input logic [ 1:0] join_mt_hit,
  input logic [63:0] join_mt_probe,
  input logic [63:0] join_mt_build
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  `include "omq_cfg.vh"
  `include "omq_job.vh"

  localparam byte ROW_OPEN  = 8'd1;
  localparam byte ROW_ENDED = 8'd2;
  localparam int  LANE_W    = 4 + 2 * OMQ_ROW_W;

  int fail_count = 0;
  int caught         [string];

  // A bench may run the design from its random initial state for a few
  // cycles before the first reset, so the row scoreboard starts at the first
  // cycle that sees reset.
  bit chk_armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_armed <= 1'b1;
  end

  // With SELFTEST set, or the package's quiet flag, a violation is counted
  // and printed without $error so that a negative test can pass.
  task automatic report(input string rule);
    if (!chk_armed && !SELFTEST) return;
    fail_count++;
    caught[rule]++;
    if (!SELFTEST) omq_join_chk_pkg::caught[rule]++;
    if (SELFTEST || omq_join_chk_pkg::quiet) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  // ==========================================================================
  // Phase tracking
  // ==========================================================================

  logic chk_phase_q;
  logic chk_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_phase_q <= 1'b0;
      chk_flush_q <= 1'b0;
    end else begin
      if (prb_flush_i) begin
        chk_phase_q <= 1'b0;
        chk_flush_q <= 1'b1;
      end else begin
        if (prb_start_i) chk_phase_q <= 1'b1;
        else if (prb_done_o) chk_phase_q <= 1'b0;
        if (prb_ack_o) chk_flush_q <= 1'b0;
      end
    end
  end

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) prb_done_o |-> chk_phase_q)
  else report("done_idle");

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) prb_ack_o |-> (chk_flush_q || prb_flush_i))
  else report("ack_idle");

  // ==========================================================================
  // Key stream
  // ==========================================================================

  logic [74:0] chk_key_pay;

  assign chk_key_pay = {hsh_key_last_i, hsh_key_lanes_i, hsh_key_null_i, hsh_key_row_i};

  // The key stream is shared with the build engine, so its rules apply only
  // while a probe phase runs.
  a_key_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (chk_phase_q && hsh_key_valid_i && !prb_key_ready_o && !prb_flush_i) |=>
      (prb_flush_i || (hsh_key_valid_i && $stable(
      chk_key_pay
  ))))
  else report("key_held");

  a_key_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (chk_phase_q && hsh_key_valid_i) |-> (hsh_key_lanes_i != 2'b10))
  else report("key_lanes");

  a_key_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (chk_phase_q && hsh_key_valid_i && hsh_key_lanes_i == 2'b00) |-> hsh_key_last_i)
  else report("key_empty");

  a_key_take :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    prb_key_take == (hsh_key_valid_i && prb_key_ready_o))
  else report("key_take");

  a_key_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    prb_key_ready_o |-> (chk_phase_q || prb_start_i))
  else report("key_ready_idle");

  // ==========================================================================
  // Match stream handshake
  // ==========================================================================

  logic [OMQ_KEY_LANES*LANE_W-1:0] chk_mt_pay;

  // Payload of the valid lanes only. The build id counts only with a match
  // and the hit flag only with an end marker.
  always_comb begin
    for (int lane = 0; lane < OMQ_KEY_LANES; lane++) begin
      chk_mt_pay[lane*LANE_W+:LANE_W] = !join_mt_valid[lane] ? '0 : {
        1'b1,
        join_mt_match[lane],
        join_mt_end[lane],
        join_mt_end[lane] && join_mt_hit[lane],
        join_mt_probe[lane*OMQ_ROW_W+:OMQ_ROW_W],
        join_mt_match[lane] ? join_mt_build[lane*OMQ_ROW_W+:OMQ_ROW_W] : {OMQ_ROW_W{1'b0}}
      };
    end
  end

  a_mt_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (join_mt_valid != 2'b00 && !join_mt_ready && !prb_flush_i) |=>
      (prb_flush_i || $stable(
      chk_mt_pay
  )))
  else report("mt_held");

  a_mt_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (join_mt_valid != 2'b00 && join_mt_ready) |-> (chk_phase_q || chk_flush_q || prb_flush_i))
  else report("mt_idle");

  a_mt_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (join_mt_valid & ~(join_mt_match | join_mt_end)) == 2'b00)
  else report("mt_empty");

  // ==========================================================================
  // Row scoreboard
  // ==========================================================================

  byte chk_row_state [int unsigned];
  bit  chk_row_null  [int unsigned];
  int  chk_row_hits  [int unsigned];
  bit  chk_pair_seen [longint unsigned];
  int  chk_open_rows;

  task automatic clear_rows();
    chk_row_state.delete();
    chk_row_null.delete();
    chk_row_hits.delete();
    chk_pair_seen.delete();
    chk_open_rows = 0;
  endtask

  task automatic take_row(input int unsigned row, input bit is_null);
    if (chk_row_state.exists(row)) begin
      report("row_retaken");
      return;
    end
    chk_row_state[row] = ROW_OPEN;
    chk_row_null[row]  = is_null;
    chk_row_hits[row]  = 0;
    chk_open_rows++;
    if (!SELFTEST) omq_join_chk_pkg::takes++;
  endtask

  task automatic match_row(input int unsigned row, input int unsigned build);
    longint unsigned pair;
    pair = {32'(row), 32'(build)};
    if (!chk_row_state.exists(row)) begin
      report("match_not_taken");
      return;
    end
    if (chk_row_state[row] == ROW_ENDED) report("match_after_end");
    if (chk_row_null[row]) report("null_match");
    if (chk_pair_seen.exists(pair)) report("pair_twice");
    chk_pair_seen[pair] = 1'b1;
    chk_row_hits[row]++;
    if (!SELFTEST) omq_join_chk_pkg::hits++;
    if (prb_jtype_i == OMQ_JOIN_SEMI && chk_row_hits[row] > 1) report("semi_extra");
  endtask

  // The match of an end lane is scored before the end, so the row's hit
  // count already includes it. A row with matches must end on its last one.
  task automatic end_row(input int unsigned row, input bit with_match, input bit hit);
    if (!chk_row_state.exists(row)) begin
      report("end_not_taken");
      return;
    end
    if (chk_row_state[row] == ROW_ENDED) begin
      report("end_twice");
      return;
    end
    if (hit != (chk_row_hits[row] != 0)) report("hit_wrong");
    if (!with_match && chk_row_hits[row] != 0) report("end_alone");
    chk_row_state[row] = ROW_ENDED;
    chk_open_rows--;
    if (!SELFTEST) begin
      omq_join_chk_pkg::ends++;
      if (hit) omq_join_chk_pkg::hit_rows++;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_rows();
    end else if (prb_flush_i) begin
      clear_rows();
    end else begin
      if (prb_start_i) clear_rows();

      // Rows taken, lane 0 first
      if (prb_key_take && chk_phase_q) begin
        for (int lane = 0; lane < OMQ_KEY_LANES; lane++) begin
          if (hsh_key_lanes_i[lane])
            take_row(hsh_key_row_i[lane*OMQ_ROW_W+:OMQ_ROW_W],
                     hsh_key_null_i[lane*OMQ_KEY_NULL_W+:OMQ_KEY_NULL_W] != '0);
        end
      end

      // Lanes, lane 0 first, match before end
      if (join_mt_ready) begin
        for (int lane = 0; lane < OMQ_KEY_LANES; lane++) begin
          if (join_mt_valid[lane]) begin
            if (!SELFTEST) omq_join_chk_pkg::lanes++;
            if (join_mt_match[lane])
              match_row(join_mt_probe[lane*OMQ_ROW_W+:OMQ_ROW_W],
                        join_mt_build[lane*OMQ_ROW_W+:OMQ_ROW_W]);
            if (join_mt_end[lane])
              end_row(join_mt_probe[lane*OMQ_ROW_W+:OMQ_ROW_W], join_mt_match[lane],
                      join_mt_hit[lane]);
          end
        end
      end

      // Phase end
      if (prb_done_o && chk_phase_q && chk_open_rows != 0) begin
        report("open_at_done");
        $display("[%0t] %m: %0d probe rows without an end marker at done", $time, chk_open_rows);
      end
    end
  end

endmodule
