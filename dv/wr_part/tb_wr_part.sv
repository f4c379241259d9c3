// ============================================================================
// tb_wr_part.sv : omq_wr partition port and kept primary stream
// ============================================================================

`timescale 1ns / 1ps

module tb_wr_part;

  import omq_ref_pkg::*;
  import omq_tb_pkg::*;

  `include "omq_stream.vh"

  // Bench constants
  localparam int IDLE_LIMIT = 20000;
  localparam int MAX_PRINTS = 40;
  localparam int PARTS = 64;
  localparam longint unsigned OUT_BASE = 64'h0000_1000_0000;
  localparam longint unsigned PART_BASE = 64'h0000_2000_0000;
  localparam longint unsigned REGION_BYTES = 64'h4000;
  localparam longint unsigned SIDE_BYTES = PARTS * REGION_BYTES;
  localparam logic [7:0] OP_JOIN = 8'h02;
  localparam logic [7:0] OP_GROUPBY = 8'h03;
  localparam logic [7:0] ST_WRITE_SLVERR = 8'h0E;
  localparam logic [7:0] ST_WRITE_DECERR = 8'h0F;
  localparam logic [7:0] ST_CAPACITY = 8'h10;

  // Clock and reset. Reset starts high and falls at time zero so that the
  // asynchronous reset sees an edge before the first clock.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Design and memory
  // ==========================================================================

  wire  [  5:0] m_axi_awid;
  wire  [ 47:0] m_axi_awaddr;
  wire  [  7:0] m_axi_awlen;
  wire  [  2:0] m_axi_awsize;
  wire  [  1:0] m_axi_awburst;
  wire  [  3:0] m_axi_awcache;
  wire  [  2:0] m_axi_awprot;
  wire          m_axi_awvalid;
  wire          m_axi_awready;
  wire  [255:0] m_axi_wdata;
  wire  [ 31:0] m_axi_wstrb;
  wire          m_axi_wlast;
  wire          m_axi_wvalid;
  wire          m_axi_wready;
  wire  [  5:0] m_axi_bid;
  wire  [  1:0] m_axi_bresp;
  wire          m_axi_bvalid;
  wire          m_axi_bready;

  logic         cfg_valid;
  logic [  6:0] cfg_index;
  logic [255:0] cfg_data;
  logic         phase_start;
  logic [  3:0] phase_mode;
  logic         phase_keep;
  logic         phase_drain;
  logic         wr_flush;
  wire          wr_done;
  wire          wr_ack;
  wire          wr_err;
  wire  [  7:0] wr_err_code;

  logic         snk_valid;
  wire          snk_ready;
  logic [255:0] snk_data;
  logic [  5:0] snk_bytes;
  logic [  3:0] snk_count;

  logic         prt_valid;
  wire          prt_ready;
  logic [  5:0] prt_stream;
  logic [ 40:0] prt_block;
  logic [  1:0] prt_beat;
  logic [255:0] prt_data;

  wire          cmpl_ready;
  wire          cmpl_done;
  wire  [  1:0] cmpl_resp;
  wire  [ 47:0] rows_out;
  wire          sel_ready;
  wire          scr_ready;

  omq_wr u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awcache       (m_axi_awcache),
    .m_axi_awprot        (m_axi_awprot),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bresp         (m_axi_bresp),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .pwr_en_i            (1'b1),
    .cmd_cfg_valid_i     (cfg_valid),
    .cmd_cfg_index_i     (cfg_index),
    .cmd_cfg_data_i      (cfg_data),
    .cmd_phase_start_i   (phase_start),
    .cmd_phase_mode_i    (phase_mode),
    .cmd_phase_keep_i    (phase_keep),
    .cmd_phase_drain_i   (phase_drain),
    .cmd_wr_flush_i      (wr_flush),
    .wr_done_o           (wr_done),
    .wr_ack_o            (wr_ack),
    .wr_err_o            (wr_err),
    .wr_err_code_o       (wr_err_code),
    .flt_sel_valid_i     (1'b0),
    .flt_sel_ready_o     (sel_ready),
    .flt_sel_data_i      (512'd0),
    .flt_sel_null_i      (64'd0),
    .flt_sel_lanes_i     (8'd0),
    .flt_sel_mask_i      (8'd0),
    .flt_sel_row_i       (32'd0),
    .flt_sel_beat_i      (3'd0),
    .flt_sel_last_beat_i (1'b0),
    .flt_sel_last_batch_i(1'b0),
    .snk_rec_valid_i     (snk_valid),
    .snk_rec_ready_o     (snk_ready),
    .snk_rec_data_i      (snk_data),
    .snk_rec_bytes_i     (snk_bytes),
    .snk_rec_count_i     (snk_count),
    .scr_rec_valid_i     (1'b0),
    .scr_rec_ready_o     (scr_ready),
    .scr_rec_data_i      (256'd0),
    .scr_rec_base_i      (48'd0),
    .prt_wr_valid_i      (prt_valid),
    .prt_wr_ready_o      (prt_ready),
    .prt_wr_stream_i     (prt_stream),
    .prt_wr_block_i      (prt_block),
    .prt_wr_beat_i       (prt_beat),
    .prt_wr_data_i       (prt_data),
    .cmd_cmpl_valid_i    (1'b0),
    .cmd_cmpl_ready_o    (cmpl_ready),
    .cmd_cmpl_addr_i     (48'd0),
    .cmd_cmpl_data_i     (256'd0),
    .wr_cmpl_done_o      (cmpl_done),
    .wr_cmpl_resp_o      (cmpl_resp),
    .wr_rows_out_o       (rows_out)
  );

  wire [  5:0] ar_id;
  wire [ 47:0] ar_addr;
  wire [  7:0] ar_len;
  wire         ar_ready;
  wire [  5:0] r_id;
  wire [255:0] r_data;
  wire [  1:0] r_resp;
  wire         r_last;
  wire         r_valid;

  omq_axi_mem_bfm u_mem (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (6'd0),
    .m_axi_araddr (48'd0),
    .m_axi_arlen  (8'd0),
    .m_axi_arsize (3'd5),
    .m_axi_arburst(2'b01),
    .m_axi_arcache(4'b0011),
    .m_axi_arprot (3'b000),
    .m_axi_arvalid(1'b0),
    .m_axi_arready(ar_ready),
    .m_axi_rid    (r_id),
    .m_axi_rdata  (r_data),
    .m_axi_rresp  (r_resp),
    .m_axi_rlast  (r_last),
    .m_axi_rvalid (r_valid),
    .m_axi_rready (1'b1)
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  int              errors;
  int              prints;
  longint unsigned cycle;

  function automatic void fail(input string msg);
    errors++;
    if (prints < MAX_PRINTS) $display("ERROR %0t %s", $time, msg);
    else if (prints == MAX_PRINTS) $display("ERROR %0t further errors not printed", $time);
    prints++;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] word;
    for (int i = 0; i < 8; i++) word[i*32+:32] = $urandom();
    return word;
  endfunction

  task automatic step(input int count);
    repeat (count) @(posedge clk);
    #0.01;
  endtask

  // Expected memory image and the primary stream model
  omq_mem_t        exp_data;
  omq_mask_t       exp_mask;
  omq_region_t     no_regions[    $];
  longint unsigned out_addr;
  longint unsigned out_bytes;
  longint unsigned out_rows;
  longint unsigned part_next [PARTS];

  function automatic void expect_byte(input longint unsigned addr, input logic [7:0] value);
    longint unsigned key;
    key = addr >> 5;
    if (!exp_data.exists(key)) begin
      exp_data[key] = '0;
      exp_mask[key] = '0;
    end
    exp_data[key][(addr%32)*8+:8] = value;
    exp_mask[key][addr%32]        = 1'b1;
  endfunction

  function automatic void expect_clear();
    exp_data.delete();
    exp_mask.delete();
    wr_log_clear();
  endfunction

  // Every byte written must be an expected byte with its expected value.
  // Used after a flush, where expected bytes may be missing.
  function automatic void check_written_subset(input string tag);
    int bad = 0;
    foreach (tb_wr_log[k]) begin
      for (int b = 0; b < 32; b++) begin
        if (!tb_wr_log[k][b]) continue;
        if (!exp_mask.exists(
                k
            ) || !exp_mask[k][b] || (tb_mem[k][b*8+:8] != exp_data[k][b*8+:8])) begin
          if (bad < 8) fail($sformatf("%s byte 0x%0h written but not expected", tag, k * 32 + b));
          bad++;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Phase interface and monitors
  // ==========================================================================

  int         done_count;
  int         ack_count;
  int         err_count;
  logic [7:0] err_code_seen;

  always @(posedge clk) begin
    cycle++;
    if (wr_done) done_count++;
    if (wr_ack) ack_count++;
    if (wr_err) begin
      err_count++;
      err_code_seen = wr_err_code;
    end
  end

  task automatic reset_release();
    cfg_valid   <= 1'b0;
    cfg_index   <= '0;
    cfg_data    <= '0;
    phase_start <= 1'b0;
    phase_mode  <= OMQ_MODE_SCAN;
    phase_keep  <= 1'b0;
    phase_drain <= 1'b0;
    wr_flush    <= 1'b0;
    rst_n = 1'b0;
    step(4);
    rst_n = 1'b1;
    step(4);
  endtask

  // Every section 0 to 31 and both descriptor halves, in index order
  task automatic configure(input logic [7:0] opcode, input int unsigned capacity,
                           input longint unsigned out);
    for (int index = 0; index < 34; index++) begin
      logic [255:0] data;
      data = '0;
      if (index == 0) begin
        data[7:0]    = 8'd4;
        data[63:32]  = capacity;
        data[127:64] = out;
      end
      if (index == 32) data[7:0] = opcode;
      cfg_valid <= 1'b1;
      cfg_index <= (index < 32) ? 7'(index) : 7'(index + 32);
      cfg_data  <= data;
      step(1);
    end
    cfg_valid <= 1'b0;
    out_addr  = out;
    out_bytes = 0;
    out_rows  = 0;
    for (int p = 0; p < PARTS; p++) part_next[p] = 0;
    step(2);
  endtask

  task automatic phase_begin(input logic [3:0] mode, input bit keep);
    phase_mode <= mode;
    phase_keep <= keep;
    step(4);
    phase_start <= 1'b1;
    step(1);
    phase_start <= 1'b0;
  endtask

  task automatic wait_inputs_idle();
    int waited = 0;
    while ((part_q.size() != 0 || prt_valid || sink_q.size() != 0 || snk_valid) &&
           waited < IDLE_LIMIT) begin
      step(1);
      waited++;
    end
    if (waited >= IDLE_LIMIT) fail("inputs not taken");
  endtask

  // Drain and wait for done. Done must not come before every burst of the
  // phase has its B response, which the bound checker verifies.
  task automatic phase_end(input string tag);
    int waited = 0;
    int done_first;
    wait_inputs_idle();
    done_first = done_count;
    phase_drain <= 1'b1;
    step(1);
    phase_drain <= 1'b0;
    while (done_count == done_first && waited < IDLE_LIMIT) begin
      step(1);
      waited++;
    end
    if (waited >= IDLE_LIMIT) fail($sformatf("%s: no done after the drain", tag));
    if (err_count != 0) fail($sformatf("%s: unexpected error code %02h", tag, err_code_seen));
  endtask

  // Stops the producers as omq_cmd does before cmd_wr_flush, then flushes
  task automatic flush(input string tag);
    int waited = 0;
    int ack_first;
    drop_inputs = 1'b1;
    step(2);
    drop_inputs = 1'b0;
    ack_first   = ack_count;
    wr_flush <= 1'b1;
    step(1);
    wr_flush <= 1'b0;
    while (ack_count == ack_first && waited < IDLE_LIMIT) begin
      step(1);
      waited++;
    end
    if (waited >= IDLE_LIMIT) fail($sformatf("%s: no ack after the flush", tag));
    step(4);
    if (!u_mem.idle()) fail($sformatf("%s: writes outstanding after the ack", tag));
    err_count = 0;
  endtask

  // ==========================================================================
  // Partition port driver
  // ==========================================================================

  typedef struct {
    logic [5:0]   stream;
    logic [40:0]  block;
    logic [1:0]   beat;
    logic [255:0] data;
  } part_beat_t;

  part_beat_t      part_q       [$];
  int unsigned     part_gap_pct;
  bit              drop_inputs;
  longint unsigned part_taken;
  longint unsigned part_first;
  longint unsigned part_last;
  longint unsigned part_clock;
  bit              part_timing;

  // Beat of a stream at its next address, with its expected bytes
  function automatic void part_push(input int stream, input int side);
    part_beat_t      beat;
    longint unsigned addr;
    addr        = PART_BASE + side * SIDE_BYTES + stream * REGION_BYTES + part_next[stream];
    beat.stream = 6'(stream);
    beat.block  = 41'(addr >> 7);
    beat.beat   = 2'(addr >> 5);
    beat.data   = random_beat();
    for (int b = 0; b < 32; b++) expect_byte(addr + b, beat.data[b*8+:8]);
    part_q.push_back(beat);
    part_next[stream] += 32;
  endfunction

  function automatic void part_rewind();
    for (int p = 0; p < PARTS; p++) part_next[p] = 0;
  endfunction

  function automatic void part_measure();
    part_timing = 1'b1;
    part_taken  = 0;
    part_first  = 0;
    part_last   = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prt_valid <= 1'b0;
    end else if (drop_inputs) begin
      prt_valid <= 1'b0;
      part_q.delete();
    end else begin
      part_clock++;
      if (prt_valid && prt_ready) begin
        part_taken++;
        part_last = part_clock;
      end
      if (!prt_valid || prt_ready) begin
        if ((part_q.size() != 0) && !chance(part_gap_pct)) begin
          part_beat_t beat;
          beat = part_q.pop_front();
          if (part_timing && (part_first == 0)) part_first = part_clock + 1;
          prt_valid  <= 1'b1;
          prt_stream <= beat.stream;
          prt_block  <= beat.block;
          prt_beat   <= beat.beat;
          prt_data   <= beat.data;
        end else begin
          prt_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sink record driver
  // ==========================================================================

  typedef struct {
    logic [255:0] data;
    logic [5:0]   bytes;
    logic [3:0]   count;
  } sink_xfer_t;

  sink_xfer_t  sink_q       [$];
  int unsigned sink_gap_pct;

  // Records of rec_bytes each, appended to the primary stream. Records of
  // up to 8 bytes go one or two to a transfer, as omq_part sends them, and a
  // 64-byte group record goes as two transfers, the first with count zero.
  function automatic void sink_push(input int records, input int rec_bytes, input bit counted);
    int left = records;
    while (left > 0) begin
      sink_xfer_t xfer;
      int         group;
      if (rec_bytes == 64) begin
        for (int half = 0; half < 2; half++) begin
          xfer.data  = random_beat();
          xfer.bytes = 6'd32;
          xfer.count = 4'(half);
          if (counted)
            for (int b = 0; b < 32; b++) expect_byte(out_addr + out_bytes + b, xfer.data[b*8+:8]);
          if (counted) out_bytes += 32;
          sink_q.push_back(xfer);
        end
        left--;
      end else begin
        group      = (left >= 2 && chance(50)) ? 2 : 1;
        xfer.data  = random_beat();
        xfer.bytes = 6'(group * rec_bytes);
        xfer.count = 4'(group);
        for (int b = group * rec_bytes; b < 32; b++) xfer.data[b*8+:8] = 8'h00;
        if (counted)
          for (int b = 0; b < group * rec_bytes; b++)
          expect_byte(out_addr + out_bytes + b, xfer.data[b*8+:8]);
        if (counted) out_bytes += group * rec_bytes;
        sink_q.push_back(xfer);
        left -= group;
      end
    end
    if (counted) out_rows += records;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snk_valid <= 1'b0;
    end else if (drop_inputs) begin
      snk_valid <= 1'b0;
      sink_q.delete();
    end else if (!snk_valid || snk_ready) begin
      if ((sink_q.size() != 0) && !chance(sink_gap_pct)) begin
        sink_xfer_t xfer;
        xfer = sink_q.pop_front();
        snk_valid <= 1'b1;
        snk_data  <= xfer.data;
        snk_bytes <= xfer.bytes;
        snk_count <= xfer.count;
      end else begin
        snk_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_memory(input string tag);
    int mismatches;
    step(4);
    if (!u_mem.idle()) fail($sformatf("%s: writes outstanding after done", tag));
    mismatches = check_image(tag, exp_data, exp_mask, no_regions);
    if (mismatches != 0) fail($sformatf("%s: %0d byte mismatches", tag, mismatches));
  endtask

  task automatic check_rows(input string tag);
    if (rows_out != out_rows)
      fail($sformatf("%s: wr_rows_out %0d, expected %0d", tag, rows_out, out_rows));
  endtask

  `include "tb_wr_part_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    part_gap_pct     = 0;
    sink_gap_pct     = 0;
    drop_inputs      = 1'b0;
    part_timing      = 1'b0;
    u_mem.wr_latency = 20;
    reset_release();
    run_test(test);
    step(20);
    if (!u_mem.idle()) fail("memory holds writes at the end of the test");
    errors += tb_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  // Test time limit
  initial begin
    #10ms;
    $display("ERROR test time limit reached");
    $fatal(1);
  end

endmodule
