// ============================================================================
// tb_hsh.sv : unit testbench of the hash unit omq_hsh
// ============================================================================

`timescale 1ns / 1ps

module tb_hsh;

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  // Hash multipliers, Microarchitecture section 8.2
  localparam bit [63:0] REF_MUL_LO = 64'h9E37_79B9_7F4A_7C15;
  localparam bit [63:0] REF_MUL_HI = 64'hC2B2_AE3D_27D4_EB4F;

  localparam int DONE_LIMIT = 20000;
  localparam int ACK_LIMIT = 40;
  localparam int MAX_PRINTS = 30;
  localparam real RATE_TARGET = 1.9;

  `include "tb_unit.svh"

  // ==========================================================================
  // Design
  // ==========================================================================

  logic         phase_start = 1'b0;
  logic [  3:0] phase_mode = '0;
  logic         phase_side = 1'b0;
  logic         phase_spill = 1'b0;
  logic         phase_flush = 1'b0;
  wire          hsh_done;
  wire          hsh_ack;

  logic         sel_valid = 1'b0;
  logic [511:0] sel_data = '0;
  logic [ 63:0] sel_null = '0;
  logic [  7:0] sel_lanes = '0;
  logic [  7:0] sel_mask = '0;
  logic [ 31:0] sel_row = '0;
  logic [  2:0] sel_beat = '0;
  logic         sel_last_beat = 1'b0;
  logic         sel_last_batch = 1'b0;
  wire          sel_ready;

  wire          key_valid;
  wire  [  1:0] key_lanes;
  wire  [127:0] key_hash;
  wire  [255:0] key_data;
  wire  [  7:0] key_null;
  wire  [ 63:0] key_row;
  wire  [383:0] key_agg;
  wire  [  5:0] key_agg_null;
  wire          key_last;
  logic         key_ready = 1'b0;

  logic         rec_valid = 1'b0;
  logic [  3:0] rec_ctx = '0;
  logic [255:0] rec_data = '0;
  logic         rec_last = 1'b0;
  wire          rec_pop;
  logic [ 31:0] prt_rows = '0;

  omq_hsh u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cmd_cfg_valid_i     (cfg_valid),
    .cmd_cfg_index_i     (cfg_index),
    .cmd_cfg_data_i      (cfg_data),
    .cmd_phase_start_i   (phase_start),
    .cmd_phase_mode_i    (phase_mode),
    .cmd_phase_side_i    (phase_side),
    .cmd_phase_spill_i   (phase_spill),
    .cmd_phase_flush_i   (phase_flush),
    .hsh_done_o          (hsh_done),
    .hsh_ack_o           (hsh_ack),
    .flt_sel_valid_i     (sel_valid),
    .flt_sel_data_i      (sel_data),
    .flt_sel_null_i      (sel_null),
    .flt_sel_lanes_i     (sel_lanes),
    .flt_sel_mask_i      (sel_mask),
    .flt_sel_row_i       (sel_row),
    .flt_sel_beat_i      (sel_beat),
    .flt_sel_last_beat_i (sel_last_beat),
    .flt_sel_last_batch_i(sel_last_batch),
    .hsh_sel_ready_o     (sel_ready),
    .hsh_key_valid_o     (key_valid),
    .hsh_key_lanes_o     (key_lanes),
    .hsh_key_hash_o      (key_hash),
    .hsh_key_data_o      (key_data),
    .hsh_key_null_o      (key_null),
    .hsh_key_row_o       (key_row),
    .hsh_key_agg_o       (key_agg),
    .hsh_key_agg_null_o  (key_agg_null),
    .hsh_key_last_o      (key_last),
    .hsh_key_ready_i     (key_ready),
    .rd_rec_valid_i      (rec_valid),
    .rd_rec_ctx_i        (rec_ctx),
    .rd_rec_data_i       (rec_data),
    .rd_rec_last_i       (rec_last),
    .hsh_rec_pop_o       (rec_pop),
    .prt_rows_i          (prt_rows)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  typedef struct packed {
    bit [127:0]     key;
    bit [3:0]       key_null;
    bit [31:0]      row;
    bit [2:0][63:0] agg;
    bit [2:0]       agg_null;
    bit             fixed;
    bit [63:0]      fixed_hash;
    bit             stored;
  } exp_row_t;

  // Job
  bit       [  7:0]       job_opcode;
  int                     job_ncols;
  bit       [  3:0]       job_type           [8];
  bit                     job_nullable       [8];
  int                     job_keys;
  int                     job_naggs;
  bit       [  2:0]       job_agg_func       [3];
  bit       [  2:0]       job_agg_col        [3];
  int                     job_rows_a;
  int                     job_rows_b;

  // Traffic shape
  int                     ready_pct = 100;
  int                     gap_pct = 0;
  int                     null_pct = 20;
  int                     mask_mode = 0;

  // Fixed values by row, used instead of random values when present
  bit       [  7:0][63:0] fixed_value        [int];
  bit       [  7:0]       fixed_null         [int];
  bit       [127:0]       fixed_key          [int];
  bit       [ 63:0]       fixed_hash         [int];

  // Phase tracking, shared by the drivers and the monitor
  exp_row_t               exp_q              [$];
  bit                     phase_part = 1'b0;
  bit                     key_allowed = 1'b0;
  bit                     input_done = 1'b0;
  bit                     stop_input = 1'b0;
  bit                     last_seen = 1'b0;
  longint                 start_cycle;
  int                     done_count = 0;
  longint                 done_cycle;
  int                     ack_count = 0;
  longint                 ack_cycle;
  longint                 last_cycle;
  longint                 first_out_cycle;
  longint                 first_take_cycle;
  int                     sel_taken = 0;
  int                     rows_out = 0;
  int                     rows_checked = 0;
  int                     transfers = 0;
  int                     phases_run = 0;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  function automatic int type_width(input bit [3:0] code);
    case (code)
      OMQ_TYPE_INT8:   return 1;
      OMQ_TYPE_INT16:  return 2;
      OMQ_TYPE_INT32:  return 4;
      OMQ_TYPE_DATE:   return 4;
      OMQ_TYPE_STRING: return 4;
      default:         return 8;
    endcase
  endfunction

  // Hash of Microarchitecture section 8.2 with plain 128-bit products
  function automatic bit [63:0] ref_hash(input bit [127:0] key);
    bit [127:0] prod_lo;
    bit [127:0] prod_hi;
    prod_lo = {64'd0, key[63:0]} * {64'd0, REF_MUL_LO};
    prod_hi = {64'd0, key[127:64]} * {64'd0, REF_MUL_HI};
    return prod_lo[127:64] ^ prod_lo[63:0] ^ prod_hi[127:64] ^ prod_hi[63:0];
  endfunction

  function automatic bit takes_part(input bit [7:0] opcode, input bit [3:0] mode);
    if ((mode == OMQ_MODE_HISTOGRAM) || (mode == OMQ_MODE_SCATTER))
      return (opcode == OMQ_OP_JOIN) || (opcode == OMQ_OP_GROUPBY);
    if (opcode == OMQ_OP_JOIN) return (mode == OMQ_MODE_BUILD_A) || (mode == OMQ_MODE_PROBE);
    if (opcode == OMQ_OP_GROUPBY) return mode == OMQ_MODE_AGGREGATE;
    return 1'b0;
  endfunction

  // HISTOGRAM and SCATTER read as BUILD_A on side 0 of a JOIN, as PROBE on
  // side 1 and as AGGREGATE in a GROUPBY
  function automatic bit [3:0] view_of(input bit [3:0] mode, input bit side);
    if ((mode != OMQ_MODE_HISTOGRAM) && (mode != OMQ_MODE_SCATTER)) return mode;
    if (side) return OMQ_MODE_PROBE;
    return (job_opcode == OMQ_OP_JOIN) ? OMQ_MODE_BUILD_A : OMQ_MODE_AGGREGATE;
  endfunction

  // Phase view: job column of phase column c, and the number of columns
  function automatic int view_col(input bit [3:0] mode, input int c);
    return (mode == OMQ_MODE_PROBE) ? 4 + c : c;
  endfunction

  function automatic int view_ncols(input bit [3:0] mode);
    return (mode == OMQ_MODE_AGGREGATE) ? job_ncols : job_keys;
  endfunction

  function automatic int phase_rows(input bit [3:0] mode);
    return (mode == OMQ_MODE_PROBE) ? job_rows_b : job_rows_a;
  endfunction

  // Beat plan: 8-byte columns one a beat, then 4, 2 and 1-byte columns
  // packed in column order within each width
  function automatic void build_plan(input bit [3:0] mode, output int beat[8], output int slot[8],
                                     output int beats);
    int widths[4] = '{8, 4, 2, 1};
    beats = 0;
    beat  = '{default: 0};
    slot  = '{default: 0};
    foreach (widths[i]) begin
      int count;
      int per_beat;
      count    = 0;
      per_beat = 8 / widths[i];
      for (int c = 0; c < view_ncols(mode); c++) begin
        if (type_width(job_type[view_col(mode, c)]) != widths[i]) continue;
        beat[c] = beats + count / per_beat;
        slot[c] = count % per_beat;
        count++;
      end
      beats += (count + per_beat - 1) / per_beat;
    end
    if (beats == 0) beats = 1;
  endfunction

  function automatic bit [63:0] sign_extend(input bit [63:0] value, input int width);
    bit [63:0] result;
    result = value;
    for (int bit_idx = width * 8; bit_idx < 64; bit_idx++) result[bit_idx] = value[width*8-1];
    return result;
  endfunction

  // Expected key-stream row from the phase-column values of one row
  function automatic exp_row_t expect_row(input bit [3:0] mode, input bit [63:0] value[8],
                                          input bit is_null[8], input int row);
    exp_row_t expected;
    int       offset;
    expected = '0;
    offset   = 0;
    for (int c = 0; c < job_keys; c++) begin
      int width;
      width = type_width(job_type[view_col(mode, c)]);
      if (is_null[c]) expected.key_null[c] = 1'b1;
      else for (int k = 0; k < width; k++) expected.key[(offset+k)*8+:8] = value[c][k*8+:8];
      offset += width;
    end
    if (mode == OMQ_MODE_AGGREGATE) begin
      for (int a = 0; a < job_naggs; a++) begin
        int c;
        if (job_agg_func[a] == OMQ_AGG_COUNT_STAR) continue;
        c                    = int'(job_agg_col[a]);
        expected.agg[a]      = sign_extend(value[c], type_width(job_type[c]));
        expected.agg_null[a] = is_null[c];
      end
    end
    expected.row = row;
    if (fixed_hash.exists(row)) begin
      expected.fixed      = 1'b1;
      expected.fixed_hash = fixed_hash[row];
      if (fixed_key.exists(row) && fixed_key[row] != expected.key)
        fail($sformatf("bench key of fixed row %0d is %h", row, expected.key));
    end
    return expected;
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================

  function automatic void check_lane(input int lane);
    exp_row_t        expected;
    bit       [63:0] hash;
    if (exp_q.size() == 0) begin
      fail($sformatf("row %0d not expected", key_row[lane*32+:32]));
      return;
    end
    expected = exp_q.pop_front();
    hash     = key_hash[lane*64+:64];
    rows_checked++;
    if (key_row[lane*32+:32] != expected.row)
      fail($sformatf("lane %0d row %0d, expected %0d", lane, key_row[lane*32+:32], expected.row));
    if (key_data[lane*128+:128] != expected.key)
      fail($sformatf(
           "row %0d key %h, expected %h", expected.row, key_data[lane*128+:128], expected.key));
    if (key_null[lane*4+:4] != expected.key_null)
      fail($sformatf(
           "row %0d key nulls %b, expected %b", expected.row, key_null[lane*4+:4], expected.key_null
           ));
    if (!expected.stored && hash != ref_hash(expected.key))
      fail($sformatf("row %0d hash %h, expected %h", expected.row, hash, ref_hash(expected.key)));
    if (expected.fixed && hash != expected.fixed_hash)
      fail($sformatf("row %0d hash %h, fixed value %h", expected.row, hash, expected.fixed_hash));
    if (key_agg[lane*192+:192] != expected.agg)
      fail($sformatf(
           "row %0d aggregates %h, expected %h", expected.row, key_agg[lane*192+:192], expected.agg
           ));
    if (key_agg_null[lane*3+:3] != expected.agg_null)
      fail($sformatf(
           "row %0d aggregate nulls %b, expected %b",
           expected.row,
           key_agg_null[lane*3+:3],
           expected.agg_null
           ));
  endfunction

  function automatic void check_transfer();
    if (!key_allowed) fail("key transfer outside a phase of the unit");
    if (last_seen) fail("key transfer after the last one");
    if (key_lanes == 2'b10) fail("lane 1 without lane 0");
    if (key_lanes == 2'b00 && !key_last) fail("transfer without rows that is not the last");
    if (transfers == 0) first_out_cycle = cycle;
    transfers++;
    for (int lane = 0; lane < 2; lane++) begin
      if (key_lanes[lane]) begin
        check_lane(lane);
        rows_out++;
      end
    end
    if (key_last) begin
      last_seen  = 1'b1;
      last_cycle = cycle;
      if (!input_done) fail("last transfer before the last batch was sent");
      if (exp_q.size() != 0) fail($sformatf("last transfer with %0d rows missing", exp_q.size()));
    end
  endfunction

  // Handshakes are sampled at the edge, before the drivers move
  always @(posedge clk) begin
    if (rst_n) begin
      if (sel_valid && sel_ready) begin
        if (sel_taken == 0) first_take_cycle = cycle;
        sel_taken++;
      end
      if (phase_start) start_cycle = cycle;
      if (sel_ready && (!phase_part || input_done)) fail("batch ready outside the phase input");
      if (key_valid && !key_allowed) fail("key valid outside a phase of the unit");
      if (key_valid && key_ready) check_transfer();
      if (hsh_done) begin
        done_count++;
        done_cycle = cycle;
        if (phase_part && !last_seen) fail("done before the last key transfer");
      end
      if (hsh_ack) begin
        ack_count++;
        ack_cycle = cycle;
      end
    end
  end

  // Backpressure on the key stream
  always @(posedge clk) begin
    #0.01;
    key_ready = chance(ready_pct);
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  function automatic bit [511:0] rand512();
    return {rand256(), rand256()};
  endfunction

  function automatic bit [255:0] section(input int index);
    bit [255:0] data;
    data = rand256();
    case (index)
      OMQ_SEC_HEADER: begin
        data[OMQ_HDR_NCOLS*8+:8] = 8'(job_ncols);
        for (int c = 0; c < 8; c++) begin
          data[(OMQ_HDR_COL_TYPE+c)*8+:4] = job_type[c];
          data[(OMQ_HDR_COL_TYPE+c)*8+4]  = job_nullable[c];
        end
      end
      OMQ_SEC_OPER: begin
        data[OMQ_OPER_KEYS*8+:8] = 8'(job_keys);
        if (job_opcode == OMQ_OP_GROUPBY) begin
          data[OMQ_OPER_NAGGS*8+:8] = 8'(job_naggs);
          for (int a = 0; a < 3; a++) begin
            data[(OMQ_OPER_AGG0+a)*8+:3]   = job_agg_func[a];
            data[(OMQ_OPER_AGG0+a)*8+4+:3] = job_agg_col[a];
          end
        end
      end
      int'(OMQ_CFG_DESC_LO): begin
        data[OMQ_DESC_OPCODE*8+:8]  = 8'(job_opcode);
        data[OMQ_DESC_ROWS_A*8+:32] = 32'(job_rows_a);
        data[OMQ_DESC_ROWS_B*8+:32] = 32'(job_rows_b);
      end
      default: ;
    endcase
    return data;
  endfunction

  function automatic bit [7:0] pick_mask(input bit [7:0] lanes);
    case (mask_mode)
      0:       return lanes;
      1:       return 8'($urandom) & lanes;
      2:       return chance(30) ? 8'd0 : 8'($urandom) & lanes;
      default: return (chance(50) ? 8'($urandom) : 8'($urandom) & 8'($urandom)) & lanes;
    endcase
  endfunction

  // Random value of a column, at times all zeros or all ones
  function automatic bit [63:0] rand_value(input int width);
    bit [63:0] value;
    value = {$urandom, $urandom};
    if (chance(20)) value = chance(50) ? 64'd0 : '1;
    for (int bit_idx = width * 8; bit_idx < 64; bit_idx++) value[bit_idx] = 1'b0;
    return value;
  endfunction

  // One beat, held until taken. Lines carry noise while valid is low.
  task automatic send_beat(input bit [511:0] data, input bit [63:0] nulls, input bit [7:0] lanes,
                           input bit [7:0] mask, input int row, input int beat, input bit last_beat,
                           input bit last_batch);
    int taken;
    while (chance(
        gap_pct
    ) && !stop_input) begin
      sel_valid = 1'b0;
      sel_data  = rand512();
      sel_null  = {$urandom, $urandom};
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

  task automatic drive_phase(input bit [3:0] mode);
    int rows;
    int ncols;
    int beat  [8];
    int slot  [8];
    int beats;
    rows  = phase_rows(mode);
    ncols = view_ncols(mode);
    build_plan(mode, beat, slot, beats);
    for (int first = 0; first < rows && !stop_input; first += 8) begin
      int        count;
      bit [ 7:0] lanes;
      bit [ 7:0] mask;
      bit [63:0] value  [8][8];
      bit        is_null[8][8];
      count = (rows - first < 8) ? rows - first : 8;
      lanes = 8'((1 << count) - 1);
      mask  = pick_mask(lanes);
      for (int lane = 0; lane < 8; lane++) begin
        for (int c = 0; c < 8; c++) begin
          int col;
          col              = view_col(mode, c);
          value[lane][c]   = (c < ncols) ? rand_value(type_width(job_type[col])) : 64'd0;
          is_null[lane][c] = (c < ncols) && job_nullable[col] && chance(null_pct);
          if (fixed_value.exists(first + lane)) begin
            value[lane][c]   = fixed_value[first+lane][c];
            is_null[lane][c] = fixed_null[first+lane][c];
          end
        end
        if (mask[lane]) exp_q.push_back(expect_row(mode, value[lane], is_null[lane], first + lane));
      end
      for (int b = 0; b < beats; b++) begin
        bit [511:0] data;
        bit [ 63:0] nulls;
        data  = '0;
        nulls = '0;
        for (int lane = 0; lane < count; lane++) begin
          for (int c = 0; c < ncols; c++) begin
            int width;
            if (beat[c] != b) continue;
            width = type_width(job_type[view_col(mode, c)]);
            for (int k = 0; k < width; k++)
            data[lane*64+(slot[c]*width+k)*8+:8] = value[lane][c][k*8+:8];
            nulls[lane*8+slot[c]] = is_null[lane][c];
          end
        end
        send_beat(data, nulls, lanes, mask, first, b, b == beats - 1, first + 8 >= rows);
        if (stop_input) break;
      end
    end
    sel_valid = 1'b0;
    if (!stop_input) input_done = 1'b1;
  endtask

  // Sets the mode at least four cycles ahead, starts the phase and checks
  // done, the last transfer and the rows
  task automatic run_phase(input bit [3:0] mode);
    bit       part;
    int       rows;
    int       waited;
    bit [3:0] view;
    view        = view_of(mode, side_req);
    part        = takes_part(job_opcode, mode);
    rows        = phase_rows(view);
    phase_mode  = mode;
    phase_side  = side_req;
    phase_spill = 1'b0;
    step(4 + (chance(50) ? 0 : $urandom_range(1, 4)));
    exp_q.delete();
    last_seen   = 1'b0;
    done_count  = 0;
    rows_out    = 0;
    transfers   = 0;
    sel_taken   = 0;
    input_done  = !part || (rows == 0);
    phase_part  = part;
    key_allowed = part;
    phase_start = 1'b1;
    step(1);
    phase_start = 1'b0;
    if (part && rows > 0) drive_phase(view);
    waited = 0;
    while (done_count == 0 && waited < DONE_LIMIT) begin
      step(1);
      waited++;
    end
    if (done_count == 0) fail($sformatf("no done in mode %0d", mode));
    else if (!part && done_cycle != start_cycle + 1)
      fail($sformatf("done %0d cycles after the start of mode %0d", done_cycle - start_cycle, mode
           ));
    if (part && !last_seen) fail($sformatf("no last transfer in mode %0d", mode));
    if (part && exp_q.size() != 0) fail($sformatf("%0d rows not received", exp_q.size()));
    step($urandom_range(2, 6));
    if (done_count != 1) fail($sformatf("done pulsed %0d times in mode %0d", done_count, mode));
    phase_part  = 1'b0;
    key_allowed = 1'b0;
    phases_run++;
  endtask

  // ==========================================================================
  // Second-pass phases
  // ==========================================================================

  // The bench stands in for omq_rd: beats of context 0 against 16 credits,
  // one back with every pop. Noise beats of other contexts and phases must be
  // ignored.
  localparam int REC_CREDITS = 16;
  localparam real REC_RATE_TARGET = 0.99;

  int        rec_rows = 0;
  int        rec_send_pct = 100;
  int        rec_flush_after = 0;
  bit        rec_noise = 1'b0;
  bit        rec_phase_on = 1'b0;
  bit        rec_driving = 1'b0;
  int        rec_credit = 0;
  int        rec_beats = 0;
  int        rec_first_cycle;
  int        rec_last_cycle;
  int        agg_nulls_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (key_valid && key_ready)
        for (int lane = 0; lane < 2; lane++)
        if (key_lanes[lane] && key_agg_null[lane*3+:3] != 3'd0) agg_nulls_seen++;
      if (rec_valid && rec_phase_on && rec_ctx == 4'd0) begin
        if (rec_credit <= 0) fail("record beat sent without a credit");
        rec_credit--;
        if (rec_beats == 0) rec_first_cycle = cycle;
        rec_beats++;
        rec_last_cycle = cycle;
      end
      if (rec_pop) begin
        if (!rec_phase_on) fail("record credit returned outside a second-pass phase");
        rec_credit++;
        if (rec_credit > REC_CREDITS) fail($sformatf("%0d record credits", rec_credit));
      end
      if (sel_ready && rec_phase_on) fail("batch ready in a second-pass phase");
    end
  end

  // Noise on the record stream outside second-pass phases
  always @(posedge clk) begin
    #0.02;
    if (!rec_driving) begin
      rec_valid = rec_noise && chance(40);
      rec_ctx   = 4'($urandom);
      rec_data  = rand256();
      rec_last  = 1'($urandom);
    end
  end

  // Records of one partition, with their expected key-stream rows
  task automatic build_records(input int rows, output bit [255:0] beats[$]);
    beats.delete();
    exp_q.delete();
    for (int r = 0; r < rows; r++) begin
      exp_row_t   expected;
      bit [255:0] beat;
      beat                = rand256();
      expected            = '0;
      expected.key        = beat[127:0];
      expected.fixed      = 1'b1;
      expected.stored     = 1'b1;
      expected.fixed_hash = {$urandom, $urandom};
      beat                = '0;
      beat[OMQ_PREC_HASH_LO+:64] = expected.fixed_hash;
      beat[OMQ_PREC_KEY_LO+:128] = expected.key;
      if (job_opcode == OMQ_OP_GROUPBY) begin
        expected.key_null = chance(30) ? 4'($urandom) : 4'd0;
        expected.agg_null = chance(40) ? 3'($urandom) : 3'd0;
        for (int a = 0; a < 3; a++) expected.agg[a] = {$urandom, $urandom};
        beat[OMQ_PREC_NULL_LO+:4]     = expected.key_null;
        beat[OMQ_PREC_AGG_NULL_LO+:3] = expected.agg_null;
        beats.push_back(beat);
        beat = '0;
        for (int a = 0; a < 3; a++) beat[OMQ_PREC_AGG_LO+a*64+:64] = expected.agg[a];
        beats.push_back(beat);
      end else begin
        expected.row = $urandom;
        beat[OMQ_PREC_ROW_LO+:32] = expected.row;
        beats.push_back(beat);
      end
      exp_q.push_back(expected);
    end
  endtask

  // A second-pass phase of rec_rows records, flushed after rec_flush_after
  // cycles when that is set
  task automatic run_rec_phase(input bit [3:0] mode);
    bit [255:0] beats       [$];
    int         waited;
    int         flush_cycle;
    int         done_before;
    phase_mode  = mode;
    phase_side  = 1'b0;
    phase_spill = 1'b1;
    prt_rows    = $urandom;
    step(4 + (chance(50) ? 0 : $urandom_range(1, 4)));
    build_records(rec_rows, beats);
    last_seen    = 1'b0;
    done_count   = 0;
    ack_count    = 0;
    rows_out     = 0;
    transfers    = 0;
    rec_beats    = 0;
    input_done   = rec_rows == 0;
    stop_input   = 1'b0;
    phase_part   = 1'b1;
    key_allowed  = 1'b1;
    rec_driving  = 1'b1;
    rec_valid    = 1'b0;
    rec_phase_on = 1'b1;
    rec_credit   = REC_CREDITS;
    phase_start  = 1'b1;
    prt_rows     = 32'(rec_rows);
    step(1);
    phase_start = 1'b0;
    fork
      begin
        foreach (beats[i]) begin
          while ((rec_credit == 0 || !chance(rec_send_pct)) && !stop_input) begin
            rec_valid = 1'b0;
            rec_data  = rand256();
            step(1);
          end
          if (stop_input) break;
          rec_valid = 1'b1;
          rec_ctx   = 4'd0;
          rec_data  = beats[i];
          rec_last  = i == beats.size() - 1;
          step(1);
        end
        rec_valid = 1'b0;
        if (!stop_input) input_done = 1'b1;
      end
      begin
        if (rec_flush_after > 0) begin
          step(rec_flush_after);
          stop_input  = 1'b1;
          phase_part  = 1'b0;
          phase_flush = 1'b1;
          step(1);
          done_before = done_count;
          flush_cycle = cycle - 1;
          phase_flush = 1'b0;
          key_allowed = 1'b0;
        end
      end
    join
    waited = 0;
    if (rec_flush_after > 0) begin
      while (ack_count == 0 && waited < ACK_LIMIT) begin
        step(1);
        waited++;
      end
      if (ack_count == 0) fail("no ack after the flush of a second-pass phase");
      step(5);
      if (done_count != done_before) fail("done after the flush");
      $display("record flush: after %0d beats and %0d transfers, ack %0d cycles later", rec_beats,
               transfers, ack_cycle - flush_cycle);
      exp_q.delete();
    end else begin
      while (done_count == 0 && waited < DONE_LIMIT) begin
        step(1);
        waited++;
      end
      if (done_count == 0) fail($sformatf("no done in second-pass mode %0d", mode));
      if (!last_seen) fail($sformatf("no last transfer in second-pass mode %0d", mode));
      if (exp_q.size() != 0) fail($sformatf("%0d records not received", exp_q.size()));
      if (rec_rows == 0 && transfers != 1)
        fail($sformatf("%0d transfers for a partition without records", transfers));
      step($urandom_range(2, 6));
      if (done_count != 1) fail($sformatf("done pulsed %0d times", done_count));
      if (rec_credit != REC_CREDITS)
        fail($sformatf("%0d of %0d credits back after the phase", rec_credit, REC_CREDITS));
    end
    rec_phase_on = 1'b0;
    rec_driving  = 1'b0;
    phase_part   = 1'b0;
    key_allowed  = 1'b0;
    phase_spill  = 1'b0;
    stop_input   = 1'b0;
    phases_run++;
  endtask

  // Phases are run by one process, so that the timed tasks have a single
  // call site each and the bench stays small
  bit       phase_go = 1'b0;
  bit [3:0] phase_req;
  bit       side_req = 1'b0;
  bit       spill_req = 1'b0;

  initial begin
    forever begin
      wait (phase_go);
      if (spill_req) run_rec_phase(phase_req);
      else run_phase(phase_req);
      phase_go = 1'b0;
    end
  end

  task automatic do_phase(input bit [3:0] mode);
    phase_req = mode;
    phase_go  = 1'b1;
    wait (!phase_go);
  endtask

  task automatic run_job();
    bit [3:0] modes[$];
    case (job_opcode)
      OMQ_OP_JOIN:    modes = '{OMQ_MODE_BUILD_A, OMQ_MODE_BUILD_B, OMQ_MODE_PROBE};
      OMQ_OP_GROUPBY: modes = '{OMQ_MODE_AGGREGATE, OMQ_MODE_GROUP_OUT};
      OMQ_OP_SORT:    modes = '{OMQ_MODE_RUN_GEN, OMQ_MODE_MERGE};
      default:        modes = '{OMQ_MODE_SCAN};
    endcase
    send_sections(10);
    foreach (modes[i]) do_phase(modes[i]);
  endtask

  // ==========================================================================
  // Job generation
  // ==========================================================================

  function automatic bit [3:0] type_of_width(input int width);
    case (width)
      1: return OMQ_TYPE_INT8;
      2: return OMQ_TYPE_INT16;
      4: return chance(50) ? OMQ_TYPE_INT32 : OMQ_TYPE_DATE;
      default: begin
        case ($urandom_range(
            2
        ))
          0:       return OMQ_TYPE_INT64;
          1:       return OMQ_TYPE_DECIMAL64;
          default: return OMQ_TYPE_DOUBLE;
        endcase
      end
    endcase
  endfunction

  function automatic int rand_width();
    case ($urandom_range(
        3
    ))
      0:       return 1;
      1:       return 2;
      2:       return 4;
      default: return 8;
    endcase
  endfunction

  function automatic int rand_rows(input int max_rows);
    if (chance(10)) return 0;
    if (chance(20)) return $urandom_range(1, 9);
    return $urandom_range(1, max_rows);
  endfunction

  function automatic void gen_job(input bit [7:0] opcode, input int max_rows);
    int total;
    job_opcode = opcode;
    do begin
      job_keys = $urandom_range(1, 4);
      total    = 0;
      for (int c = 0; c < job_keys; c++) begin
        int width;
        width       = rand_width();
        job_type[c] = type_of_width(width);
        total += width;
      end
    end while (total > 16);
    for (int c = job_keys; c < 8; c++) begin
      job_type[c] = chance(10) ? OMQ_TYPE_STRING : type_of_width(rand_width());
    end
    if (opcode == OMQ_OP_JOIN) begin
      job_ncols = $urandom_range(4 + job_keys, 8);
      for (int c = 0; c < job_keys; c++) job_type[4+c] = type_of_width(type_width(job_type[c]));
    end else begin
      job_ncols = $urandom_range(job_keys, 8);
    end
    for (int c = 0; c < 8; c++) job_nullable[c] = chance(40);
    job_naggs = (opcode == OMQ_OP_GROUPBY) ? $urandom_range(0, 3) : 0;
    for (int a = 0; a < 3; a++) begin
      job_agg_func[a] = 3'($urandom_range(0, 4));
      job_agg_col[a]  = 3'($urandom_range(0, job_ncols - 1));
    end
    job_rows_a = rand_rows(max_rows);
    job_rows_b = rand_rows(max_rows);
    fixed_value.delete();
    fixed_null.delete();
    fixed_key.delete();
    fixed_hash.delete();
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_random(input int jobs, input bit [7:0] opcode, input int max_rows);
    for (int job = 0; job < jobs; job++) begin
      gen_job(opcode, max_rows);
      ready_pct = chance(30) ? 100 : $urandom_range(20, 100);
      gap_pct   = chance(30) ? 0 : $urandom_range(0, 60);
      mask_mode = $urandom_range(0, 3);
      run_job();
    end
  endtask

  // Keys whose hashes were computed outside the bench from the constants
  task automatic run_fixed_keys();
    bit [63:0] lo[8] = '{
        64'h0,
        64'h1,
        64'h0,
        64'h0706_0504_0302_0100,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0000,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h2A
    };
    bit [63:0] hi[8] = '{
        64'h0,
        64'h0,
        64'h1,
        64'h0F0E_0D0C_0B0A_0908,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h0,
        64'h0,
        64'h0
    };
    bit [63:0] hashes[8] = '{
        64'h0,
        64'h9E37_79B9_7F4A_7C15,
        64'hC2B2_AE3D_27D4_EB4F,
        64'hB155_BCF0_F407_67DF,
        64'h0,
        64'hCF1B_BCDC_BFA5_3E0A,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'hF519_F86E_E238_5B6B
    };

    // Two INT64 key columns
    gen_job(OMQ_OP_JOIN, 8);
    job_keys   = 2;
    job_ncols  = 6;
    job_rows_a = 8;
    job_rows_b = 8;
    for (int c = 0; c < 8; c++) begin
      job_type[c]     = OMQ_TYPE_INT64;
      job_nullable[c] = 1'b0;
    end
    for (int row = 0; row < 8; row++) begin
      fixed_value[row] = {384'd0, hi[row], lo[row]};
      fixed_null[row]  = 8'd0;
      fixed_key[row]   = {hi[row], lo[row]};
      fixed_hash[row]  = hashes[row];
    end
    mask_mode = 0;
    run_job();

    // INT32, INT16, INT8 and INT64, the INT16 null in row 1
    gen_job(OMQ_OP_GROUPBY, 8);
    job_keys     = 4;
    job_ncols    = 4;
    job_naggs    = 0;
    job_rows_a   = 2;
    job_type[0]  = OMQ_TYPE_INT32;
    job_type[1]  = OMQ_TYPE_INT16;
    job_type[2]  = OMQ_TYPE_INT8;
    job_type[3]  = OMQ_TYPE_INT64;
    job_nullable = '{0, 1, 0, 0, 0, 0, 0, 0};
    for (int row = 0; row < 2; row++) begin
      fixed_value[row] = {256'd0, 64'h0E0D_0C0B_0A09_0807, 64'h06, 64'h0504, 64'h0302_0100};
      fixed_null[row]  = (row == 1) ? 8'b0000_0010 : 8'd0;
    end
    fixed_key[0]  = 128'h000E_0D0C_0B0A_0908_0706_0504_0302_0100;
    fixed_key[1]  = 128'h000E_0D0C_0B0A_0908_0706_0000_0302_0100;
    fixed_hash[0] = 64'h192C_34A6_6EBD_99A6;
    fixed_hash[1] = 64'h8FBA_56E8_FCFC_1E3B;
    run_job();
    if (rows_checked != 18) fail($sformatf("%0d fixed rows checked, expected 18", rows_checked));
  endtask

  task automatic run_zero_rows();
    for (int job = 0; job < 12; job++) begin
      gen_job((job % 2 == 1) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 40);
      job_rows_a = (job % 3 == 0) ? 0 : $urandom_range(1, 40);
      job_rows_b = (job % 3 == 1) ? 0 : $urandom_range(0, 40);
      mask_mode  = 2 + (job % 2);
      ready_pct  = $urandom_range(30, 100);
      gap_pct    = $urandom_range(0, 30);
      run_job();
    end
  endtask

  // Every mode under every opcode, of which three phases take part
  task automatic run_other_phases();
    for (int opcode = 1; opcode <= 4; opcode++) begin
      gen_job(8'(opcode), 30);
      job_rows_a = $urandom_range(1, 30);
      job_rows_b = $urandom_range(1, 30);
      mask_mode  = 1;
      send_sections(10);
      for (int mode = 0; mode <= 10; mode++) do_phase(4'(mode));
    end
  endtask

  // Full rate with every row selected, one and three beats a batch
  task automatic run_rate();
    for (int shape = 0; shape < 2; shape++) begin
      real rate;
      gen_job(OMQ_OP_JOIN, 8);
      job_ncols  = 8;
      job_rows_a = 2048;
      job_rows_b = 2048;
      for (int c = 0; c < 8; c++) job_nullable[c] = 1'b0;
      if (shape == 0) begin
        job_keys    = 1;
        job_type[0] = OMQ_TYPE_INT64;
        job_type[4] = OMQ_TYPE_INT64;
      end else begin
        job_keys = 4;
        job_type = '{
            OMQ_TYPE_INT32,
            OMQ_TYPE_DATE,
            OMQ_TYPE_INT16,
            OMQ_TYPE_INT8,
            OMQ_TYPE_DATE,
            OMQ_TYPE_INT32,
            OMQ_TYPE_INT16,
            OMQ_TYPE_INT8
        };
      end
      ready_pct = 100;
      gap_pct   = 0;
      mask_mode = 0;
      send_sections(10);
      do_phase(OMQ_MODE_BUILD_A);
      rate = real'(rows_out) / real'(last_cycle - first_out_cycle + 1);
      $display("rate: shape %0d, %0d rows in %0d cycles, %0.3f rows a cycle", shape, rows_out,
               last_cycle - first_out_cycle + 1, rate);
      if (rate < RATE_TARGET) fail($sformatf("rate %0.3f below %0.2f", rate, RATE_TARGET));
      if (shape == 0)
        $display(
            "latency: first beat taken in cycle %0d, first key transfer in cycle %0d (%0d)",
            first_take_cycle,
            first_out_cycle,
            first_out_cycle - first_take_cycle
        );
    end
  endtask

  // Flush at a random point of a phase, then a checked job
  task automatic run_flush();
    for (int round = 0; round < 16; round++) begin
      bit     [3:0] mode;
      int           done_before;
      longint       flush_cycle;
      int           waited;
      gen_job(chance(50) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 300);
      job_rows_a = $urandom_range(16, 300);
      job_rows_b = $urandom_range(16, 300);
      ready_pct  = $urandom_range(10, 100);
      gap_pct    = $urandom_range(0, 40);
      mask_mode  = $urandom_range(0, 3);
      mode       = (job_opcode == OMQ_OP_JOIN) ? OMQ_MODE_PROBE : OMQ_MODE_AGGREGATE;
      send_sections(10);
      phase_mode = mode;
      step(4);
      exp_q.delete();
      last_seen   = 1'b0;
      done_count  = 0;
      transfers   = 0;
      sel_taken   = 0;
      input_done  = 1'b0;
      stop_input  = 1'b0;
      phase_part  = 1'b1;
      key_allowed = 1'b1;
      ack_count   = 0;
      phase_start = 1'b1;
      step(1);
      phase_start = 1'b0;
      fork
        drive_phase(mode);
        begin
          step($urandom_range(1, (round % 4 == 0) ? 400 : 60));
          stop_input  = 1'b1;
          phase_part  = 1'b0;
          phase_flush = 1'b1;
          step(1);

          // A done in the flush cycle itself still belongs to the phase
          done_before = done_count;
          flush_cycle = cycle - 1;
          phase_flush = 1'b0;
          key_allowed = 1'b0;
        end
      join
      waited = 0;
      while (ack_count == 0 && waited < ACK_LIMIT) begin
        step(1);
        waited++;
      end
      if (ack_count == 0) fail("no ack after the flush");
      step(5);
      if (ack_count != 1) fail($sformatf("%0d acks for one flush", ack_count));
      if (done_count != done_before) fail("done after the flush");
      $display("flush %0d: after %0d beats and %0d transfers, ack %0d cycles later", round,
               sel_taken, transfers, ack_cycle - flush_cycle);
      stop_input = 1'b0;
      exp_q.delete();

      // A flush of an idle unit is acked in the next cycle
      if (round % 4 == 1) begin
        ack_count   = 0;
        phase_flush = 1'b1;
        step(1);
        flush_cycle = cycle - 1;
        phase_flush = 1'b0;
        step(3);
        if (ack_count != 1 || ack_cycle != flush_cycle + 1)
          fail($sformatf("idle flush: %0d acks, %0d cycles late", ack_count, ack_cycle - flush_cycle
               ));
      end

      gen_job(chance(50) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 100);
      run_job();
    end
  endtask

  // HISTOGRAM and SCATTER of each side of a JOIN and of a GROUPBY
  task automatic run_part_views();
    for (int job = 0; job < 16; job++) begin
      gen_job((job % 2 == 0) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 150);
      ready_pct = chance(30) ? 100 : $urandom_range(20, 100);
      gap_pct   = chance(30) ? 0 : $urandom_range(0, 60);
      mask_mode = $urandom_range(0, 3);
      rec_noise = chance(50);
      send_sections(10);
      for (int side = 0; side < ((job_opcode == OMQ_OP_JOIN) ? 2 : 1); side++) begin
        side_req = side[0];
        do_phase(OMQ_MODE_HISTOGRAM);
        do_phase(OMQ_MODE_SCATTER);
      end
      side_req = 1'b0;
    end
    rec_noise = 1'b0;
  endtask

  // A GROUPBY SCATTER carries the aggregate inputs and their null bits
  task automatic run_agg_scatter();
    int rows_before;
    agg_nulls_seen = 0;
    for (int job = 0; job < 12; job++) begin
      gen_job(OMQ_OP_GROUPBY, 200);
      job_naggs  = 3;
      job_rows_a = $urandom_range(20, 200);
      for (int a = 0; a < 3; a++) begin
        job_agg_func[a] = (job % 4 == 3 && a == 1) ? OMQ_AGG_COUNT_STAR : 3'($urandom_range(1, 4));
        job_agg_col[a]  = 3'($urandom_range(0, job_ncols - 1));
        job_nullable[job_agg_col[a]] = 1'b1;
      end
      null_pct  = 30;
      ready_pct = $urandom_range(30, 100);
      gap_pct   = $urandom_range(0, 40);
      mask_mode = $urandom_range(0, 3);
      send_sections(10);
      rows_before = rows_checked;
      do_phase(OMQ_MODE_SCATTER);
      if (rows_checked == rows_before) fail("agg_scatter: no rows in a SCATTER");
    end
    null_pct = 20;
    $display("agg_scatter: %0d rows with aggregate null bits", agg_nulls_seen);
    if (agg_nulls_seen == 0) fail("agg_scatter: no aggregate null bit seen");
  endtask

  task automatic do_rec_phase(input bit [3:0] mode, input int rows);
    rec_rows  = rows;
    spill_req = 1'b1;
    do_phase(mode);
    spill_req = 1'b0;
  endtask

  function automatic bit [3:0] rec_mode(input bit [7:0] opcode);
    if (opcode == OMQ_OP_GROUPBY) return OMQ_MODE_AGGREGATE;
    return chance(50) ? OMQ_MODE_BUILD_A : OMQ_MODE_PROBE;
  endfunction

  // Partition records pass through: rate with no stall, then random stalls
  // on the record and key sides
  task automatic run_rec(input bit [7:0] opcode);
    real rate;
    gen_job(opcode, 100);
    ready_pct    = 100;
    rec_send_pct = 100;
    send_sections(10);
    do_rec_phase(rec_mode(opcode), 2048);
    rate = real'(rec_beats) / real'(rec_last_cycle - rec_first_cycle + 1);
    $display("HSH_REC_RATE %s %0.3f beats a cycle, %0d beats, %0d transfers", (opcode ==
             OMQ_OP_JOIN) ? "join" : "groupby", rate, rec_beats, transfers);
    if (rate < REC_RATE_TARGET) fail($sformatf("record rate %0.3f below %0.2f", rate, REC_RATE_TARGET));
    for (int job = 0; job < 24; job++) begin
      gen_job(opcode, 100);
      ready_pct    = chance(25) ? 100 : $urandom_range(10, 100);
      rec_send_pct = chance(25) ? 100 : $urandom_range(10, 100);
      rec_noise    = chance(50);
      send_sections(10);
      do_rec_phase(rec_mode(opcode), chance(20) ? $urandom_range(1, 3) : $urandom_range(1, 600));
      if (chance(30)) do_phase(opcode == OMQ_OP_JOIN ? OMQ_MODE_BUILD_B : OMQ_MODE_GROUP_OUT);
    end
    rec_noise = 1'b0;
  endtask

  // Partitions without records, between partitions with records and jobs of
  // the first pass
  task automatic run_rec_zero();
    for (int job = 0; job < 12; job++) begin
      gen_job((job % 2 == 0) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 60);
      ready_pct    = $urandom_range(20, 100);
      rec_send_pct = $urandom_range(20, 100);
      send_sections(10);
      do_rec_phase(rec_mode(job_opcode), 0);
      do_rec_phase(rec_mode(job_opcode), (job % 3 == 0) ? 0 : $urandom_range(1, 40));
      if (job % 4 == 1) run_job();
    end
  endtask

  // Flush of a second-pass phase at a random point, then a clean one
  task automatic run_rec_flush();
    for (int round = 0; round < 16; round++) begin
      gen_job(chance(50) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 60);
      ready_pct       = $urandom_range(10, 100);
      rec_send_pct    = $urandom_range(20, 100);
      send_sections(10);
      rec_flush_after = (round == 0) ? 1 : $urandom_range(1, (round % 4 == 0) ? 600 : 60);
      do_rec_phase(rec_mode(job_opcode), $urandom_range(20, 400));
      rec_flush_after = 0;
      do_rec_phase(rec_mode(job_opcode), $urandom_range(0, 100));
      if (round % 4 == 2) run_job();
    end
  endtask

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    test = test_plusargs();
    reset_pulse(5);
    step(5);
    case (test)
      "fixed_keys":   run_fixed_keys();
      "join":         run_random(40, OMQ_OP_JOIN, 200);
      "groupby":      run_random(40, OMQ_OP_GROUPBY, 200);
      "zero_rows":    run_zero_rows();
      "backpressure": begin
        for (int job = 0; job < 30; job++) begin
          gen_job(chance(50) ? OMQ_OP_JOIN : OMQ_OP_GROUPBY, 150);
          ready_pct = $urandom_range(5, 40);
          gap_pct   = $urandom_range(0, 80);
          mask_mode = 3;
          run_job();
        end
      end
      "other_phases": run_other_phases();
      "rate":         run_rate();
      "flush":        run_flush();
      "part_views":   run_part_views();
      "agg_scatter":  run_agg_scatter();
      "rec_join":     run_rec(OMQ_OP_JOIN);
      "rec_groupby":  run_rec(OMQ_OP_GROUPBY);
      "rec_zero":     run_rec_zero();
      "rec_flush":    run_rec_flush();
      default:        fail($sformatf("unknown +TEST=%s", test));
    endcase
    step(10);
    if (rows_checked == 0 && test != "other_phases") fail("no rows checked");
    $display("%0d phases, %0d rows checked", phases_run, rows_checked);
    test_verdict();
  end

endmodule
