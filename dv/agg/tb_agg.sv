// ============================================================================
// tb_agg.sv : unit testbench of the group-by and its table
// ============================================================================

`timescale 1ns / 1ps

module tb_agg;

  `include "omq_cfg.vh"
  `include "omq_stream.vh"
  `include "omq_job.vh"
  `include "omq_tbl.vh"

  // Bench constants
  localparam int MAX_PRINTS = 40;
  localparam longint IDLE_LIMIT = 20000;
  localparam int SWEEP_LIMIT = 5000;
  localparam int GROUP_W = OMQ_KEY_NULL_W + OMQ_KEY_W;
  localparam int REC_W = 2 * OMQ_DATA_W;
  localparam real RATE_TARGET = 0.99;

  `include "tb_unit.svh"

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          phase_start = 1'b0;
  logic [   3:0] phase_mode = OMQ_MODE_SCAN;
  logic          phase_flush = 1'b0;
  wire           agg_done;
  wire           agg_ack;
  wire           agg_err;
  wire  [   7:0] agg_err_code;

  logic          key_valid = 1'b0;
  logic [   1:0] key_lanes = '0;
  logic [ 127:0] key_hash = '0;
  logic [ 255:0] key_data = '0;
  logic [   7:0] key_null = '0;
  logic [ 383:0] key_agg = '0;
  logic [   5:0] key_agg_null = '0;
  logic          key_last = 1'b0;
  wire           agg_key_ready;

  wire  [   3:0] req_valid;
  wire  [   3:0] req_write;
  wire  [   3:0] req_pair;
  wire  [   3:0] req_lock;
  wire  [   3:0] req_unlock;
  wire  [  55:0] req_entry;
  wire  [2047:0] req_wdata;
  wire  [  23:0] req_tag;
  wire  [   3:0] tbl_req_ready;
  wire  [   3:0] tbl_rsp_valid;
  wire  [  23:0] tbl_rsp_tag;
  wire  [2047:0] tbl_rsp_data;
  wire           tbl_busy;
  wire  [   1:0] alloc_valid;
  wire  [  27:0] alloc_entry;
  wire  [   1:0] alloc_take;
  wire           park_valid;
  wire  [  13:0] park_entry;
  wire           park_take;

  wire           snk_valid;
  wire  [ 255:0] snk_data;
  wire  [   5:0] snk_bytes;
  wire  [   3:0] snk_count;
  logic          snk_ready = 1'b0;

  omq_tbl u_tbl (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_phase_start_i(phase_start),
    .cmd_phase_mode_i (phase_mode),
    .tbl_busy_o       (tbl_busy),
    .tbl_req_valid_i  (req_valid),
    .tbl_req_write_i  (req_write),
    .tbl_req_pair_i   (req_pair),
    .tbl_req_lock_i   (req_lock),
    .tbl_req_unlock_i (req_unlock),
    .tbl_req_entry_i  (req_entry),
    .tbl_req_wdata_i  (req_wdata),
    .tbl_req_tag_i    (req_tag),
    .tbl_req_ready_o  (tbl_req_ready),
    .tbl_rsp_valid_o  (tbl_rsp_valid),
    .tbl_rsp_tag_o    (tbl_rsp_tag),
    .tbl_rsp_data_o   (tbl_rsp_data),
    .tbl_alloc_valid_o(alloc_valid),
    .tbl_alloc_entry_o(alloc_entry),
    .tbl_alloc_take_i (alloc_take),
    .tbl_park_valid_o (park_valid),
    .tbl_park_entry_o (park_entry),
    .tbl_park_take_i  (park_take)
  );

  omq_agg u_agg (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_cfg_valid_i   (cfg_valid),
    .cmd_cfg_index_i   (cfg_index),
    .cmd_cfg_data_i    (cfg_data),
    .cmd_phase_start_i (phase_start),
    .cmd_phase_mode_i  (phase_mode),
    .cmd_phase_flush_i (phase_flush),
    .agg_done_o        (agg_done),
    .agg_ack_o         (agg_ack),
    .agg_err_o         (agg_err),
    .agg_err_code_o    (agg_err_code),
    .hsh_key_valid_i   (key_valid),
    .hsh_key_lanes_i   (key_lanes),
    .hsh_key_hash_i    (key_hash),
    .hsh_key_data_i    (key_data),
    .hsh_key_null_i    (key_null),
    .hsh_key_agg_i     (key_agg),
    .hsh_key_agg_null_i(key_agg_null),
    .hsh_key_last_i    (key_last),
    .agg_key_ready_o   (agg_key_ready),
    .agg_req_valid_o   (req_valid),
    .agg_req_write_o   (req_write),
    .agg_req_pair_o    (req_pair),
    .agg_req_lock_o    (req_lock),
    .agg_req_unlock_o  (req_unlock),
    .agg_req_entry_o   (req_entry),
    .agg_req_wdata_o   (req_wdata),
    .agg_req_tag_o     (req_tag),
    .tbl_req_ready_i   (tbl_req_ready),
    .tbl_rsp_valid_i   (tbl_rsp_valid),
    .tbl_rsp_tag_i     (tbl_rsp_tag),
    .tbl_rsp_data_i    (tbl_rsp_data),
    .tbl_busy_i        (tbl_busy),
    .tbl_alloc_valid_i (alloc_valid),
    .tbl_alloc_entry_i (alloc_entry),
    .agg_alloc_take_o  (alloc_take),
    .tbl_park_valid_i  (park_valid),
    .tbl_park_entry_i  (park_entry),
    .agg_park_take_o   (park_take),
    .snk_rec_valid_o   (snk_valid),
    .snk_rec_data_o    (snk_data),
    .snk_rec_bytes_o   (snk_bytes),
    .snk_rec_count_o   (snk_count),
    .snk_rec_ready_i   (snk_ready)
  );

  // ==========================================================================
  // Stream checks on the table ports and the record port
  // ==========================================================================

  // A flush may drop any stream, so the checks pause from the flush pulse to
  // its ack
  logic flush_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_window_q <= 1'b0;
    else if (phase_flush) flush_window_q <= 1'b1;
    else if (agg_ack) flush_window_q <= 1'b0;
  end

  omq_stream_chk #(
    .WIDTH(OMQ_DATA_W + OMQ_REC_BYTES_W + OMQ_REC_COUNT_W)
  ) u_snk_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(snk_valid),
    .ready_i(snk_ready || phase_flush || flush_window_q),
    .data_i ({snk_data, snk_bytes, snk_count})
  );

  for (genvar port = 0; port < OMQ_TBL_PORTS; port++) begin : g_req_chk
    omq_stream_chk #(
      .WIDTH(4 + OMQ_TBL_IDX_W + OMQ_TBL_PAIR_W + OMQ_TBL_TAG_W)
    ) u_req_chk (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(req_valid[port]),
      .ready_i(tbl_req_ready[port] || phase_flush || flush_window_q),
      .data_i({
        req_write[port],
        req_pair[port],
        req_lock[port],
        req_unlock[port],
        req_entry[port*OMQ_TBL_IDX_W+:OMQ_TBL_IDX_W],
        req_wdata[port*OMQ_TBL_PAIR_W+:OMQ_TBL_PAIR_W],
        req_tag[port*OMQ_TBL_TAG_W+:OMQ_TBL_TAG_W]
      })
    );
  end

  // ==========================================================================
  // Phase monitor
  // ==========================================================================

  // Phase that runs, from its start pulse to its done, or to the ack of the
  // flush that cuts it
  logic         phase_live_q;
  logic   [3:0] phase_live_mode_q;
  int           done_count;
  int           ack_count;
  int           err_count;
  logic   [7:0] err_code_seen;
  longint       err_cycle;
  longint       activity;
  longint       start_cycle;
  longint       done_cycle;
  int           walk_takes;
  longint       next_writes = 0;
  longint       more_writes = 0;
  bit           slot_written      [int];
  bit           slot_walked       [int];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_live_q      <= 1'b0;
      phase_live_mode_q <= OMQ_MODE_SCAN;
    end else if (phase_start) begin
      phase_live_q      <= 1'b1;
      phase_live_mode_q <= phase_mode;
    end else if (agg_done || agg_ack) begin
      phase_live_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (agg_done) begin
        done_count++;
        done_cycle = cycle;
      end
      if (agg_err) begin
        err_count++;
        err_code_seen = agg_err_code;
        err_cycle     = cycle;
      end
      if (phase_start) start_cycle = cycle;
      if (agg_ack) ack_count++;
      if (park_valid && park_take) begin
        walk_takes++;
        slot_walked[int'(park_entry)] = 1'b1;
      end
      if (phase_start && phase_mode == OMQ_MODE_AGGREGATE) slot_written.delete();
      if (phase_start) slot_walked.delete();
      for (int port = 0; port < OMQ_TBL_PORTS; port++) begin
        if (req_valid[port] && tbl_req_ready[port] && req_write[port] && req_pair[port] &&
            req_wdata[port*OMQ_TBL_PAIR_W+OMQ_GRP_REC]) begin
          slot_written[int'(req_entry[port*OMQ_TBL_IDX_W+:OMQ_TBL_IDX_W])] = 1'b1;
          if (req_wdata[port*OMQ_TBL_PAIR_W+OMQ_GRP_NEXT_VALID]) next_writes++;
          if (req_wdata[port*OMQ_TBL_PAIR_W+OMQ_GRP_MORE]) more_writes++;
        end
      end
      if ((req_valid & tbl_req_ready) != '0 || (snk_valid && snk_ready) ||
          (key_valid && agg_key_ready))
        activity++;
    end
  end

  // Every request field low with no phase
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!phase_live_q && !phase_start && !flush_window_q) |->
      ({req_valid, req_write, req_pair, req_lock, req_unlock} == '0 && req_entry == '0 &&
       req_wdata == '0 && req_tag == '0 && alloc_take == '0 && !park_take))
  else fail("table request fields not zero without a phase");

  a_key_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_key_ready |-> (phase_live_q && phase_live_mode_q == OMQ_MODE_AGGREGATE))
  else fail("key stream ready outside AGGREGATE");

  a_snk_in_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    snk_valid |-> ((phase_live_q && phase_live_mode_q == OMQ_MODE_GROUP_OUT) ||
                   flush_window_q || phase_flush))
  else fail("record offered outside GROUP_OUT");

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) agg_done |-> phase_live_q)
  else fail("done pulse with no phase running");

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) agg_ack |-> flush_window_q)
  else fail("ack pulse with no flush");

  a_err_in_aggregate :
  assert property (@(posedge clk) disable iff (!rst_n)
    agg_err |-> (phase_live_q && phase_live_mode_q == OMQ_MODE_AGGREGATE))
  else fail("err pulse outside AGGREGATE");

  // ==========================================================================
  // Update context occupancy
  // ==========================================================================

  // Hold is counted from the cycle a context leaves idle to the cycle it is
  // idle again. A stop cuts a hold, which is then dropped.
  localparam int CTXS = OMQ_AGG_CTX;
  localparam int HOLD_BINS = 8;
  localparam int HOLD_EDGES[HOLD_BINS] = '{8, 10, 12, 16, 24, 32, 64, 1 << 30};

  longint occ_start[CTXS];
  bit occ_live[CTXS];
  longint occ_holds;
  longint occ_hold_sum;
  int occ_hold_max;
  longint occ_hold_bin[HOLD_BINS];
  longint occ_busy_bin[CTXS+1];
  longint occ_cycles;
  longint occ_wait_lock;
  longint occ_wait_walk;
  longint occ_wait_alloc;
  longint occ_wait_write;
  longint occ_wait_home;
  longint occ_ev_no_ctx;
  longint occ_write_held;
  longint occ_write_room;
  longint occ_ev_key_busy;

  wire [CTXS-1:0] occ_idle = u_agg.u_upd.ctx_idle;
  wire [CTXS-1:0] occ_lock_req = u_agg.u_upd.ctx_lock_req;
  wire [CTXS-1:0] occ_rel_req = u_agg.u_upd.ctx_rel_req;
  wire [CTXS-1:0] occ_alloc_req = u_agg.u_upd.ctx_alloc_req;
  wire [CTXS-1:0] occ_wr_req = u_agg.u_upd.ctx_wr_req;
  wire [CTXS-1:0] occ_home_req = u_agg.u_upd.ctx_home_req;
  wire [CTXS-1:0] occ_home_cand = u_agg.u_upd.home_cand;
  wire [CTXS-1:0] occ_home_grant = u_agg.u_upd.home_grant;
  wire occ_home_load = u_agg.u_upd.home_advance;
  wire occ_ev_wait = u_agg.u_upd.agg_ev_valid_i && u_agg.u_upd.agg_ev_group_i &&
                     u_agg.u_upd.upd_go && !u_agg.u_upd.agg_ev_ready_o;

  // Longest unbroken wait of one context to ask for a read, an unlock, a
  // write and a home write
  localparam int ASKS = 4;
  int occ_ask_run         [CTXS] [ASKS];
  int occ_ask_max         [ASKS];

  // Most port 3 loads of other contexts while one context asks for port 3
  int occ_home_passed     [CTXS];
  int occ_home_passed_max;

  function automatic real occ_share(input longint part, input longint whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  task automatic occupancy_clear();
    occ_holds       = 0;
    occ_hold_sum    = 0;
    occ_hold_max    = 0;
    occ_cycles      = 0;
    occ_wait_lock   = 0;
    occ_wait_walk   = 0;
    occ_wait_alloc  = 0;
    occ_wait_write  = 0;
    occ_wait_home   = 0;
    occ_ev_no_ctx   = 0;
    occ_write_held  = 0;
    occ_write_room  = 0;
    occ_ev_key_busy = 0;
    foreach (occ_hold_bin[bin]) occ_hold_bin[bin] = 0;
    foreach (occ_busy_bin[bin]) occ_busy_bin[bin] = 0;
    foreach (occ_live[ctx]) occ_live[ctx] = 1'b0;
    foreach (occ_ask_run[ctx, ask]) occ_ask_run[ctx][ask] = 0;
    foreach (occ_ask_max[ask]) occ_ask_max[ask] = 0;
    foreach (occ_home_passed[ctx]) occ_home_passed[ctx] = 0;
    occ_home_passed_max = 0;
  endtask

  task automatic occupancy_report(input string what);
    string  line;
    longint busy_sum;
    longint busy_cycles;
    int     low;
    busy_sum = 0;
    foreach (occ_busy_bin[count]) busy_sum += longint'(count) * occ_busy_bin[count];
    busy_cycles = busy_sum == 0 ? 1 : busy_sum;
    $display("%s: contexts %0d holds, mean hold %0.2f cycles, max %0d, mean busy %0.2f of %0d",
             what, occ_holds, occ_holds == 0 ? 0.0 : real'(occ_hold_sum) / real'(occ_holds),
             occ_hold_max, occ_cycles == 0 ? 0.0 : real'(busy_sum) / real'(occ_cycles), CTXS);
    line = "";
    low  = 1;
    foreach (occ_hold_bin[bin]) begin
      if (bin == HOLD_BINS - 1)
        line = {line, $sformatf(" >%0d:%0.1f%%", low - 1, occ_share(occ_hold_bin[bin], occ_holds))};
      else
        line = {
          line,
          $sformatf(
              " %0d-%0d:%0.1f%%", low, HOLD_EDGES[bin], occ_share(occ_hold_bin[bin], occ_holds)
          )
        };
      low = HOLD_EDGES[bin] + 1;
    end
    $display("%s: hold cycles%s", what, line);
    line = "";
    foreach (occ_busy_bin[count])
      if (occ_busy_bin[count] != 0)
        line = {line, $sformatf(" %0d:%0.1f%%", count, occ_share(occ_busy_bin[count], occ_cycles))};
    $display("%s: busy contexts%s", what, line);
    $display("%s: busy context cycles asking for a read %0.1f%%, an unlock %0.1f%%", what,
             occ_share(occ_wait_lock, busy_cycles), occ_share(occ_wait_walk, busy_cycles));
    $display(
        "%s: busy context cycles asking for a slot %0.1f%%, a write %0.1f%%, a home port %0.1f%%",
        what, occ_share(occ_wait_alloc, busy_cycles), occ_share(occ_wait_write, busy_cycles),
        occ_share(occ_wait_home, busy_cycles));
    $display("%s: longest wait to ask for a read %0d, an unlock %0d, a write %0d, a home port %0d",
             what, occ_ask_max[0], occ_ask_max[1], occ_ask_max[2], occ_ask_max[3]);
    $display("%s: most port 3 loads of other contexts ahead of an asking context %0d", what,
             occ_home_passed_max);
    $display("%s: eviction held %0d cycles with no idle context, %0d with its key busy", what,
             occ_ev_no_ctx, occ_ev_key_busy);
    $display("%s: write port cycles held %0d, of them %0d for bitmap queue room", what,
             occ_write_held, occ_write_room);
  endtask

  initial occupancy_clear();

  always @(posedge clk) begin
    if (!rst_n || phase_flush) begin
      foreach (occ_live[ctx]) occ_live[ctx] = 1'b0;
    end else if (phase_live_q && phase_live_mode_q == OMQ_MODE_AGGREGATE) begin
      int busy;
      busy = 0;
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        if (!occ_idle[ctx]) begin
          busy++;
          if (!occ_live[ctx]) begin
            occ_live[ctx]  = 1'b1;
            occ_start[ctx] = cycle;
          end
        end else if (occ_live[ctx]) begin
          int hold;
          occ_live[ctx] = 1'b0;
          hold          = int'(cycle - occ_start[ctx]);
          occ_holds++;
          occ_hold_sum += hold;
          if (hold > occ_hold_max) occ_hold_max = hold;
          for (int bin = 0; bin < HOLD_BINS; bin++) begin
            if (hold <= HOLD_EDGES[bin]) begin
              occ_hold_bin[bin]++;
              break;
            end
          end
        end
      end
      occ_cycles++;
      occ_busy_bin[busy]++;
      occ_wait_lock += $countones(occ_lock_req);
      occ_wait_walk += $countones(occ_rel_req);
      occ_wait_alloc += $countones(occ_alloc_req);
      occ_wait_write += $countones(occ_wr_req);
      occ_wait_home += $countones(occ_home_req);
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        bit asking[ASKS];
        asking = '{occ_lock_req[ctx], occ_rel_req[ctx], occ_wr_req[ctx], occ_home_req[ctx]};
        for (int ask = 0; ask < ASKS; ask++) begin
          occ_ask_run[ctx][ask] = asking[ask] ? occ_ask_run[ctx][ask] + 1 : 0;
          if (occ_ask_run[ctx][ask] > occ_ask_max[ask]) occ_ask_max[ask] = occ_ask_run[ctx][ask];
        end
        if (!occ_home_cand[ctx] || (occ_home_load && occ_home_grant[ctx])) begin
          occ_home_passed[ctx] = 0;
        end else if (occ_home_load) begin
          occ_home_passed[ctx]++;
          occ_home_passed_max = occ_home_passed[ctx] > occ_home_passed_max ?
                                occ_home_passed[ctx] : occ_home_passed_max;
        end
      end
      for (int port = 2; port < OMQ_TBL_PORTS; port++) begin
        if (req_valid[port] && req_write[port] && !tbl_req_ready[port]) begin
          occ_write_held++;
          if (!u_tbl.tbl_bmp_room) occ_write_room++;
        end
      end
      if (occ_ev_wait) begin
        if (!u_agg.u_upd.idle_any) occ_ev_no_ctx++;
        else occ_ev_key_busy++;
      end
    end
  end

  // ==========================================================================
  // Job, rows and reference group-by
  // ==========================================================================

  typedef struct packed {
    logic [OMQ_KEY_W-1:0]              key;
    logic [OMQ_KEY_NULL_W-1:0]         nulls;
    logic [OMQ_MAX_AGGS*OMQ_AGG_W-1:0] values;
    logic [OMQ_MAX_AGGS-1:0]           agg_nulls;
  } row_t;

  // Exact state, 128 bits an aggregate
  typedef struct packed {
    logic [OMQ_MAX_AGGS-1:0]     seen;
    logic [OMQ_MAX_AGGS*128-1:0] acc;
  } model_t;

  int job_keys = 2;
  int job_width = 8;
  int job_naggs = 3;
  logic [2:0] job_func[OMQ_MAX_AGGS] = '{OMQ_AGG_COUNT_STAR, OMQ_AGG_SUM, OMQ_AGG_MAX};
  row_t rows[$];

  // A forced hash keeps one hash per key, as omq_hsh does, but lets a test
  // pick the home and fingerprint
  logic [63:0] forced_hash[logic [OMQ_KEY_W-1:0]];

  function automatic logic [63:0] real_hash(input logic [127:0] key);
    logic [127:0] low_product;
    logic [127:0] high_product;
    low_product  = {64'd0, key[63:0]} * {64'd0, OMQ_HASH_MUL_LO};
    high_product = {64'd0, key[127:64]} * {64'd0, OMQ_HASH_MUL_HI};
    return low_product[127:64] ^ low_product[63:0] ^ high_product[127:64] ^ high_product[63:0];
  endfunction

  function automatic logic [63:0] hash_of(input logic [127:0] key);
    if (forced_hash.exists(key)) return forced_hash[key];
    return real_hash(key);
  endfunction

  function automatic logic [12:0] home_of(input logic [127:0] key);
    logic [63:0] hash;
    hash = hash_of(key);
    return {hash[13:3], hash[1:0]};
  endfunction

  function automatic logic [7:0] fp_of(input logic [127:0] key);
    logic [63:0] hash;
    hash = hash_of(key);
    return hash[OMQ_HASH_FP_LO+:OMQ_FP_W];
  endfunction

  function automatic int job_rows_groups();
    bit seen[logic [GROUP_W-1:0]];
    foreach (rows[i]) seen[{rows[i].nulls, rows[i].key}] = 1'b1;
    return seen.num();
  endfunction

  // Expected records, and the record of each group for the diagnosis
  string             expect_list    [$];
  logic  [REC_W-1:0] expect_by_group[logic [GROUP_W-1:0]];
  int                expect_groups;

  function automatic model_t fold(input model_t state, input row_t row);
    model_t         next;
    logic   [127:0] acc;
    logic   [127:0] value;
    bit             is_null;
    next = state;
    for (int agg = 0; agg < job_naggs; agg++) begin
      acc     = state.acc[agg*128+:128];
      value   = {{64{row.values[agg*64+63]}}, row.values[agg*64+:64]};
      is_null = row.agg_nulls[agg];
      case (job_func[agg])
        OMQ_AGG_COUNT_STAR: acc = acc + 1;
        OMQ_AGG_COUNT: if (!is_null) acc = acc + 1;
        OMQ_AGG_SUM: if (!is_null) acc = acc + value;
        OMQ_AGG_MIN:
        if (!is_null && (!state.seen[agg] || $signed(value) < $signed(acc))) acc = value;
        OMQ_AGG_MAX:
        if (!is_null && (!state.seen[agg] || $signed(value) > $signed(acc))) acc = value;
        default: ;
      endcase
      if (!is_null) next.seen[agg] = 1'b1;
      next.acc[agg*128+:128] = acc;
    end
    return next;
  endfunction

  function automatic logic [REC_W-1:0] record_of(input logic [GROUP_W-1:0] group,
                                                 input model_t state);
    logic [REC_W-1:0] rec;
    logic [    127:0] acc;
    rec          = '0;
    rec[127:0]   = group[OMQ_KEY_W-1:0];
    rec[131:128] = group[GROUP_W-1:OMQ_KEY_W];
    for (int agg = 0; agg < job_naggs; agg++) begin
      acc = state.acc[agg*128+:128];
      if (job_func[agg] == OMQ_AGG_COUNT_STAR || job_func[agg] == OMQ_AGG_COUNT) begin
        rec[256+64*agg+:64] = acc[63:0];
      end else if (!state.seen[agg]) begin
        rec[136+agg] = 1'b1;
      end else begin
        rec[256+64*agg+:64] = acc[63:0];
        if (job_func[agg] == OMQ_AGG_SUM && acc[127:63] != '0 && acc[127:63] != '1)
          rec[144+agg] = 1'b1;
      end
    end
    return rec;
  endfunction

  function automatic string rec_text(input logic [REC_W-1:0] rec);
    return $sformatf("%0128h", rec);
  endfunction

  // Bench self-check: one record changed in the reference
  bit tamper_expected = 1'b0;

  task automatic build_expected();
    model_t state_of[logic [GROUP_W-1:0]];
    expect_list.delete();
    expect_by_group.delete();
    foreach (rows[i]) begin
      logic [GROUP_W-1:0] group;
      group = {rows[i].nulls, rows[i].key};
      if (!state_of.exists(group)) state_of[group] = '0;
      state_of[group] = fold(state_of[group], rows[i]);
    end
    foreach (state_of[group]) begin
      logic [REC_W-1:0] rec;
      rec = record_of(group, state_of[group]);
      if (tamper_expected && expect_list.size() == 0) rec[300] = ~rec[300];
      expect_by_group[group] = rec;
      expect_list.push_back(rec_text(rec));
    end
    expect_groups = expect_list.size();
    expect_list.sort();
  endtask

  // ==========================================================================
  // Key stream driver
  // ==========================================================================

  row_t   key_queue            [$];
  bit     key_on = 1'b0;
  bit     key_kill = 1'b0;
  bit     key_taken = 1'b0;
  bit     key_full_rate = 1'b0;
  int     key_gap_pct = 20;
  int     key_single_pct = 20;
  bit     key_last_sent;
  int     key_rows_sent;
  longint key_first_cycle;
  longint key_last_cycle;

  task automatic key_scramble();
    key_lanes    = 2'($urandom);
    key_hash     = {$urandom, $urandom, $urandom, $urandom};
    key_data     = {8{$urandom}};
    key_null     = 8'($urandom);
    key_agg      = {12{$urandom}};
    key_agg_null = 6'($urandom);
    key_last     = 1'($urandom);
  endtask

  // Lanes past the row count carry noise. Within a row, COUNT(*) and unused
  // aggregates are zero and not null, as omq_hsh drives them.
  task automatic key_form();
    int lanes;
    bit last;
    lanes = key_queue.size() < 2 ? key_queue.size() : 2;
    if (lanes == 2 && !key_full_rate && chance(key_single_pct)) lanes = 1;
    last = lanes == key_queue.size() && (lanes == 0 || key_full_rate || !chance(30));
    if (lanes == 0 && !last) return;
    key_scramble();
    for (int lane = 0; lane < lanes; lane++) begin
      row_t item;
      item                                          = key_queue[lane];
      key_hash[lane*OMQ_HASH_W+:OMQ_HASH_W]         = hash_of(item.key);
      key_data[lane*OMQ_KEY_W+:OMQ_KEY_W]           = item.key;
      key_null[lane*OMQ_KEY_NULL_W+:OMQ_KEY_NULL_W] = item.nulls;
      for (int agg = 0; agg < OMQ_MAX_AGGS; agg++) begin
        bit used;
        used = agg < job_naggs && job_func[agg] != OMQ_AGG_COUNT_STAR;
        key_agg[(lane*OMQ_MAX_AGGS+agg)*OMQ_AGG_W+:OMQ_AGG_W] =
            used ? item.values[agg*OMQ_AGG_W+:OMQ_AGG_W] : '0;
        key_agg_null[lane*OMQ_MAX_AGGS+agg] = used && item.agg_nulls[agg];
      end
    end
    key_lanes = lanes == 2 ? 2'b11 : lanes == 1 ? 2'b01 : 2'b00;
    key_last  = last;
    key_valid = 1'b1;
  endtask

  initial begin
    key_scramble();
    forever begin
      @(negedge clk);
      if (key_taken) begin
        key_valid = 1'b0;
        key_taken = 1'b0;
      end
      if (key_kill) begin
        key_valid = 1'b0;
        key_on    = 1'b0;
        key_kill  = 1'b0;
        key_queue.delete();
      end
      if (!key_valid) key_scramble();
      if (!key_valid && key_on && rst_n && (key_full_rate || !chance(key_gap_pct))) key_form();
      #0.5;
      key_taken = rst_n && key_valid && agg_key_ready;
      if (key_taken) begin
        int lanes;
        lanes = key_lanes == 2'b11 ? 2 : key_lanes == 2'b01 ? 1 : 0;
        if (key_rows_sent == 0 && lanes != 0) key_first_cycle = cycle;
        if (lanes != 0) key_last_cycle = cycle;
        key_rows_sent += lanes;
        repeat (lanes) void'(key_queue.pop_front());
        if (key_last) begin
          key_last_sent = 1'b1;
          key_on        = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Record monitor
  // ==========================================================================

  int                snk_ready_pct = 100;
  string             rec_list            [$];
  logic  [REC_W-1:0] rec_by_text         [string];
  logic  [REC_W-1:0] rec_first;
  bit                rec_half = 1'b0;
  bit                rec_ignore = 1'b0;

  // Every record is two 32-byte transfers, the second completing it
  task automatic take_transfer();
    if (snk_bytes != 6'(OMQ_BEAT_BYTES))
      fail($sformatf("record transfer of %0d bytes, expected 32", snk_bytes));
    if (snk_count != 4'(rec_half))
      fail($sformatf("record transfer %0d of 2 with count %0d", rec_half + 1, snk_count));
    if (!rec_half) begin
      rec_first[255:0] = snk_data;
      rec_half         = 1'b1;
    end else begin
      rec_first[511:256] = snk_data;
      rec_half           = 1'b0;
      if (!rec_ignore) begin
        rec_list.push_back(rec_text(rec_first));
        rec_by_text[rec_text(rec_first)] = rec_first;
      end
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      snk_ready = chance(snk_ready_pct);
      #0.5;
      if (rst_n && snk_valid && snk_ready) take_transfer();
    end
  end

  // ==========================================================================
  // Configuration and phases
  // ==========================================================================

  int unsigned job_rows_a;

  // Key columns come first, then one INT64 column per aggregate
  function automatic logic [255:0] section(input int index);
    logic [255:0] data;
    int           ncols;
    ncols = job_keys + job_naggs;
    data  = '0;
    if (index == OMQ_SEC_HEADER) begin
      data[OMQ_HDR_NCOLS*8+:8]     = 8'(ncols);
      data[OMQ_HDR_CAPACITY*8+:32] = 32'hFFFF_FFFF;
      data[OMQ_HDR_OUT_ADDR*8+:64] = 64'h1_0000;
      for (int c = 0; c < ncols; c++) begin
        logic [3:0] kind;
        kind = c >= job_keys || job_width == 8 ? OMQ_TYPE_INT64 : OMQ_TYPE_INT32;
        data[(OMQ_HDR_COL_TYPE+c)*8+:8] = {3'd0, 1'b1, kind};
      end
    end
    if (index == OMQ_SEC_OPER) begin
      data[OMQ_OPER_KEYS*8+:8]  = 8'(job_keys);
      data[OMQ_OPER_NAGGS*8+:8] = 8'(job_naggs);
      for (int agg = 0; agg < job_naggs; agg++)
      data[(OMQ_OPER_AGG0+agg)*8+:8] = {1'b0, 3'(job_keys + agg), 1'b0, job_func[agg]};
    end
    if (index == int'(OMQ_CFG_DESC_LO)) begin
      data[OMQ_DESC_OPCODE*8+:8]    = OMQ_OP_GROUPBY;
      data[OMQ_DESC_JOB_LEN*8+:32]  = 32'd1024;
      data[OMQ_DESC_JOB_ADDR*8+:64] = 64'h8000;
      data[OMQ_DESC_ROWS_A*8+:32]   = job_rows_a;
    end
    return data;
  endfunction

  task automatic send_config(input int unsigned rows_a);
    job_rows_a = rows_a;
    send_sections(0);
  endtask

  // Ways a phase can end
  localparam int CUT_NONE = 0;
  localparam int CUT_FLUSH = 1;
  localparam int CUT_RESET = 2;

  task automatic wait_sweep(input string name);
    int waited;
    waited = 2;
    step(2);
    while (tbl_busy && waited < SWEEP_LIMIT) begin
      step();
      waited++;
    end
    if (tbl_busy) fail($sformatf("%s: table still busy after %0d cycles", name, SWEEP_LIMIT));
    else $display("%s: table sweep ended %0d cycles after reset", name, waited);
  endtask

  task automatic reset_release();
    key_kill = 1'b1;
    reset_pulse();
  endtask

  // Error expected from the next AGGREGATE, zero for none
  logic [7:0] expect_err = '0;

  // Flush as omq_cmd sends it, then one ack
  task automatic flush_phase(input string what, output bit ok);
    int waited;
    key_kill    = 1'b1;
    rec_ignore  = 1'b1;
    ack_count   = 0;
    phase_flush = 1'b1;
    step();
    phase_flush = 1'b0;
    waited      = 0;
    while (ack_count == 0 && longint'(waited) < IDLE_LIMIT) begin
      step();
      waited++;
    end
    step(8);
    rec_ignore = 1'b0;
    rec_half   = 1'b0;
    if (ack_count != 1) fail($sformatf("%s: %0d ack pulses for one flush", what, ack_count));
    else $display("%s: ack %0d cycles after the flush", what, waited + 1);
    ok = ack_count == 1;
  endtask

  // Slots written with a group in AGGREGATE that the walk never offered
  task automatic walk_report(input string what);
    int shown;
    shown = 0;
    foreach (slot_written[entry]) begin
      if (!slot_walked.exists(entry) && shown++ < 8)
        $display("  %s: slot %04h holds a group and was not walked", what, entry);
    end
    foreach (slot_walked[entry]) begin
      if (!slot_written.exists(entry) && shown++ < 8)
        $display("  %s: slot %04h walked without a group written", what, entry);
    end
  endtask

  // Run one phase: the mode at least four cycles ahead of the start, rows on
  // the key stream for AGGREGATE, then done, err, or a flush or a reset after
  // cut_after cycles. Returns 1 when the phase ended as asked.
  task automatic do_phase(input string name, input logic [3:0] mode, input int cut,
                          input int cut_after, output bit ok);
    longint seen;
    longint since;
    int     waited;
    string  what;
    bit     rows_phase;
    ok         = 1'b0;
    what       = $sformatf("%s mode %0d", name, mode);
    rows_phase = mode == OMQ_MODE_AGGREGATE;

    phase_mode = mode;
    step(4 + $urandom_range(3));
    done_count    = 0;
    ack_count     = 0;
    err_count     = 0;
    walk_takes    = 0;
    key_last_sent = 1'b0;
    key_rows_sent = 0;
    if (rows_phase) key_queue = rows;
    phase_start = 1'b1;
    step();
    phase_start = 1'b0;
    key_on      = rows_phase;

    // Wait for done or err, or for the cut
    seen        = activity;
    since       = 0;
    waited      = 0;
    while (done_count == 0 && err_count == 0 && (cut == CUT_NONE || waited < cut_after)) begin
      step();
      waited++;
      if (activity != seen) begin
        seen  = activity;
        since = 0;
      end else if (++since > IDLE_LIMIT) begin
        fail($sformatf(
             "%s: no progress for %0d cycles, %0d of %0d rows sent, %0d records of %0d",
             what,
             IDLE_LIMIT,
             key_rows_sent,
             rows.size(),
             rec_list.size(),
             expect_groups
             ));
        $display("  %0d slots taken from the walk, walk offer %0b entry %04h, record valid %0b",
                 walk_takes, park_valid, park_entry, snk_valid);
        $display("  requests %04b, key valid %0b ready %0b, table busy %0b", req_valid, key_valid,
                 agg_key_ready, tbl_busy);
        if (mode == OMQ_MODE_GROUP_OUT) walk_report(what);
        break;
      end
    end

    // An error ends the phase through a flush, as omq_cmd does it
    if (err_count != 0) begin
      step(8);
      if (err_count != 1) fail($sformatf("%s: %0d err pulses", what, err_count));
      if (err_code_seen != expect_err || !rows_phase)
        fail($sformatf("%s: err code %02h, expected %02h", what, err_code_seen, expect_err));
      else $display("%s: err code %02h after %0d rows", what, err_code_seen, key_rows_sent);
      if (done_count != 0) $display("%s: done also pulsed after the err", what);
      flush_phase(what, ok);
      ok = 1'b0;
      return;
    end

    case (cut)
      CUT_NONE: begin
        // A hung phase is reset, so that the next job starts clean
        if (done_count == 0) begin
          key_kill = 1'b1;
          reset_release();
          rec_half = 1'b0;
          wait_sweep({what, " recovery"});
          return;
        end
        step(8);
        if (done_count != 1) fail($sformatf("%s: %0d done pulses", what, done_count));
        if (err_count != 0) fail($sformatf("%s: err code %02h after done", what, err_code_seen));
        if (rows_phase && expect_err != '0)
          fail($sformatf("%s: done without the err %02h", what, expect_err));
        if (rows_phase && (key_on || !key_last_sent))
          fail($sformatf("%s: done before the last key transfer", what));
        if (mode != OMQ_MODE_AGGREGATE && mode != OMQ_MODE_GROUP_OUT &&
            done_cycle != start_cycle + 1)
          fail($sformatf(
               "%s: done %0d cycles after the start of a mode without work",
               what,
               done_cycle - start_cycle
               ));
        if (rows_phase || mode == OMQ_MODE_GROUP_OUT)
          $display("%s: done %0d cycles after the start", what, done_cycle - start_cycle);
        key_on = 1'b0;
        ok     = 1'b1;
      end
      CUT_FLUSH: begin
        if (done_count != 0)
          $display("%s: done came %0d cycles after start, before the flush", what, waited);
        flush_phase($sformatf("%s flushed after %0d cycles", what, cut_after), ok);
        if (done_count > 1) fail($sformatf("%s: %0d done pulses", what, done_count));
      end
      default: begin
        $display("%s: reset after %0d cycles, %0d rows sent", what, cut_after, key_rows_sent);
        reset_release();
        rec_half = 1'b0;
        wait_sweep(what);
        ok = !tbl_busy;
      end
    endcase
  endtask

  // Every job step runs in one process, so that each step is elaborated
  // once. Verilator inlines tasks at every call site otherwise.
  string       run_name;
  logic  [3:0] run_mode;
  int          run_cut;
  int          run_cut_after;
  bit          run_ok;
  bit          run_go = 1'b0;

  initial begin
    forever begin
      wait (run_go);
      do_phase(run_name, run_mode, run_cut, run_cut_after, run_ok);
      run_go = 1'b0;
    end
  end

  task automatic run_phase(input string name, input logic [3:0] mode, output bit ok,
                           input int cut = CUT_NONE, input int cut_after = 0);
    run_name      = name;
    run_mode      = mode;
    run_cut       = cut;
    run_cut_after = cut_after;
    run_go        = 1'b1;
    wait (!run_go);
    ok = run_ok;
  endtask

  // Sorted multiset comparison, with the fields of a wrong record
  task automatic check_records(input string name);
    string seen_list[$];
    int    want;
    int    got;
    int    shown;
    seen_list = rec_list;
    seen_list.sort();
    if (rec_half) fail($sformatf("%s: half a record left over", name));
    if (seen_list.size() != expect_list.size())
      fail($sformatf("%s: %0d records, expected %0d", name, seen_list.size(), expect_list.size()));
    want  = 0;
    got   = 0;
    shown = 0;
    while (want < expect_list.size() || got < seen_list.size()) begin
      if (want < expect_list.size() && got < seen_list.size() &&
          expect_list[want] == seen_list[got]) begin
        want++;
        got++;
      end else if (got >= seen_list.size() ||
                   (want < expect_list.size() && expect_list[want] < seen_list[got])) begin
        if (shown++ < 8) fail($sformatf("%s: missing record %s", name, expect_list[want]));
        want++;
      end else begin
        logic [  REC_W-1:0] rec;
        logic [GROUP_W-1:0] group;
        rec   = rec_by_text[seen_list[got]];
        group = {rec[131:128], rec[127:0]};
        if (shown++ < 8) begin
          if (expect_by_group.exists(group))
            fail($sformatf(
                 "%s: key %h null %h\n  seen     %s\n  expected %s",
                 name,
                 rec[127:0],
                 rec[131:128],
                 seen_list[got],
                 rec_text(
                     expect_by_group[group]
                 )
                 ));
          else fail($sformatf("%s: record of an unknown group %s", name, seen_list[got]));
        end
        got++;
      end
    end
  endtask

  // Configuration, AGGREGATE and GROUP_OUT, a cut in either, and the
  // comparison. Returns 1 when the job ran to its end.
  task automatic run_job(input string name, output bit done, input int cut_phase = 0,
                         input int cut = CUT_NONE, input int cut_after = 0);
    bit     ok;
    int     errors_at_start;
    longint chk_rows;
    longint chk_closed;
    done            = 1'b0;
    errors_at_start = errors;
    build_expected();
    rec_list.delete();
    rec_by_text.delete();
    rec_half   = 1'b0;
    chk_rows   = omq_agg_chk_pkg::rows;
    chk_closed = omq_agg_chk_pkg::groups_closed;
    send_config(rows.size());
    occupancy_clear();
    run_phase({name, " aggregate"}, OMQ_MODE_AGGREGATE, ok, cut_phase == 1 ? cut : CUT_NONE,
              cut_after);
    if (!ok || cut_phase == 1) return;
    occupancy_report({name, " aggregate"});
    if (omq_agg_chk_pkg::rows - chk_rows != longint'(rows.size()))
      fail($sformatf(
           "%s: update checker saw %0d rows of %0d",
           name,
           omq_agg_chk_pkg::rows - chk_rows,
           rows.size()
           ));
    if (omq_agg_chk_pkg::groups_closed - chk_closed != longint'(expect_groups))
      fail($sformatf(
           "%s: update checker closed %0d groups of %0d",
           name,
           omq_agg_chk_pkg::groups_closed - chk_closed,
           expect_groups
           ));
    run_phase({name, " group_out"}, OMQ_MODE_GROUP_OUT, ok, cut_phase == 2 ? cut : CUT_NONE,
              cut_after);
    if (cut_phase == 2) return;

    // Records of a hung GROUP_OUT are still compared, to tell a lost record
    // from a lost done
    if (!ok) begin
      check_records({name, " before the hang"});
      return;
    end
    check_records(name);
    if (walk_takes != expect_groups)
      $display(
          "%s: note, %0d slots taken from the walk for %0d groups", name, walk_takes, expect_groups
      );
    $display("%s: %0d rows, %0d groups, %0d records, %0s", name, rows.size(), expect_groups,
             rec_list.size(), errors == errors_at_start ? "ok" : "MISMATCH");
    done = 1'b1;
  endtask

  `include "tb_agg_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    test = test_plusargs();
    reset_pulse();
    wait_sweep("reset");
    run_test(test);
    step(20);
    $display("update checker: %0d rows, %0d slot writes, %0d groups closed", omq_agg_chk_pkg::rows,
             omq_agg_chk_pkg::writes, omq_agg_chk_pkg::groups_closed);
    if (omq_agg_chk_pkg::caught.size() != 0 && !omq_agg_chk_pkg::quiet)
      fail("group update checker failures");
    if (u_snk_chk.fail_count != 0) fail("record port handshake failures");
    if (g_req_chk[0].u_req_chk.fail_count + g_req_chk[1].u_req_chk.fail_count +
        g_req_chk[2].u_req_chk.fail_count + g_req_chk[3].u_req_chk.fail_count != 0)
      fail("table port handshake failures");
    test_verdict();
  end

endmodule
