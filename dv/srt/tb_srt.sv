// ============================================================================
// tb_srt.sv : unit testbench of the sort unit omq_srt
// ============================================================================

`timescale 1ns / 1ps

module tb_srt;

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam int MAX_PRINTS = 40;
  localparam int RUN_RECS = 2048;
  localparam int GROUP_RUNS = 16;
  localparam int CREDITS = OMQ_SRT_RD_DEPTH;
  localparam longint IDLE_LIMIT = 20000;
  localparam int ACK_LIMIT = 2000;

  // Rate target in records a cycle, measured from the first record of a
  // phase to its last
  localparam real RATE_TARGET = 1.0;

  // The record stream, like the tree root, moves at most one record a
  // cycle, so the merge leaves fill only in cycles in which the root waits.
  // The final pass window may hold one such cycle for every leaf entry and
  // tree register and no other.
  localparam longint FILL_CYCLES = OMQ_SRT_WAYS * CREDITS + OMQ_SRT_WAYS - 1;

  `include "tb_unit.svh"

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                       phase_start = 1'b0;
  logic [     OMQ_MODE_W-1:0] phase_mode = OMQ_MODE_SCAN;
  logic                       phase_flush = 1'b0;
  wire                        srt_done;
  wire                        srt_ack;
  wire                        srt_err;
  wire  [                7:0] srt_err_code;
  wire                        srt_more;

  logic                       sel_valid = 1'b0;
  logic [    OMQ_BATCH_W-1:0] sel_data = '0;
  logic [     OMQ_NULL_W-1:0] sel_null = '0;
  logic [      OMQ_LANES-1:0] sel_lanes = '0;
  logic [      OMQ_LANES-1:0] sel_mask = '0;
  logic [      OMQ_ROW_W-1:0] sel_row = '0;
  logic [ OMQ_BEAT_IDX_W-1:0] sel_beat = '0;
  logic                       sel_last_beat = 1'b0;
  logic                       sel_last_batch = 1'b0;
  wire                        sel_ready;

  wire                        ctx_valid;
  logic                       ctx_ready = 1'b0;
  wire  [  OMQ_SRT_WAY_W-1:0] ctx_idx;
  wire  [     OMQ_ADDR_W-1:0] ctx_addr;
  wire  [OMQ_SRT_BYTES_W-1:0] ctx_bytes;
  wire                        ctx_last;
  wire                        ctx_end;

  logic                       rec_valid = 1'b0;
  logic [  OMQ_SRT_WAY_W-1:0] rec_ctx = '0;
  logic [  OMQ_SRT_REC_W-1:0] rec_data = '0;
  logic                       rec_last = 1'b0;
  wire  [   OMQ_SRT_WAYS-1:0] rec_pop;

  wire                        scr_valid;
  logic                       scr_ready = 1'b0;
  wire  [  OMQ_SRT_REC_W-1:0] scr_data;
  wire  [     OMQ_ADDR_W-1:0] scr_base;

  wire                        snk_valid;
  logic                       snk_ready = 1'b0;
  wire  [     OMQ_DATA_W-1:0] snk_data;
  wire  [OMQ_REC_BYTES_W-1:0] snk_bytes;
  wire  [OMQ_REC_COUNT_W-1:0] snk_count;

  omq_srt u_srt (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_cfg_valid_i     (cfg_valid),
    .cmd_cfg_index_i     (cfg_index),
    .cmd_cfg_data_i      (cfg_data),
    .cmd_phase_start_i   (phase_start),
    .cmd_phase_mode_i    (phase_mode),
    .cmd_phase_flush_i   (phase_flush),
    .srt_done_o          (srt_done),
    .srt_ack_o           (srt_ack),
    .srt_err_o           (srt_err),
    .srt_err_code_o      (srt_err_code),
    .srt_more_o          (srt_more),
    .flt_sel_valid_i     (sel_valid),
    .flt_sel_data_i      (sel_data),
    .flt_sel_null_i      (sel_null),
    .flt_sel_lanes_i     (sel_lanes),
    .flt_sel_mask_i      (sel_mask),
    .flt_sel_row_i       (sel_row),
    .flt_sel_beat_i      (sel_beat),
    .flt_sel_last_beat_i (sel_last_beat),
    .flt_sel_last_batch_i(sel_last_batch),
    .srt_sel_ready_o     (sel_ready),
    .srt_ctx_valid_o     (ctx_valid),
    .srt_ctx_ready_i     (ctx_ready),
    .srt_ctx_idx_o       (ctx_idx),
    .srt_ctx_addr_o      (ctx_addr),
    .srt_ctx_bytes_o     (ctx_bytes),
    .srt_ctx_last_o      (ctx_last),
    .srt_ctx_end_o       (ctx_end),
    .rd_rec_valid_i      (rec_valid),
    .rd_rec_ctx_i        (rec_ctx),
    .rd_rec_data_i       (rec_data),
    .rd_rec_last_i       (rec_last),
    .srt_rec_pop_o       (rec_pop),
    .srt_scr_valid_o     (scr_valid),
    .srt_scr_ready_i     (scr_ready),
    .srt_scr_data_o      (scr_data),
    .srt_scr_base_o      (scr_base),
    .snk_rec_valid_o     (snk_valid),
    .snk_rec_ready_i     (snk_ready),
    .snk_rec_data_o      (snk_data),
    .snk_rec_bytes_o     (snk_bytes),
    .snk_rec_count_o     (snk_count)
  );

  // ==========================================================================
  // Stream checks
  // ==========================================================================

  // A flush may drop any stream, so the checks pause from the flush pulse to
  // its ack
  logic flush_window_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_window_q <= 1'b0;
    else if (phase_flush) flush_window_q <= 1'b1;
    else if (srt_ack) flush_window_q <= 1'b0;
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

  omq_stream_chk #(
    .WIDTH(OMQ_SRT_REC_W + OMQ_ADDR_W)
  ) u_scr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(scr_valid),
    .ready_i(scr_ready || phase_flush || flush_window_q),
    .data_i ({scr_data, scr_base})
  );

  omq_stream_chk #(
    .WIDTH(OMQ_SRT_WAY_W + OMQ_ADDR_W + OMQ_SRT_BYTES_W + 2)
  ) u_ctx_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(ctx_valid),
    .ready_i(ctx_ready || phase_flush || flush_window_q),
    .data_i ({ctx_idx, ctx_addr, ctx_bytes, ctx_last, ctx_end})
  );

  // ==========================================================================
  // Phase monitor
  // ==========================================================================

  logic                    phase_live_q;
  logic   [OMQ_MODE_W-1:0] phase_live_mode_q;
  int                      done_count = 0;
  int                      ack_count = 0;
  bit                      more_seen;
  longint                  start_cycle;
  longint                  done_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_live_q      <= 1'b0;
      phase_live_mode_q <= OMQ_MODE_SCAN;
    end else if (phase_start) begin
      phase_live_q      <= 1'b1;
      phase_live_mode_q <= phase_mode;
    end else if (srt_done || srt_ack) begin
      phase_live_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (phase_start) start_cycle = cycle;
      if (srt_done) begin
        done_count++;
        done_cycle = cycle;
        more_seen  = srt_more;
      end
      if (srt_ack) ack_count++;
    end
  end

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) srt_done |-> phase_live_q)
  else fail("done pulse with no phase running");

  a_ack_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) srt_ack |-> flush_window_q)
  else fail("ack pulse with no flush");

  a_no_err :
  assert property (@(posedge clk) disable iff (!rst_n) !srt_err)
  else fail("omq_srt raised an error of its own");

  a_sel_ready_run_gen :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel_ready |-> (phase_live_q && phase_live_mode_q == OMQ_MODE_RUN_GEN))
  else fail("selected-batch ready outside RUN_GEN");

  a_ctx_in_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid |-> ((phase_live_q && phase_live_mode_q == OMQ_MODE_MERGE) || flush_window_q ||
                   phase_flush))
  else fail("context entry outside MERGE");

  a_scr_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    scr_valid |-> (phase_live_q || flush_window_q || phase_flush))
  else fail("scratch record with no phase running");

  a_snk_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    snk_valid |-> (phase_live_q || flush_window_q || phase_flush))
  else fail("row ids with no phase running");

  // ==========================================================================
  // Job
  // ==========================================================================

  // Job fields, set by a test before run_job
  int            job_ncols;
  bit     [ 3:0] job_type         [ 8];
  bit            job_nullable     [ 8];
  int            job_keys;
  int            job_key_col      [ 4];
  bit            job_key_desc     [ 4];
  bit            job_key_nfirst   [ 4];
  longint        job_topn;
  longint        job_rows;
  bit     [47:0] job_scratch;

  // Row generation knobs
  int            sel_pct;
  int            null_pct;
  int            pool;
  int            gap_pct;
  int            ready_pct;
  int            ctx_ready_pct;
  int            mem_delay_max;
  bit            mem_delay_fixed;
  int            rec_gap_pct;
  bit            ascending;

  // Rows of the job
  bit     [63:0] row_value        [ ]  [8];
  bit            row_null         [ ]  [8];
  bit            row_sel          [];
  bit            keep_rows = 1'b0;

  function automatic int type_width(input bit [3:0] type_code);
    case (type_code)
      OMQ_TYPE_INT8:   return 1;
      OMQ_TYPE_INT16:  return 2;
      OMQ_TYPE_INT32:  return 4;
      OMQ_TYPE_DATE:   return 4;
      OMQ_TYPE_STRING: return 4;
      default:         return 8;
    endcase
  endfunction

  // Defaults of every test
  task automatic job_defaults();
    job_ncols = 2;
    foreach (job_type[c]) begin
      job_type[c]     = OMQ_TYPE_INT32;
      job_nullable[c] = 1'b0;
    end
    job_keys = 1;
    foreach (job_key_col[k]) begin
      job_key_col[k]    = k;
      job_key_desc[k]   = 1'b0;
      job_key_nfirst[k] = 1'b0;
    end
    job_topn        = 0;
    job_rows        = 100;
    job_scratch     = 48'h0000_1234_5000;
    sel_pct         = 100;
    null_pct        = 0;
    pool            = 0;
    gap_pct         = 0;
    ready_pct       = 100;
    ctx_ready_pct   = 100;
    mem_delay_max   = 200;
    mem_delay_fixed = 1'b0;
    rec_gap_pct     = 0;
    ascending       = 1'b0;
  endtask

  // Random key setup within 24 bytes of keys
  task automatic random_keys(input int keys);
    int width;
    job_ncols = $urandom_range(keys, 8);
    foreach (job_type[c]) begin
      job_type[c]     = 4'($urandom_range(0, 7));
      job_nullable[c] = chance(40);
    end
    job_keys = keys;
    width    = 0;
    for (int k = 0; k < keys; k++) begin
      int col;
      col = $urandom_range(0, job_ncols - 1);
      if (job_type[col] == OMQ_TYPE_STRING) job_type[col] = OMQ_TYPE_INT64;
      if (width + type_width(job_type[col]) > OMQ_MAX_SORT_KEY) job_type[col] = OMQ_TYPE_INT8;
      width += type_width(job_type[col]);
      job_key_col[k]    = col;
      job_key_desc[k]   = chance(50);
      job_key_nfirst[k] = chance(50);
    end
  endtask

  // Random value of a column: with a pool, values come from a few choices
  // so that keys tie, and doubles include the special values
  function automatic bit [63:0] rand_value(input bit [3:0] type_code);
    bit [63:0] value;
    int        width;
    width = type_width(type_code);
    value = {$urandom, $urandom};
    if (pool > 0) value = 64'($urandom_range(0, pool - 1)) - 64'(pool / 2);
    else if (chance(10)) value = chance(50) ? 64'd0 : '1;
    if (type_code == OMQ_TYPE_DOUBLE && chance(pool > 0 ? 60 : 30)) begin
      case ($urandom_range(
          0, 9
      ))
        0:       value = 64'h0000_0000_0000_0000;
        1:       value = 64'h8000_0000_0000_0000;
        2:       value = 64'h7FF8_0000_0000_0000;
        3:       value = 64'hFFF8_0000_0000_0001;
        4:       value = 64'h7FF0_0000_0000_0001;
        5:       value = 64'h7FF0_0000_0000_0000;
        6:       value = 64'hFFF0_0000_0000_0000;
        7:       value = 64'h3FF0_0000_0000_0000;
        8:       value = 64'hBFF0_0000_0000_0000;
        default: value = 64'h0000_0000_0000_0001;
      endcase
    end else if (type_code == OMQ_TYPE_DOUBLE && pool > 0) begin
      value = $realtobits(real'($signed(value)));
    end
    for (int bit_idx = width * 8; bit_idx < 64; bit_idx++) value[bit_idx] = 1'b0;
    return value;
  endfunction

  task automatic make_rows();
    row_value = new[job_rows];
    row_null  = new[job_rows];
    row_sel   = new[job_rows];
    for (longint r = 0; r < job_rows; r++) begin
      for (int c = 0; c < 8; c++) begin
        row_value[r][c] = (c < job_ncols) ? rand_value(job_type[c]) : 64'd0;
        if (ascending && c < job_ncols) row_value[r][c] = 64'(r);
        row_null[r][c] = (c < job_ncols) && job_nullable[c] && chance(null_pct);
      end
      row_sel[r] = chance(sel_pct);
    end
  endtask

  // ==========================================================================
  // Reference sort (Interface Specification, section 6.6)
  // ==========================================================================

  function automatic longint signed_value(input bit [63:0] value, input int width);
    bit [63:0] result;
    result = value;
    for (int bit_idx = width * 8; bit_idx < 64; bit_idx++) result[bit_idx] = value[width*8-1];
    return longint'(result);
  endfunction

  function automatic bit is_nan(input bit [63:0] value);
    return value[62:52] == 11'h7FF && value[51:0] != 52'd0;
  endfunction

  // Order of two values of one column: -1, 0 or 1
  function automatic int value_order(input bit [3:0] type_code, input bit [63:0] a,
                                     input bit [63:0] b);
    if (type_code == OMQ_TYPE_DOUBLE) begin
      real ra;
      real rb;
      if (is_nan(a) && is_nan(b)) return 0;
      if (is_nan(a)) return 1;
      if (is_nan(b)) return -1;
      ra = $bitstoreal(a);
      rb = $bitstoreal(b);
      if (ra < rb) return -1;
      if (ra > rb) return 1;
      return 0;
    end else begin
      longint sa;
      longint sb;
      sa = signed_value(a, type_width(type_code));
      sb = signed_value(b, type_width(type_code));
      if (sa < sb) return -1;
      if (sa > sb) return 1;
      return 0;
    end
  endfunction

  // Row a sorts before row b
  function automatic bit row_before(input int a, input int b);
    for (int k = 0; k < job_keys; k++) begin
      int col;
      bit na;
      bit nb;
      int order;
      col = job_key_col[k];
      na  = row_null[a][col];
      nb  = row_null[b][col];
      if (na && nb) continue;
      if (na != nb) return job_key_nfirst[k] ? na : nb;
      order = value_order(job_type[col], row_value[a][col], row_value[b][col]);
      if (job_key_desc[k]) order = -order;
      if (order != 0) return order < 0;
    end
    return a < b;
  endfunction

  int expect_ids[$];

  // Stable merge sort of the selected rows
  task automatic reference_sort();
    int list  [ $];
    int work  [];
    int count;
    list.delete();
    for (int r = 0; r < job_rows; r++) if (row_sel[r]) list.push_back(r);
    count = list.size();
    work  = new[count];
    for (int width = 1; width < count; width *= 2) begin
      for (int lo = 0; lo < count; lo += 2 * width) begin
        int mid;
        int hi;
        int i;
        int j;
        int k;
        mid = (lo + width < count) ? lo + width : count;
        hi  = (lo + 2 * width < count) ? lo + 2 * width : count;
        i   = lo;
        j   = mid;
        k   = lo;
        while (i < mid || j < hi) begin
          if (j >= hi || (i < mid && !row_before(list[j], list[i]))) work[k++] = list[i++];
          else work[k++] = list[j++];
        end
      end
      for (int i = 0; i < count; i++) list[i] = work[i];
    end
    expect_ids.delete();
    for (int i = 0; i < count; i++) begin
      if (job_topn != 0 && i >= job_topn) break;
      expect_ids.push_back(list[i]);
    end
  endtask

  // ==========================================================================
  // Pass plan of the bench (Microarchitecture, section 8.5.2)
  // ==========================================================================

  longint plan_cut;
  longint plan_runs;
  longint plan_len;
  longint plan_size [$];
  longint plan_half;

  function automatic longint round4(input longint value);
    return (value + 3) / 4 * 4;
  endfunction

  function automatic longint plan_total();
    longint total;
    total = 0;
    foreach (plan_size[i]) total += plan_size[i];
    return total;
  endfunction

  // Runs after RUN_GEN, each cut to L
  task automatic plan_run_gen(input longint selected);
    longint left;
    plan_cut = (job_topn == 0) ? 64'h7FFF_FFFF_FFFF : round4(job_topn);
    plan_len = (plan_cut < RUN_RECS) ? plan_cut : RUN_RECS;
    plan_size.delete();
    left = selected;
    while (left > 0) begin
      longint run;
      run = (left < RUN_RECS) ? left : RUN_RECS;
      plan_size.push_back(run < plan_len ? run : plan_len);
      left -= run;
    end
    plan_runs = plan_size.size();
    plan_half = (32 * job_rows + 127) / 128 * 128;
  endtask

  // Groups of 16 runs become the runs of the next pass
  task automatic plan_merge();
    longint next_size[$];
    longint next_len;
    next_len = (16 * plan_len < plan_cut) ? 16 * plan_len : plan_cut;
    for (int g = 0; g < plan_runs; g += GROUP_RUNS) begin
      longint total;
      total = 0;
      for (int r = g; r < g + GROUP_RUNS && r < plan_runs; r++) total += plan_size[r];
      next_size.push_back(total < next_len ? total : next_len);
    end
    plan_size = next_size;
    plan_runs = plan_size.size();
    plan_len  = next_len;
  endtask

  // ==========================================================================
  // Configuration and batches
  // ==========================================================================

  function automatic bit [255:0] section(input int index);
    bit [255:0] data;
    data = rand256();
    case (index)
      OMQ_SEC_HEADER: begin
        data[OMQ_HDR_NCOLS*8+:8] = 8'(job_ncols);
        for (int c = 0; c < 8; c++) begin
          data[(OMQ_HDR_COL_TYPE+c)*8+:8] = {3'd0, job_nullable[c], job_type[c]};
        end
      end
      OMQ_SEC_OPER: begin
        data[OMQ_OPER_KEYS*8+:8] = 8'(job_keys);
        for (int k = 0; k < 4; k++) begin
          data[(OMQ_OPER_SKEY0+k)*8+:8] = {
            2'd0, job_key_nfirst[k], job_key_desc[k], 1'b0, 3'(job_key_col[k])
          };
        end
        data[OMQ_OPER_TOPN*8+:32] = 32'(job_topn);
      end
      int'(OMQ_CFG_DESC_LO): begin
        data[OMQ_DESC_OPCODE*8+:8]    = OMQ_OP_SORT;
        data[OMQ_DESC_ROWS_A*8+:32]   = 32'(job_rows);
        data[OMQ_DESC_ROWS_B*8+:32]   = 32'd0;
        data[OMQ_DESC_SCR_ADDR*8+:64] = {16'd0, job_scratch};
      end
      default: ;
    endcase
    return data;
  endfunction

  // Beat and slot of every phase column (Microarchitecture, section 4.4)
  function automatic void build_plan(output int beat[8], output int slot[8], output int beats);
    int widths[4] = '{8, 4, 2, 1};
    beats = 0;
    beat  = '{default: 0};
    slot  = '{default: 0};
    foreach (widths[i]) begin
      int count;
      int per_beat;
      count    = 0;
      per_beat = 8 / widths[i];
      for (int c = 0; c < job_ncols; c++) begin
        if (type_width(job_type[c]) != widths[i]) continue;
        beat[c] = beats + count / per_beat;
        slot[c] = count % per_beat;
        count++;
      end
      beats += (count + per_beat - 1) / per_beat;
    end
    if (beats == 0) beats = 1;
  endfunction

  bit stop_input;
  int sel_taken;

  always @(posedge clk) begin
    if (sel_valid && sel_ready) sel_taken++;
  end

  task automatic send_beat(input bit [511:0] data, input bit [63:0] nulls, input bit [7:0] lanes,
                           input bit [7:0] mask, input longint row, input int beat,
                           input bit last_beat, input bit last_batch);
    int taken;
    while (chance(
        gap_pct
    ) && !stop_input) begin
      sel_valid = 1'b0;
      sel_data  = {rand256(), rand256()};
      step(1);
    end
    if (stop_input) return;
    sel_valid      = 1'b1;
    sel_data       = data;
    sel_null       = nulls;
    sel_lanes      = lanes;
    sel_mask       = mask;
    sel_row        = 32'(row);
    sel_beat       = 3'(beat);
    sel_last_beat  = last_beat;
    sel_last_batch = last_batch;
    taken          = sel_taken;
    do step(1); while (sel_taken == taken && !stop_input);
    sel_valid = 1'b0;
  endtask

  task automatic drive_batches();
    int beat  [8];
    int slot  [8];
    int beats;
    build_plan(beat, slot, beats);
    for (longint first = 0; first < job_rows && !stop_input; first += 8) begin
      int       count;
      bit [7:0] lanes;
      bit [7:0] mask;
      count = (job_rows - first < 8) ? int'(job_rows - first) : 8;
      lanes = 8'((1 << count) - 1);
      mask  = '0;
      for (int lane = 0; lane < count; lane++) mask[lane] = row_sel[first+lane];
      for (int b = 0; b < beats; b++) begin
        bit [511:0] data;
        bit [ 63:0] nulls;
        data  = '0;
        nulls = '0;
        for (int lane = 0; lane < count; lane++) begin
          for (int c = 0; c < job_ncols; c++) begin
            int width;
            if (beat[c] != b) continue;
            width = type_width(job_type[c]);
            for (int k = 0; k < width; k++)
            data[lane*64+(slot[c]*width+k)*8+:8] = row_value[first+lane][c][k*8+:8];
            nulls[lane*8+slot[c]] = row_null[first+lane][c];
          end
        end
        send_beat(data, nulls, lanes, mask, first, b, b == beats - 1, first + 8 >= job_rows);
        if (stop_input) break;
      end
    end
    sel_valid = 1'b0;
  endtask

  // ==========================================================================
  // omq_wr model: row ids and scratch records
  // ==========================================================================

  bit     [255:0] scr_mem          [longint];
  longint         scr_written;
  longint         scr_expect_base;
  longint         scr_first_cycle;
  longint         scr_last_cycle;
  int             got_ids          [$];
  int             snk_transfers;
  bit             snk_partial_seen;
  longint         snk_first_cycle;
  longint         snk_last_cycle;

  always @(negedge clk) begin
    scr_ready <= chance(ready_pct);
    snk_ready <= chance(ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && !phase_flush && !flush_window_q) begin
      if (scr_valid && scr_ready) begin
        if (scr_written == 0) scr_first_cycle = cycle;
        scr_last_cycle = cycle;
        if (longint'(scr_base) != scr_expect_base)
          fail($sformatf("scratch base %h, expected %h", scr_base, scr_expect_base));
        if (scr_data[OMQ_SRT_END_BIT]) fail("end marker written to the scratch area");
        if (scr_written * 32 >= plan_half) fail("scratch record beyond the half");
        scr_mem[(longint'(scr_base)>>5)+scr_written] = scr_data;
        scr_written++;
      end
      if (snk_valid && snk_ready) begin
        if (snk_transfers == 0) snk_first_cycle = cycle;
        snk_last_cycle = cycle;
        snk_transfers++;
        if (snk_count == 0 || snk_count > 8 || snk_bytes != {snk_count, 2'b00})
          fail($sformatf("row-id transfer with count %0d and %0d bytes", snk_count, snk_bytes));
        if (snk_partial_seen) fail("row-id transfer after a partial one");
        if (snk_count != 8) snk_partial_seen = 1'b1;
        for (int i = 0; i < 8; i++) begin
          if (i < snk_count) got_ids.push_back(int'(snk_data[i*32+:32]));
          else if (snk_data[i*32+:32] != 32'd0) fail("row-id transfer with unused bytes set");
        end
      end
    end
  end

  // ==========================================================================
  // omq_rd model: run contexts and the record stream
  // ==========================================================================

  typedef struct {
    longint addr;
    longint recs;
    longint sent;
    int     credits;
    longint ready_at;
  } ctx_t;

  ctx_t   rdm_ctx      [OMQ_SRT_WAYS];
  int     rdm_entries;
  bit     rdm_serving;
  bit     rdm_end_seen;
  longint rdm_run;
  longint rdm_records;
  int     rdm_pick;
  bit     rdm_checking;
  longint rdm_in_base;

  always @(negedge clk) begin
    ctx_ready <= !rdm_serving && !rdm_end_seen && chance(ctx_ready_pct);
  end

  // Picks a context with a credit and a record, round robin, and drives it
  // for one cycle. omq_rd sends no record from a flush on.
  always @(negedge clk) begin
    int pick;
    pick = -1;
    if (rdm_serving && !phase_flush && !flush_window_q && !chance(rec_gap_pct)) begin
      for (int i = 0; i < OMQ_SRT_WAYS; i++) begin
        int c;
        c = (rdm_pick + i) % OMQ_SRT_WAYS;
        if (c < rdm_entries && rdm_ctx[c].credits > 0 && rdm_ctx[c].sent < rdm_ctx[c].recs &&
            longint'(cycle) >= rdm_ctx[c].ready_at) begin
          pick = c;
          break;
        end
      end
    end
    if (pick >= 0) begin
      longint slot;
      slot     = (rdm_ctx[pick].addr >> 5) + rdm_ctx[pick].sent;
      rdm_pick = pick + 1;
      rec_valid <= 1'b1;
      rec_ctx   <= 4'(pick);
      rec_last  <= rdm_ctx[pick].sent == rdm_ctx[pick].recs - 1;
      if (scr_mem.exists(slot)) begin
        rec_data <= scr_mem[slot];
      end else begin
        rec_data <= rand256() & ~(256'd1 << OMQ_SRT_END_BIT);
        fail($sformatf("context %0d reads unwritten scratch at %h", pick, slot << 5));
      end
    end else begin
      rec_valid <= 1'b0;
      rec_ctx   <= 4'($urandom);
      rec_data  <= rand256();
      rec_last  <= 1'b0;
    end
  end

  task automatic rdm_reset();
    rdm_entries  = 0;
    rdm_serving  = 1'b0;
    rdm_end_seen = 1'b0;
    rdm_run      = 0;
    rdm_pick     = 0;
    for (int c = 0; c < OMQ_SRT_WAYS; c++) begin
      rdm_ctx[c].addr     = 0;
      rdm_ctx[c].recs     = 0;
      rdm_ctx[c].sent     = 0;
      rdm_ctx[c].credits  = 0;
      rdm_ctx[c].ready_at = 0;
    end
  endtask

  // A flush empties every run context at once
  always @(posedge clk) begin
    if (rst_n && phase_flush) rdm_reset();
  end

  always @(posedge clk) begin
    if (rst_n && !phase_flush && !flush_window_q) begin
      // Credits come back with the pops
      for (int c = 0; c < OMQ_SRT_WAYS; c++) begin
        if (rec_pop[c]) begin
          rdm_ctx[c].credits++;
          if (rdm_ctx[c].credits > CREDITS)
            fail($sformatf("context %0d holds %0d credits", c, rdm_ctx[c].credits));
        end
      end

      if (rec_valid) begin
        rdm_ctx[rec_ctx].credits--;
        rdm_ctx[rec_ctx].sent++;
        rdm_records++;
      end

      // Next group once every record of this one is sent
      if (rdm_serving) begin
        bit all_sent;
        all_sent = 1'b1;
        for (int c = 0; c < rdm_entries; c++)
        if (rdm_ctx[c].sent < rdm_ctx[c].recs) all_sent = 1'b0;
        if (all_sent) begin
          rdm_serving = 1'b0;
          rdm_entries = 0;
        end
      end

      if (ctx_valid && ctx_ready) begin
        if (rdm_end_seen) fail("context entry after the end entry");
        if (ctx_end) begin
          rdm_end_seen = 1'b1;
          if (rdm_checking && rdm_run != plan_runs)
            fail($sformatf("end entry after %0d runs, expected %0d", rdm_run, plan_runs));
        end else begin
          longint exp_addr;
          longint exp_bytes;
          bit     exp_last;
          exp_addr  = rdm_in_base + rdm_run * plan_len * 32;
          exp_bytes = (rdm_run < plan_runs) ? plan_size[rdm_run] * 32 : -1;
          exp_last  = (rdm_entries == GROUP_RUNS - 1) || (rdm_run == plan_runs - 1);
          if (rdm_checking &&
              (int'(ctx_idx) != rdm_entries || longint'(ctx_addr) != exp_addr ||
               longint'(ctx_bytes) != exp_bytes || ctx_last != exp_last))
            fail($sformatf(
                 "run %0d entry idx %0d addr %h bytes %0d last %0d, expected %0d %h %0d %0d",
                 rdm_run,
                 ctx_idx,
                 ctx_addr,
                 ctx_bytes,
                 ctx_last,
                 rdm_entries,
                 exp_addr,
                 exp_bytes,
                 exp_last
                 ));
          if (ctx_bytes == 0 || ctx_bytes[4:0] != 0 || ctx_addr[6:0] != 0)
            fail("context entry not aligned or empty");
          rdm_ctx[ctx_idx].addr = longint'(ctx_addr);
          rdm_ctx[ctx_idx].recs = longint'(ctx_bytes) / 32;
          rdm_ctx[ctx_idx].sent = 0;
          rdm_ctx[ctx_idx].credits = CREDITS;
          rdm_ctx[ctx_idx].ready_at = longint'(cycle) +
              (mem_delay_fixed ? mem_delay_max : $urandom_range(0, mem_delay_max));
          rdm_entries++;
          rdm_run++;
          if (ctx_last) rdm_serving = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  // Starts a phase with the mode set four or more cycles ahead
  task automatic start_phase(input bit [3:0] mode);
    phase_mode = mode;
    step(4 + $urandom_range(0, 3));
    done_count  = 0;
    phase_start = 1'b1;
    step(1);
    phase_start = 1'b0;
  endtask

  task automatic wait_done(input string what, output bit ok);
    longint idle;
    longint seen;
    idle = 0;
    seen = -1;
    ok   = 1'b0;
    while (done_count == 0) begin
      longint activity;
      activity = sel_taken + scr_written + snk_transfers + rdm_records;
      if (activity != seen) begin
        seen = activity;
        idle = 0;
      end else if (++idle > IDLE_LIMIT) begin
        fail($sformatf("%s: no done pulse", what));
        return;
      end
      step(1);
    end
    ok = 1'b1;
    step(2);
    if (done_count != 1) fail($sformatf("%s: %0d done pulses", what, done_count));
  endtask

  task automatic flush_unit(input string what);
    int waited;
    if (done_count != 0) fail($sformatf("%s: the phase ended before the flush", what));
    stop_input  = 1'b1;
    ack_count   = 0;
    phase_flush = 1'b1;
    step(1);
    phase_flush = 1'b0;
    waited      = 0;
    while (ack_count == 0 && waited < ACK_LIMIT) begin
      step(1);
      waited++;
    end
    if (ack_count == 0) fail($sformatf("%s: no ack", what));
    step(8);
    if (ack_count > 1) fail($sformatf("%s: %0d ack pulses", what, ack_count));
    rdm_reset();
    stop_input = 1'b0;
  endtask

  // Stall counts of the internal streams in RUN_GEN, printed with +STATS
  longint stat_cycles;
  longint stat_sel_wait;
  longint stat_rec_stall;
  longint stat_rec_idle;
  longint stat_blk_stall;
  longint stat_blk_idle;
  longint stat_out_stall;
  longint stat_out_moves;

  always @(posedge clk) begin
    if (rst_n && u_srt.srt_run_gen_q) begin
      stat_cycles++;
      if (sel_valid && !sel_ready) stat_sel_wait++;
      if (u_srt.rec_valid && !u_srt.rec_ready) stat_rec_stall++;
      if (!u_srt.rec_valid) stat_rec_idle++;
      if (u_srt.blk_valid && !u_srt.blk_ready) stat_blk_stall++;
      if (!u_srt.blk_valid) stat_blk_idle++;
      if (u_srt.run_out_valid && !u_srt.out_run_ready) stat_out_stall++;
      if (u_srt.run_out_valid && u_srt.out_run_ready) stat_out_moves++;
    end
  end

  task automatic print_stats();
    if (!$test$plusargs("STATS")) return;
    $display("RUN_GEN %0d cycles: beats waiting %0d, record stalls %0d, record idle %0d,",
             stat_cycles, stat_sel_wait, stat_rec_stall, stat_rec_idle);
    $display("  block stalls %0d, block idle %0d, run output stalls %0d, moves %0d",
             stat_blk_stall, stat_blk_idle, stat_out_stall, stat_out_moves);
  endtask

  // ==========================================================================
  // Rate counters
  // ==========================================================================

  // Records into the bitonic network in RUN_GEN and out of the merge tree
  // root in MERGE, end markers left out
  longint rate_run_recs;
  longint rate_run_first;
  longint rate_run_last;
  longint rate_mrg_recs;
  longint rate_mrg_first;
  longint rate_mrg_last;

  always @(posedge clk) begin
    if (rst_n && u_srt.srt_run_gen_q && u_srt.rec_valid && u_srt.rec_ready && u_srt.rec_one) begin
      if (rate_run_recs == 0) rate_run_first = cycle;
      rate_run_last = cycle;
      rate_run_recs++;
    end
    if (rst_n && u_srt.srt_merge_q && u_srt.tree_out_valid && u_srt.tree_out_ready &&
        !u_srt.tree_out_data[OMQ_SRT_END_BIT]) begin
      if (rate_mrg_recs == 0) rate_mrg_first = cycle;
      rate_mrg_last = cycle;
      rate_mrg_recs++;
    end
  end

  function automatic real rate_of(input longint recs, input longint first, input longint last);
    return (recs > 1) ? real'(recs) / real'(last - first + 1) : 1.0;
  endfunction

  // Runs one job through RUN_GEN and its MERGE passes. With cut_phase at 0
  // or above, that phase is flushed after cut_delay cycles instead.
  real    rate_in;
  real    rate_final;
  longint rate_final_wait;
  longint rate_final_recs;
  longint rate_final_idle;

  task automatic run_job(input string name, input int cut_phase = -1, input int cut_delay = 0);
    int selected;
    int phase;
    bit ok;
    bit more;
    int errors_at_start;
    errors_at_start = errors;
    if (!keep_rows) make_rows();
    keep_rows = 1'b0;
    selected  = 0;
    foreach (row_sel[r]) selected += row_sel[r];
    reference_sort();
    plan_run_gen(selected);

    send_sections(10);
    step(2);
    scr_mem.delete();
    got_ids.delete();
    snk_transfers    = 0;
    snk_partial_seen = 1'b0;
    scr_written      = 0;
    scr_expect_base  = longint'(job_scratch);
    rdm_reset();
    rdm_records     = 0;
    rdm_checking    = 1'b1;
    stop_input      = 1'b0;
    sel_taken       = 0;
    stat_cycles     = 0;
    stat_sel_wait   = 0;
    stat_rec_stall  = 0;
    stat_rec_idle   = 0;
    stat_blk_stall  = 0;
    stat_blk_idle   = 0;
    stat_out_stall  = 0;
    stat_out_moves  = 0;

    // Run generation
    rate_run_recs   = 0;
    rate_final      = 1.0;
    rate_final_wait = 0;
    rate_final_recs = 0;
    rate_final_idle = 0;
    start_phase(OMQ_MODE_RUN_GEN);
    if (job_rows == 0) begin
      step(2);
      if (done_count != 1 || done_cycle != start_cycle + 1)
        fail($sformatf("%s: ROWS_A zero needs done in the cycle after the start", name));
    end
    fork
      drive_batches();
    join_none
    if (cut_phase == 0) begin
      step(cut_delay);
      flush_unit({name, " RUN_GEN"});
      disable fork;
      sel_valid = 1'b0;
      return;
    end
    wait_done({name, " RUN_GEN"}, ok);
    disable fork;
    sel_valid = 1'b0;
    if (!ok) return;
    more    = more_seen;
    rate_in = rate_of(rate_run_recs, rate_run_first, rate_run_last);
    if (more != (plan_runs > 1))
      fail($sformatf("%s: RUN_GEN more %0d with %0d runs", name, more, plan_runs));
    if (more && scr_written != plan_total())
      fail($sformatf("%s: RUN_GEN wrote %0d records, expected %0d", name, scr_written, plan_total()
           ));
    phase = 1;

    // Merge passes
    while (more) begin
      longint recs_in;
      rdm_in_base     = longint'(job_scratch) + ((phase % 2 == 1) ? 0 : plan_half);
      scr_expect_base = longint'(job_scratch) + ((phase % 2 == 1) ? plan_half : 0);
      recs_in         = plan_total();
      scr_written     = 0;
      rdm_reset();
      rdm_records   = 0;
      rate_mrg_recs = 0;
      start_phase(OMQ_MODE_MERGE);
      if (cut_phase == phase) begin
        step(cut_delay);
        flush_unit($sformatf("%s MERGE %0d", name, phase));
        return;
      end
      wait_done($sformatf("%s MERGE %0d", name, phase), ok);
      if (!ok) return;
      if (!rdm_end_seen) fail($sformatf("%s: MERGE %0d ended without the end entry", name, phase));
      if (rdm_records != recs_in)
        fail($sformatf("%s: MERGE %0d read %0d records of %0d", name, phase, rdm_records, recs_in));
      more = more_seen;
      plan_merge();
      if (more != (plan_runs > 1))
        fail($sformatf("%s: MERGE %0d more %0d with %0d runs next", name, phase, more, plan_runs));
      if (more && scr_written != plan_total())
        fail($sformatf(
             "%s: MERGE %0d wrote %0d records, expected %0d", name, phase, scr_written, plan_total()
             ));
      if (!more) begin
        rate_final = rate_of(rate_mrg_recs, rate_mrg_first, rate_mrg_last);
        rate_final_wait = rate_mrg_first - start_cycle;
        rate_final_recs = rate_mrg_recs;
        rate_final_idle = (rate_mrg_recs > 0) ? rate_mrg_last - rate_mrg_first + 1 - rate_mrg_recs : 0;
      end
      phase++;
    end

    check_ids(name);
    print_stats();
    $display(
        "%s: %0d rows, %0d selected, %0d ids, %0d phases, RUN_GEN rate %0.4f, final rate %0.4f (%0d idle) after %0d cycles%s",
        name, job_rows, selected, got_ids.size(), phase, rate_in, rate_final, rate_final_idle,
        rate_final_wait, errors == errors_at_start ? "" : " MISMATCH");
  endtask

  task automatic check_ids(input string name);
    int shown;
    shown = 0;
    if (got_ids.size() != expect_ids.size())
      fail($sformatf("%s: %0d row ids, expected %0d", name, got_ids.size(), expect_ids.size()));
    for (int i = 0; i < got_ids.size() && i < expect_ids.size(); i++) begin
      if (got_ids[i] != expect_ids[i] && shown < 5) begin
        fail($sformatf("%s: id %0d is row %0d, expected row %0d", name, i, got_ids[i], expect_ids[i]
             ));
        shown++;
      end
    end
  endtask

  // A mode in which omq_srt has no work is done in the cycle after the start
  task automatic idle_modes();
    bit [3:0] modes[4] = '{OMQ_MODE_SCAN, OMQ_MODE_PROBE, OMQ_MODE_AGGREGATE, OMQ_MODE_GROUP_OUT};
    foreach (modes[i]) begin
      start_phase(modes[i]);
      step(3);
      if (done_count != 1 || done_cycle != start_cycle + 1)
        fail($sformatf(
             "mode %0d: %0d done pulses, or not in the cycle after the start", modes[i], done_count
             ));
    end
  endtask

  `include "tb_srt_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    test = test_plusargs();
    job_defaults();
    rdm_reset();
    reset_pulse();
    step(4);
    run_test(test);
    step(20);
    if (u_snk_chk.fail_count + u_scr_chk.fail_count + u_ctx_chk.fail_count != 0)
      fail("handshake failures on the output ports");
    $display("sort checker: %0d phases, %0d records merged, %0d run entries, %0d leaf pushes",
             omq_srt_chk_pkg::phases, omq_srt_chk_pkg::merged, omq_srt_chk_pkg::entries,
             omq_srt_chk_pkg::leaf_pushes);
    if (omq_srt_chk_pkg::caught.size() != 0) fail("sort checker failures");
    if (omq_srt_chk_pkg::phases == 0) fail("sort checker saw no phase end");
    test_verdict();
  end

endmodule
