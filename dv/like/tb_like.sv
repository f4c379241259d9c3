// ============================================================================
// tb_like.sv : unit testbench of the LIKE matcher omq_like
// ============================================================================

`timescale 1ns / 1ps

module tb_like;

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"

  localparam int SLOTS = 16;
  localparam int MAX_ENDS = 4;
  localparam int LANES = 8;
  localparam int JOB_LIMIT = 200000;
  localparam int MAX_PRINTS = 30;

  // Job kinds and row packing of the vector file
  localparam int KIND_NORMAL = 0;
  localparam int KIND_FLUSH = 1;
  localparam int KIND_RESET = 2;
  localparam int KIND_FLUSH_WALK = 3;
  localparam int PACK_GREEDY = 0;

  // Verdicts
  localparam int FALSE = 0;
  localparam int TRUE = 1;
  localparam int UNKNOWN = 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic         cfg_valid = 1'b0;
  logic [  6:0] cfg_index = '0;
  logic [255:0] cfg_data = '0;
  logic         phase_start = 1'b0;
  logic [  3:0] phase_mode = '0;
  logic         phase_flush = 1'b0;
  wire          lk_done;
  wire          lk_ack;

  logic         str_valid = 1'b0;
  wire          str_ready;
  logic [127:0] str_data = '0;
  logic [ 15:0] str_byte = '0;
  logic [ 15:0] str_end = '0;
  logic [ 15:0] str_null = '0;

  wire          lk_valid;
  logic         lk_ready = 1'b0;
  wire  [  7:0] lk_true;
  wire  [  7:0] lk_null;

  omq_like u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_cfg_valid_i  (cfg_valid),
    .cmd_cfg_index_i  (cfg_index),
    .cmd_cfg_data_i   (cfg_data),
    .cmd_phase_start_i(phase_start),
    .cmd_phase_mode_i (phase_mode),
    .cmd_phase_spill_i(1'b0),
    .cmd_phase_flush_i(phase_flush),
    .lk_done_o        (lk_done),
    .lk_ack_o         (lk_ack),
    .rd_str_valid_i   (str_valid),
    .rd_str_ready_o   (str_ready),
    .rd_str_data_i    (str_data),
    .rd_str_byte_i    (str_byte),
    .rd_str_end_i     (str_end),
    .rd_str_null_i    (str_null),
    .lk_valid_o       (lk_valid),
    .lk_ready_i       (lk_ready),
    .lk_true_o        (lk_true),
    .lk_null_o        (lk_null)
  );

  // ==========================================================================
  // Vectors
  // ==========================================================================

  typedef struct {
    int       kind;
    bit       ilike;
    int       nleaves;
    int       leaf;
    bit       like;
    int       mode;
    int       rows;
    int       plen;
    bit       part;
    int       pack;
    int       cut;
    bit [7:0] pattern[64];
    bit [1:0] classes[64];
    int       first_row;
  } job_t;

  job_t        jobs             [$];
  bit          row_null         [$];
  int          row_exp          [$];
  int          row_start        [$];
  int          row_len          [$];
  bit    [7:0] row_bytes        [$];

  string       test_name;
  int          test_seed;
  int          stall_pct = 25;
  int          busy_pct = 25;
  bit          rate_test = 1'b0;

  task automatic load_vectors();
    string path;
    string word;
    int    fd;
    int    count;
    int    value;
    job_t  job;

    void'($system("mkdir -p build/like"));
    path = $sformatf("build/like/%s_%0d.vec", test_name, test_seed);
    if ($system(
            $sformatf("python3 -B dv/like/gen_like.py %s %0d %s", test_name, test_seed, path)
        ) != 0) begin
      $fatal(1, "ERROR vector generator failed for %s", test_name);
    end
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "ERROR cannot open %s", path);

    void'($fscanf(fd, "%s %d", word, count));
    if (word != "jobs") $fatal(1, "ERROR %s: no job count", path);
    repeat (count) begin
      void'($fscanf(fd, "%s", word));
      if (word != "job") $fatal(1, "ERROR %s: job line expected, got %s", path, word);
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d",
          job.kind,
          job.ilike,
          job.nleaves,
          job.leaf,
          job.like,
          job.mode,
          job.rows,
          job.plen,
          job.part,
          job.pack,
          job.cut
      ));
      void'($fscanf(fd, "%s", word));
      for (int i = 0; i < job.plen; i++) begin
        void'($fscanf(fd, "%h", value));
        job.pattern[i] = value[7:0];
      end
      void'($fscanf(fd, "%s", word));
      for (int i = 0; i < job.plen; i++) begin
        void'($fscanf(fd, "%d", value));
        job.classes[i] = value[1:0];
      end
      job.first_row = row_null.size();
      for (int r = 0; r < job.rows; r++) begin
        int null_flag;
        int expect_value;
        int length;
        void'($fscanf(fd, "%s %d %d %d", word, null_flag, expect_value, length));
        if (word != "row") $fatal(1, "ERROR %s: row line expected, got %s", path, word);
        row_null.push_back(null_flag != 0);
        row_exp.push_back(expect_value);
        row_start.push_back(row_bytes.size());
        row_len.push_back(length);
        for (int i = 0; i < length; i++) begin
          void'($fscanf(fd, "%h", value));
          row_bytes.push_back(value[7:0]);
        end
      end
      jobs.push_back(job);
    end
    $fclose(fd);
    $display("Loaded %0d jobs and %0d rows from %s", jobs.size(), row_null.size(), path);
  endtask

  // ==========================================================================
  // Bench state
  // ==========================================================================

  int cycle = 0;
  int errors = 0;
  int rows_checked = 0;
  int batches_checked = 0;
  int jobs_checked = 0;

  // Monitor of the job that runs
  int mon_first_row;
  int mon_rows;
  int mon_batch;
  int mon_done_count;
  int mon_ack_count;
  int mon_last_take;
  int mon_done_cycle;
  bit mon_open = 1'b0;

  // Rate figures
  int take_count;
  int take_first;
  int take_last;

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

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Leaf stream monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (lk_valid && lk_ready) begin
        if (!mon_open) begin
          fail("verdict batch outside a job");
        end else begin
          for (int lane = 0; lane < LANES; lane++) begin
            int row;
            bit want_true;
            bit want_null;
            row       = mon_batch * LANES + lane;
            want_true = 1'b0;
            want_null = 1'b0;
            if (row < mon_rows) begin
              want_true = row_exp[mon_first_row+row] == TRUE;
              want_null = row_exp[mon_first_row+row] == UNKNOWN;
              rows_checked++;
            end
            if (row >= mon_rows && (lk_true[lane] || lk_null[lane])) begin
              fail($sformatf("batch %0d lane %0d past the last row is not zero", mon_batch, lane));
            end else if ({lk_null[lane], lk_true[lane]} != {want_null, want_true}) begin
              fail($sformatf(
                   "row %0d (job row %0d): got true %0d null %0d, expected %s",
                   row,
                   mon_first_row + row,
                   lk_true[lane],
                   lk_null[lane],
                   want_null ? "unknown" : want_true ? "true" : "false"
                   ));
            end
          end
          if (mon_batch * LANES >= mon_rows) fail("verdict batch after the last row");
          mon_batch++;
          batches_checked++;
          mon_last_take = cycle;
        end
      end
      if (lk_done) begin
        mon_done_count++;
        mon_done_cycle = cycle;
      end
      if (lk_ack) mon_ack_count++;
      if (str_valid && str_ready) begin
        take_count++;
        if (take_count == 1) take_first = cycle;
        take_last = cycle;
      end
    end
  end

  // Random backpressure on the leaf stream
  always @(posedge clk) begin
    #0.01;
    lk_ready <= rate_test ? 1'b1 : !chance(busy_pct);
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================

  function automatic bit [255:0] random_section();
    bit [255:0] data;
    for (int word = 0; word < 8; word++) data[word*32+:32] = $urandom();
    return data;
  endfunction

  function automatic bit [255:0] section(input job_t job, input int index);
    bit [255:0] data = random_section();
    if (index == OMQ_SEC_HEADER) begin
      data[OMQ_HDR_NLEAVES*8+:8] = job.nleaves[7:0];
    end else if (index >= OMQ_SEC_LEAF0 && index < OMQ_SEC_LEAF0 + 16) begin
      int leaf = index - OMQ_SEC_LEAF0;
      // Other leaves take numeric operators, and a leaf past NLEAVES may
      // carry a LIKE operator that must be ignored
      if (leaf < job.nleaves) data[OMQ_LEAF_OPER*8+:8] = 8'($urandom_range(8));
      else data[OMQ_LEAF_OPER*8+:8] = 8'($urandom_range(10));
      if (job.like && leaf == job.leaf) begin
        data[OMQ_LEAF_OPER*8+:8] = job.ilike ? 8'(OMQ_CMP_ILIKE) : 8'(OMQ_CMP_LIKE);
      end
    end else if (index == OMQ_SEC_PATTERN0 || index == OMQ_SEC_PATTERN0 + 1) begin
      for (int i = 0; i < 32; i++) begin
        int at = (index - OMQ_SEC_PATTERN0) * 32 + i;
        if (at < job.plen) data[i*8+:8] = job.pattern[at];
      end
    end else if (index == OMQ_SEC_LIKE) begin
      data[OMQ_LIKE_LENGTH*8+:8] = job.plen[7:0];
      for (int i = 0; i < job.plen; i++) begin
        data[OMQ_LIKE_CLASSES*8+2*i+:2] = job.classes[i];
      end
    end else if (index == int'(OMQ_CFG_DESC_LO)) begin
      data[OMQ_DESC_ROWS_A*8+:32] = job.rows;
    end
    return data;
  endfunction

  task automatic send_config(input job_t job);
    for (int index = 0; index < 66; index++) begin
      if (index >= 32 && index < 64) continue;
      cfg_valid = 1'b1;
      cfg_index = 7'(index);
      cfg_data  = section(job, index);
      step();
    end
    cfg_valid = 1'b0;
    cfg_data  = '0;
  endtask

  // ==========================================================================
  // String stream driver
  // ==========================================================================

  bit [127:0] xfer_data  [$];
  bit [ 15:0] xfer_byte  [$];
  bit [ 15:0] xfer_end   [$];
  bit [ 15:0] xfer_null  [$];

  bit [127:0] pack_data;
  bit [ 15:0] pack_byte;
  bit [ 15:0] pack_end;
  bit [ 15:0] pack_null;
  int         pack_used;
  int         pack_ended;

  task automatic close_transfer();
    xfer_data.push_back(pack_data);
    xfer_byte.push_back(pack_byte);
    xfer_end.push_back(pack_end);
    xfer_null.push_back(pack_null);
    pack_data  = '0;
    pack_byte  = '0;
    pack_end   = '0;
    pack_null  = '0;
    pack_used  = 0;
    pack_ended = 0;
  endtask

  // A transfer closes when full, when a fifth row would end in it, or early
  // at random unless the job packs greedily
  task automatic place_slot(input job_t job, input bit has_byte, input bit [7:0] value,
                            input bit is_end, input bit is_null);
    if (pack_used == SLOTS || (is_end && pack_ended == MAX_ENDS) ||
        (pack_used != 0 && job.pack != PACK_GREEDY && chance(
            4
        ))) begin
      close_transfer();
    end
    pack_data[pack_used*8+:8] = has_byte ? value : 8'd0;
    pack_byte[pack_used]      = has_byte;
    pack_end[pack_used]       = is_end;
    pack_null[pack_used]      = is_null;
    pack_used++;
    if (is_end) pack_ended++;
  endtask

  task automatic pack_rows(input job_t job);
    xfer_data.delete();
    xfer_byte.delete();
    xfer_end.delete();
    xfer_null.delete();
    pack_data  = '0;
    pack_byte  = '0;
    pack_end   = '0;
    pack_null  = '0;
    pack_used  = 0;
    pack_ended = 0;

    for (int r = 0; r < job.rows; r++) begin
      int row = job.first_row + r;
      if (row_null[row] || row_len[row] == 0) begin
        place_slot(job, 1'b0, 8'd0, 1'b1, row_null[row]);
      end else begin
        for (int i = 0; i < row_len[row]; i++) begin
          place_slot(job, 1'b1, row_bytes[row_start[row]+i], i == row_len[row] - 1, 1'b0);
        end
      end
    end
    if (pack_used != 0) close_transfer();
  endtask

  // Sends the first limit transfers, or all when limit is negative
  task automatic drive_stream(input int limit);
    int sent = 0;
    foreach (xfer_data[t]) begin
      if (limit >= 0 && sent == limit) break;
      while (!rate_test && chance(stall_pct)) step();
      str_valid = 1'b1;
      str_data  = xfer_data[t];
      str_byte  = xfer_byte[t];
      str_end   = xfer_end[t];
      str_null  = xfer_null[t];
      do begin
        @(posedge clk);
      end while (!str_ready);
      #0.01;
      str_valid = 1'b0;
      sent++;
    end
    str_data = '0;
    str_byte = '0;
    str_end  = '0;
    str_null = '0;
  endtask

  // ==========================================================================
  // Jobs
  // ==========================================================================

  task automatic open_monitor(input job_t job);
    mon_first_row  = job.first_row;
    mon_rows       = job.rows;
    mon_batch      = 0;
    mon_done_count = 0;
    mon_ack_count  = 0;
    mon_last_take  = -1;
    mon_done_cycle = -1;
    take_count     = 0;
    mon_open       = 1'b1;
  endtask

  task automatic start_phase(input job_t job);
    phase_mode = 4'(job.mode);
    step(4 + $urandom_range(6));
    phase_start = 1'b1;
    step();
    phase_start = 1'b0;
  endtask

  task automatic flush_unit();
    int ack_before = mon_ack_count;
    phase_flush = 1'b1;
    str_valid   = 1'b0;
    step();
    phase_flush = 1'b0;
    if (!lk_ack) fail("no ack in the cycle after the flush");
    step();
    if (mon_ack_count != ack_before + 1) fail("ack count after one flush is not one");
    if (lk_valid || str_ready) fail("stream still active after the flush");
  endtask

  task automatic run_job(input int index);
    job_t job = jobs[index];
    int   start_cycle;
    int   limit;

    send_config(job);
    open_monitor(job);
    pack_rows(job);

    if (job.kind == KIND_FLUSH_WALK) begin
      step(3);
      flush_unit();
      mon_open = 1'b0;
      return;
    end

    start_phase(job);
    start_cycle = cycle;

    if (!job.part) begin
      if (!lk_done) fail($sformatf("job %0d: no done in the cycle after the start", index));
      step(20);
      if (take_count != 0) fail("string transfer taken in a phase without LIKE work");
      if (mon_done_count != 1) fail($sformatf("job %0d: %0d done pulses", index, mon_done_count));
      mon_open = 1'b0;
      jobs_checked++;
      return;
    end

    limit = (job.kind == KIND_NORMAL) ? -1 : job.cut;
    fork
      begin
        drive_stream(limit);
      end
      begin
        if (limit < 0) begin
          while (mon_done_count == 0 && cycle - start_cycle < JOB_LIMIT) step();
        end
      end
    join

    if (job.kind == KIND_FLUSH) begin
      if (mon_done_count != 0) fail("done before the flush of a cut job");
      flush_unit();
      mon_open = 1'b0;
      return;
    end

    if (job.kind == KIND_RESET) begin
      step($urandom_range(3));
      rst_n = 1'b0;
      step(3);
      if (lk_valid || str_ready || lk_done || lk_ack) fail("outputs active in reset");
      mon_open = 1'b0;

      // The next job's first section arrives in the first cycle after reset
      @(negedge clk);
      rst_n = 1'b1;
      #0.01;
      return;
    end

    if (mon_done_count == 0) begin
      fail($sformatf(
           "job %0d: no done after %0d cycles, %0d of %0d batches",
           index,
           JOB_LIMIT,
           mon_batch,
           (job.rows + LANES - 1) / LANES
           ));
      $display("TEST FAILED");
      $fatal(1);
    end
    step(10);
    if (mon_batch != (job.rows + LANES - 1) / LANES) begin
      fail($sformatf("job %0d: %0d batches for %0d rows", index, mon_batch, job.rows));
    end
    if (mon_done_count != 1) fail($sformatf("job %0d: %0d done pulses", index, mon_done_count));
    if (mon_done_cycle != mon_last_take + 1) begin
      fail($sformatf(
           "job %0d: done in cycle %0d, last batch taken in cycle %0d",
           index,
           mon_done_cycle,
           mon_last_take
           ));
    end
    if (rate_test) begin
      int  cycles = take_last - take_first + 1;
      int  bytes = 0;
      real rate;
      for (int r = 0; r < job.rows; r++) bytes += row_len[job.first_row+r];
      rate = real'(take_count) / real'(cycles);
      $display("%s: %0d transfers in %0d cycles, %.4f transfers a cycle, %.2f bytes a cycle",
               test_name, take_count, cycles, rate, real'(bytes) / real'(cycles));
      if (take_count != cycles) fail("the unit did not take one transfer a cycle");
    end
    mon_open = 1'b0;
    jobs_checked++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) $fatal(1, "ERROR no +TEST");
    if (!$value$plusargs("SEED=%d", test_seed)) test_seed = 1;
    void'($value$plusargs("STALL=%d", stall_pct));
    void'($value$plusargs("BUSY=%d", busy_pct));
    rate_test = (test_name == "rate_8") || (test_name == "rate_100");
    load_vectors();

    // The first configuration section arrives in the first cycle after reset
    step(3);
    @(negedge clk);
    rst_n = 1'b1;
    #0.01;

    foreach (jobs[j]) run_job(j);
    step(20);

    $display("%0d jobs, %0d rows and %0d batches checked", jobs_checked, rows_checked,
             batches_checked);
    if (rows_checked == 0) fail("no row was checked");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
