// ============================================================================
// tb_gate.v : reset and filter job on synthesized netlists
// ============================================================================

`timescale 1ns / 1ps

module tb_gate;

  `include "omq_regs.vh"

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam integer RESET_CYCLES = 10;
  localparam integer SETTLE_CYCLES = 8;
  localparam integer MEM_LINES = 4096;
  localparam integer AW_DEPTH = 64;
  localparam integer LITE_TIMEOUT = 2000;

  reg     [ 8*16-1:0] test_name;
  reg     [8*256-1:0] job_dir;
  integer             max_cycles;
  integer             errors;
  integer             cycle;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  reg                 clk;
  reg                 rst_n;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  wire [  5:0] m_axi_awid;
  wire [ 47:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire         m_axi_awvalid;
  reg          m_axi_awready;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  reg          m_axi_wready;
  reg  [  5:0] m_axi_bid;
  reg  [  1:0] m_axi_bresp;
  reg          m_axi_bvalid;
  wire         m_axi_bready;
  wire [  5:0] m_axi_arid;
  wire [ 47:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire         m_axi_arvalid;
  reg          m_axi_arready;
  reg  [  5:0] m_axi_rid;
  reg  [255:0] m_axi_rdata;
  reg  [  1:0] m_axi_rresp;
  reg          m_axi_rlast;
  reg          m_axi_rvalid;
  wire         m_axi_rready;
  reg  [ 11:0] s_axil_awaddr;
  reg  [  2:0] s_axil_awprot;
  reg          s_axil_awvalid;
  wire         s_axil_awready;
  reg  [ 31:0] s_axil_wdata;
  reg  [  3:0] s_axil_wstrb;
  reg          s_axil_wvalid;
  wire         s_axil_wready;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_bvalid;
  reg          s_axil_bready;
  reg  [ 11:0] s_axil_araddr;
  reg  [  2:0] s_axil_arprot;
  reg          s_axil_arvalid;
  wire         s_axil_arready;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         s_axil_rvalid;
  reg          s_axil_rready;
  wire         irq;
  reg          qreqn;
  wire         qacceptn;
  wire         qdeny;
  wire         qactive;

  omq_top u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .irq           (irq),
    .qreqn         (qreqn),
    .qacceptn      (qacceptn),
    .qdeny         (qdeny),
    .qactive       (qactive)
  );

  always @(posedge clk) cycle <= cycle + 1;

  task error;
    input [8*160-1:0] text;
    begin
      errors = errors + 1;
      $display("ERROR %0t %0s", $time, text);
    end
  endtask

  // ==========================================================================
  // Unknown outputs
  // ==========================================================================

  // Every control output of the block, and the outputs of the unit netlist
  // under test (gate_unit.vh, written for each part), must be known. WLAST
  // is only reported, because it belongs to the W payload and is defined
  // only with WVALID.
  reg          checking;
  reg [4095:0] reported;

  task check_known;
    input integer index;
    input value;
    input [8*64-1:0] name;
    begin
      if (value !== 1'b0 && value !== 1'b1 && !reported[index]) begin
        reported[index] = 1'b1;
        errors          = errors + 1;
        $display("ERROR %0t %0s is %b", $time, name, value);
      end
    end
  endtask

  task note_known;
    input integer index;
    input value;
    input [8*64-1:0] name;
    begin
      if (value !== 1'b0 && value !== 1'b1 && !reported[index]) begin
        reported[index] = 1'b1;
        $display("note %0t %0s is unknown (payload)", $time, name);
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check_known(0, m_axi_awvalid, "m_axi_awvalid");
      check_known(1, m_axi_wvalid, "m_axi_wvalid");
      check_known(2, m_axi_bready, "m_axi_bready");
      check_known(3, m_axi_arvalid, "m_axi_arvalid");
      check_known(4, m_axi_rready, "m_axi_rready");
      check_known(5, s_axil_awready, "s_axil_awready");
      check_known(6, s_axil_wready, "s_axil_wready");
      check_known(7, s_axil_bvalid, "s_axil_bvalid");
      check_known(8, s_axil_arready, "s_axil_arready");
      check_known(9, s_axil_rvalid, "s_axil_rvalid");
      check_known(10, irq, "irq");
      check_known(11, qacceptn, "qacceptn");
      check_known(12, qdeny, "qdeny");
      check_known(13, qactive, "qactive");
      note_known(14, m_axi_wlast, "m_axi_wlast");
      `include "gate_unit.vh"
    end
  end

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Lines are found by search, which costs little next to a gate-level cycle
  reg     [ 63:0] mem_key    [0:MEM_LINES-1];
  reg     [255:0] mem_data   [0:MEM_LINES-1];
  reg     [ 31:0] mem_written[0:MEM_LINES-1];
  integer         mem_count;

  function integer mem_find;
    input [63:0] key;
    integer i;
    begin
      mem_find = -1;
      for (i = 0; i < mem_count; i = i + 1) if (mem_key[i] == key) mem_find = i;
    end
  endfunction

  function [255:0] mem_read;
    input [63:0] key;
    integer index;
    begin
      index    = mem_find(key);
      mem_read = index < 0 ? 256'd0 : mem_data[index];
    end
  endfunction

  task mem_write;
    input [63:0] key;
    input [255:0] data;
    input [31:0] strobe;
    integer index;
    integer b;
    begin
      index = mem_find(key);
      if (index < 0) begin
        if (mem_count == MEM_LINES) begin
          error("memory model full");
          index = 0;
        end else begin
          index              = mem_count;
          mem_count          = mem_count + 1;
          mem_key[index]     = key;
          mem_data[index]    = 256'd0;
          mem_written[index] = 32'd0;
        end
      end
      for (b = 0; b < 32; b = b + 1)
      if (strobe[b]) begin
        mem_data[index][b*8+:8] = data[b*8+:8];
        mem_written[index][b]   = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // AXI4 slave
  // ==========================================================================

  // Reads are served one burst at a time, in order. Writes take their
  // address first, and the beats of a burst wait for it.
  reg     [ 5:0] rd_id;
  reg     [47:0] rd_addr;
  reg     [ 7:0] rd_left;
  reg            rd_busy;
  reg     [ 5:0] aw_id   [0:AW_DEPTH-1];
  reg     [47:0] aw_addr [0:AW_DEPTH-1];
  integer        aw_head;
  integer        aw_tail;
  reg     [47:0] wr_addr;
  reg     [ 5:0] b_id    [0:AW_DEPTH-1];
  integer        b_head;
  integer        b_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy       <= 1'b0;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rlast   <= 1'b0;
      m_axi_rid     <= 6'd0;
      m_axi_rdata   <= 256'd0;
      m_axi_rresp   <= 2'd0;
    end else begin
      if (m_axi_rvalid && m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        if (m_axi_rlast) rd_busy <= 1'b0;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        rd_id         <= m_axi_arid;
        rd_addr       <= m_axi_araddr;
        rd_left       <= m_axi_arlen;
        rd_busy       <= 1'b1;
        m_axi_arready <= 1'b0;
      end else if (!rd_busy && !m_axi_arready) m_axi_arready <= 1'b1;
      if (rd_busy && (!m_axi_rvalid || m_axi_rready) && !(m_axi_rvalid && m_axi_rlast)) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= rd_id;
        m_axi_rdata  <= mem_read({16'd0, rd_addr} >> 5);
        m_axi_rresp  <= 2'd0;
        m_axi_rlast  <= rd_left == 8'd0;
        rd_addr      <= rd_addr + 48'd32;
        rd_left      <= rd_left - 8'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head       <= 0;
      aw_tail       <= 0;
      b_head        <= 0;
      b_tail        <= 0;
      wr_addr       <= 48'd0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= 6'd0;
      m_axi_bresp   <= 2'd0;
    end else begin
      m_axi_awready <= aw_tail - aw_head < AW_DEPTH - 1;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_id[aw_tail%AW_DEPTH]   <= m_axi_awid;
        aw_addr[aw_tail%AW_DEPTH] <= m_axi_awaddr;
        aw_tail                   <= aw_tail + 1;
      end
      m_axi_wready <= aw_tail != aw_head && !(m_axi_wvalid && m_axi_wready && m_axi_wlast &&
                                              aw_tail == aw_head + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_tail == aw_head) error("W beat without its AW");
        mem_write({16'd0, aw_addr[aw_head%AW_DEPTH] + wr_addr} >> 5, m_axi_wdata, m_axi_wstrb);
        if (m_axi_wlast) begin
          b_id[b_tail%AW_DEPTH] <= aw_id[aw_head%AW_DEPTH];
          b_tail                <= b_tail + 1;
          aw_head               <= aw_head + 1;
          wr_addr               <= 48'd0;
        end else wr_addr <= wr_addr + 48'd32;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        b_head       <= b_head + 1;
      end else if (!m_axi_bvalid && b_head != b_tail) begin
        m_axi_bvalid <= 1'b1;
        m_axi_bid    <= b_id[b_head%AW_DEPTH];
        m_axi_bresp  <= 2'd0;
      end
    end
  end

  // ==========================================================================
  // AXI4-Lite host
  // ==========================================================================

  task lite_write;
    input [11:0] addr;
    input [31:0] data;
    integer waited;
    begin
      @(posedge clk);
      s_axil_awaddr  <= addr;
      s_axil_awvalid <= 1'b1;
      s_axil_wdata   <= data;
      s_axil_wstrb   <= 4'hf;
      s_axil_wvalid  <= 1'b1;
      s_axil_bready  <= 1'b1;
      waited = 0;
      while ((s_axil_awvalid || s_axil_wvalid) && waited < LITE_TIMEOUT) begin
        @(posedge clk);
        if (s_axil_awready) s_axil_awvalid <= 1'b0;
        if (s_axil_wready) s_axil_wvalid <= 1'b0;
        waited = waited + 1;
      end
      while (!(s_axil_bvalid === 1'b1) && waited < LITE_TIMEOUT) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (waited >= LITE_TIMEOUT) error("AXI4-Lite write timed out");
      else if (s_axil_bresp !== 2'b00) error("AXI4-Lite write response not OKAY");
      @(posedge clk);
      s_axil_bready <= 1'b0;
    end
  endtask

  task lite_read;
    input [11:0] addr;
    output [31:0] data;
    integer waited;
    begin
      @(posedge clk);
      s_axil_araddr  <= addr;
      s_axil_arvalid <= 1'b1;
      s_axil_rready  <= 1'b1;
      waited = 0;
      while (s_axil_arvalid && waited < LITE_TIMEOUT) begin
        @(posedge clk);
        if (s_axil_arready) s_axil_arvalid <= 1'b0;
        waited = waited + 1;
      end
      while (!(s_axil_rvalid === 1'b1) && waited < LITE_TIMEOUT) begin
        @(posedge clk);
        waited = waited + 1;
      end
      data = s_axil_rdata;
      if (waited >= LITE_TIMEOUT) error("AXI4-Lite read timed out");
      @(posedge clk);
      s_axil_rready <= 1'b0;
    end
  endtask

  // ==========================================================================
  // Reset from an unknown state
  // ==========================================================================

  // rst_n goes from X to 0 at 1 ns, so its falling edge reaches every
  // asynchronous reset. Every other input holds its idle value from time 0.
  task reset_block;
    integer i;
    begin
      rst_n          = 1'bx;
      qreqn          = 1'b1;
      s_axil_awaddr  = 12'd0;
      s_axil_awprot  = 3'd0;
      s_axil_awvalid = 1'b0;
      s_axil_wdata   = 32'd0;
      s_axil_wstrb   = 4'd0;
      s_axil_wvalid  = 1'b0;
      s_axil_bready  = 1'b0;
      s_axil_araddr  = 12'd0;
      s_axil_arprot  = 3'd0;
      s_axil_arvalid = 1'b0;
      s_axil_rready  = 1'b0;
      m_axi_awready  = 1'b0;
      m_axi_wready   = 1'b0;
      m_axi_bid      = 6'd0;
      m_axi_bresp    = 2'd0;
      m_axi_bvalid   = 1'b0;
      m_axi_arready  = 1'b0;
      m_axi_rid      = 6'd0;
      m_axi_rdata    = 256'd0;
      m_axi_rresp    = 2'd0;
      m_axi_rlast    = 1'b0;
      m_axi_rvalid   = 1'b0;
      #1 rst_n = 1'b0;
      for (i = 0; i < RESET_CYCLES; i = i + 1) begin
        @(posedge clk);
        if (i == 2) checking = 1'b1;
      end

      // Quiet outputs in reset
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
          s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
        error("AXI4-Lite ready or valid not low in reset");
      if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0)
        error("AXI4 valid not low in reset");
      if (m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0)
        error("RREADY or BREADY not low in reset");
      if (irq !== 1'b0 || qacceptn !== 1'b0 || qdeny !== 1'b0 || qactive !== 1'b0)
        error("irq, qacceptn, qdeny or qactive not low in reset");

      #0.5 rst_n = 1'b1;
      repeat (SETTLE_CYCLES) @(posedge clk);
      if (qacceptn !== 1'b1) error("qacceptn not high after reset with qreqn high");
    end
  endtask

  // ==========================================================================
  // Filter job
  // ==========================================================================

  // The job and its expected image come from the reference model
  // (tb_gate_gen.sv). Every expected byte must be written with its value,
  // and no byte outside them and the don't-care regions may be written.
  reg     [ 63:0] ring_base;
  reg     [ 63:0] ring_cmpl;
  integer         ring_log2;
  integer         mem_lines;
  integer         exp_lines;
  integer         dontcare_lines;
  reg     [ 63:0] exp_key        [0:MEM_LINES-1];
  reg     [255:0] exp_data       [0:MEM_LINES-1];
  reg     [ 31:0] exp_mask       [0:MEM_LINES-1];
  reg     [ 63:0] dontcare_base  [0:MEM_LINES-1];
  reg     [ 63:0] dontcare_size  [0:MEM_LINES-1];
  integer         mismatches;

  task open_job_file;
    input [8*32-1:0] name;
    output integer fd;
    reg [8*300-1:0] path;
    begin
      $sformat(path, "%0s/%0s", job_dir, name);
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("ERROR cannot open %0s/%0s", job_dir, name);
        $display("TEST FAILED");
        $finish(1);
      end
    end
  endtask

  task load_job;
    integer         fd;
    integer         count;
    integer         i;
    reg     [ 63:0] key;
    reg     [255:0] data;
    begin
      open_job_file("job.txt", fd);
      count = $fscanf(
          fd,
          "%h %d %h %d %d %d",
          ring_base,
          ring_log2,
          ring_cmpl,
          mem_lines,
          exp_lines,
          dontcare_lines
      );
      $fclose(fd);
      if (count != 6 || mem_lines > MEM_LINES || exp_lines > MEM_LINES ||
          dontcare_lines > MEM_LINES || exp_lines == 0) begin
        $display("ERROR job.txt unreadable or too large");
        $display("TEST FAILED");
        $finish(1);
      end

      open_job_file("mem.hex", fd);
      for (i = 0; i < mem_lines; i = i + 1) begin
        if ($fscanf(fd, "%h %h", key, data) != 2) error("mem.hex short");
        mem_key[i]     = key;
        mem_data[i]    = data;
        mem_written[i] = 32'd0;
      end
      mem_count = mem_lines;
      $fclose(fd);

      open_job_file("exp.hex", fd);
      for (i = 0; i < exp_lines; i = i + 1)
      if ($fscanf(fd, "%h %h %h", exp_key[i], exp_data[i], exp_mask[i]) != 3)
        error("exp.hex short");
      $fclose(fd);

      open_job_file("dontcare.hex", fd);
      for (i = 0; i < dontcare_lines; i = i + 1)
      if ($fscanf(fd, "%h %h", dontcare_base[i], dontcare_size[i]) != 2)
        error("dontcare.hex short");
      $fclose(fd);
    end
  endtask

  function dont_care;
    input [63:0] addr;
    integer i;
    begin
      dont_care = 1'b0;
      for (i = 0; i < dontcare_lines; i = i + 1)
      if (addr >= dontcare_base[i] && addr < dontcare_base[i] + dontcare_size[i]) dont_care = 1'b1;
    end
  endfunction

  function expected_byte;
    input [63:0] key;
    input integer b;
    integer i;
    begin
      expected_byte = 1'b0;
      for (i = 0; i < exp_lines; i = i + 1)
      if (exp_key[i] == key && exp_mask[i][b]) expected_byte = 1'b1;
    end
  endfunction

  task check_image;
    integer i;
    integer b;
    integer index;
    integer expected;
    begin
      mismatches = 0;
      expected   = 0;
      for (i = 0; i < exp_lines; i = i + 1) begin
        index = mem_find(exp_key[i]);
        for (b = 0; b < 32; b = b + 1)
        if (exp_mask[i][b] && !dont_care(exp_key[i] * 32 + b)) begin
          expected = expected + 1;
          if (index < 0 || !mem_written[index][b] ||
              mem_data[index][b*8+:8] !== exp_data[i][b*8+:8]) begin
            if (mismatches < 16)
              $display(
                  "ERROR byte 0x%0h: expected %02h seen %02h%0s",
                  exp_key[i] * 32 + b,
                  exp_data[i][b*8+:8],
                  index < 0 ? 8'h00 : mem_data[index][b*8+:8],
                  index >= 0 && mem_written[index][b] ? "" : " (not written)"
              );
            mismatches = mismatches + 1;
          end
        end
      end
      for (i = 0; i < mem_count; i = i + 1)
      for (b = 0; b < 32; b = b + 1)
      if (mem_written[i][b] && !expected_byte(
              mem_key[i], b
          ) && !dont_care(
              mem_key[i] * 32 + b
          )) begin
        if (mismatches < 16)
          $display("ERROR byte 0x%0h written outside the expected bytes", mem_key[i] * 32 + b);
        mismatches = mismatches + 1;
      end
      errors = errors + mismatches;
      $display("image: %0d bytes expected, %0d mismatches", expected, mismatches);
    end
  endtask

  task run_job;
    reg     [11:0] ring;
    reg     [31:0] data;
    integer        waited;
    begin
      load_job;
      ring = OMQ_REG_RING_BASE;
      lite_write(ring + OMQ_RING_BASE_LO, ring_base[31:0]);
      lite_write(ring + OMQ_RING_BASE_HI, {16'd0, ring_base[47:32]});
      lite_write(ring + OMQ_RING_SIZE, ring_log2);
      lite_write(ring + OMQ_RING_HEAD, 32'd0);
      lite_write(ring + OMQ_RING_TAIL, 32'd0);
      lite_write(ring + OMQ_RING_CMPL_LO, ring_cmpl[31:0]);
      lite_write(ring + OMQ_RING_CMPL_HI, {16'd0, ring_cmpl[47:32]});
      lite_write(ring + OMQ_RING_CTRL, 32'd1);
      lite_write(OMQ_REG_INT_ENABLE, 32'hff);
      lite_write(OMQ_REG_CTRL, 32'd1);
      lite_write(ring + OMQ_RING_TAIL, 32'd1);
      $display("job posted at cycle %0d", cycle);

      waited = 0;
      while (irq !== 1'b1 && waited < max_cycles) begin
        @(posedge clk);
        waited = waited + 1;
      end
      if (irq !== 1'b1) error("no interrupt from the job");
      else $display("interrupt at cycle %0d", cycle);

      lite_read(OMQ_REG_INT_STATUS, data);
      if (data !== 32'h1) begin
        errors = errors + 1;
        $display("ERROR INT_STATUS 0x%08h, expected 0x00000001", data);
      end
      lite_read(ring + OMQ_RING_HEAD, data);
      if (data !== 32'h1) begin
        errors = errors + 1;
        $display("ERROR ring 0 HEAD 0x%08h, expected 0x00000001", data);
      end
      repeat (20) @(posedge clk);
      check_image;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    errors    = 0;
    cycle     = 0;
    checking  = 1'b0;
    reported  = 4096'd0;
    mem_count = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset";
    if (!$value$plusargs("JOB=%s", job_dir)) job_dir = ".";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 20000;
    $display("test %0s", test_name);

    reset_block;
    $display("reset released, outputs checked to cycle %0d", cycle);
    if (test_name == "job") run_job;
    else if (test_name != "reset") error("unknown test");

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $finish(1);
    end
  end

endmodule
