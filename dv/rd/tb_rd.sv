// ============================================================================
// tb_rd.sv : unit testbench of the read unit omq_rd
// ============================================================================

`timescale 1ns / 1ps

module tb_rd;

  import omq_ref_pkg::*;
  import omq_tb_pkg::*;

  `include "omq_stream.vh"

  // Bench constants
  localparam int IDLE_LIMIT = 6000;
  localparam int MAX_PRINTS = 40;
  localparam int FLUSH_AR_CYCLES = 4;
  localparam real BW_TARGET = 90.0;
  localparam real REC_RATE_TARGET = 0.99;
  localparam real STR_RATE_TARGET = 0.90;
  localparam int RUN_RECORDS = 2048;

  // Clock and reset. Reset starts high and falls at time zero so that the
  // asynchronous reset sees an edge before the first clock.
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Design and models
  // ==========================================================================

  wire  [  5:0] m_axi_arid;
  wire  [ 47:0] m_axi_araddr;
  wire  [  7:0] m_axi_arlen;
  wire  [  2:0] m_axi_arsize;
  wire  [  1:0] m_axi_arburst;
  wire  [  3:0] m_axi_arcache;
  wire  [  2:0] m_axi_arprot;
  wire          m_axi_arvalid;
  wire          m_axi_arready;
  wire  [  5:0] m_axi_rid;
  wire  [255:0] m_axi_rdata;
  wire  [  1:0] m_axi_rresp;
  wire          m_axi_rlast;
  wire          m_axi_rvalid;
  wire          m_axi_rready;

  logic         cfg_valid;
  logic [  6:0] cfg_index;
  logic [255:0] cfg_data;
  logic         phase_start;
  logic [  3:0] phase_mode;
  logic         phase_side;
  logic         phase_spill;
  logic         phase_flush;
  wire          rd_done;
  wire          rd_ack;
  wire          rd_err;
  wire  [  7:0] rd_err_code;

  logic         ctl_req_valid;
  wire          ctl_req_ready;
  logic [ 47:0] ctl_req_addr;
  logic [ 11:0] ctl_req_bytes;
  wire          rd_ctl_valid;
  logic         ctl_ready;
  wire  [255:0] rd_ctl_data;
  wire          rd_ctl_last;
  wire  [  1:0] rd_ctl_resp;

  wire          rd_bat_valid;
  logic         bat_ready;
  wire  [511:0] rd_bat_data;
  wire  [ 63:0] rd_bat_null;
  wire  [  7:0] rd_bat_lanes;
  wire  [ 31:0] rd_bat_row;
  wire  [  2:0] rd_bat_beat;
  wire          rd_bat_last_beat;
  wire          rd_bat_last_batch;

  wire          rd_str_valid;
  logic         str_ready;
  wire  [127:0] rd_str_data;
  wire  [ 15:0] rd_str_byte;
  wire  [ 15:0] rd_str_end;
  wire  [ 15:0] rd_str_null;

  logic         ctx_valid;
  wire          ctx_ready;
  logic [  3:0] ctx_idx;
  logic [ 47:0] ctx_addr;
  logic [ 37:0] ctx_bytes;
  logic         ctx_last;
  logic         ctx_end;
  wire          rd_rec_valid;
  wire  [  3:0] rd_rec_ctx;
  wire  [255:0] rd_rec_data;
  wire          rd_rec_last;
  logic [ 15:0] rec_pop;

  omq_rd u_dut (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arburst      (m_axi_arburst),
    .m_axi_arcache      (m_axi_arcache),
    .m_axi_arprot       (m_axi_arprot),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rid          (m_axi_rid),
    .m_axi_rdata        (m_axi_rdata),
    .m_axi_rresp        (m_axi_rresp),
    .m_axi_rlast        (m_axi_rlast),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .pwr_en_i           (1'b1),
    .cmd_cfg_valid_i    (cfg_valid),
    .cmd_cfg_index_i    (cfg_index),
    .cmd_cfg_data_i     (cfg_data),
    .cmd_phase_start_i  (phase_start),
    .cmd_phase_mode_i   (phase_mode),
    .cmd_phase_side_i   (phase_side),
    .cmd_phase_spill_i  (phase_spill),
    .cmd_phase_flush_i  (phase_flush),
    .rd_done_o          (rd_done),
    .rd_ack_o           (rd_ack),
    .rd_err_o           (rd_err),
    .rd_err_code_o      (rd_err_code),
    .cmd_ctl_req_valid_i(ctl_req_valid),
    .cmd_ctl_req_ready_o(ctl_req_ready),
    .cmd_ctl_req_addr_i (ctl_req_addr),
    .cmd_ctl_req_bytes_i(ctl_req_bytes),
    .rd_ctl_valid_o     (rd_ctl_valid),
    .rd_ctl_ready_i     (ctl_ready),
    .rd_ctl_data_o      (rd_ctl_data),
    .rd_ctl_last_o      (rd_ctl_last),
    .rd_ctl_resp_o      (rd_ctl_resp),
    .rd_bat_valid_o     (rd_bat_valid),
    .rd_bat_ready_i     (bat_ready),
    .rd_bat_data_o      (rd_bat_data),
    .rd_bat_null_o      (rd_bat_null),
    .rd_bat_lanes_o     (rd_bat_lanes),
    .rd_bat_row_o       (rd_bat_row),
    .rd_bat_beat_o      (rd_bat_beat),
    .rd_bat_last_beat_o (rd_bat_last_beat),
    .rd_bat_last_batch_o(rd_bat_last_batch),
    .rd_str_valid_o     (rd_str_valid),
    .rd_str_ready_i     (str_ready),
    .rd_str_data_o      (rd_str_data),
    .rd_str_byte_o      (rd_str_byte),
    .rd_str_end_o       (rd_str_end),
    .rd_str_null_o      (rd_str_null),
    .srt_ctx_valid_i    (ctx_valid),
    .srt_ctx_ready_o    (ctx_ready),
    .srt_ctx_idx_i      (ctx_idx),
    .srt_ctx_addr_i     (ctx_addr),
    .srt_ctx_bytes_i    (ctx_bytes),
    .srt_ctx_last_i     (ctx_last),
    .srt_ctx_end_i      (ctx_end),
    .rd_rec_valid_o     (rd_rec_valid),
    .rd_rec_ctx_o       (rd_rec_ctx),
    .rd_rec_data_o      (rd_rec_data),
    .rd_rec_last_o      (rd_rec_last),
    .srt_rec_pop_i      (rec_pop)
  );

  // Memory, write side idle
  omq_axi_mem_bfm u_mem (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (6'd0),
    .m_axi_awaddr (48'd0),
    .m_axi_awlen  (8'd0),
    .m_axi_awsize (3'd5),
    .m_axi_awburst(2'b01),
    .m_axi_awcache(4'b0011),
    .m_axi_awprot (3'b000),
    .m_axi_awvalid(1'b0),
    .m_axi_awready(),
    .m_axi_wdata  (256'd0),
    .m_axi_wstrb  (32'd0),
    .m_axi_wlast  (1'b0),
    .m_axi_wvalid (1'b0),
    .m_axi_wready (),
    .m_axi_bid    (),
    .m_axi_bresp  (),
    .m_axi_bvalid (),
    .m_axi_bready (1'b1),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
  );

  // AXI4 master rules on the read channels
  omq_axi4_master_chk u_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (6'd0),
    .m_axi_awaddr (48'd0),
    .m_axi_awlen  (8'd0),
    .m_axi_awsize (3'd5),
    .m_axi_awburst(2'b01),
    .m_axi_awcache(4'b0011),
    .m_axi_awprot (3'b000),
    .m_axi_awvalid(1'b0),
    .m_axi_awready(1'b0),
    .m_axi_wdata  (256'd0),
    .m_axi_wstrb  (32'd0),
    .m_axi_wlast  (1'b0),
    .m_axi_wvalid (1'b0),
    .m_axi_wready (1'b0),
    .m_axi_bid    (6'd0),
    .m_axi_bresp  (2'd0),
    .m_axi_bvalid (1'b0),
    .m_axi_bready (1'b1),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready)
  );

  // Output stream handshakes. A flush drops the streams, so the checks
  // pause from the flush pulse to its ack.
  logic flush_window_q;
  logic bat_chk_ready;
  logic str_chk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_window_q <= 1'b0;
    else if (phase_flush) flush_window_q <= 1'b1;
    else if (rd_ack) flush_window_q <= 1'b0;
  end

  assign bat_chk_ready = bat_ready || phase_flush || flush_window_q;
  assign str_chk_ready = str_ready || phase_flush || flush_window_q;

  omq_stream_chk #(
    .WIDTH(621)
  ) u_bat_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid_i(rd_bat_valid),
    .ready_i(bat_chk_ready),
    .data_i({
      rd_bat_data,
      rd_bat_null,
      rd_bat_lanes,
      rd_bat_row,
      rd_bat_beat,
      rd_bat_last_beat,
      rd_bat_last_batch
    })
  );

  omq_stream_chk #(
    .WIDTH(176)
  ) u_str_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rd_str_valid),
    .ready_i(str_chk_ready),
    .data_i ({rd_str_data, rd_str_byte, rd_str_end, rd_str_null})
  );

  omq_stream_chk #(
    .WIDTH(259)
  ) u_ctl_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid_i(rd_ctl_valid),
    .ready_i(ctl_ready),
    .data_i ({rd_ctl_data, rd_ctl_last, rd_ctl_resp})
  );

  // ==========================================================================
  // Bench state
  // ==========================================================================

  // Stream knobs, chance of ready per cycle in percent
  int unsigned           bat_ready_pct = 100;
  int unsigned           str_ready_pct = 100;
  int unsigned           ctl_ready_pct = 100;

  // Job under test
  int                    job_ncols;
  bit              [3:0] job_type            [8];
  bit                    job_nullable        [8];
  int unsigned           job_rows;
  longint unsigned       job_values          [8];
  longint unsigned       job_nulls           [8];
  longint unsigned       job_strings         [8];
  int                    job_like_col;
  bit              [3:0] job_like_oper;
  longint unsigned       job_block_addr;
  longint unsigned       alloc_next;

  // Generator styles
  int                    null_style          [8];
  int                    str_style;
  int                    str_first_max;
  int                    str_const_len;
  int                    str_down_pct;

  // Expected streams
  typedef struct {
    bit [511:0] data;
    bit [63:0]  nulls;
    bit [7:0]   lanes;
    bit [31:0]  row;
    bit [2:0]   beat;
    bit         last_beat;
    bit         last_batch;
  } bat_beat_t;

  typedef struct {
    bit [7:0] value;
    bit       is_byte;
    bit       is_end;
    bit       is_null;
  } str_slot_t;

  typedef struct {
    bit [255:0] data;
    bit [1:0]   resp;
    bit         last;
  } ctl_beat_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    longint unsigned next;
    string           name;
    bit              needed;
  } ctx_region_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
  } range_t;

  bat_beat_t              exp_bat                   [$];
  str_slot_t              exp_str                   [$];
  ctl_beat_t              exp_ctl                   [$];
  ctx_region_t            regions                   [$];
  range_t                 ctl_ranges                [$];
  int                     plan_beat                 [8];
  int                     plan_slot                 [8];
  int                     plan_beats;

  // Phase and AXI bookkeeping
  longint unsigned        cycle;
  longint unsigned        progress;
  bit                     in_phase;
  bit                     flushing;
  bit                     compare_on;
  int                     done_count;
  int                     ack_count;
  int                     err_count;
  bit              [ 7:0] err_code_seen;
  bit                     ar_pending_at_flush;
  longint unsigned        flush_cycle;
  int                     ar_after_flush;
  int                     outstanding;
  longint                 rate_reads;
  longint                 rate_leaf;
  int                     max_outstanding;
  bit              [63:0] ids_used;
  int                     errors;
  int                     prints;
  int                     ctl_req_count;
  bit                     trace;

  // Throughput counters
  longint unsigned        bat_beats;
  longint unsigned        bat_base;
  bit                     fetch_block;
  longint unsigned        bat_first;
  longint unsigned        bat_last;
  longint unsigned        str_slots;
  longint unsigned        str_bytes;
  longint unsigned        str_transfers;
  longint unsigned        str_first_cycle;
  longint unsigned        str_last_cycle;
  longint unsigned        str_bytes_base;

  // Read of the offsets block of offset[ROWS_A] ahead of the walk
  bit                     ahead_expected;
  bit                     ahead_seen;
  longint unsigned        ahead_block;

  // Phase mode of the reading jobs
  bit              [ 3:0] scan_mode = OMQ_MODE_SCAN;

  // Second-pass phase: the mode of do_merge, read as one run of records
  bit                     spill_on = 1'b0;
  bit              [ 3:0] spill_mode = OMQ_MODE_BUILD_A;
  bit                     view_side = 1'b0;

  // Opcode of the descriptor. In a JOIN the bench columns are the keys of
  // the side read, at job columns 0 or 4, and the other side's columns and
  // row count are never read.
  bit              [ 7:0] view_opcode = OMQ_OP_FILTER;
  int unsigned            view_other_rows;

  // Merge pass state
  typedef struct {
    bit [255:0] data;
    bit         last;
  } rec_exp_t;

  localparam int POP_ANY = 0;
  localparam int POP_SHUFFLE = 1;
  localparam int POP_RUNS = 2;
  localparam int SRT_CREDITS = OMQ_SRT_RD_DEPTH;
  localparam int POOL_SLACK = 16;
  localparam int POOL_AR_LAG = 8;
  localparam int SPARE_CHECK = 20;
  localparam int ROOM_SLACK = 3;

  longint unsigned        mrg_addr             [ $];
  longint unsigned        mrg_bytes            [ $];
  int                     mrg_groups           [ $];
  rec_exp_t               exp_rec              [16] [$];
  longint unsigned        leaf_time            [16] [$];
  int                     rec_credit           [16];
  int                     pop_order            [ $];
  int                     pop_mode;
  int                     pop_delay;
  int                     pop_pct = 100;
  logic            [15:0] pop_next;
  bit                     mrg_early;
  longint unsigned        rec_count;
  longint unsigned        rec_expected;
  longint unsigned        rec_prev_group;
  longint unsigned        rec_popped;
  longint unsigned        rec_pop_base;
  bit                     mrg_expect_err;
  bit                     mrg_stop;
  bit                     mrg_flushed;
  int                     mrg_flush_after;
  longint unsigned        rec_first;
  longint unsigned        rec_first_base;
  longint unsigned        rec_first_base_total;
  longint unsigned        rec_last_cycle;
  int                     ctx_taken;
  int                     group_ctx            [16];
  int                     region_ctx           [ $];
  longint unsigned        run_ars              [16];
  longint unsigned        run_freed            [16];
  longint unsigned        run_pops             [16];
  longint unsigned        run_blocks           [16];
  longint unsigned        run_in_block         [16];
  longint                 run_last_pop         [16];
  longint                 run_last_ar          [16];
  longint                 run_pool_floor       [16];
  longint                 ar_history           [ $];
  int                     pool_grants;
  int                     pool_faults;
  int                     pool_repeats;
  int                     spare_grants;
  longint                 pool_worst;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(input string msg);
    errors++;
    if (prints < MAX_PRINTS) $display("ERROR %0t %s", $time, msg);
    else if (prints == MAX_PRINTS) $display("ERROR %0t further errors not printed", $time);
    prints++;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit [255:0] rand256();
    bit [255:0] word;
    for (int i = 0; i < 8; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  function automatic longint unsigned round_up(input longint unsigned value,
                                               input longint unsigned unit);
    return (value + unit - 1) / unit * unit;
  endfunction

  function automatic int type_width(input bit [3:0] code);
    case (code)
      OMQ_TYPE_INT8:                                  return 1;
      OMQ_TYPE_INT16:                                 return 2;
      OMQ_TYPE_INT32, OMQ_TYPE_DATE, OMQ_TYPE_STRING: return 4;
      default:                                        return 8;
    endcase
  endfunction

  function automatic string type_name(input bit [3:0] code);
    case (code)
      OMQ_TYPE_INT8:      return "int8";
      OMQ_TYPE_INT16:     return "int16";
      OMQ_TYPE_INT32:     return "int32";
      OMQ_TYPE_INT64:     return "int64";
      OMQ_TYPE_DATE:      return "date";
      OMQ_TYPE_DECIMAL64: return "decimal64";
      OMQ_TYPE_DOUBLE:    return "double";
      default:            return "string";
    endcase
  endfunction

  function automatic string job_text();
    string text;
    text = $sformatf("rows %0d cols", job_rows);
    for (int c = 0; c < job_ncols; c++)
    text = {text, " ", type_name(job_type[c]), job_nullable[c] ? "?" : ""};
    if (job_like_col >= 0) text = {text, $sformatf(" like on %0d", job_like_col)};
    return text;
  endfunction

  // Byte access to the memory image
  function automatic bit [7:0] mem_rd8(input longint unsigned addr);
    return omq_mem_rd8(tb_mem, addr);
  endfunction

  function automatic void mem_wr8(input longint unsigned addr, input bit [7:0] value);
    omq_mem_wr8(tb_mem, addr, value);
  endfunction

  function automatic bit [63:0] mem_rd(input longint unsigned addr, input int bytes);
    return omq_mem_rd(tb_mem, addr, bytes);
  endfunction

  function automatic void mem_wr(input longint unsigned addr, input bit [63:0] value,
                                 input int bytes);
    omq_mem_wr(tb_mem, addr, bytes, value);
  endfunction

  // Random fill of whole 128-byte blocks
  function automatic void fill_blocks(input longint unsigned addr, input longint unsigned bytes);
    longint unsigned last;
    last = round_up(addr + bytes, 128);
    for (longint unsigned key = addr >> 5; key < (last >> 5); key++) tb_mem[key] = rand256();
  endfunction

  function automatic longint unsigned alloc(input longint unsigned bytes);
    longint unsigned addr;
    addr       = alloc_next;
    alloc_next = round_up(alloc_next + (bytes == 0 ? 1 : bytes), 128) + 128 * $urandom_range(3);
    return addr;
  endfunction

  function automatic bit row_null(input int c, input int unsigned row);
    if (!job_nullable[c]) return 1'b0;
    return !mem_rd8(job_nulls[c] + row / 8) [row%8];
  endfunction

  // ==========================================================================
  // Job generation
  // ==========================================================================

  // Memory base, sometimes with the top address bits set
  function automatic void alloc_reset();
    case ($urandom_range(
        3
    ))
      0:       alloc_next = 64'h0000_0010_0000;
      1:       alloc_next = 64'h0000_A5C3_0000_0000;
      2:       alloc_next = 64'h0000_FFF0_0000_0000;
      default: alloc_next = 64'h0000_0123_4560_0000;
    endcase
  endfunction

  function automatic int str_length();
    int pick;
    int length;
    pick = $urandom_range(99);
    case (str_style)
      1: return 0;
      2: return pick < 50 ? $urandom_range(129, 400) : $urandom_range(0, 3);
      3: return $urandom_range(1, 3);
      4: return str_const_len;
      5: begin
        // Geometric with mean 8: each further byte with probability 8/9
        length = 0;
        while ($urandom_range(8) != 0) length++;
        return length;
      end
      6: return pick < 70 ? 1024 : $urandom_range(900, 1100);
      default: begin
        if (pick < 20) return 0;
        if (pick < 70) return $urandom_range(1, 16);
        if (pick < 90) return $urandom_range(17, 80);
        return $urandom_range(100, 400);
      end
    endcase
  endfunction

  // Memory of every column of the job
  function automatic void gen_memory();
    tb_mem.delete();
    alloc_reset();
    job_block_addr = alloc(1024);
    for (int c = 0; c < 8; c++) begin
      longint unsigned bytes;
      bytes = job_type[c] == OMQ_TYPE_STRING ? 4 * (job_rows + 1) :
          longint'(job_rows) * type_width(job_type[c]);
      job_values[c] = alloc(bytes);
      job_nulls[c] = alloc((job_rows + 7) / 8);
      job_strings[c] = 0;
      if (c >= job_ncols) continue;
      fill_blocks(job_values[c], bytes);
      fill_blocks(job_nulls[c], (job_rows + 7) / 8);

      // Validity bitmap style
      if (job_nullable[c]) begin
        for (int unsigned b = 0; b < (job_rows + 7) / 8; b++) begin
          bit [7:0] bits;
          case (null_style[c])
            1:       bits = 8'hFF;
            2:       bits = 8'h00;
            3:       for (int k = 0; k < 8; k++) bits[k] = $urandom_range(15) != 0;
            4:       for (int k = 0; k < 8; k++) bits[k] = $urandom_range(3) != 0;
            default: bits = 8'($urandom);
          endcase
          mem_wr8(job_nulls[c] + b, bits);
        end
      end

      // Offsets and string bytes
      // Some offsets go down when str_down_pct is set
      if (job_type[c] == OMQ_TYPE_STRING) begin
        int unsigned offset;
        int unsigned high;
        offset = $urandom_range(3) == 0 ? 0 : $urandom_range(1, str_first_max);
        high   = offset;
        for (int unsigned r = 0; r <= job_rows; r++) begin
          mem_wr(job_values[c] + 4 * r, 64'(offset), 4);
          if (offset > high) high = offset;
          if (r == job_rows) break;
          if (str_down_pct != 0 && chance(str_down_pct))
            offset -= $urandom_range(0, offset < 24 ? offset : 24);
          else offset += str_length();
        end
        job_strings[c] = alloc(high + 64);
        fill_blocks(job_strings[c], high + 64);
      end
    end
  endfunction

  // Sections 0 to 31 and the descriptor halves
  function automatic void build_sections(output bit [255:0] sections[34]);
    bit [255:0] header;
    int         nleaves;
    int         first_col;
    int         desc_ncols;
    bit         join_job;
    for (int i = 0; i < 34; i++) sections[i] = '0;
    nleaves                        = job_like_col >= 0 ? 1 : 0;
    join_job                       = view_opcode == OMQ_OP_JOIN;
    first_col                      = (join_job && view_side) ? 4 : 0;
    desc_ncols                     = join_job ? 4 + job_ncols : job_ncols;

    // Header
    header                         = '0;
    header[OMQ_HDR_NCOLS*8+:8]     = 8'(desc_ncols);
    header[OMQ_HDR_NLEAVES*8+:8]   = 8'(nleaves);
    header[OMQ_HDR_NNODES*8+:8]    = 8'd0;
    header[OMQ_HDR_ROOT*8+:8]      = 8'd0;
    header[OMQ_HDR_CAPACITY*8+:32] = 32'hFFFF_FFFF;
    header[OMQ_HDR_OUT_ADDR*8+:64] = 64'(alloc(4 * (job_rows + 1)));
    for (int jc = 0; jc < desc_ncols; jc++) begin
      int c;
      c = jc - first_col;
      if (c < 0 || c >= job_ncols) begin
        // A column of the other side, at an address no read may reach
        header[(OMQ_HDR_COL_TYPE+jc)*8+:8] = {3'b000, 1'($urandom), OMQ_TYPE_INT64};
        sections[OMQ_SEC_COL0+jc][OMQ_COL_VALUES*8+:64] = 64'h0000_7F00_0000_0000 + 64'(jc) * 4096;
        sections[OMQ_SEC_COL0+jc][OMQ_COL_NULLS*8+:64] = 64'h0000_7F80_0000_0000 + 64'(jc) * 4096;
        continue;
      end
      header[(OMQ_HDR_COL_TYPE+jc)*8+:8] = {3'b000, job_nullable[c], job_type[c]};
      header[(OMQ_HDR_COL_SCALE+jc)*8+:8] = job_type[c] == OMQ_TYPE_DECIMAL64 ? 8'd2 : 8'd0;
    end
    sections[OMQ_SEC_HEADER] = header;

    // Column table
    for (int c = 0; c < job_ncols; c++) begin
      bit [255:0] column;
      column                            = '0;
      column[OMQ_COL_VALUES*8+:64]      = 64'(job_values[c]);
      column[OMQ_COL_NULLS*8+:64]       = 64'(job_nulls[c]);
      column[OMQ_COL_STR_BYTES*8+:64]   = 64'(job_strings[c]);
      sections[OMQ_SEC_COL0+first_col+c] = column;
    end

    // Keys of a JOIN, one of a GROUPBY
    if (view_opcode != OMQ_OP_FILTER)
      sections[OMQ_SEC_OPER][OMQ_OPER_KEYS*8+:8] = join_job ? 8'(job_ncols) : 8'd1;

    // LIKE leaf with the pattern %a%
    if (job_like_col >= 0) begin
      sections[OMQ_SEC_LEAF0][OMQ_LEAF_COLUMN*8+:8] = 8'(job_like_col);
      sections[OMQ_SEC_LEAF0][OMQ_LEAF_OPER*8+:8]   = {4'd0, job_like_oper};
      sections[OMQ_SEC_PATTERN0][23:0]              = 24'h25_61_25;
      sections[OMQ_SEC_LIKE][OMQ_LIKE_LENGTH*8+:8]  = 8'd3;
      sections[OMQ_SEC_LIKE][OMQ_LIKE_CLASSES*8+:8] = 8'b00_10_00_10;
    end

    // Descriptor
    sections[32][OMQ_DESC_OPCODE*8+:8]    = view_opcode;
    sections[32][OMQ_DESC_JOB_LEN*8+:32]  = 32'd1024;
    sections[32][OMQ_DESC_JOB_ADDR*8+:64] = 64'(job_block_addr);
    sections[32][OMQ_DESC_ROWS_A*8+:32]   = (join_job && view_side) ? view_other_rows : job_rows;
    sections[32][OMQ_DESC_ROWS_B*8+:32]   = (join_job && view_side) ? job_rows : view_other_rows;
    sections[33][(OMQ_DESC_TAG-32)*8+:64] = {$urandom, $urandom};
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Beat plan: 8-byte columns one a beat, then 4, 2 and 1-byte columns
  // packed in column order within each width
  function automatic void build_plan();
    int widths[4] = '{8, 4, 2, 1};
    plan_beats = 0;
    foreach (widths[i]) begin
      int count;
      int per_beat;
      count    = 0;
      per_beat = 8 / widths[i];
      for (int c = 0; c < job_ncols; c++) begin
        if (type_width(job_type[c]) != widths[i]) continue;
        plan_beat[c] = plan_beats + count / per_beat;
        plan_slot[c] = count % per_beat;
        count++;
      end
      plan_beats += (count + per_beat - 1) / per_beat;
    end
  endfunction

  function automatic void add_region(input string name, input longint unsigned addr,
                                     input longint unsigned bytes, input bit needed);
    ctx_region_t region;
    region.name   = name;
    region.first  = addr >> 7;
    region.last   = (addr + (bytes == 0 ? 1 : bytes) + 127) >> 7;
    region.next   = region.first;
    region.needed = needed && bytes != 0;
    regions.push_back(region);
  endfunction

  function automatic void build_expected();
    exp_bat.delete();
    exp_str.delete();
    regions.delete();
    build_plan();

    // Batches
    for (int unsigned first = 0; first < job_rows; first += 8) begin
      bit [7:0] lanes;
      for (int l = 0; l < 8; l++) lanes[l] = first + l < job_rows;
      for (int b = 0; b < plan_beats; b++) begin
        bat_beat_t beat;
        beat.data       = '0;
        beat.nulls      = '0;
        beat.lanes      = lanes;
        beat.row        = first;
        beat.beat       = 3'(b);
        beat.last_beat  = b == plan_beats - 1;
        beat.last_batch = first + 8 >= job_rows;
        for (int c = 0; c < job_ncols; c++) begin
          int w;
          if (plan_beat[c] != b) continue;
          w = type_width(job_type[c]);
          for (int l = 0; l < 8; l++) begin
            if (!lanes[l]) continue;
            // The start offsets of the streamed column are not sent
            if (c != job_like_col)
              for (int k = 0; k < w; k++)
              beat.data[l*64+(plan_slot[c]*w+k)*8+:8] =
                  mem_rd8(job_values[c] + longint'(first + l) * w + k);
            beat.nulls[l*8+plan_slot[c]] = row_null(c, first + l);
          end
        end
        exp_bat.push_back(beat);
      end
    end

    // String bytes of the LIKE column. A row starts at the largest offset
    // so far, so an offset below it gives an empty row.
    ahead_expected = 1'b0;
    ahead_seen     = 1'b0;
    if (job_like_col >= 0) begin
      int          c;
      int unsigned cursor;
      c              = job_like_col;
      cursor         = mem_rd(job_values[c], 4);
      ahead_expected = job_rows != 0;
      ahead_block    = (job_values[c] + 4 * longint'(job_rows)) >> 7;
      for (int unsigned r = 0; r < job_rows; r++) begin
        str_slot_t   slot;
        int unsigned start;
        int unsigned stop;
        start  = cursor;
        stop   = mem_rd(job_values[c] + 4 * (r + 1), 4);
        cursor = stop > cursor ? stop : cursor;
        if (stop < start) stop = start;
        slot = '{8'd0, 1'b0, 1'b1, 1'b1};
        if (row_null(c, r)) begin
          exp_str.push_back(slot);
          continue;
        end
        slot.is_null = 1'b0;
        if (stop == start) begin
          exp_str.push_back(slot);
          continue;
        end
        for (int unsigned o = start; o < stop; o++) begin
          slot.value   = mem_rd8(job_strings[c] + o);
          slot.is_byte = 1'b1;
          slot.is_end  = o == stop - 1;
          exp_str.push_back(slot);
        end
      end
    end

    // Address ranges the contexts may read
    for (int c = 0; c < job_ncols; c++) begin
      bit is_string;
      is_string = job_type[c] == OMQ_TYPE_STRING;
      add_region($sformatf("values %0d", c), job_values[c],
                 is_string ? 4 * (job_rows + 1) : longint'(job_rows) * type_width(job_type[c]),
                 job_rows != 0);
      if (job_nullable[c])
        add_region($sformatf("nulls %0d", c), job_nulls[c], (job_rows + 7) / 8, 1'b1);
      if (c == job_like_col) begin
        longint unsigned first_byte;
        longint unsigned end_byte;
        first_byte = job_strings[c] + mem_rd(job_values[c], 4);
        end_byte   = first_byte;
        for (int unsigned r = 1; r <= job_rows; r++)
        if (job_strings[c] + mem_rd(job_values[c] + 4 * r, 4) > end_byte)
          end_byte = job_strings[c] + mem_rd(job_values[c] + 4 * r, 4);
        add_region($sformatf("strings %0d", c), first_byte & ~64'h7F,
                   end_byte - (first_byte & ~64'h7F), end_byte > first_byte && !job_nullable[c]);
      end
    end
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  // Ready backpressure
  always @(posedge clk) begin
    bat_ready <= chance(bat_ready_pct);
    str_ready <= chance(str_ready_pct);
    ctl_ready <= chance(ctl_ready_pct);
  end

  // Batch beats
  function automatic void check_bat();
    bat_beat_t exp;
    string     where;
    if (bat_beats == bat_base) bat_first = cycle;
    bat_beats++;
    bat_last = cycle;
    if (!compare_on) return;
    if (!in_phase) begin
      fail($sformatf("batch beat at row %0d outside a phase", rd_bat_row));
      return;
    end
    if (exp_bat.size() == 0) begin
      fail($sformatf("batch beat row %0d beat %0d with no beat expected", rd_bat_row, rd_bat_beat));
      return;
    end
    exp   = exp_bat.pop_front();
    where = $sformatf("batch row %0d beat %0d", exp.row, exp.beat);
    if (rd_bat_row != exp.row || rd_bat_beat != exp.beat)
      fail($sformatf("%s: seen row %0d beat %0d", where, rd_bat_row, rd_bat_beat));
    if (rd_bat_lanes != exp.lanes)
      fail($sformatf("%s: lanes expected %02h seen %02h", where, exp.lanes, rd_bat_lanes));
    if (rd_bat_last_beat != exp.last_beat || rd_bat_last_batch != exp.last_batch)
      fail($sformatf(
           "%s: last beat/batch expected %0d/%0d seen %0d/%0d",
           where,
           exp.last_beat,
           exp.last_batch,
           rd_bat_last_beat,
           rd_bat_last_batch
           ));
    for (int l = 0; l < 8; l++)
    if (rd_bat_data[l*64+:64] != exp.data[l*64+:64])
      fail($sformatf(
           "%s: lane %0d expected %016h seen %016h",
           where,
           l,
           exp.data[l*64+:64],
           rd_bat_data[l*64+:64]
           ));
    if (rd_bat_null != exp.nulls)
      fail($sformatf("%s: null bits expected %016h seen %016h", where, exp.nulls, rd_bat_null));
  endfunction

  // String transfers, compared slot by slot
  function automatic void check_str();
    bit [15:0] used;
    used = rd_str_byte | rd_str_end;
    if (used == 0 || (used & (used + 16'd1)) != 0)
      fail($sformatf("string transfer slots %04h not contiguous from slot 0", used));
    if ((rd_str_null & ~rd_str_end) != 0 || (rd_str_null & rd_str_byte) != 0)
      fail($sformatf(
           "string transfer null %04h on a slot that is no empty end (byte %04h end %04h)",
           rd_str_null,
           rd_str_byte,
           rd_str_end
           ));
    if (str_bytes == str_bytes_base) str_first_cycle = cycle;
    str_bytes += $countones(rd_str_byte);
    str_transfers++;
    str_last_cycle = cycle;
    if (!compare_on) return;
    if (!in_phase) begin
      fail("string transfer outside a phase");
      return;
    end
    for (int s = 0; s < 16; s++) begin
      str_slot_t exp;
      if (!used[s]) continue;
      str_slots++;
      if (exp_str.size() == 0) begin
        fail($sformatf("string slot %0d with no slot expected", s));
        return;
      end
      exp = exp_str.pop_front();
      if (rd_str_byte[s] != exp.is_byte || rd_str_end[s] != exp.is_end ||
          rd_str_null[s] != exp.is_null || (exp.is_byte && rd_str_data[s*8+:8] != exp.value)) begin
        fail($sformatf(
             "string slot %0d (%0d left): expected byte %0d end %0d null %0d value %02h, seen byte %0d end %0d null %0d value %02h",
             str_slots - 1,
             exp_str.size(),
             exp.is_byte,
             exp.is_end,
             exp.is_null,
             exp.value,
             rd_str_byte[s],
             rd_str_end[s],
             rd_str_null[s],
             rd_str_data[s*8+:8]
             ));
        return;
      end
    end
  endfunction

  // Control beats
  function automatic void check_ctl();
    ctl_beat_t exp;
    if (in_phase) fail("control beat during a phase");
    if (exp_ctl.size() == 0) begin
      fail("control beat with no request open");
      return;
    end
    exp = exp_ctl.pop_front();
    if (rd_ctl_data != exp.data)
      fail($sformatf(
           "control beat (%0d left): data expected %064h seen %064h",
           exp_ctl.size(),
           exp.data,
           rd_ctl_data
           ));
    if (rd_ctl_resp != exp.resp || rd_ctl_last != exp.last)
      fail($sformatf(
           "control beat (%0d left): resp/last expected %0d/%0d seen %0d/%0d",
           exp_ctl.size(),
           exp.resp,
           exp.last,
           rd_ctl_resp,
           rd_ctl_last
           ));
  endfunction

  function automatic bit runs_phase();
    return scan_mode == OMQ_MODE_MERGE || spill_on;
  endfunction

  // Records, in order per context and only against a credit
  function automatic void check_rec();
    rec_exp_t exp;
    int       c;
    c = rd_rec_ctx;
    if (rec_count == rec_first_base) rec_first = cycle;
    rec_count++;
    rec_last_cycle = cycle;
    if (!compare_on) return;
    if (!in_phase || !runs_phase()) begin
      fail($sformatf("record of context %0d outside a merge pass", c));
      return;
    end
    if (rec_credit[c] <= 0) fail($sformatf("record of context %0d without a credit", c));
    rec_credit[c]--;
    if (exp_rec[c].size() == 0) begin
      fail($sformatf("record of context %0d with no record expected", c));
      return;
    end
    exp = exp_rec[c].pop_front();
    if (rd_rec_data != exp.data)
      fail($sformatf(
           "context %0d record (%0d left): expected %064h seen %064h",
           c,
           exp_rec[c].size(),
           exp.data,
           rd_rec_data
           ));
    if (rd_rec_last != exp.last)
      fail($sformatf(
           "context %0d record (%0d left): last expected %0d seen %0d",
           c,
           exp_rec[c].size(),
           exp.last,
           rd_rec_last
           ));
    leaf_time[c].push_back(cycle);
    if (leaf_time[c].size() > SRT_CREDITS)
      fail($sformatf("context %0d leaf holds %0d records", c, leaf_time[c].size()));

    // A tag is drained with the fourth record of its block or the run's last
    run_in_block[c]++;
    if (run_in_block[c] == 4 || exp.last) begin
      run_in_block[c] = 0;
      run_freed[c]++;
    end
  endfunction

  // Context entries set the credits and wait for every record of the group
  // before
  function automatic void ctx_accepted();
    ctx_taken++;
    if (!in_phase || !runs_phase()) fail("context entry outside a merge pass");
    if (ctx_end) return;
    if (rec_count - rec_first_base_total < rec_prev_group)
      fail($sformatf(
           "context %0d entry taken with %0d records of the group before unsent",
           ctx_idx,
           rec_prev_group - (rec_count - rec_first_base_total)
           ));
    if (leaf_time[ctx_idx].size() != 0)
      fail($sformatf("context %0d entry while its leaf holds records", ctx_idx));
    rec_credit[ctx_idx]     = SRT_CREDITS;
    run_ars[ctx_idx]        = 0;
    run_freed[ctx_idx]      = 0;
    run_pops[ctx_idx]       = 0;
    run_in_block[ctx_idx]   = 0;
    run_last_pop[ctx_idx]   = -1;
    run_last_ar[ctx_idx]    = -1;
    run_pool_floor[ctx_idx] = 0;
    run_blocks[ctx_idx]     = (ctx_bytes + 127) / 128;
  endfunction

  // A run takes a pool tag only if it was popped since its own last pool
  // tag, and then only with the fewest records requested and not yet popped
  // among such runs, within a slack for the pipeline of the grant. A tag
  // counts as a pool tag unless the run's leaf has room for every record the
  // run holds in the buffer and for one more block, within ROOM_SLACK credits
  // for the records sent since the grant. The grant is not visible here, so
  // its cycle is bounded below by the AR issued POOL_AR_LAG ARs before, less
  // POOL_AR_LAG cycles for the pop and grant registers.
  //
  // A spare grant goes to the lowest run with blocks left while no such run
  // has been popped for HOT_SPAN cycles. It is accepted when every lower run
  // is fully requested and no other run with blocks left was popped between
  // SPARE_CHECK cycles before the AR and the bound of the grant cycle.
  function automatic bit spare_ok(input int c, input longint floor);
    for (int k = 0; k < 16; k++) begin
      if (run_ars[k] >= run_blocks[k]) continue;
      if (k < c) return 1'b0;
      if (k != c && run_last_pop[k] >= longint'(cycle) - SPARE_CHECK &&
          run_last_pop[k] <= floor - 3)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void run_ar(input int c);
    longint held;
    longint fewest;
    longint mine;
    longint floor;
    floor = ar_history.size() < POOL_AR_LAG ? -1 : ar_history[0] - POOL_AR_LAG;
    held  = run_ars[c] - run_freed[c];
    if (held >= 4 || rec_credit[c] + ROOM_SLACK < 4 * held + 4) begin
      pool_grants++;
      if (run_pool_floor[c] >= 0 && run_last_pop[c] <= run_pool_floor[c]) begin
        if (spare_ok(c, floor)) begin
          spare_grants++;
        end else begin
          pool_repeats++;
          if (pool_repeats <= 5)
            $display("pool tag to context %0d with no pop since its last pool tag", c);
        end
      end else begin
        fewest = -1;
        for (int k = 0; k < 16; k++) begin
          longint count;
          if (run_ars[k] >= run_blocks[k] || k == c) continue;
          if (run_last_pop[k] <= run_last_ar[k] || run_last_pop[k] >= floor - POOL_AR_LAG) continue;
          count = 4 * run_ars[k] - run_pops[k];
          if (fewest < 0 || count < fewest) fewest = count;
        end
        mine = 4 * run_ars[c] - run_pops[c];
        if (fewest >= 0 && mine - fewest > pool_worst) pool_worst = mine - fewest;
        if (fewest >= 0 && mine > fewest + POOL_SLACK && !spare_ok(c, floor)) begin
          pool_faults++;
          if (pool_faults <= 5)
            $display("pool tag to context %0d with %0d records open, fewest %0d", c, mine, fewest);
        end
      end
      run_pool_floor[c] = floor < 0 ? 0 : floor;
    end
    run_ars[c]++;
    run_last_ar[c] = cycle;
    ar_history.push_back(cycle);
    if (ar_history.size() > POOL_AR_LAG) void'(ar_history.pop_front());
  endfunction

  // Leaf pops in arrival order per context, pop_delay cycles after the record
  // arrived and in the merge order of the consumer model
  function automatic void leaf_pops();
    pop_next = '0;
    if (!in_phase || flushing) begin
      for (int c = 0; c < 16; c++) leaf_time[c].delete();
      pop_order.delete();
      return;
    end
    if (!chance(pop_pct)) return;
    if (pop_mode == POP_ANY) begin
      for (int c = 0; c < 16; c++)
      if (leaf_time[c].size() != 0 && leaf_time[c][0] + pop_delay <= cycle) pop_next[c] = 1'b1;
    end else if (pop_order.size() != 0) begin
      int c;
      c = pop_order[0];
      if (leaf_time[c].size() != 0 && leaf_time[c][0] + pop_delay <= cycle) begin
        pop_next[c] = 1'b1;
        void'(pop_order.pop_front());
      end
    end
    for (int c = 0; c < 16; c++) begin
      if (pop_next[c]) begin
        void'(leaf_time[c].pop_front());
        rec_popped++;
      end
    end
  endfunction

  // Read addresses against the job's ranges
  function automatic void check_ar();
    longint unsigned block;
    bit              found;
    block                = longint'(m_axi_araddr) >> 7;
    ids_used[m_axi_arid] = 1'b1;
    // A read may still leave in the few cycles the flush takes to reach the
    // request pipeline. Every one of them must be drained before the ack.
    if (flushing) begin
      ar_after_flush++;
      if (cycle > flush_cycle + FLUSH_AR_CYCLES && ar_after_flush > int'(ar_pending_at_flush))
        fail($sformatf(
             "AR 0x%0h issued %0d cycles after the flush", m_axi_araddr, cycle - flush_cycle));
    end
    if (in_phase) begin
      if (m_axi_araddr[6:0] != 0 || m_axi_arlen != 8'd3)
        fail(
            $sformatf(
            "data AR 0x%0h len %0d is not a whole aligned 128-byte burst", m_axi_araddr, m_axi_arlen
            ));
      found = 1'b0;
      if (ahead_expected && !ahead_seen && block == ahead_block) begin
        ahead_seen = 1'b1;
        return;
      end
      foreach (regions[i]) begin
        if (block < regions[i].first || block >= regions[i].last) continue;
        found = 1'b1;
        if (block != regions[i].next)
          fail($sformatf(
               "AR 0x%0h of %s out of walk order, block %0d expected",
               m_axi_araddr,
               regions[i].name,
               regions[i].next - regions[i].first
               ));
        regions[i].next = block + 1;
        if (scan_mode == OMQ_MODE_MERGE && !spill_on && i < region_ctx.size())
          run_ar(region_ctx[i]);
        break;
      end
      if (!found) fail($sformatf("AR 0x%0h outside every buffer of the job", m_axi_araddr));
    end else if (!flushing) begin
      found = 1'b0;
      foreach (ctl_ranges[i])
      if (longint'(m_axi_araddr) >= ctl_ranges[i].lo &&
            longint'(m_axi_araddr) + (m_axi_arlen + 1) * 32 <= ctl_ranges[i].hi)
        found = 1'b1;
      if (!found)
        fail($sformatf(
             "AR 0x%0h len %0d outside a phase and outside every control request",
             m_axi_araddr,
             m_axi_arlen
             ));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_phase    = 1'b0;
      flushing    = 1'b0;
      outstanding = 0;
      cycle       = 0;
    end else begin
      cycle++;

      // Event trace
      if (trace) begin
        if (m_axi_arvalid && m_axi_arready)
          $display(
              "TRACE %0d AR id %0d addr %0h len %0d", cycle, m_axi_arid, m_axi_araddr, m_axi_arlen
          );
        if (m_axi_rvalid && m_axi_rready)
          $display(
              "TRACE %0d R id %0d last %0d resp %0d", cycle, m_axi_rid, m_axi_rlast, m_axi_rresp
          );
        if (ctl_req_valid && ctl_req_ready)
          $display("TRACE %0d ctl request %0h bytes %0d", cycle, ctl_req_addr, ctl_req_bytes);
        if (rd_ctl_valid && ctl_ready)
          $display(
              "TRACE %0d ctl beat last %0d resp %0d data %0h",
              cycle,
              rd_ctl_last,
              rd_ctl_resp,
              rd_ctl_data[63:0]
          );
        if (rd_bat_valid && bat_ready)
          $display("TRACE %0d batch row %0d beat %0d", cycle, rd_bat_row, rd_bat_beat);
        if (phase_start || phase_flush)
          $display("TRACE %0d start %0d flush %0d", cycle, phase_start, phase_flush);
        if (rd_bat_valid && !bat_ready)
          $display("TRACE %0d batch row %0d beat %0d waiting", cycle, rd_bat_row, rd_bat_beat);
        if (rd_done || rd_ack || rd_err)
          $display("TRACE %0d done %0d ack %0d err %0d", cycle, rd_done, rd_ack, rd_err);
        $fflush();
      end

      // AXI read channels
      if (m_axi_arvalid && m_axi_arready) begin
        check_ar();
        outstanding++;
        progress++;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) outstanding--;
        progress++;
      end
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      // Reads in flight and leaf records over the measured window
      if (rec_count > rec_first_base && rec_count - rec_first_base < rec_expected) begin
        rate_reads += outstanding;
        for (int c = 0; c < 16; c++) rate_leaf += leaf_time[c].size();
      end

      // Streams
      if (rd_bat_valid && bat_ready) begin
        check_bat();
        progress++;
      end
      if (rd_str_valid && str_ready) begin
        check_str();
        progress++;
      end
      if (rd_ctl_valid && ctl_ready) begin
        check_ctl();
        progress++;
      end
      if (ctl_req_valid && ctl_req_ready) begin
        ctl_accepted(ctl_req_addr, ctl_req_bytes == 0 ? 4096 : ctl_req_bytes);
        progress++;
      end
      if (!in_phase && !flushing && (rd_bat_valid || rd_str_valid))
        fail("batch or string valid outside a phase");

      // Records, entries and leaf pops
      if (rd_rec_valid) begin
        check_rec();
        progress++;
      end
      for (int c = 0; c < 16; c++) begin
        if (rec_pop[c]) begin
          rec_credit[c]++;
          run_pops[c]++;
          run_last_pop[c] = cycle;
        end
      end
      if (ctx_valid && ctx_ready) begin
        ctx_accepted();
        progress++;
      end
      if (!in_phase && !flushing && rd_rec_valid) fail("record valid outside a phase");
      if (!(in_phase && runs_phase()) && ctx_ready)
        fail("context port ready outside a merge pass");
      leaf_pops();
      rec_pop <= pop_next;

      // Phase interface
      if (rd_done) begin
        if (!in_phase) fail("rd_done without a running phase");
        else if (flushing) fail("rd_done after the flush");
        else if (err_count != 0) fail("rd_done after rd_err");
        else if (compare_on && (exp_bat.size() != 0 || exp_str.size() != 0 ||
                                rec_count - rec_first_base_total != rec_expected))
          fail($sformatf(
               "rd_done with %0d batch beats and %0d string slots still expected",
               exp_bat.size(),
               exp_str.size()
               ));
        if (in_phase && !flushing && outstanding != 0)
          fail($sformatf("rd_done with %0d reads outstanding", outstanding));
        done_count++;
        if (!flushing) in_phase = 1'b0;
        progress++;
      end
      if (rd_err) begin
        if (!in_phase) fail($sformatf("rd_err code %02h without a running phase", rd_err_code));
        if (err_count != 0) fail("second rd_err in one phase");
        err_count++;
        err_code_seen = rd_err_code;
        progress++;
      end
      if (rd_ack) begin
        if (!flushing) fail("rd_ack without a flush");
        if (outstanding != 0) fail($sformatf("rd_ack with %0d reads outstanding", outstanding));
        if (m_axi_arvalid) fail("rd_ack with an AR still valid");
        ack_count++;
        flushing = 1'b0;
        in_phase = 1'b0;
        progress++;
      end

      // Bench drives, sampled as the design samples them
      if (phase_start) begin
        if (in_phase || flushing) fail("bench started a phase while one runs");
        in_phase   = 1'b1;
        done_count = 0;
        err_count  = 0;
      end
      if (phase_flush) begin
        flushing            = 1'b1;
        ack_count           = 0;
        ar_after_flush      = 0;
        ar_pending_at_flush = m_axi_arvalid && !m_axi_arready;
        flush_cycle         = cycle;
      end
      if (done_count > 1) fail("more than one rd_done in a phase");
      if (ack_count > 1) fail("more than one rd_ack for one flush");
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Drivers resume just after the edge, once the monitors have run, so that
  // the bench reads settled counters and outputs.
  task automatic step(input int count);
    repeat (count) @(posedge clk);
    #0.01;
  endtask

  task automatic reset_release();
    cfg_valid     <= 1'b0;
    cfg_index     <= '0;
    cfg_data      <= '0;
    phase_start   <= 1'b0;
    phase_mode    <= '0;
    phase_side    <= 1'b0;
    phase_spill   <= 1'b0;
    phase_flush   <= 1'b0;
    ctl_req_valid <= 1'b0;
    ctl_req_addr  <= '0;
    ctl_req_bytes <= '0;
    ctx_valid     <= 1'b0;
    ctx_idx       <= '0;
    ctx_addr      <= '0;
    ctx_bytes     <= '0;
    ctx_last      <= 1'b0;
    ctx_end       <= 1'b0;
    rec_pop       <= '0;
    #0.1 rst_n <= 1'b0;
    step(5);
    rst_n <= 1'b1;
    step(5);
  endtask

  // Every section, with an occasional idle cycle in between
  task automatic send_config();
    bit [255:0] sections[34];
    build_sections(sections);
    for (int i = 0; i < 34; i++) begin
      cfg_valid <= 1'b1;
      cfg_index <= i < 32 ? 7'(i) : (i == 32 ? OMQ_CFG_DESC_LO : OMQ_CFG_DESC_HI);
      cfg_data  <= sections[i];
      step(1);
      if (chance(10)) begin
        cfg_valid <= 1'b0;
        cfg_data  <= rand256();
        step($urandom_range(1, 3));
      end
    end
    cfg_valid <= 1'b0;
    cfg_index <= '0;
    cfg_data  <= '0;
  endtask

  // The mode is steady for four cycles before the start and stays until the
  // next one, as omq_cmd drives it
  task automatic pulse_start(input bit [3:0] mode);
    phase_mode  <= mode;
    phase_side  <= view_side;
    phase_spill <= spill_on;
    step(4);
    phase_start <= 1'b1;
    step(1);
    phase_start <= 1'b0;
  endtask

  task automatic pulse_flush();
    phase_flush <= 1'b1;
    step(1);
    phase_flush <= 1'b0;
  endtask

  // Control request, its beats are expected from the handshake on
  task automatic ctl_request(input longint unsigned addr, input int bytes);
    int count;
    int waited;
    count = ctl_req_count;

    // Two nonblocking writes of one variable from a resumed task can land in
    // the wrong order in this simulator, so raise valid one step after the
    // previous request's clear
    #0.01;
    ctl_req_valid <= 1'b1;
    ctl_req_addr  <= addr[47:0];
    ctl_req_bytes <= 12'(bytes);
    waited = 0;
    do begin
      step(1);
      waited++;
    end while (ctl_req_count == count && waited < IDLE_LIMIT);
    if (ctl_req_count == count)
      fail($sformatf(
           "control request 0x%0h of %0d bytes not accepted in %0d cycles (%0d beats open)",
           addr,
           bytes,
           IDLE_LIMIT,
           exp_ctl.size()
           ));
    ctl_req_valid <= 1'b0;
    ctl_req_addr  <= 48'(rand256());
    ctl_req_bytes <= 12'($urandom);
  endtask

  function automatic void ctl_accepted(input longint unsigned addr, input int bytes);
    ctl_req_count++;
    ctl_ranges.push_back('{addr, addr + bytes});
    for (int i = 0; i < bytes / 32; i++) begin
      ctl_beat_t       beat;
      longint unsigned beat_addr;
      beat_addr = addr + 32 * i;
      beat.data = tb_mem.exists(beat_addr >> 5) ? tb_mem[beat_addr>>5] : '0;
      beat.resp = err_lookup(beat_addr, 32, 1'b0);
      beat.last = i == bytes / 32 - 1;
      exp_ctl.push_back(beat);
    end
  endfunction

  // Wait for the phase to end (kind 0) or for the flush ack (kind 1). The
  // watchdog fires when no handshake or pulse is seen for IDLE_LIMIT cycles.
  function automatic bit phase_ended(input int kind);
    if (kind == 0) return done_count != 0 || err_count != 0;
    return ack_count != 0;
  endfunction

  task automatic wait_phase(input string what, input int kind);
    longint unsigned seen;
    longint unsigned since;
    seen  = progress;
    since = cycle;
    do begin
      step(1);
      if (progress != seen) begin
        seen  = progress;
        since = cycle;
      end else if (cycle - since > IDLE_LIMIT) begin
        fail($sformatf(
             "%s: no progress for %0d cycles, %0d batch beats and %0d string slots left, %0d reads outstanding (%s)",
             what,
             IDLE_LIMIT,
             exp_bat.size(),
             exp_str.size(),
             outstanding,
             job_text()
             ));
        return;
      end
    end while (!phase_ended(
        kind
    ));
  endtask

  task automatic wait_ctl_drained();
    longint unsigned seen;
    longint unsigned since;
    seen  = progress;
    since = cycle;
    while (exp_ctl.size() != 0) begin
      step(1);
      if (progress != seen) begin
        seen  = progress;
        since = cycle;
      end else if (cycle - since > IDLE_LIMIT) begin
        fail($sformatf(
             "control read: no progress for %0d cycles, %0d beats left", IDLE_LIMIT, exp_ctl.size()
             ));
        exp_ctl.delete();
        return;
      end
    end
  endtask

  // Memory and stream conditions
  task automatic set_knobs(input int style);
    case (style)
      0: begin
        bat_ready_pct      = 100;
        str_ready_pct      = 100;
        ctl_ready_pct      = 100;
        u_mem.rd_latency   = 200;
        u_mem.reorder      = !$test$plusargs("INORDER");
        u_mem.interleave   = !$test$plusargs("INORDER");
        u_mem.ar_stall_pct = 0;
        u_mem.r_gap_pct    = 0;
      end
      1: begin
        bat_ready_pct      = 100;
        str_ready_pct      = 100;
        ctl_ready_pct      = 100;
        u_mem.rd_latency   = 8;
        u_mem.reorder      = 1'b0;
        u_mem.interleave   = 1'b0;
        u_mem.ar_stall_pct = 0;
        u_mem.r_gap_pct    = 0;
      end
      default: begin
        int pick[4] = '{100, 70, 35, 10};
        bat_ready_pct      = pick[$urandom_range(3)];
        str_ready_pct      = pick[$urandom_range(3)];
        ctl_ready_pct      = pick[$urandom_range(3)];
        u_mem.rd_latency   = $urandom_range(3) == 0 ? 200 : $urandom_range(1, 60);
        u_mem.reorder      = $urandom_range(3) != 0;
        u_mem.interleave   = $urandom_range(1);
        u_mem.ar_stall_pct = $urandom_range(3) == 0 ? 0 : $urandom_range(60);
        u_mem.r_gap_pct    = $urandom_range(1) == 0 ? 0 : $urandom_range(40);
      end
    endcase
  endtask

  // ==========================================================================
  // Job runs
  // ==========================================================================

  // Job description from the test, memory from the generator
  task automatic set_job(input int ncols, input int unsigned rows);
    job_ncols     = ncols;
    job_rows      = rows;
    job_like_col  = -1;
    job_like_oper = OMQ_CMP_LIKE;
    str_style     = 0;
    str_first_max = 600;
    str_const_len = 8;
    str_down_pct  = 0;
    for (int c = 0; c < 8; c++) begin
      job_type[c]     = OMQ_TYPE_INT64;
      job_nullable[c] = 1'b0;
      null_style[c]   = $urandom_range(3);
    end
  endtask

  function automatic void random_types(input int ncols, input int null_pct);
    for (int c = 0; c < ncols; c++) begin
      job_type[c]     = 4'($urandom_range(7));
      job_nullable[c] = chance(null_pct);
    end
  endfunction

  // Job block into memory and read back through the control port
  task automatic fetch_job_block();
    bit [255:0] sections[34];
    build_sections(sections);
    for (int i = 0; i < 32; i++) tb_mem[(job_block_addr>>5)+i] = sections[i];
    ctl_ranges.delete();
    ctl_request(job_block_addr, 1024);
    if (chance(50)) ctl_request(job_block_addr + 32 * $urandom_range(30), 64);
    wait_ctl_drained();
  endtask

  // Configuration, scan and the checks at its end
  task automatic do_scan(input string name, input bit keep_memory, input bit measure);
    int              errors_at_start;
    longint unsigned beats_base;
    longint unsigned slots_base;
    errors_at_start = errors;
    if (!keep_memory) gen_memory();
    build_expected();
    if (fetch_block) fetch_job_block();
    if (measure) begin
      bw_regions.delete();
      foreach (regions[i])
      bw_regions.push_back('{regions[i].first << 7, (regions[i].last - regions[i].first) << 7});
      u_mem.bw_start();
    end
    beats_base = bat_beats;
    slots_base = str_slots;
    bat_base   = bat_beats;
    compare_on = 1'b1;
    rec_phase_reset();
    send_config();
    step($urandom_range(1, 3));
    pulse_start(scan_mode);
    wait_phase({name, " scan"}, 0);
    step(2);
    if (done_count == 1) begin
      if (ahead_expected && !ahead_seen)
        fail($sformatf("%s: the offsets block of offset[ROWS_A] was not read ahead", name));
      foreach (regions[i])
      if (regions[i].needed && regions[i].next != regions[i].last)
        fail($sformatf(
             "%s: %s read %0d of %0d blocks",
             name,
             regions[i].name,
             regions[i].next - regions[i].first,
             regions[i].last - regions[i].first
             ));
    end
    if (exp_bat.size() != 0 || exp_str.size() != 0)
      fail($sformatf(
           "%s: %0d batch beats and %0d string slots never sent (%s)",
           name,
           exp_bat.size(),
           exp_str.size(),
           job_text()
           ));
    if (err_count != 0) fail($sformatf("%s: rd_err code %02h on a clean job", name, err_code_seen));
    $display("%s %s: %0d batch beats, %0d string slots, %0s", name, job_text(),
             bat_beats - beats_base, str_slots - slots_base,
             errors == errors_at_start ? "ok" : "MISMATCH");

    // A phase that never ended is flushed so that the next job can run
    if (done_count == 0) do_flush({name, " recovery"});
  endtask

  // Flush, then check the drain
  task automatic do_flush(input string name);
    compare_on = 1'b0;
    pulse_flush();
    wait_phase({name, " flush"}, 1);
    step(4);
    if (ack_count != 1) fail($sformatf("%s: %0d acks for one flush", name, ack_count));
    if (outstanding != 0)
      fail($sformatf("%s: %0d reads outstanding after the ack", name, outstanding));
    if (!u_mem.idle()) fail($sformatf("%s: memory still holds reads after the ack", name));
    if (ar_after_flush != 0) $display("%s: %0d reads issued after the flush", name, ar_after_flush);
    exp_bat.delete();
    exp_str.delete();
    for (int c = 0; c < 16; c++) exp_rec[c].delete();
    rec_expected = rec_count - rec_first_base_total;
    compare_on   = 1'b1;
  endtask

  // ==========================================================================
  // Merge passes
  // ==========================================================================

  function automatic void rec_phase_reset();
    rec_first_base_total = rec_count;
    rec_first_base       = rec_count;
    rec_expected         = 0;
    rec_prev_group       = 0;
    pool_grants          = 0;
    pool_faults          = 0;
    pool_repeats         = 0;
    spare_grants         = 0;
    pool_worst           = 0;
    region_ctx.delete();
    ar_history.delete();
    for (int c = 0; c < 16; c++) begin
      exp_rec[c].delete();
      run_ars[c]        = 0;
      run_freed[c]      = 0;
      run_pops[c]       = 0;
      run_blocks[c]     = 0;
      run_last_pop[c]   = -1;
      run_last_ar[c]    = -1;
      run_pool_floor[c] = -1;
    end
  endfunction

  // Runs of min_recs to max_recs records in groups of up to group runs. A
  // run starts on a 128-byte boundary and may end inside a block, whose other
  // records are filled but never sent.
  function automatic void gen_merge(input int runs, input int group, input int min_recs,
                                    input int max_recs);
    tb_mem.delete();
    alloc_reset();
    mrg_addr.delete();
    mrg_bytes.delete();
    mrg_groups.delete();
    regions.delete();
    for (int r = 0; r < runs; r++) begin
      longint unsigned bytes;
      bytes = 32 * longint'($urandom_range(min_recs, max_recs));
      mrg_bytes.push_back(bytes);
      mrg_addr.push_back(alloc(bytes));
      fill_blocks(mrg_addr[r], bytes);
      add_region($sformatf("run %0d", r), mrg_addr[r], bytes, 1'b1);
    end
    for (int left = runs; left > 0; left -= group)
    mrg_groups.push_back(left < group ? left : group);
  endfunction

  // Consumer order of one group. Random keys interleave the runs at random,
  // and equal keys drain one run after the other.
  function automatic void build_pop_order(input int first_run, input int count);
    int order[$];
    for (int k = 0; k < count; k++)
    for (longint unsigned i = 0; i < mrg_bytes[first_run+k] / 32; i++) order.push_back(k);
    if (pop_mode == POP_SHUFFLE) order.shuffle();
    foreach (order[i]) pop_order.push_back(order[i]);
  endfunction

  task automatic wait_group_popped(input string name);
    longint unsigned seen;
    longint unsigned since;
    seen  = progress;
    since = cycle;
    while (rec_popped < rec_expected + rec_pop_base && err_count == 0 && !mrg_stop) begin
      step(1);
      if (progress != seen) begin
        seen  = progress;
        since = cycle;
      end else if (cycle - since > IDLE_LIMIT) begin
        fail($sformatf(
             "%s: no progress for %0d cycles with %0d records unsent and %0d reads outstanding",
             name,
             IDLE_LIMIT,
             rec_expected - (rec_count - rec_first_base_total),
             outstanding
             ));
        return;
      end
    end
  endtask

  task automatic send_entry(input int idx, input longint unsigned addr,
                            input longint unsigned bytes, input bit last, input bit is_end);
    int              taken;
    longint unsigned seen;
    longint unsigned since;
    taken = ctx_taken;
    seen  = progress;
    #0.01;
    ctx_valid <= 1'b1;
    ctx_idx   <= 4'(idx);
    ctx_addr  <= 48'(addr);
    ctx_bytes <= 38'(bytes);
    ctx_last  <= last;
    ctx_end   <= is_end;
    since = cycle;
    do begin
      step(1);
      if (progress != seen) begin
        seen  = progress;
        since = cycle;
      end
    end while (ctx_taken == taken && err_count == 0 && !mrg_stop && cycle - since < IDLE_LIMIT);
    if (ctx_taken == taken && err_count == 0 && !mrg_stop)
      fail($sformatf("context entry %0d not taken, no progress for %0d cycles", idx, IDLE_LIMIT));
    ctx_valid <= 1'b0;
    ctx_idx   <= 4'($urandom);
    ctx_addr  <= 48'(rand256());
    ctx_bytes <= 38'(rand256());
    ctx_last  <= 1'($urandom);
    ctx_end   <= 1'b0;
  endtask

  // Groups in order, each sent once the consumer has popped the group
  // before, unless mrg_early offers it at once
  task automatic do_merge(input string name, input bit measure);
    int              errors_at_start;
    int              first_run;
    longint unsigned recs;
    errors_at_start = errors;
    recs            = 0;
    ahead_expected  = 1'b0;
    foreach (mrg_bytes[r]) recs += mrg_bytes[r] / 32;
    rec_phase_reset();
    for (int r = 0; r < mrg_addr.size(); r++) region_ctx.push_back(-1);
    rec_pop_base = rec_popped;
    compare_on   = 1'b1;
    send_config();
    step($urandom_range(1, 3));
    pulse_start(spill_on ? spill_mode : OMQ_MODE_MERGE);
    mrg_stop    = 1'b0;
    mrg_flushed = 1'b0;
    if (mrg_flush_after > 0) begin
      fork
        begin
          for (int k = 0; k < mrg_flush_after && done_count == 0; k++) step(1);
          mrg_stop = 1'b1;
          do_flush({name, " mid-merge"});
          $display("%s: flushed %0d cycles into the pass, %0d of %0d records sent", name,
                   mrg_flush_after, rec_count - rec_first_base_total, recs);
          mrg_flushed = 1'b1;
        end
      join_none
    end
    step($urandom_range(0, 5));
    first_run = 0;
    foreach (mrg_groups[g]) begin
      if (!mrg_early) wait_group_popped(name);
      if (err_count != 0 || mrg_stop) break;
      rec_prev_group = rec_expected;
      for (int k = 0; k < mrg_groups[g]; k++) begin
        longint unsigned count;
        count = mrg_bytes[first_run+k] / 32;
        for (longint unsigned i = 0; i < count; i++)
        exp_rec[k].push_back('{tb_mem[(mrg_addr[first_run+k]>>5)+i], i == count - 1});
        rec_expected += count;
        region_ctx[first_run+k] = k;
      end
      build_pop_order(first_run, mrg_groups[g]);
      if (measure && g == 0) rec_first_base = rec_count;
      for (int k = 0; k < mrg_groups[g] && err_count == 0 && !mrg_stop; k++) begin
        send_entry(k, mrg_addr[first_run+k], mrg_bytes[first_run+k], k == mrg_groups[g] - 1, 1'b0);
        if (chance(20)) step($urandom_range(1, 6));
      end
      first_run += mrg_groups[g];
    end
    if (err_count == 0 && !mrg_stop) send_entry(0, 0, 0, 1'b0, 1'b1);
    if (mrg_flush_after > 0) begin
      wait (mrg_flushed);
      mrg_flush_after = 0;
      step(2);
      return;
    end
    wait_phase({name, " merge"}, 0);
    step(2);
    if (done_count == 1) begin
      foreach (regions[i])
      if (regions[i].next != regions[i].last)
        fail($sformatf(
             "%s: %s read %0d of %0d blocks",
             name,
             regions[i].name,
             regions[i].next - regions[i].first,
             regions[i].last - regions[i].first
             ));
      if (rec_count - rec_first_base_total != recs)
        fail($sformatf("%s: %0d of %0d records sent", name, rec_count - rec_first_base_total, recs
             ));
    end
    if (err_count != 0 && !mrg_expect_err)
      fail($sformatf("%s: rd_err code %02h on a clean pass", name, err_code_seen));
    if (pool_faults != 0)
      fail($sformatf(
           "%s: %0d of %0d pool tags went to a run far above the fewest",
           name,
           pool_faults,
           pool_grants
           ));
    if (pool_repeats != 0)
      fail($sformatf(
           "%s: %0d of %0d pool tags went to a run not popped since its last",
           name,
           pool_repeats,
           pool_grants
           ));
    $display(
        "%s: %0d runs in %0d groups, %0d records, %0d pool tags (%0d spare) at most %0d above the fewest, %0s",
        name, mrg_addr.size(), mrg_groups.size(), recs, pool_grants, spare_grants, pool_worst,
        errors == errors_at_start ? "ok" : "MISMATCH");
    if (done_count == 0 && !mrg_expect_err) do_flush({name, " recovery"});
  endtask

  // Every job step runs in one process, so that each step is elaborated
  // once. Verilator inlines tasks at every call site otherwise.
  localparam int RUN_SCAN = 1;
  localparam int RUN_PREPARE = 2;
  localparam int RUN_START = 3;
  localparam int RUN_FLUSH = 4;
  localparam int RUN_MERGE = 5;

  int    run_kind;
  string run_name;
  bit    run_keep;
  bit    run_measure;
  bit    run_go;

  initial begin
    run_go = 1'b0;
    forever begin
      wait (run_go);
      case (run_kind)
        RUN_SCAN:  do_scan(run_name, run_keep, run_measure);
        RUN_PREPARE: begin
          gen_memory();
          build_expected();
        end
        RUN_START: begin
          compare_on = 1'b1;
          rec_phase_reset();
          send_config();
          step(2);
          pulse_start(scan_mode);
        end
        RUN_FLUSH: do_flush(run_name);
        RUN_MERGE: do_merge(run_name, run_measure);
        default:   fail("unknown job step");
      endcase
      run_go = 1'b0;
    end
  end

  task automatic run_step(input int kind, input string name, input bit keep, input bit measure);
    run_kind    = kind;
    run_name    = name;
    run_keep    = keep;
    run_measure = measure;
    run_go      = 1'b1;
    wait (!run_go);
  endtask

  task automatic run_scan(input string name, input bit keep_memory = 1'b0,
                          input bit measure = 1'b0);
    run_step(RUN_SCAN, name, keep_memory, measure);
  endtask

  task automatic prepare_job();
    run_step(RUN_PREPARE, "", 1'b0, 1'b0);
  endtask

  task automatic start_scan();
    run_step(RUN_START, "", 1'b0, 1'b0);
  endtask

  task automatic run_merge(input string name, input bit measure = 1'b0);
    run_step(RUN_MERGE, name, 1'b0, measure);
  endtask

  task automatic flush_and_check(input string name);
    run_step(RUN_FLUSH, name, 1'b0, 1'b0);
  endtask

  `include "tb_rd_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    job_like_col = -1;
    compare_on   = 1'b1;
    fetch_block  = 1'b0;
    reset_release();
    run_test(test);
    step(20);
    if (!u_mem.idle()) fail("memory holds reads at the end of the test");
    if (u_axi_chk.fail_count + u_bat_chk.fail_count + u_str_chk.fail_count +
        u_ctl_chk.fail_count != 0)
      fail("protocol checker failures");
    errors += tb_errors;
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
