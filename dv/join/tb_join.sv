// ============================================================================
// tb_join.sv : unit testbench of the hash join and its table
// ============================================================================

`timescale 1ns / 1ps

module tb_join;

  `include "omq_cfg.vh"
  `include "omq_stream.vh"
  `include "omq_job.vh"

  // Bench constants
  localparam int MAX_PRINTS = 40;
  localparam longint IDLE_LIMIT = 20000;
  localparam int SWEEP_LIMIT = 5000;
  localparam int FILL_ROWS = OMQ_TBL_ENTRIES;
  localparam real RATE_TARGET = 1.6;
  localparam real READS_TARGET = 1.25;

  `include "tb_unit.svh"

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          phase_start = 1'b0;
  logic [   3:0] phase_mode = OMQ_MODE_SCAN;
  logic          phase_flush = 1'b0;
  wire           join_done;
  wire           join_ack;

  logic          key_valid = 1'b0;
  logic [   1:0] key_lanes = '0;
  logic [ 127:0] key_hash = '0;
  logic [ 255:0] key_data = '0;
  logic [   7:0] key_null = '0;
  logic [  63:0] key_row = '0;
  logic          key_last = 1'b0;
  wire           join_key_ready;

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

  omq_join u_join (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_cfg_valid_i  (cfg_valid),
    .cmd_cfg_index_i  (cfg_index),
    .cmd_cfg_data_i   (cfg_data),
    .cmd_phase_start_i(phase_start),
    .cmd_phase_mode_i (phase_mode),
    .cmd_phase_flush_i(phase_flush),
    .join_done_o      (join_done),
    .join_ack_o       (join_ack),
    .hsh_key_valid_i  (key_valid),
    .hsh_key_lanes_i  (key_lanes),
    .hsh_key_hash_i   (key_hash),
    .hsh_key_data_i   (key_data),
    .hsh_key_null_i   (key_null),
    .hsh_key_row_i    (key_row),
    .hsh_key_last_i   (key_last),
    .join_key_ready_o (join_key_ready),
    .join_req_valid_o (req_valid),
    .join_req_write_o (req_write),
    .join_req_pair_o  (req_pair),
    .join_req_lock_o  (req_lock),
    .join_req_unlock_o(req_unlock),
    .join_req_entry_o (req_entry),
    .join_req_wdata_o (req_wdata),
    .join_req_tag_o   (req_tag),
    .tbl_req_ready_i  (tbl_req_ready),
    .tbl_rsp_valid_i  (tbl_rsp_valid),
    .tbl_rsp_tag_i    (tbl_rsp_tag),
    .tbl_rsp_data_i   (tbl_rsp_data),
    .tbl_busy_i       (tbl_busy),
    .tbl_alloc_valid_i(alloc_valid),
    .tbl_alloc_entry_i(alloc_entry),
    .join_alloc_take_o(alloc_take),
    .tbl_park_valid_i (park_valid),
    .tbl_park_entry_i (park_entry),
    .join_park_take_o (park_take),
    .snk_rec_valid_o  (snk_valid),
    .snk_rec_data_o   (snk_data),
    .snk_rec_bytes_o  (snk_bytes),
    .snk_rec_count_o  (snk_count),
    .snk_rec_ready_i  (snk_ready)
  );

  // ==========================================================================
  // Stream checks on the table ports and the record port
  // ==========================================================================

  // A flush may drop any stream, so the checks pause from the flush pulse
  // to its ack.
  logic flush_window_q;
  logic snk_chk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_window_q <= 1'b0;
    else if (phase_flush) flush_window_q <= 1'b1;
    else if (join_ack) flush_window_q <= 1'b0;
  end

  assign snk_chk_ready = snk_ready || phase_flush || flush_window_q;

  omq_stream_chk #(
    .WIDTH(266)
  ) u_snk_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(snk_valid),
    .ready_i(snk_chk_ready),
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

  // Phase that runs, from its start pulse to its done, or to the ack of a
  // flush that cuts it
  logic         phase_live_q;
  logic   [3:0] phase_live_mode_q;
  int           done_count;
  int           ack_count;
  longint       activity;
  longint       bank_reads;
  logic         count_reads;
  longint       probe_cycles;
  longint       key_stalls;
  longint       snk_transfers;
  longint       snk_total_bytes;
  longint       snk_stalls;
  longint       start_cycle;
  longint       done_cycle;
  longint       busy_cycles = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_live_q      <= 1'b0;
      phase_live_mode_q <= OMQ_MODE_SCAN;
    end else if (phase_start) begin
      phase_live_q      <= 1'b1;
      phase_live_mode_q <= phase_mode;
    end else if (join_done || join_ack) begin
      phase_live_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (join_done) begin
        done_count++;
        done_cycle = cycle;
      end
      if (phase_start) start_cycle = cycle;
      if (tbl_busy) busy_cycles++;
      if (join_ack) ack_count++;
      if ((req_valid & tbl_req_ready) != '0 || (snk_valid && snk_ready) ||
          (key_valid && join_key_ready))
        activity++;
      if (count_reads) begin
        bank_reads += $countones(u_tbl.tbl_bank_rd);
        probe_cycles++;
        if (key_valid && !join_key_ready) key_stalls++;
        if (snk_valid && snk_ready) begin
          snk_transfers++;
          snk_total_bytes += longint'(snk_bytes);
        end
        if (!snk_valid) snk_stalls++;
      end
    end
  end

  // Idle ports: every request field low with no phase, key stream refused
  // outside BUILD_A and PROBE
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!phase_live_q && !phase_start && !flush_window_q) |->
      ({req_valid, req_write, req_pair, req_lock, req_unlock} == '0 && req_entry == '0 &&
       req_wdata == '0 && req_tag == '0 && alloc_take == '0 && !park_take))
  else fail("table request fields not zero without a phase");

  a_key_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    join_key_ready |->
      (phase_live_q && (phase_live_mode_q == OMQ_MODE_BUILD_A ||
                        phase_live_mode_q == OMQ_MODE_PROBE)))
  else fail("key stream ready outside BUILD_A and PROBE");

  a_snk_in_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
    snk_valid |-> ((phase_live_q && phase_live_mode_q == OMQ_MODE_PROBE) || flush_window_q ||
                   phase_flush))
  else fail("record offered outside PROBE");

  // ==========================================================================
  // Keys and reference join
  // ==========================================================================

  typedef struct {
    logic [127:0] key;
    logic [3:0]   nulls;
    logic [31:0]  row;
  } key_row_t;

  // Job under test
  logic     [7:0] job_opcode = OMQ_OP_JOIN;
  logic     [1:0] job_type = OMQ_JOIN_INNER;
  int             job_keys = 2;
  int             job_width = 8;
  key_row_t       build_rows                [$];
  key_row_t       probe_rows                [$];

  function automatic logic [63:0] key_hash_of(input logic [127:0] key);
    logic [127:0] low_product;
    logic [127:0] high_product;
    low_product  = {64'd0, key[63:0]} * {64'd0, OMQ_HASH_MUL_LO};
    high_product = {64'd0, key[127:64]} * {64'd0, OMQ_HASH_MUL_HI};
    return low_product[127:64] ^ low_product[63:0] ^ high_product[127:64] ^ high_product[63:0];
  endfunction

  function automatic logic [13:0] home_of(input logic [127:0] key);
    logic [63:0] hash;
    hash = key_hash_of(key);
    return hash[OMQ_HASH_HOME_LO+:OMQ_TBL_IDX_W];
  endfunction

  function automatic logic [7:0] fp_of(input logic [127:0] key);
    logic [63:0] hash;
    hash = key_hash_of(key);
    return hash[OMQ_HASH_FP_LO+:OMQ_FP_W];
  endfunction

  // Normalized key of a raw value: job_keys columns of job_width bytes, null
  // columns and the bytes above the last column zero
  function automatic logic [127:0] key_of(input logic [127:0] value, input logic [3:0] nulls);
    logic [127:0] key;
    key = '0;
    for (int b = 0; b < job_keys * job_width; b++) begin
      if (!nulls[b/job_width]) key[b*8+:8] = value[b*8+:8];
    end
    return key;
  endfunction

  function automatic logic [127:0] random_value();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [3:0] random_nulls();
    logic [3:0] nulls;
    do nulls = 4'($urandom) & 4'((1 << job_keys) - 1); while (nulls == '0);
    return nulls;
  endfunction

  function automatic key_row_t make_row(input logic [127:0] value, input logic [3:0] nulls,
                                        input int unsigned row);
    key_row_t item;
    item.key   = key_of(value, nulls);
    item.nulls = nulls;
    item.row   = row;
    return item;
  endfunction

  // Expected records as a multiset of {probe id, build id}. Semi and anti
  // records carry no build id, so it is zero here.
  int           expect_rec             [longint unsigned];
  int           expect_total;
  int           expect_ends;
  int           expect_hits;
  int           expect_hit_rows;
  logic [127:0] build_key_of           [int unsigned];
  int           home_keys              [logic              [ 13:0]];
  int           chain_size             [logic              [127:0]];

  // Bench self-check: one real record dropped from the reference and one
  // record that the design cannot produce added to it
  bit           tamper_expected = 1'b0;

  task automatic tamper();
    longint unsigned pair;
    if (expect_rec.first(pair) != 0) begin
      if (--expect_rec[pair] == 0) expect_rec.delete(pair);
    end
    add_expected(32'hDEAD_BEEF, 32'd1);
  endtask

  task automatic build_expected();
    int unsigned chains    [$]                      [$];
    int          chain_of  [logic          [127:0]];
    bit          probe_seen[int unsigned];
    expect_rec.delete();
    build_key_of.delete();
    home_keys.delete();
    chain_size.delete();
    expect_total    = 0;
    expect_ends     = 0;
    expect_hits     = 0;
    expect_hit_rows = 0;
    foreach (build_rows[i]) begin
      if (build_rows[i].nulls != '0) continue;
      if (!chain_of.exists(build_rows[i].key)) begin
        chain_of[build_rows[i].key] = chains.size();
        chains.push_back('{});
        if (home_keys.exists(home_of(build_rows[i].key))) home_keys[home_of(build_rows[i].key)]++;
        else home_keys[home_of(build_rows[i].key)] = 1;
      end
      chains[chain_of[build_rows[i].key]].push_back(build_rows[i].row);
      build_key_of[build_rows[i].row] = build_rows[i].key;
    end
    foreach (chain_of[key]) chain_size[key] = chains[chain_of[key]].size();
    foreach (probe_rows[i]) begin
      int unsigned        hits  [$];
      logic        [31:0] probe;
      bit                 first;
      probe             = probe_rows[i].row;
      first             = !probe_seen.exists(probe);
      probe_seen[probe] = 1'b1;
      if (probe_rows[i].nulls == '0 && chain_of.exists(probe_rows[i].key))
        hits = chains[chain_of[probe_rows[i].key]];
      if (first) begin
        expect_ends++;
        if (hits.size() != 0) expect_hit_rows++;
      end
      expect_hits += job_type == OMQ_JOIN_SEMI && hits.size() != 0 ? 1 : hits.size();
      case (job_type)
        OMQ_JOIN_INNER: foreach (hits[m]) add_expected(probe, hits[m]);
        OMQ_JOIN_LEFT:
        if (hits.size() == 0) add_expected(probe, OMQ_JOIN_NO_MATCH);
        else foreach (hits[m]) add_expected(probe, hits[m]);
        OMQ_JOIN_SEMI: if (hits.size() != 0) add_expected(probe, 0);
        default: if (hits.size() == 0) add_expected(probe, 0);
      endcase
    end
  endtask

  function automatic void add_expected(input logic [31:0] probe, input logic [31:0] build);
    longint unsigned pair;
    pair = {probe, build};
    if (expect_rec.exists(pair)) expect_rec[pair]++;
    else expect_rec[pair] = 1;
    expect_total++;
  endfunction

  // ==========================================================================
  // Key stream driver
  // ==========================================================================

  key_row_t key_queue            [$];
  bit       key_on = 1'b0;
  bit       key_end = 1'b0;
  bit       key_kill = 1'b0;
  bit       key_taken = 1'b0;
  bit       key_full_rate = 1'b0;
  int       key_gap_pct = 20;
  bit       stalls_forced = 1'b0;
  bit       key_last_sent;
  int       key_rows_sent;
  longint   key_first_cycle;
  longint   key_last_cycle;

  task automatic key_scramble();
    key_lanes = 2'($urandom);
    key_hash  = {$urandom, $urandom, $urandom, $urandom};
    key_data  = {8{$urandom}};
    key_null  = 8'($urandom);
    key_row   = {$urandom, $urandom};
    key_last  = 1'($urandom);
  endtask

  task automatic key_form();
    int lanes;
    bit last;
    lanes = key_queue.size() < 2 ? key_queue.size() : 2;
    if (lanes == 2 && !key_full_rate && chance(20)) lanes = 1;
    last = key_end && lanes == key_queue.size() && (lanes == 0 || key_full_rate || !chance(30));
    if (lanes == 0 && !last) return;
    key_scramble();
    for (int lane = 0; lane < lanes; lane++) begin
      key_row_t item;
      item                                          = key_queue[lane];
      key_hash[lane*OMQ_HASH_W+:OMQ_HASH_W]         = key_hash_of(item.key);
      key_data[lane*OMQ_KEY_W+:OMQ_KEY_W]           = item.key;
      key_null[lane*OMQ_KEY_NULL_W+:OMQ_KEY_NULL_W] = item.nulls;
      key_row[lane*OMQ_ROW_W+:OMQ_ROW_W]            = item.row;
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
      key_taken = rst_n && key_valid && join_key_ready;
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

  int  snk_ready_pct = 100;
  byte rec_bytes           [$];
  int  rec_seen;
  bit  rec_ignore = 1'b0;

  task automatic take_records();
    int size;
    int done_here;
    size = (job_type == OMQ_JOIN_INNER || job_type == OMQ_JOIN_LEFT) ? 8 : 4;
    if (snk_bytes < 4 || snk_bytes > 32 || snk_bytes % 4 != 0)
      fail($sformatf("record transfer of %0d bytes", snk_bytes));
    for (int b = 0; b < snk_bytes && b < 32; b++) rec_bytes.push_back(byte'(snk_data[b*8+:8]));
    done_here = 0;
    while (rec_bytes.size() >= size) begin
      logic            [31:0] probe;
      logic            [31:0] build;
      longint unsigned        pair;
      for (int b = 0; b < 4; b++) probe[b*8+:8] = rec_bytes.pop_front();
      build = '0;
      if (size == 8) for (int b = 0; b < 4; b++) build[b*8+:8] = rec_bytes.pop_front();
      pair = {probe, build};
      done_here++;
      rec_seen++;
      if (rec_ignore) continue;
      if (expect_rec.exists(pair)) begin
        if (--expect_rec[pair] == 0) expect_rec.delete(pair);
      end else begin
        fail($sformatf("unexpected record probe %0d build %0h", probe, build));
      end
    end
    if (done_here != int'(snk_count))
      fail($sformatf(
           "transfer of %0d bytes completes %0d records, count says %0d",
           snk_bytes,
           done_here,
           snk_count
           ));
  endtask

  initial begin
    forever begin
      @(negedge clk);
      snk_ready = chance(snk_ready_pct);
      #0.5;
      if (rst_n && snk_valid && snk_ready) take_records();
    end
  end

  // ==========================================================================
  // Configuration and phases
  // ==========================================================================

  int unsigned job_rows_a;
  int unsigned job_rows_b;

  function automatic logic [255:0] section(input int index);
    logic [255:0] data;
    data = '0;
    if (index == OMQ_SEC_HEADER) begin
      data[OMQ_HDR_NCOLS*8+:8] = 8'(4 + job_keys);
      for (int c = 0; c < 4 + job_keys; c++)
      data[(OMQ_HDR_COL_TYPE+c)*8+:8] = {4'd0, job_width == 8 ? OMQ_TYPE_INT64 : OMQ_TYPE_INT32};
    end
    if (index == OMQ_SEC_OPER) data[OMQ_OPER_KEYS*8+:8] = 8'(job_keys);
    if (index == int'(OMQ_CFG_DESC_LO)) begin
      data[OMQ_DESC_OPCODE*8+:8]   = job_opcode;
      data[OMQ_DESC_FLAGS*8+:8]    = {6'd0, job_type};
      data[OMQ_DESC_JOB_LEN*8+:32] = 32'd1024;
      data[OMQ_DESC_ROWS_A*8+:32]  = job_rows_a;
      data[OMQ_DESC_ROWS_B*8+:32]  = job_rows_b;
    end
    return data;
  endfunction

  task automatic send_config(input int unsigned rows_a, input int unsigned rows_b);
    job_rows_a = rows_a;
    job_rows_b = rows_b;
    send_sections(0);
  endtask

  // Ways a phase can end
  localparam int CUT_NONE = 0;
  localparam int CUT_FLUSH = 1;
  localparam int CUT_RESET = 2;

  task automatic wait_sweep(input string name);
    int busy_cycles;
    int waited;
    busy_cycles = 0;
    waited      = 0;
    step(2);
    while (tbl_busy && waited < SWEEP_LIMIT) begin
      step();
      busy_cycles++;
      waited++;
    end
    if (tbl_busy) fail($sformatf("%s: table still busy after %0d cycles", name, SWEEP_LIMIT));
    else $display("%s: table sweep ended %0d cycles after reset", name, busy_cycles + 2);
  endtask

  task automatic reset_release();
    key_kill = 1'b1;
    reset_pulse();
  endtask

  // Run one phase: mode at least four cycles ahead of the start, rows on the
  // key stream for BUILD_A and PROBE, then done, or a flush or a reset after
  // cut_after cycles. Returns 1 when the phase ended as asked.
  task automatic do_phase(input string name, input logic [3:0] mode, input int cut,
                          input int cut_after, output bit ok);
    longint seen;
    longint since;
    int     waited;
    string  what;
    ok         = 1'b0;
    what       = $sformatf("%s mode %0d", name, mode);

    phase_mode = mode;
    step(4 + $urandom_range(3));
    done_count    = 0;
    ack_count     = 0;
    key_last_sent = 1'b0;
    key_rows_sent = 0;
    if (mode == OMQ_MODE_BUILD_A || mode == OMQ_MODE_PROBE) begin
      key_queue = mode == OMQ_MODE_BUILD_A ? build_rows : probe_rows;
      key_end   = 1'b1;
    end
    bank_reads      = 0;
    probe_cycles    = 0;
    key_stalls      = 0;
    snk_transfers   = 0;
    snk_total_bytes = 0;
    snk_stalls      = 0;
    count_reads     = mode == OMQ_MODE_PROBE;
    phase_start     = 1'b1;
    step();
    phase_start = 1'b0;
    key_on      = mode == OMQ_MODE_BUILD_A || mode == OMQ_MODE_PROBE;

    // Wait for done, or for the cut
    seen        = activity;
    since       = 0;
    waited      = 0;
    while (done_count == 0 && (cut == CUT_NONE || waited < cut_after)) begin
      step();
      waited++;
      if (activity != seen) begin
        seen  = activity;
        since = 0;
      end else if (++since > IDLE_LIMIT) begin
        fail($sformatf(
             "%s: no progress for %0d cycles, %0d rows sent, %0d records",
             what,
             IDLE_LIMIT,
             key_rows_sent,
             rec_seen
             ));
        break;
      end
    end
    count_reads = 1'b0;

    case (cut)
      CUT_NONE: begin
        if (done_count == 0) begin
          key_kill = 1'b1;
          return;
        end
        step(8);
        if (done_count != 1) fail($sformatf("%s: %0d done pulses", what, done_count));
        if (key_on || (key_end && !key_last_sent && (mode == OMQ_MODE_BUILD_A ||
                                                     mode == OMQ_MODE_PROBE)))
          fail($sformatf("%s: done before the last key transfer", what));
        key_on = 1'b0;
        ok     = 1'b1;
        if (mode != OMQ_MODE_PROBE) $display("%s: done %0d cycles after start", what, waited);
      end
      CUT_FLUSH: begin
        if (done_count != 0)
          $display("%s: done came %0d cycles after start, before the flush", what, waited);
        key_kill    = 1'b1;
        rec_ignore  = 1'b1;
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
        rec_bytes.delete();
        if (ack_count != 1) fail($sformatf("%s: %0d ack pulses for one flush", what, ack_count));
        else $display("%s: flush after %0d cycles, ack %0d cycles later", what, cut_after, waited);
        if (done_count > 1) fail($sformatf("%s: %0d done pulses", what, done_count));
        ok = ack_count == 1;
      end
      default: begin
        reset_release();
        rec_bytes.delete();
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

  // Records left over after a probe
  task automatic check_records(input string name);
    int left;
    int shown;
    step(4);
    left  = 0;
    shown = 0;
    foreach (expect_rec[pair]) begin
      left += expect_rec[pair];
      if (shown++ < 10) begin
        fail($sformatf(
             "%s: missing %0d x record probe %0d build %0h",
             name,
             expect_rec[pair],
             pair[63:32],
             pair[31:0]
             ));
        if (build_key_of.exists(pair[31:0]))
          $display(
              "  build key home %04h fingerprint %02h, %0d keys on the home, chain of %0d",
              home_of(
                  build_key_of[pair[31:0]]
              ),
              fp_of(
                  build_key_of[pair[31:0]]
              ),
              home_keys[home_of(
                  build_key_of[pair[31:0]]
              )],
              chain_size[build_key_of[pair[31:0]]]
          );
      end
    end
    if (left != 0) fail($sformatf("%s: %0d of %0d records missing", name, left, expect_total));
    if (rec_bytes.size() != 0)
      fail($sformatf("%s: %0d bytes of a partial record", name, rec_bytes.size()));
  endtask

  // Configuration, the three phases and the comparison
  task automatic run_job(input string name, input int rows_b_cut = CUT_NONE,
                         input int cut_after = 0);
    bit ok;
    int errors_at_start;
    int ends_at_start;
    int hits_at_start;
    int hit_rows_at_start;
    errors_at_start = errors;
    build_expected();
    if (tamper_expected) tamper();
    rec_seen = 0;
    rec_bytes.delete();
    ends_at_start     = omq_join_chk_pkg::ends;
    hits_at_start     = omq_join_chk_pkg::hits;
    hit_rows_at_start = omq_join_chk_pkg::hit_rows;
    send_config(build_rows.size(), probe_rows.size());
    run_phase({name, " build"}, OMQ_MODE_BUILD_A, ok);
    if (ok) run_phase({name, " link"}, OMQ_MODE_BUILD_B, ok);
    if (ok) run_phase({name, " probe"}, OMQ_MODE_PROBE, ok, rows_b_cut, cut_after);
    if (!ok || rows_b_cut != CUT_NONE) return;
    check_records(name);
    if (omq_join_chk_pkg::ends - ends_at_start < expect_ends)
      fail($sformatf(
           "%s: checker saw %0d end markers for %0d probe rows",
           name,
           omq_join_chk_pkg::ends - ends_at_start,
           expect_ends
           ));
    if (job_type != OMQ_JOIN_ANTI && omq_join_chk_pkg::hits - hits_at_start != expect_hits)
      fail($sformatf(
           "%s: checker saw %0d matches on the match stream, reference has %0d",
           name,
           omq_join_chk_pkg::hits - hits_at_start,
           expect_hits
           ));
    if (omq_join_chk_pkg::hit_rows - hit_rows_at_start != expect_hit_rows)
      fail($sformatf(
           "%s: checker saw %0d rows end with a hit, reference has %0d",
           name,
           omq_join_chk_pkg::hit_rows - hit_rows_at_start,
           expect_hit_rows
           ));
    $display(
        "%s: type %0d, %0d build rows, %0d probe rows, %0d records, key gaps %0d %%, record ready %0d %%, %0s",
        name, job_type, build_rows.size(), probe_rows.size(), rec_seen,
        key_full_rate ? 0 : key_gap_pct, snk_ready_pct,
        errors == errors_at_start ? "ok" : "MISMATCH");
  endtask

  // ==========================================================================
  // Join checker on driven signals, for its self-test
  // ==========================================================================

  logic        st_rst_n = 1'b0;
  logic [ 1:0] st_jtype = '0;
  logic        st_start = 1'b0;
  logic        st_flush = 1'b0;
  logic        st_done = 1'b0;
  logic        st_ack = 1'b0;
  logic        st_key_valid = 1'b0;
  logic [ 1:0] st_key_lanes = '0;
  logic [ 7:0] st_key_null = '0;
  logic [63:0] st_key_row = '0;
  logic        st_key_last = 1'b0;
  logic        st_key_ready = 1'b0;
  logic        st_key_take = 1'b0;
  logic [ 1:0] st_mt_valid = '0;
  logic        st_mt_ready = 1'b0;
  logic [ 1:0] st_mt_match = '0;
  logic [ 1:0] st_mt_end = '0;
  logic [ 1:0] st_mt_hit = '0;
  logic [63:0] st_mt_probe = '0;
  logic [63:0] st_mt_build = '0;

  omq_join_chk #(
    .SELFTEST(1'b1)
  ) u_chk_self (
    .clk            (clk),
    .rst_n          (st_rst_n),
    .prb_jtype_i    (st_jtype),
    .prb_start_i    (st_start),
    .prb_flush_i    (st_flush),
    .prb_done_o     (st_done),
    .prb_ack_o      (st_ack),
    .hsh_key_valid_i(st_key_valid),
    .hsh_key_lanes_i(st_key_lanes),
    .hsh_key_null_i (st_key_null),
    .hsh_key_row_i  (st_key_row),
    .hsh_key_last_i (st_key_last),
    .prb_key_ready_o(st_key_ready),
    .prb_key_take   (st_key_take),
    .join_mt_valid  (st_mt_valid),
    .join_mt_ready  (st_mt_ready),
    .join_mt_match  (st_mt_match),
    .join_mt_end    (st_mt_end),
    .join_mt_hit    (st_mt_hit),
    .join_mt_probe  (st_mt_probe),
    .join_mt_build  (st_mt_build)
  );

  `include "tb_join_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    test          = test_plusargs();
    stalls_forced = $test$plusargs("STALLS");
    reset_pulse();
    wait_sweep("reset");
    run_test(test);
    step(20);
    if (omq_join_chk_pkg::caught.size() != 0 && !omq_join_chk_pkg::quiet)
      fail("join checker failures");
    if (u_snk_chk.fail_count != 0) fail("record port handshake failures");
    if (g_req_chk[0].u_req_chk.fail_count + g_req_chk[1].u_req_chk.fail_count +
        g_req_chk[2].u_req_chk.fail_count + g_req_chk[3].u_req_chk.fail_count != 0)
      fail("table port handshake failures");
    test_verdict();
  end

endmodule
