// ============================================================================
// tb_part.sv : unit testbench of the partitioning unit omq_part
// ============================================================================

`timescale 1ns / 1ps

module tb_part;

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam int DONE_LIMIT = 400000;
  localparam int ACK_LIMIT = 20;
  localparam int MAX_PRINTS = 30;
  localparam int PARTS = 64;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic         cfg_valid = 1'b0;
  logic [  6:0] cfg_index = '0;
  logic [255:0] cfg_data = '0;
  logic         phase_start = 1'b0;
  logic [  3:0] phase_mode = OMQ_MODE_CLEAR;
  logic         phase_side = 1'b0;
  logic         phase_spill = 1'b0;
  logic [  5:0] phase_part = '0;
  logic         phase_flush = 1'b0;
  wire          prt_done;
  wire          prt_ack;
  wire          prt_err;
  wire  [  7:0] prt_err_code;

  logic         key_valid = 1'b0;
  logic [  1:0] key_lanes = '0;
  logic [127:0] key_hash = '0;
  logic [255:0] key_data = '0;
  logic [  7:0] key_null = '0;
  logic [ 63:0] key_row = '0;
  logic [383:0] key_agg = '0;
  logic [  5:0] key_agg_null = '0;
  logic         key_last = 1'b0;
  wire          key_ready;

  wire          wr_valid;
  logic         wr_ready = 1'b0;
  wire  [  5:0] wr_stream;
  wire  [ 40:0] wr_block;
  wire  [  1:0] wr_beat;
  wire  [255:0] wr_data;

  wire          snk_valid;
  logic         snk_ready = 1'b0;
  wire  [255:0] snk_data;
  wire  [  5:0] snk_bytes;
  wire  [  3:0] snk_count;

  wire          ctx_valid;
  logic         ctx_ready = 1'b0;
  wire  [  3:0] ctx_idx;
  wire  [ 47:0] ctx_addr;
  wire  [ 37:0] ctx_bytes;
  wire          ctx_last;
  wire          ctx_end;
  wire  [ 31:0] prt_rows;

  omq_part u_dut (
    .clk               (clk),
    .rst_n             (rst_n),
    .cmd_cfg_valid_i   (cfg_valid),
    .cmd_cfg_index_i   (cfg_index),
    .cmd_cfg_data_i    (cfg_data),
    .cmd_phase_start_i (phase_start),
    .cmd_phase_mode_i  (phase_mode),
    .cmd_phase_side_i  (phase_side),
    .cmd_phase_spill_i (phase_spill),
    .cmd_phase_part_i  (phase_part),
    .cmd_phase_flush_i (phase_flush),
    .prt_done_o        (prt_done),
    .prt_ack_o         (prt_ack),
    .prt_err_o         (prt_err),
    .prt_err_code_o    (prt_err_code),
    .hsh_key_valid_i   (key_valid),
    .hsh_key_lanes_i   (key_lanes),
    .hsh_key_hash_i    (key_hash),
    .hsh_key_data_i    (key_data),
    .hsh_key_null_i    (key_null),
    .hsh_key_row_i     (key_row),
    .hsh_key_agg_i     (key_agg),
    .hsh_key_agg_null_i(key_agg_null),
    .hsh_key_last_i    (key_last),
    .prt_key_ready_o   (key_ready),
    .prt_wr_valid_o    (wr_valid),
    .prt_wr_ready_i    (wr_ready),
    .prt_wr_stream_o   (wr_stream),
    .prt_wr_block_o    (wr_block),
    .prt_wr_beat_o     (wr_beat),
    .prt_wr_data_o     (wr_data),
    .snk_rec_valid_o   (snk_valid),
    .snk_rec_ready_i   (snk_ready),
    .snk_rec_data_o    (snk_data),
    .snk_rec_bytes_o   (snk_bytes),
    .snk_rec_count_o   (snk_count),
    .prt_ctx_valid_o   (ctx_valid),
    .prt_ctx_ready_i   (ctx_ready),
    .prt_ctx_idx_o     (ctx_idx),
    .prt_ctx_addr_o    (ctx_addr),
    .prt_ctx_bytes_o   (ctx_bytes),
    .prt_ctx_last_o    (ctx_last),
    .prt_ctx_end_o     (ctx_end),
    .prt_rows_o        (prt_rows)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  typedef struct packed {
    bit [63:0]      hash;
    bit [127:0]     key;
    bit [3:0]       key_null;
    bit [31:0]      id;
    bit [2:0][63:0] agg;
    bit [2:0]       agg_null;
  } row_t;

  typedef struct packed {
    bit [42:0]  addr;
    bit [255:0] data;
  } beat_t;

  typedef struct packed {
    bit [255:0] data;
    bit [5:0]   bytes;
    bit [3:0]   count;
  } snk_t;

  typedef struct packed {
    bit [47:0] addr;
    bit [37:0] bytes;
    bit        last;
    bit        is_end;
  } ctx_t;

  // Job
  bit            job_join;
  bit     [ 1:0] job_type;
  bit     [47:0] job_scratch;
  row_t          side_rows             [    2] [    $];

  // Reference regions, per side and partition
  longint        ref_count             [    2] [PARTS];
  bit     [40:0] ref_start             [    2] [PARTS];
  bit     [40:0] ref_side1;

  // Expected outputs
  beat_t         exp_wr                [PARTS] [    $];
  snk_t          exp_snk               [    $];
  ctx_t          exp_ctx               [    $];

  // Traffic shape
  int            wr_ready_pct = 100;
  int            snk_ready_pct = 100;
  int            ctx_ready_pct = 100;
  int            gap_pct = 0;
  int            two_pct = 70;
  int            empty_last_pct = 30;
  int            null_pct = 0;

  // Phase tracking, shared by the drivers and the monitor
  int            cycle = 0;
  int            errors = 0;
  int            done_count = 0;
  int            err_count = 0;
  int            ack_count = 0;
  int            done_cycle;
  int            start_cycle;
  bit     [ 7:0] err_code_seen;
  int            key_taken = 0;
  bit            key_window = 1'b0;
  bit            wr_window = 1'b0;
  bit            ctx_window = 1'b0;
  bit            rows_check = 1'b0;
  longint        rows_expect;
  bit            stop_input = 1'b0;
  bit            flushed = 1'b0;
  int            beats_checked = 0;
  int            snk_checked = 0;
  int            ctx_checked = 0;
  int            same_back_to_back = 0;
  int            phases_run = 0;
  bit     [ 5:0] last_take_stream;
  int            last_take_cycle = -10;
  int            scat_first_cycle;
  int            scat_beats = 0;
  real           scat_rate = 0.0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_PRINTS) $display("ERROR [cycle %0d] %s", cycle, msg);
  endfunction

  function automatic bit chance(input int pct);
    return $urandom_range(99) < pct;
  endfunction

  task automatic step(input int count = 1);
    repeat (count) @(posedge clk);
    #0.01;
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  function automatic bit [5:0] part_of(input row_t row);
    return row.hash[63:58];
  endfunction

  // A join row with a null key column goes to no partition
  function automatic bit partitioned(input row_t row);
    return !job_join || (row.key_null == 4'd0);
  endfunction

  function automatic bit emits_record(input row_t row, input bit side);
    return job_join && side && (row.key_null != 4'd0) &&
           (job_type == OMQ_JOIN_LEFT || job_type == OMQ_JOIN_ANTI);
  endfunction

  function automatic int record_beats();
    return job_join ? 1 : 2;
  endfunction

  // Record beats: hash, key, then row id (join) or the null bits (group-by);
  // the second group-by beat holds the three aggregate inputs
  function automatic bit [255:0] record_beat(input row_t row, input int beat);
    bit [255:0] data;
    data = '0;
    if (beat == 1) begin
      data[191:0] = row.agg;
    end else begin
      data[63:0]   = row.hash;
      data[191:64] = row.key;
      if (job_join) begin
        data[227:196] = row.id;
      end else begin
        data[195:192] = row.key_null;
        data[198:196] = row.agg_null;
      end
    end
    return data;
  endfunction

  // Counts and regions of one side: count x 32 or 64 bytes rounded up to
  // 128-byte blocks, side 0 from SCRATCH_ADDR and side 1 after side 0
  function automatic void model_regions(input bit side);
    bit [40:0] block;
    for (int p = 0; p < PARTS; p++) ref_count[side][p] = 0;
    for (int i = 0; i < side_rows[side].size(); i++) begin
      if (partitioned(side_rows[side][i])) ref_count[side][part_of(side_rows[side][i])]++;
    end
    block = side ? ref_side1 : job_scratch[47:7];
    for (int p = 0; p < PARTS; p++) begin
      ref_start[side][p] = block;
      block += 41'((ref_count[side][p] * (job_join ? 32 : 64) + 127) / 128);
    end
    if (!side) ref_side1 = block;
  endfunction

  function automatic bit overflows(input bit side);
    if (!job_join || side) return 1'b0;
    for (int p = 0; p < PARTS; p++) if (ref_count[0][p] > longint'(OMQ_PART_BUILD_MAX)) return 1'b1;
    return 1'b0;
  endfunction

  // Every beat of the side at its address, in row order per partition
  function automatic void expect_scatter(input bit side);
    int filled[PARTS];
    foreach (filled[p]) filled[p] = 0;
    foreach (exp_wr[p]) exp_wr[p].delete();
    for (int i = 0; i < side_rows[side].size(); i++) begin
      row_t       row;
      bit   [5:0] p;
      row = side_rows[side][i];
      if (!partitioned(row)) continue;
      p = part_of(row);
      for (int b = 0; b < record_beats(); b++) begin
        beat_t beat;
        beat.addr = {ref_start[side][p], 2'b00} + 43'(filled[p]);
        beat.data = record_beat(row, b);
        exp_wr[p].push_back(beat);
        filled[p]++;
      end
    end
  endfunction

  // Null-key output records of one key transfer
  function automatic void expect_sink(input row_t rows[2], input bit [1:0] lanes, input bit side);
    snk_t rec;
    int   offset;
    rec    = '0;
    offset = 0;
    for (int lane = 0; lane < 2; lane++) begin
      if (!lanes[lane] || !emits_record(rows[lane], side)) continue;
      rec.data[offset*8+:32] = rows[lane].id;
      if (job_type == OMQ_JOIN_LEFT) begin
        rec.data[offset*8+32+:32] = OMQ_JOIN_NO_MATCH;
        offset += 8;
      end else begin
        offset += 4;
      end
      rec.count++;
    end
    rec.bytes = 6'(offset);
    if (rec.count != 0) exp_snk.push_back(rec);
  endfunction

  function automatic void expect_context(input bit side, input bit [5:0] p);
    ctx_t entry;
    if (ref_count[side][p] != 0) begin
      entry.addr   = {ref_start[side][p], 7'd0};
      entry.bytes  = 38'(ref_count[side][p] * (job_join ? 32 : 64));
      entry.last   = 1'b1;
      entry.is_end = 1'b0;
      exp_ctx.push_back(entry);
    end
    entry        = '0;
    entry.is_end = 1'b1;
    exp_ctx.push_back(entry);
  endfunction

  function automatic void clear_expected();
    foreach (exp_wr[p]) exp_wr[p].delete();
    exp_snk.delete();
    exp_ctx.delete();
  endfunction

  function automatic int wr_left();
    int total;
    total = 0;
    foreach (exp_wr[p]) total += exp_wr[p].size();
    return total;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  function automatic void check_wr();
    beat_t expected;
    if (!wr_window) begin
      fail("partition beat outside SCATTER");
      return;
    end
    if (exp_wr[wr_stream].size() == 0) begin
      fail($sformatf("beat of partition %0d not expected", wr_stream));
      return;
    end
    expected = exp_wr[wr_stream].pop_front();
    if ({wr_block, wr_beat} != expected.addr)
      fail($sformatf(
           "partition %0d beat at %h.%0d, expected %h.%0d",
           wr_stream,
           wr_block,
           wr_beat,
           expected.addr[42:2],
           expected.addr[1:0]
           ));
    if (wr_data != expected.data)
      fail($sformatf("partition %0d beat data %h, expected %h", wr_stream, wr_data, expected.data));
    if (last_take_cycle == cycle - 1 && last_take_stream == wr_stream) same_back_to_back++;
    if (scat_beats == 0) scat_first_cycle = cycle;
    last_take_cycle  = cycle;
    last_take_stream = wr_stream;
    scat_beats++;
    beats_checked++;
  endfunction

  function automatic void check_snk();
    snk_t         expected;
    bit   [255:0] mask;
    if (exp_snk.size() == 0) begin
      fail($sformatf("sink transfer not expected: %0d records", snk_count));
      return;
    end
    expected = exp_snk.pop_front();
    mask     = (256'd1 << (8 * expected.bytes)) - 256'd1;
    if (snk_bytes != expected.bytes || snk_count != expected.count ||
        (snk_data & mask) != expected.data)
      fail($sformatf(
           "sink %0d bytes %0d records %h, expected %0d bytes %0d records %h",
           snk_bytes,
           snk_count,
           snk_data & mask,
           expected.bytes,
           expected.count,
           expected.data
           ));
    snk_checked++;
  endfunction

  function automatic void check_ctx();
    ctx_t expected;
    if (!ctx_window || exp_ctx.size() == 0) begin
      fail("run context entry not expected");
      return;
    end
    expected = exp_ctx.pop_front();
    if (ctx_idx != 4'd0 || ctx_end != expected.is_end ||
        (!expected.is_end &&
         (ctx_addr != expected.addr || ctx_bytes != expected.bytes || ctx_last != expected.last)))
      fail($sformatf(
           "context idx %0d addr %h bytes %0d last %b end %b, expected addr %h bytes %0d end %b",
           ctx_idx,
           ctx_addr,
           ctx_bytes,
           ctx_last,
           ctx_end,
           expected.addr,
           expected.bytes,
           expected.is_end
           ));
    ctx_checked++;
  endfunction

  // Handshakes are sampled at the edge, before the drivers move
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (key_valid && key_ready) key_taken++;
      if (key_ready && !key_window) fail("key ready outside HISTOGRAM and SCATTER");
      if (wr_valid && wr_ready) check_wr();
      if (snk_valid && snk_ready) check_snk();
      if (ctx_valid && ctx_ready) check_ctx();
      if (phase_start) start_cycle = cycle;
      if (rows_check && longint'(prt_rows) != rows_expect)
        fail($sformatf("prt_rows %0d, expected %0d", prt_rows, rows_expect));
      if (prt_done) begin
        done_count++;
        done_cycle = cycle;
        if (flushed) fail("done after a flush");
      end
      if (prt_err) begin
        err_count++;
        err_code_seen = prt_err_code;
      end
      if (prt_ack) ack_count++;
    end else if (key_ready || wr_valid || snk_valid || ctx_valid || prt_done || prt_ack || prt_err) begin
      fail("port active in reset");
    end
  end

  // Backpressure on the three output ports
  always @(posedge clk) begin
    #0.01;
    wr_ready  = chance(wr_ready_pct);
    snk_ready = chance(snk_ready_pct);
    ctx_ready = chance(ctx_ready_pct);
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  function automatic bit [255:0] rand256();
    bit [255:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  task automatic reset_release();
    #0.1 rst_n = 1'b0;
    step(5);
    rst_n = 1'b1;
  endtask

  // Every section and both descriptor halves; only the first half carries
  // fields of this unit, every other byte is noise
  task automatic send_config();
    for (int i = 0; i < 34; i++) begin
      int index;
      index     = (i < 32) ? i : (i == 32 ? int'(OMQ_CFG_DESC_LO) : int'(OMQ_CFG_DESC_HI));
      cfg_valid = 1'b1;
      cfg_index = 7'(index);
      cfg_data  = rand256();
      if (index == int'(OMQ_CFG_DESC_LO)) begin
        cfg_data[OMQ_DESC_OPCODE*8+:8]    = job_join ? OMQ_OP_JOIN : OMQ_OP_GROUPBY;
        cfg_data[OMQ_DESC_FLAGS*8+:8]     = {5'($urandom), 1'b1, job_type};
        cfg_data[OMQ_DESC_SCR_ADDR*8+:64] = {16'd0, job_scratch};
      end
      step(1);
      if (chance(10)) begin
        cfg_valid = 1'b0;
        cfg_data  = rand256();
        step($urandom_range(1, 3));
      end
    end
    cfg_valid = 1'b0;
    cfg_index = '0;
    cfg_data  = '0;
  endtask

  // Key lines carry noise while valid is low
  task automatic key_noise();
    key_valid    = 1'b0;
    key_lanes    = 2'($urandom);
    key_hash     = {$urandom, $urandom, $urandom, $urandom};
    key_data     = rand256();
    key_null     = 8'($urandom);
    key_row      = {$urandom, $urandom};
    key_agg      = 384'({rand256(), rand256()});
    key_agg_null = 6'($urandom);
    key_last     = 1'($urandom);
  endtask

  task automatic send_transfer(input row_t rows[2], input bit [1:0] lanes, input bit last);
    int taken;
    while (chance(
        gap_pct
    ) && !stop_input) begin
      key_noise();
      step(1);
    end
    if (stop_input) return;
    key_valid = 1'b1;
    key_lanes = lanes;
    key_last  = last;
    for (int lane = 0; lane < 2; lane++) begin
      row_t row;
      row                     = lanes[lane] ? rows[lane] : '0;
      key_hash[lane*64+:64]   = row.hash;
      key_data[lane*128+:128] = row.key;
      key_null[lane*4+:4]     = row.key_null;
      key_row[lane*32+:32]    = row.id;
      key_agg[lane*192+:192]  = row.agg;
      key_agg_null[lane*3+:3] = row.agg_null;
    end
    taken = key_taken;
    do step(1); while (key_taken == taken && !stop_input);
    key_noise();
  endtask

  // Rows go one or two a transfer. The last transfer holds the last rows
  // or comes on its own without lanes.
  task automatic drive_stream(input bit side, input bit scatter);
    int   next;
    int   total;
    bit   ended;
    row_t rows  [2];
    next  = 0;
    total = side_rows[side].size();
    ended = 1'b0;
    while (!ended && !stop_input) begin
      bit [1:0] lanes;
      bit       last;
      int       count;
      count = 0;
      if (total - next >= 2 && chance(two_pct)) count = 2;
      else if (total - next >= 1) count = 1;
      lanes = 2'((1 << count) - 1);
      rows  = '{default: '0};
      for (int lane = 0; lane < count; lane++) rows[lane] = side_rows[side][next+lane];
      next += count;
      last = (next == total) && (count == 0 || !chance(empty_last_pct));
      if (scatter) expect_sink(rows, lanes, side);
      send_transfer(rows, lanes, last);
      ended = last;
    end
    key_noise();
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Sets the mode four to seven cycles ahead, starts the phase and waits for
  // done or the error. A flush or a reset at a set cycle after the start
  // ends the phase early.
  bit       phase_go = 1'b0;
  bit [3:0] req_mode;
  bit       req_side;
  bit       req_spill;
  bit [5:0] req_part;
  int       req_flush_at = -1;
  int       req_reset_at = -1;

  task automatic run_phase();
    bit hist;
    bit scat;
    bit second;
    bit expect_err;
    int waited;
    hist = req_mode == OMQ_MODE_HISTOGRAM;
    scat = req_mode == OMQ_MODE_SCATTER;
    second = req_spill && (req_mode inside {OMQ_MODE_BUILD_A, OMQ_MODE_PROBE, OMQ_MODE_AGGREGATE});
    phase_mode = req_mode;
    phase_side = (hist || scat) ? req_side : 1'b0;
    phase_spill = req_spill;
    phase_part = req_part;
    step(4 + (chance(50) ? 0 : $urandom_range(1, 3)));

    expect_err = 1'b0;
    if (hist) begin
      model_regions(req_side);
      expect_err = overflows(req_side);
    end
    if (scat) expect_scatter(req_side);
    if (second) begin
      expect_context(req_mode == OMQ_MODE_PROBE, req_part);
      rows_expect = ref_count[req_mode==OMQ_MODE_PROBE][req_part];
    end

    scat_beats  = 0;
    done_count  = 0;
    err_count   = 0;
    ack_count   = 0;
    flushed     = 1'b0;
    stop_input  = 1'b0;
    key_window  = hist || scat;
    wr_window   = scat;
    ctx_window  = second;
    rows_check  = second;
    phase_start = 1'b1;
    step(1);
    phase_start = 1'b0;
    if (hist || scat) begin
      fork
        drive_stream(req_side, scat);
      join_none
    end

    waited = 0;
    while (done_count == 0 && err_count == 0 && waited < DONE_LIMIT) begin
      if (waited == req_flush_at) begin
        flush_unit();
        break;
      end
      if (waited == req_reset_at) begin
        stop_input = 1'b1;
        #0.3 rst_n = 1'b0;
        clear_expected();
        key_window = 1'b0;
        wr_window  = 1'b0;
        ctx_window = 1'b0;
        rows_check = 1'b0;
        step($urandom_range(2, 5));
        rst_n = 1'b1;
        break;
      end
      step(1);
      waited++;
    end
    rows_check = 1'b0;
    if (req_flush_at >= 0 || req_reset_at >= 0) begin
      if (waited != req_flush_at && waited != req_reset_at)
        fail($sformatf("mode %0d ended before the planned flush or reset", req_mode));
    end else if (expect_err) begin
      if (err_count != 1 || err_code_seen != OMQ_ST_PART_OVERFLOW)
        fail($sformatf("no PART_OVERFLOW at the end of HISTOGRAM (%0d errors)", err_count));
      step($urandom_range(2, 8));
      if (done_count != 0) fail("done with PART_OVERFLOW");
      if (wr_valid || snk_valid || ctx_valid) fail("output after PART_OVERFLOW");
      flush_unit();
    end else begin
      if (done_count == 0) fail($sformatf("no done in mode %0d", req_mode));
      if (err_count != 0) fail($sformatf("error %h in mode %0d", err_code_seen, req_mode));
      if (!hist && !scat && !second && done_cycle != start_cycle + 1)
        fail($sformatf(
             "done %0d cycles after the start of mode %0d", done_cycle - start_cycle, req_mode));
      if (scat && scat_beats != 0)
        scat_rate = real'(scat_beats) / real'(last_take_cycle - scat_first_cycle + 1);
      if (wr_left() != 0) fail($sformatf("%0d partition beats missing at done", wr_left()));
      if (exp_snk.size() != 0) fail($sformatf("%0d sink transfers missing", exp_snk.size()));
      if (exp_ctx.size() != 0) fail($sformatf("%0d context entries missing", exp_ctx.size()));
      step($urandom_range(2, 6));
      if (done_count != 1)
        fail($sformatf("done pulsed %0d times in mode %0d", done_count, req_mode));
      if (wr_valid || snk_valid || ctx_valid) fail("output after done");
    end
    stop_input = 1'b1;
    key_window = 1'b0;
    wr_window  = 1'b0;
    ctx_window = 1'b0;
    phases_run++;
  endtask

  // One flush pulse, then exactly one ack
  task automatic flush_unit();
    int waited;
    stop_input  = 1'b1;
    phase_flush = 1'b1;
    flushed     = 1'b1;
    ack_count   = 0;
    key_noise();
    step(1);
    phase_flush = 1'b0;
    clear_expected();
    key_window = 1'b0;
    wr_window  = 1'b0;
    ctx_window = 1'b0;
    rows_check = 1'b0;
    waited     = 0;
    while (ack_count == 0 && waited < ACK_LIMIT) begin
      step(1);
      waited++;
    end
    step(5);
    if (ack_count != 1) fail($sformatf("%0d acks to one flush", ack_count));
    if (wr_valid || snk_valid || ctx_valid || key_ready) fail("port active after the flush ack");
  endtask

  // Phases are run by one process, so that the timed tasks have a single
  // call site each
  initial begin
    forever begin
      wait (phase_go);
      run_phase();
      phase_go = 1'b0;
    end
  end

  task automatic do_phase(input bit [3:0] mode, input bit side = 1'b0, input bit spill = 1'b0,
                          input bit [5:0] part = 6'd0);
    req_mode  = mode;
    req_side  = side;
    req_spill = spill;
    req_part  = part;
    phase_go  = 1'b1;
    wait (!phase_go);
    req_flush_at = -1;
    req_reset_at = -1;
  endtask

  // ==========================================================================
  // Jobs
  // ==========================================================================

  function automatic row_t make_row(input bit [5:0] p, input int id, input bit is_null);
    row_t row;
    row.hash     = {p, 26'($urandom), $urandom};
    row.key      = {$urandom, $urandom, $urandom, $urandom};
    row.key_null = is_null ? 4'($urandom_range(1, 15)) : 4'd0;
    row.id       = 32'(id);
    row.agg      = '0;
    row.agg_null = '0;
    if (!job_join) begin
      row.agg      = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      row.agg_null = 3'($urandom);
    end
    return row;
  endfunction

  // Shapes: 0 uniform, 1 one partition, 2 a few partitions, 3 runs of one
  // partition
  function automatic void make_rows(input bit side, input int count, input int shape,
                                    input bit [5:0] only);
    bit [5:0] few  [3];
    bit [5:0] p;
    int       run;
    int       base;
    side_rows[side].delete();
    few  = '{only, 6'($urandom), 6'($urandom)};
    base = $urandom_range(0, 1000000);
    run  = 0;
    p    = 6'($urandom);
    for (int i = 0; i < count; i++) begin
      case (shape)
        1:       p = only;
        2:       p = few[$urandom_range(0, 2)];
        3: begin
          if (run == 0) begin
            p   = 6'($urandom);
            run = $urandom_range(1, 12);
          end
          run--;
        end
        default: p = 6'($urandom);
      endcase
      side_rows[side].push_back(make_row(p, base + i, chance(null_pct)));
    end
  endfunction

  task automatic new_job(input bit is_join, input bit [1:0] join_type);
    job_join    = is_join;
    job_type    = join_type;
    job_scratch = {1'b0, 15'($urandom), 16'($urandom), 9'($urandom), 7'd0};
    if (chance(20)) job_scratch = 48'hFFFF_0000_0000 + {41'($urandom_range(0, 255)), 7'd0};
  endtask

  // The phases of a partitioned job as omq_cmd sequences them
  task automatic run_job();
    send_config();
    step($urandom_range(0, 3));
    do_phase(OMQ_MODE_HISTOGRAM, 1'b0);
    if (overflows(1'b0)) return;
    do_phase(OMQ_MODE_SCATTER, 1'b0);
    if (job_join) begin
      do_phase(OMQ_MODE_HISTOGRAM, 1'b1);
      do_phase(OMQ_MODE_SCATTER, 1'b1);
    end
    for (int p = 0; p < PARTS; p++) begin
      if (job_join) begin
        do_phase(OMQ_MODE_BUILD_A, 1'b0, 1'b1, 6'(p));
        do_phase(OMQ_MODE_BUILD_B, 1'b0, 1'b1, 6'(p));
        do_phase(OMQ_MODE_PROBE, 1'b0, 1'b1, 6'(p));
      end else begin
        do_phase(OMQ_MODE_AGGREGATE, 1'b0, 1'b1, 6'(p));
        do_phase(OMQ_MODE_GROUP_OUT, 1'b0, 1'b1, 6'(p));
      end
    end
  endtask

  task automatic random_job(input int max_rows);
    new_job(chance(60), 2'($urandom));
    null_pct = chance(50) ? 0 : $urandom_range(1, 40);
    make_rows(1'b0, $urandom_range(0, max_rows), $urandom_range(0, 3), 6'($urandom));
    make_rows(1'b1, $urandom_range(0, max_rows), $urandom_range(0, 3), 6'($urandom));
    run_job();
  endtask

  function automatic void random_traffic();
    wr_ready_pct  = $urandom_range(30, 100);
    snk_ready_pct = $urandom_range(30, 100);
    ctx_ready_pct = $urandom_range(30, 100);
    gap_pct       = $urandom_range(0, 40);
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_hist_uniform();
    random_traffic();
    new_job(1'b1, OMQ_JOIN_INNER);
    make_rows(1'b0, 4000, 0, 6'd0);
    make_rows(1'b1, 3000, 0, 6'd0);
    run_job();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 3000, 0, 6'd0);
    run_job();
  endtask

  task automatic test_hist_skewed();
    random_traffic();
    new_job(1'b1, OMQ_JOIN_LEFT);
    make_rows(1'b0, 2000, 1, 6'($urandom));
    make_rows(1'b1, 2500, 1, 6'($urandom));
    run_job();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 2000, 1, 6'd63);
    run_job();
  endtask

  // One build partition holds exactly the limit or one row more, together
  // with null-key rows that do not count
  task automatic test_build_limit(input int rows);
    bit [5:0] p;
    p            = 6'($urandom);
    null_pct     = 0;
    wr_ready_pct = 90;
    new_job(1'b1, OMQ_JOIN_INNER);
    make_rows(1'b0, rows, 1, p);
    for (int i = 0; i < 300; i++) begin
      int   at;
      row_t row;
      at = $urandom_range(0, side_rows[0].size());
      if (chance(50)) row = make_row(p, 2000000 + i, 1'b1);
      else row = make_row(p ^ 6'($urandom_range(1, 63)), 2000000 + i, chance(50));
      side_rows[0].insert(at, row);
    end
    make_rows(1'b1, 500, 0, 6'd0);
    run_job();
    if (rows > OMQ_PART_BUILD_MAX) begin
      new_job(1'b1, OMQ_JOIN_SEMI);
      make_rows(1'b0, 700, 0, 6'd0);
      make_rows(1'b1, 700, 0, 6'd0);
      run_job();
    end
  endtask

  task automatic test_groupby_records();
    random_traffic();
    null_pct = 40;
    new_job(1'b0, 2'($urandom));
    make_rows(1'b0, 2500, 0, 6'd0);
    run_job();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 1500, 3, 6'd0);
    run_job();
  endtask

  task automatic test_join_records();
    random_traffic();
    null_pct = 10;
    for (int type_code = 0; type_code < 4; type_code++) begin
      new_job(1'b1, 2'(type_code));
      make_rows(1'b0, $urandom_range(500, 1500), 0, 6'd0);
      make_rows(1'b1, $urandom_range(500, 1500), 0, 6'd0);
      run_job();
    end
  endtask

  task automatic test_nulls(input bit [1:0] join_type);
    random_traffic();
    null_pct = 35;
    new_job(1'b1, join_type);
    make_rows(1'b0, 1200, 2, 6'($urandom));
    make_rows(1'b1, 1600, 0, 6'd0);
    run_job();
    null_pct = 100;
    new_job(1'b1, join_type);
    make_rows(1'b0, 100, 0, 6'd0);
    make_rows(1'b1, 150, 0, 6'd0);
    run_job();
    if (join_type inside {OMQ_JOIN_LEFT, OMQ_JOIN_ANTI} && snk_checked == 0)
      fail("no null-key output record seen");
  endtask

  task automatic test_empty_parts();
    random_traffic();
    new_job(1'b1, OMQ_JOIN_ANTI);
    make_rows(1'b0, 0, 0, 6'd0);
    make_rows(1'b1, 0, 0, 6'd0);
    run_job();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 0, 0, 6'd0);
    run_job();
    new_job(1'b1, OMQ_JOIN_INNER);
    make_rows(1'b0, 600, 2, 6'd0);
    make_rows(1'b1, 1, 0, 6'd0);
    run_job();
  endtask

  // Backpressure on the context port and the shortest mode hold
  task automatic test_second_pass();
    ctx_ready_pct = 20;
    wr_ready_pct  = 70;
    null_pct      = 15;
    new_job(1'b1, OMQ_JOIN_LEFT);
    make_rows(1'b0, 800, 0, 6'd0);
    make_rows(1'b1, 900, 3, 6'd0);
    run_job();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 900, 2, 6'd5);
    run_job();
    if (ctx_checked < 3 * PARTS) fail($sformatf("only %0d context entries", ctx_checked));
  endtask

  task automatic test_b2b_backpressure();
    gap_pct = 0;
    two_pct = 100;
    for (int round = 0; round < 3; round++) begin
      wr_ready_pct = round == 0 ? 100 : (round == 1 ? 35 : 60);
      new_job(round != 1, OMQ_JOIN_INNER);
      make_rows(1'b0, 1500, 3, 6'd0);
      make_rows(1'b1, 1500, 1, 6'($urandom));
      run_job();

      // Beats leave one a cycle without backpressure
      if (round == 0) begin
        $display("scatter rate %.3f beats a cycle", scat_rate);
        if (scat_rate < 0.99) fail($sformatf("scatter rate %.3f beats a cycle", scat_rate));
      end
    end
    if (same_back_to_back < 1000)
      fail($sformatf("only %0d back-to-back beats of one partition", same_back_to_back));
  endtask

  // A flush at a random point of the phase, then a clean job
  task automatic test_flush(input bit [3:0] mode);
    random_traffic();
    null_pct = 20;
    new_job(1'b1, OMQ_JOIN_LEFT);
    make_rows(1'b0, 3000, 0, 6'd0);
    make_rows(1'b1, 3000, 0, 6'd0);
    send_config();
    if (mode == OMQ_MODE_HISTOGRAM) begin
      req_flush_at = $urandom_range(1, 1200);
      do_phase(OMQ_MODE_HISTOGRAM, 1'b0);
    end else if (mode == OMQ_MODE_SCATTER) begin
      do_phase(OMQ_MODE_HISTOGRAM, 1'b0);
      wr_ready_pct = 40;
      req_flush_at = $urandom_range(1, 2500);
      do_phase(OMQ_MODE_SCATTER, 1'b0);
    end else begin
      do_phase(OMQ_MODE_HISTOGRAM, 1'b0);
      do_phase(OMQ_MODE_SCATTER, 1'b0);
      do_phase(OMQ_MODE_HISTOGRAM, 1'b1);
      do_phase(OMQ_MODE_SCATTER, 1'b1);
      do_phase(OMQ_MODE_BUILD_A, 1'b0, 1'b1, 6'd0);
      ctx_ready_pct = 0;
      req_flush_at  = $urandom_range(0, 3);
      do_phase(OMQ_MODE_PROBE, 1'b0, 1'b1, 6'd1);
      ctx_ready_pct = 100;
    end
    random_traffic();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 1500, 0, 6'd0);
    run_job();
    new_job(1'b1, OMQ_JOIN_ANTI);
    make_rows(1'b0, 1000, 0, 6'd0);
    make_rows(1'b1, 1000, 0, 6'd0);
    run_job();
  endtask

  // A reset in mid-scatter, then a job whose configuration starts in the
  // first cycle after the reset
  task automatic test_reset_scatter();
    random_traffic();
    new_job(1'b1, OMQ_JOIN_INNER);
    make_rows(1'b0, 3000, 0, 6'd0);
    make_rows(1'b1, 100, 0, 6'd0);
    send_config();
    do_phase(OMQ_MODE_HISTOGRAM, 1'b0);
    req_reset_at = $urandom_range(70, 1500);
    do_phase(OMQ_MODE_SCATTER, 1'b0);
    new_job(1'b1, OMQ_JOIN_LEFT);
    null_pct = 20;
    make_rows(1'b0, 1000, 0, 6'd0);
    make_rows(1'b1, 1000, 0, 6'd0);
    run_job();
  endtask

  // Configuration and key noise in the first cycle after reset
  task automatic test_first_access();
    new_job(1'b0, OMQ_JOIN_INNER);
    make_rows(1'b0, 800, 0, 6'd0);
    #0.1 rst_n = 1'b0;
    step(3);
    key_noise();
    key_valid = 1'b1;
    rst_n     = 1'b1;
    fork
      begin
        step(1);
        key_noise();
      end
    join_none
    run_job();
  endtask

  // Modes without work end in the cycle after the start
  task automatic test_other_modes();
    bit [3:0] modes[$];
    modes = '{
        OMQ_MODE_SCAN,
        OMQ_MODE_BUILD_A,
        OMQ_MODE_BUILD_B,
        OMQ_MODE_PROBE,
        OMQ_MODE_AGGREGATE,
        OMQ_MODE_GROUP_OUT,
        OMQ_MODE_RUN_GEN,
        OMQ_MODE_MERGE,
        OMQ_MODE_CLEAR
    };
    new_job(1'b1, OMQ_JOIN_INNER);
    make_rows(1'b0, 300, 0, 6'd0);
    make_rows(1'b1, 300, 0, 6'd0);
    send_config();
    foreach (modes[i]) do_phase(modes[i], 1'b0, 1'b0, 6'($urandom));
    do_phase(OMQ_MODE_SCAN, 1'b0, 1'b1, 6'd3);
    do_phase(OMQ_MODE_GROUP_OUT, 1'b0, 1'b1, 6'd3);
    run_job();
  endtask

  task automatic test_random();
    for (int job = 0; job < 6; job++) begin
      random_traffic();
      two_pct = $urandom_range(0, 100);
      random_job(3000);
    end
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    key_noise();
    key_valid = 1'b0;
    if (test != "first_access") begin
      reset_release();
      step(2);
    end
    case (test)
      "hist_uniform":     test_hist_uniform();
      "hist_skewed":      test_hist_skewed();
      "build_16384":      test_build_limit(16384);
      "build_16385":      test_build_limit(16385);
      "groupby_records":  test_groupby_records();
      "join_records":     test_join_records();
      "null_inner":       test_nulls(OMQ_JOIN_INNER);
      "null_left":        test_nulls(OMQ_JOIN_LEFT);
      "null_semi":        test_nulls(OMQ_JOIN_SEMI);
      "null_anti":        test_nulls(OMQ_JOIN_ANTI);
      "empty_parts":      test_empty_parts();
      "second_pass":      test_second_pass();
      "b2b_backpressure": test_b2b_backpressure();
      "flush_histogram":  test_flush(OMQ_MODE_HISTOGRAM);
      "flush_scatter":    test_flush(OMQ_MODE_SCATTER);
      "flush_second":     test_flush(OMQ_MODE_PROBE);
      "reset_scatter":    test_reset_scatter();
      "first_access":     test_first_access();
      "other_modes":      test_other_modes();
      "random":           test_random();
      default:            fail($sformatf("unknown +TEST=%s", test));
    endcase
    step(5);
    $display("phases %0d, beats %0d, sink transfers %0d, context entries %0d, back-to-back %0d",
             phases_run, beats_checked, snk_checked, ctx_checked, same_back_to_back);
    if (phases_run == 0 || (beats_checked == 0 && test != "other_modes"))
      fail("test checked nothing");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

  // Watchdog
  initial begin
    #(2.5 * 4000000);
    fail("watchdog");
    $display("ERROR TEST FAILED: watchdog");
    $finish;
  end

endmodule
