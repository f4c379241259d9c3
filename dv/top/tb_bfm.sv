// ============================================================================
// tb_bfm.sv : self-test of the bus-functional models
// ============================================================================

`timescale 1ns / 1ps

module tb_bfm;

  import omq_ref_pkg::*;
  import omq_tb_pkg::*;

  logic clk   = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  // AXI4 master side
  logic [  5:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic         awvalid;
  wire          awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  wire          wready;
  wire  [  5:0] bid;
  wire  [  1:0] bresp;
  wire          bvalid;
  logic         bready;
  logic [  5:0] arid;
  logic [ 47:0] araddr;
  logic [  7:0] arlen;
  logic         arvalid;
  wire          arready;
  wire  [  5:0] rid;
  wire  [255:0] rdata;
  wire  [  1:0] rresp;
  wire          rlast;
  wire          rvalid;
  logic         rready;

  omq_axi_mem_bfm u_mem (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (awid),
    .m_axi_awaddr (awaddr),
    .m_axi_awlen  (awlen),
    .m_axi_awsize (3'd5),
    .m_axi_awburst(2'b01),
    .m_axi_awcache(4'b0011),
    .m_axi_awprot (3'b000),
    .m_axi_awvalid(awvalid),
    .m_axi_awready(awready),
    .m_axi_wdata  (wdata),
    .m_axi_wstrb  (wstrb),
    .m_axi_wlast  (wlast),
    .m_axi_wvalid (wvalid),
    .m_axi_wready (wready),
    .m_axi_bid    (bid),
    .m_axi_bresp  (bresp),
    .m_axi_bvalid (bvalid),
    .m_axi_bready (bready),
    .m_axi_arid   (arid),
    .m_axi_araddr (araddr),
    .m_axi_arlen  (arlen),
    .m_axi_arsize (3'd5),
    .m_axi_arburst(2'b01),
    .m_axi_arcache(4'b0011),
    .m_axi_arprot (3'b000),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_rid    (rid),
    .m_axi_rdata  (rdata),
    .m_axi_rresp  (rresp),
    .m_axi_rlast  (rlast),
    .m_axi_rvalid (rvalid),
    .m_axi_rready (rready)
  );

  // AXI4-Lite register stub
  wire  [11:0] l_awaddr;
  wire         l_awvalid;
  logic        l_awready;
  wire  [31:0] l_wdata;
  wire  [ 3:0] l_wstrb;
  wire         l_wvalid;
  logic        l_wready;
  logic        l_bvalid;
  wire         l_bready;
  wire  [11:0] l_araddr;
  wire         l_arvalid;
  logic        l_arready;
  logic [31:0] l_rdata;
  logic        l_rvalid;
  wire         l_rready;
  logic [31:0] stub_regs [4];
  logic        stub_aw;
  logic        stub_w;
  logic [11:0] stub_addr;
  logic [31:0] stub_data;
  logic [ 3:0] stub_strb;
  logic        irq;

  omq_host_bfm u_host (
    .clk           (clk),
    .rst_n         (rst_n),
    .irq           (irq),
    .s_axil_awaddr (l_awaddr),
    .s_axil_awprot (),
    .s_axil_awvalid(l_awvalid),
    .s_axil_awready(l_awready),
    .s_axil_wdata  (l_wdata),
    .s_axil_wstrb  (l_wstrb),
    .s_axil_wvalid (l_wvalid),
    .s_axil_wready (l_wready),
    .s_axil_bresp  (2'b00),
    .s_axil_bvalid (l_bvalid),
    .s_axil_bready (l_bready),
    .s_axil_araddr (l_araddr),
    .s_axil_arprot (),
    .s_axil_arvalid(l_arvalid),
    .s_axil_arready(l_arready),
    .s_axil_rdata  (l_rdata),
    .s_axil_rresp  (2'b00),
    .s_axil_rvalid (l_rvalid),
    .s_axil_rready (l_rready)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_awready <= 1'b0;
      l_wready  <= 1'b0;
      l_bvalid  <= 1'b0;
      l_arready <= 1'b0;
      l_rvalid  <= 1'b0;
      stub_aw   <= 1'b0;
      stub_w    <= 1'b0;
      irq       <= 1'b0;
      for (int i = 0; i < 4; i++) stub_regs[i] <= '0;
    end else begin
      l_awready <= !stub_aw && $urandom_range(1);
      l_wready  <= !stub_w && $urandom_range(1);
      l_arready <= !l_rvalid && !l_arready && $urandom_range(1);
      if (l_awvalid && l_awready) begin
        stub_aw   <= 1'b1;
        stub_addr <= l_awaddr;
        l_awready <= 1'b0;
      end
      if (l_wvalid && l_wready) begin
        stub_w    <= 1'b1;
        stub_data <= l_wdata;
        stub_strb <= l_wstrb;
        l_wready  <= 1'b0;
      end
      if (stub_aw && stub_w && !l_bvalid) begin
        for (int b = 0; b < 4; b++)
        if (stub_strb[b]) stub_regs[stub_addr[3:2]][b*8+:8] <= stub_data[b*8+:8];
        l_bvalid <= 1'b1;
      end
      if (l_bvalid && l_bready) begin
        l_bvalid <= 1'b0;
        stub_aw  <= 1'b0;
        stub_w   <= 1'b0;
      end
      if (l_arvalid && l_arready) begin
        l_rvalid  <= 1'b1;
        l_rdata   <= stub_regs[l_araddr[3:2]];
        l_arready <= 1'b0;
      end
      if (l_rvalid && l_rready) l_rvalid <= 1'b0;
      irq <= stub_regs[3][0];
    end
  end

  // Q-channel stub that denies every request
  logic       qreqn;
  logic       qacceptn;
  logic       qdeny;
  logic [2:0] qsync;

  omq_qch_bfm u_qch (
    .clk     (clk),
    .rst_n   (rst_n),
    .qreqn   (qreqn),
    .qacceptn(qacceptn),
    .qdeny   (qdeny),
    .qactive (1'b0)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qsync    <= '0;
      qacceptn <= 1'b0;
      qdeny    <= 1'b0;
    end else begin
      qsync <= {qsync[1:0], qreqn};
      if (!qacceptn && qsync[2]) qacceptn <= 1'b1;
      if (qacceptn && !qdeny && !qsync[2]) qdeny <= 1'b1;
      if (qdeny && qsync[2]) qdeny <= 1'b0;
    end
  end

  // Master read driver
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned issued;
    bit [1:0]        resp;
  } rd_t;

  rd_t             rd_open [64];
  bit              rd_live [64];
  int unsigned     rd_done;
  int unsigned     rd_errs;
  longint unsigned cyc;

  always @(posedge clk) cyc <= cyc + 1;

  task automatic do_reads(input int unsigned count, input int unsigned min_latency);
    int unsigned issued = 0;
    rd_done = 0;
    fork
      begin
        while (issued < count) begin
          int id;
          id = $urandom_range(63);
          // Valid is dropped only when the next address cannot follow at
          // once. Verilator drops the later of two nonblocking writes to one
          // variable made in one time step by a resumed task.
          if (rd_live[id]) begin
            arvalid <= 1'b0;
            do begin
              @(posedge clk);
              id = $urandom_range(63);
            end while (rd_live[id]);
          end
          arid    <= 6'(id);
          arlen   <= 8'($urandom_range(3));
          araddr  <= 48'({$urandom_range(255), 7'd0});
          arvalid <= 1'b1;
          @(posedge clk);
          while (!arready) @(posedge clk);
          rd_live[id]        = 1'b1;
          rd_open[id].addr   = araddr;
          rd_open[id].len    = arlen;
          rd_open[id].beat   = 0;
          rd_open[id].issued = cyc;
          issued++;
        end
        arvalid <= 1'b0;
      end
      begin
        while (rd_done < count) begin
          rready <= $urandom_range(3) != 0;
          @(posedge clk);
          if (rvalid && rready) begin
            longint unsigned a;
            if (!rd_live[rid]) tb_error($sformatf("R beat for idle id %0d", rid));
            a = rd_open[rid].addr + 32 * rd_open[rid].beat;
            if (rd_open[rid].beat == 0 && cyc - rd_open[rid].issued < min_latency)
              tb_error(
                  $sformatf(
                  "R beat after %0d cycles, latency %0d", cyc - rd_open[rid].issued, min_latency));
            if (rresp != err_lookup(rd_open[rid].addr, (rd_open[rid].len + 1) * 32, 1'b0))
              tb_error($sformatf("RRESP %0d at 0x%0h", rresp, a));
            if (rresp == 2'b00 && rdata != (tb_mem.exists(a >> 5) ? tb_mem[a>>5] : 256'h0))
              tb_error($sformatf("R data mismatch at 0x%0h", a));
            if (rlast != (rd_open[rid].beat == rd_open[rid].len)) tb_error("RLAST misplaced");
            rd_open[rid].beat++;
            if (rlast) begin
              rd_live[rid] = 1'b0;
              rd_done++;
            end
          end
        end
        rready <= 1'b0;
      end
    join
  endtask

  // Master write driver
  task automatic do_writes(input int unsigned count, ref omq_mem_t shadow, ref omq_mask_t wmask);
    int unsigned bs = 0;
    fork
      for (int n = 0; n < count; n++) begin
        longint unsigned a;
        int unsigned     len;
        a   = {$urandom_range(255), 7'd0} + 48'h10000;
        len = $urandom_range(3);
        awid    <= 6'($urandom);
        awaddr  <= 48'(a);
        awlen   <= 8'(len);
        awvalid <= 1'b1;
        @(posedge clk);
        while (!awready) @(posedge clk);
        awvalid <= 1'b0;
        for (int b = 0; b <= len; b++) begin
          bit [255:0] d;
          bit [ 31:0] s;
          d = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
          s = $urandom;
          wdata  <= d;
          wstrb  <= s;
          wlast  <= b == len;
          wvalid <= 1'b1;
          @(posedge clk);
          while (!wready) @(posedge clk);
          if (b == len) wvalid <= 1'b0;
          if (err_lookup(a, (len + 1) * 32, 1'b1) == 2'b00) begin
            bit [255:0] w;
            w = shadow.exists((a >> 5) + b) ? shadow[(a>>5)+b] : '0;
            for (int i = 0; i < 32; i++) if (s[i]) w[i*8+:8] = d[i*8+:8];
            shadow[(a>>5)+b] = w;
          end
          wmask[(a>>5)+b] = (wmask.exists((a >> 5) + b) ? wmask[(a>>5)+b] : 32'h0) | s;
        end
      end
      while (bs < count) begin
        bready <= $urandom_range(1);
        @(posedge clk);
        if (bvalid && bready) bs++;
      end
    join
    bready <= 1'b0;
  endtask

  initial begin
    bit          [31:0] data;
    bit                 ok;
    omq_mem_t           shadow;
    omq_mask_t          wmask;
    omq_mem_t           exp;
    omq_region_t        none   [$];

    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    arvalid = 0;
    rready  = 0;
    awid    = 0;
    awaddr  = 0;
    awlen   = 0;
    wdata   = 0;
    wstrb   = 0;
    wlast   = 0;
    arid    = 0;
    araddr  = 0;
    arlen   = 0;
    for (int i = 0; i < 64; i++) rd_live[i] = 1'b0;
    for (int a = 0; a < 256 * 128; a += 32)
    tb_mem[a>>5] = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    #0.5 rst_n = 1'b0;
    u_qch.checking = 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Host against the stub
    u_qch.to_run(ok);
    for (int i = 0; i < 50; i++) begin
      bit [31:0] v;
      bit [31:0] shadow_reg[4];
      v = $urandom;
      u_host.write32(12'(4 * (i % 3)), v);
      u_host.read32(12'(4 * (i % 3)), data);
      if (data != v) tb_error($sformatf("stub register %0d read %h wrote %h", i % 3, data, v));
    end
    u_host.write32(12'h0, 32'hffff_ffff);
    u_host.write32(12'h0, 32'h0000_0000, 4'b0101);
    u_host.expect32(12'h0, 32'hff00_ff00);
    u_host.write32(12'hc, 32'h1);
    u_host.wait_irq(100, ok);
    if (!ok) tb_error("irq not seen");

    // Q-channel deny
    for (int i = 0; i < 5; i++) begin
      u_qch.request_deny(ok);
      if (!ok) tb_error("deny not seen");
    end

    // In-order reads at the default latency
    do_reads(40, 200);

    // Reordered, interleaved, stalled reads with an error range
    u_mem.rd_latency   = 30;
    u_mem.reorder      = 1;
    u_mem.interleave   = 1;
    u_mem.ar_stall_pct = 30;
    u_mem.r_gap_pct    = 30;
    err_add(48'h2000, 64, 2'b10, 1'b0);
    err_add(48'h4000, 32, 2'b11, 1'b0);
    do_reads(400, 30);

    // Writes with stalls and an error range
    u_mem.aw_stall_pct = 40;
    u_mem.w_stall_pct  = 40;
    u_mem.b_gap_pct    = 40;
    err_add(48'h10800, 128, 2'b10, 1'b1);
    wr_log_clear();
    for (int a = 48'h10000; a < 48'h10000 + 256 * 128; a += 32) begin
      tb_mem[a>>5] = '0;
      shadow[a>>5] = '0;
    end
    do_writes(200, shadow, wmask);
    repeat (100) @(posedge clk);
    foreach (shadow[k]) begin
      exp[k] = shadow[k];
      if (!wmask.exists(k)) wmask[k] = '0;
    end
    void'(check_image("bfm writes", exp, wmask, none));

    // Reset drops everything in flight
    fork
      do_reads(10, 0);
      begin
        repeat (40) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    arvalid <= 1'b0;
    rready  <= 1'b0;
    repeat (3) @(posedge clk);
    if (!u_mem.idle()) tb_error("memory model busy after reset");
    for (int i = 0; i < 64; i++) rd_live[i] = 1'b0;
    rst_n <= 1'b1;
    do_reads(20, 30);

    if (tb_errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    tb_error("watchdog");
    $display("TEST FAILED");
    $fatal(1);
  end

endmodule
