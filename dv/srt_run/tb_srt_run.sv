// ============================================================================
// tb_srt_run.sv : unit testbench of the sort trees, buffer and runs
// ============================================================================

`timescale 1ns / 1ps

module tb_srt_run;

  `include "omq_cfg.vh"

  // Bench constants
  localparam int MAX_PRINTS = 40;
  localparam int REC_W = OMQ_SRT_REC_W;
  localparam int CMP_W = OMQ_SRT_KEY_HI + 2;
  localparam int WAYS = OMQ_SRT_WAYS;
  localparam int SUBS = OMQ_SRT_SUBRUNS;
  localparam int CREDITS = OMQ_SRT_CREDITS;
  localparam int RUN = OMQ_SRT_RUN;
  localparam int BLOCK = OMQ_SRT_BLOCK;
  localparam int PAGES = OMQ_SRT_PAGES;
  localparam int SLOTS = OMQ_SRT_SLOTS;
  localparam int BANKS = OMQ_SRT_BANKS;
  localparam int ROW_W = BANKS * REC_W;
  localparam int BUF_LATENCY = 1;
  localparam longint IDLE_LIMIT = 200000;

  typedef logic [REC_W-1:0] rec_t;
  typedef rec_t rec_q_t[$];

  // No configuration bus
  `define TB_UNIT_NO_CFG
  `include "tb_unit.svh"

  // ==========================================================================
  // Records
  // ==========================================================================

  // Bits 254:228 are zero in stored records. The tree tests put a tag in
  // bits 253:228, which the compare must ignore and the tree drops.
  function automatic rec_t make_rec(input logic [OMQ_SRT_KEY_W-1:0] key, input logic [31:0] row,
                                    input logic [26:0] tag = '0);
    rec_t r;
    r                                = '0;
    r[254:228]                       = tag;
    r[OMQ_SRT_KEY_HI-:OMQ_SRT_KEY_W] = key;
    r[OMQ_SRT_ROW_LO+:32]            = row;
    return r;
  endfunction

  function automatic logic [CMP_W-1:0] cmp_key(input rec_t r);
    return {r[OMQ_SRT_END_BIT], r[OMQ_SRT_KEY_HI:0]};
  endfunction

  localparam rec_t END_MARKER = {1'b1, {(REC_W - 1) {1'b0}}};

  // A separator closes one group of a stream and is an end marker with the
  // bit below the end bit set
  localparam int SEP_BIT = OMQ_SRT_END_BIT - 1;
  localparam rec_t SEP_MARKER = {2'b11, {(REC_W - 2) {1'b0}}};

  // Key drawn from a narrow range to make ties, a wide one, or a constant
  function automatic logic [OMQ_SRT_KEY_W-1:0] rand_key(input int mode);
    logic [OMQ_SRT_KEY_W-1:0] k;
    case (mode)
      0: k = '0;
      1: k = OMQ_SRT_KEY_W'($urandom_range(7)) << 150;
      default: begin
        for (int w = 0; w < OMQ_SRT_KEY_W; w += 32) k[w+:32] = $urandom();
        if ($urandom_range(1)) k[OMQ_SRT_KEY_W-1-:20] = '0;
      end
    endcase
    return k;
  endfunction

  // Ascending sort of records whose bits 254:228 are zero. Row ids are
  // unique where this is used, so the order is total.
  function automatic void sort_recs(ref rec_q_t q);
    q.sort();
  endfunction

  `include "tb_srt_run_tree.svh"
  `include "tb_srt_run_buf.svh"
  `include "tb_srt_run_runs.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    test = test_plusargs();
    reset_pulse();
    step(2);
    case (test)
      "tree16":      test_tree(0, 2, 40);
      "tree8":       test_tree(1, 2, 40);
      "tree_equal": begin
        test_tree(0, 0, 20);
        test_tree(1, 0, 20);
      end
      "tree_ties": begin
        test_tree(0, 1, 30);
        test_tree(1, 1, 30);
      end
      "tree_sep": begin
        test_tree(0, 2, 20, 3);
        test_tree(0, 1, 10, 5);
        test_tree(1, 2, 20, 3);
      end
      "buf_arb":     test_buf();
      "buf_reset":   test_buf_reset();
      "run_one":     test_run_one();
      "run_short":   test_run_short();
      "run_several": test_run_several();
      "run_equal":   test_run_equal();
      "run_topn":    test_run_topn();
      "run_empty":   test_run_empty();
      "run_flush":   test_run_flush();
      "run_rate":    test_run_rate();
      "run_slow":    test_run_slow();
      default:       fail($sformatf("unknown test '%s'", test));
    endcase
    step(10);
    test_verdict();
  end

endmodule
