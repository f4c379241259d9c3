// ============================================================================
// tb_top.sv : top-level testbench of omq_top
// ============================================================================

`timescale 1ns / 1ps

module tb_top;

  import omq_ref_pkg::*;
  import omq_gen_pkg::*;
  import omq_tb_pkg::*;

`include "omq_stream.vh"

  // Build constants
  localparam bit [31:0] CAPS = 32'h0000_007F;
  localparam longint unsigned WIN_BASE = 64'h0000_1000_0000;
  localparam longint unsigned WIN_BYTES = 64'h0000_4000_0000;
  localparam real BW_TARGET = 90.0;

  // Clock and reset
  logic clk       = 1'b0;
  logic rst_n     = 1'b1;
  bit   settled   = 1'b0;
  wire  bfm_rst_n = rst_n && settled;

  always #1.25 clk = ~clk;

  // Power-on reset. The design first runs a few cycles from its random
  // initial state with assertions off and the models held in reset, so that
  // its reset synchronizer is deasserted and the falling rst_n reaches every
  // flop as an edge. A synchronizer that starts at zero would otherwise hold
  // the rest of the design at its random state until the first clock edge.
  initial begin
    $assertoff(0, tb_top.u_dut);
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    settled        = 1'b1;
    u_qch.checking = 1'b1;
    $asserton(0, tb_top.u_dut);
  end

  // ==========================================================================
  // Design and models
  // ==========================================================================

  wire [  5:0] m_axi_awid;
  wire [ 47:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire         m_axi_awvalid;
  wire         m_axi_awready;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_wready;
  wire [  5:0] m_axi_bid;
  wire [  1:0] m_axi_bresp;
  wire         m_axi_bvalid;
  wire         m_axi_bready;
  wire [  5:0] m_axi_arid;
  wire [ 47:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire         m_axi_arvalid;
  wire         m_axi_arready;
  wire [  5:0] m_axi_rid;
  wire [255:0] m_axi_rdata;
  wire [  1:0] m_axi_rresp;
  wire         m_axi_rlast;
  wire         m_axi_rvalid;
  wire         m_axi_rready;
  wire [ 11:0] s_axil_awaddr;
  wire [  2:0] s_axil_awprot;
  wire         s_axil_awvalid;
  wire         s_axil_awready;
  wire [ 31:0] s_axil_wdata;
  wire [  3:0] s_axil_wstrb;
  wire         s_axil_wvalid;
  wire         s_axil_wready;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_bvalid;
  wire         s_axil_bready;
  wire [ 11:0] s_axil_araddr;
  wire [  2:0] s_axil_arprot;
  wire         s_axil_arvalid;
  wire         s_axil_arready;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         s_axil_rvalid;
  wire         s_axil_rready;
  wire         irq;
  wire         qreqn;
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

  omq_axi_mem_bfm u_mem (
    .clk          (clk),
    .rst_n        (bfm_rst_n),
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

  omq_host_bfm u_host (
    .clk           (clk),
    .rst_n         (rst_n),
    .irq           (irq),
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
    .s_axil_rready (s_axil_rready)
  );

  omq_qch_bfm u_qch (
    .clk     (clk),
    .rst_n   (rst_n),
    .qreqn   (qreqn),
    .qacceptn(qacceptn),
    .qdeny   (qdeny),
    .qactive (qactive)
  );

  // ==========================================================================
  // Monitors
  // ==========================================================================

  longint unsigned cycle;
  longint unsigned max_cycles = 2_000_000;
  int unsigned     since_reset;
  bit              run_seen;

  // Record writes, in the order their AW is accepted
  typedef struct {
    int              ring;
    int unsigned     slot;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    bit [5:0]        id;
  } record_event_t;

  record_event_t   record_events       [$];
  longint unsigned ar_count;
  longint unsigned r_count;
  longint unsigned aw_count;
  longint unsigned b_count;
  bit              check_reads_drained;

  function automatic int cmpl_ring(input longint unsigned addr);
    for (int r = 0; r < 4; r++)
    if (addr >= u_host.ring_cmpl[r] &&
          addr < u_host.ring_cmpl[r] + 32 * (longint'(1) << u_host.ring_log2[r]))
      return r;
    return -1;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk or negedge bfm_rst_n) begin
    if (!bfm_rst_n) begin
      ar_count <= 0;
      r_count  <= 0;
      aw_count <= 0;
      b_count  <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        int ring;
        ring = cmpl_ring(m_axi_awaddr);
        if (ring >= 0) begin
          record_event_t entry;
          entry.ring     = ring;
          entry.slot     = (m_axi_awaddr - u_host.ring_cmpl[ring]) / 32;
          entry.aw_cycle = cycle;
          entry.b_cycle  = 0;
          entry.id       = m_axi_awid;
          record_events.push_back(entry);
          if (m_axi_awlen != 0)
            tb_error($sformatf(
                     "completion record write at 0x%0h has AWLEN %0d", m_axi_awaddr, m_axi_awlen));
          if (aw_count != b_count)
            tb_error(
                $sformatf(
                "completion record AW issued with %0d write responses missing", aw_count - b_count
                ));
          if (check_reads_drained && ar_count != r_count)
            tb_error($sformatf(
                     "completion record AW issued with %0d reads outstanding", ar_count - r_count));
        end
        aw_count <= aw_count + 1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_count <= b_count + 1;
        for (int i = record_events.size() - 1; i >= 0; i--)
        if (record_events[i].id == m_axi_bid && record_events[i].b_cycle == 0) begin
          record_events[i].b_cycle = cycle;
          break;
        end
      end
      if (m_axi_arvalid && m_axi_arready) ar_count <= ar_count + 1;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) r_count <= r_count + 1;
    end
  end

  // Quiet outputs through reset and the Q-channel stopped state
  always @(posedge clk) begin
    if (!bfm_rst_n) begin
      since_reset <= 0;
      run_seen    <= 1'b0;
    end else begin
      if (since_reset < 3) since_reset <= since_reset + 1;
      if (qacceptn) run_seen <= 1'b1;
    end
    if (settled && (!rst_n || since_reset < 2)) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        tb_error("AXI4-Lite ready or valid high during reset");
      if (m_axi_awvalid || m_axi_wvalid || m_axi_arvalid) tb_error("AXI4 valid high during reset");
      if (irq) tb_error("irq high during reset");
    end
    if (bfm_rst_n && !run_seen && !qacceptn &&
        ((s_axil_awvalid && s_axil_awready) || (s_axil_wvalid && s_axil_wready) ||
         (s_axil_arvalid && s_axil_arready)))
      tb_error("AXI4-Lite transfer accepted before the Q-channel reached run");
  end

  // A reset that finds the Q-channel in run, request or denied must reset the
  // controller too (Interface Specification, section 9.1), which then drives
  // QREQn low. The block alone may be reset only while stopped or exiting.
  logic rst_n_q;
  logic qch_live_q;

  always @(posedge clk) begin
    if (settled && rst_n_q && !rst_n && qch_live_q && qreqn)
      tb_error("reset in run, request or denied without the Q-channel controller (QREQn high)");
    rst_n_q    <= rst_n;
    qch_live_q <= qacceptn || qdeny;
  end

  // Key stream and table reads of the PROBE phase. cmd_phase_mode reads
  // PROBE from before the phase starts until the next job sets its first
  // phase, so counting while it reads PROBE takes in the whole phase.
  longint unsigned probe_rows;
  longint unsigned probe_first;
  longint unsigned probe_last;
  longint unsigned probe_reads;
  bit              probe_seen;
  wire             probe_phase = u_dut.cmd_phase_mode == OMQ_MODE_PROBE;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_rows  <= 0;
      probe_first <= 0;
      probe_last  <= 0;
      probe_reads <= 0;
      probe_seen  <= 1'b0;
    end else begin
      if (probe_phase && u_dut.hsh_key_valid && u_dut.hsh_key_ready && u_dut.hsh_key_lanes != 0)
      begin
        if (!probe_seen) probe_first <= cycle;
        probe_seen <= 1'b1;
        probe_last <= cycle;
        probe_rows <= probe_rows + $countones(u_dut.hsh_key_lanes);
      end
      if (probe_phase) probe_reads <= probe_reads + $countones(u_dut.u_tbl.tbl_bank_rd);
    end
  end

  // Key stream into omq_agg in AGGREGATE, counted by lanes. The mode reads
  // AGGREGATE from before the phase starts until GROUP_OUT is set up.
  longint unsigned agg_rows;
  longint unsigned agg_first;
  longint unsigned agg_last;
  bit              agg_seen;
  wire             agg_phase = u_dut.cmd_phase_mode == OMQ_MODE_AGGREGATE;
  wire             agg_take = agg_phase && u_dut.u_agg.hsh_key_valid_i &&
                              u_dut.u_agg.agg_key_ready_o;
  wire             agg_take_rows = agg_take && u_dut.u_agg.hsh_key_lanes_i != 0;
  wire [1:0]       agg_lanes = agg_take ? 2'($countones(u_dut.u_agg.hsh_key_lanes_i)) : 2'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      agg_rows  <= 0;
      agg_first <= 0;
      agg_last  <= 0;
      agg_seen  <= 1'b0;
    end else if (agg_take_rows) begin
      if (!agg_seen) agg_first <= cycle;
      agg_seen <= 1'b1;
      agg_last <= cycle;
      agg_rows <= agg_rows + agg_lanes;
    end
  end

  // Cycles lost in the first AGGREGATE after reset, by cause. A cycle in
  // which omq_agg is ready and the key stream offers nothing is lost
  // upstream. The loss up to the first transfer after the table sweep is
  // put down to the sweep. A two-row transfer takes two cycles of the group
  // cache, so a count taken at a transfer runs to the cycle after it.
  // agg_split_lost is taken at the transfer that reaches agg_split_rows.
  longint unsigned agg_sweep_cycles;
  longint          agg_sweep_lost;
  bit              agg_sweep_taken;
  longint unsigned agg_starved;
  longint unsigned agg_split_rows;
  longint          agg_split_lost;
  bit              agg_split_seen;
  bit              agg_ended;
  wire             agg_window = agg_phase && !agg_ended && (agg_seen || agg_take_rows);

  always @(posedge clk) begin
    if (!rst_n) begin
      agg_sweep_cycles <= 0;
      agg_sweep_lost   <= 0;
      agg_sweep_taken  <= 1'b0;
      agg_starved      <= 0;
      agg_split_lost   <= 0;
      agg_split_seen   <= 1'b0;
      agg_ended        <= 1'b0;
    end else if (agg_window) begin
      if (u_dut.tbl_busy) agg_sweep_cycles <= agg_sweep_cycles + 1;
      if (agg_take_rows && !u_dut.tbl_busy && agg_sweep_cycles != 0 && !agg_sweep_taken) begin
        agg_sweep_taken <= 1'b1;
        agg_sweep_lost  <= longint'(cycle - agg_first) - longint'(agg_rows);
      end
      if (!u_dut.tbl_busy && u_dut.u_agg.agg_key_ready_o && !u_dut.u_agg.hsh_key_valid_i)
        agg_starved <= agg_starved + 1;
      if (agg_take_rows && !agg_split_seen && agg_rows + agg_lanes >= agg_split_rows) begin
        agg_split_seen <= 1'b1;
        agg_split_lost <= longint'(cycle - (agg_seen ? agg_first : cycle) + 2) -
                          longint'(agg_rows + agg_lanes);
      end
      if (agg_take && u_dut.u_agg.hsh_key_last_i) agg_ended <= 1'b1;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      tb_error($sformatf("watchdog: test ran past %0d cycles", max_cycles));
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Test state
  // ==========================================================================

  string          test_name;
  int unsigned    seed;
  omq_mem_t       exp_data;
  omq_mask_t      exp_mask;
  omq_region_t    dontcare  [$];
  omq_region_t    used      [$];
  omq_gen_knobs_t knobs;
  bit [31:0]      model_caps = CAPS;

  typedef struct {
    int              ring;
    int unsigned     index;
    int unsigned     slot;
    longint unsigned desc_addr;
    byte unsigned    status;
    longint unsigned rows_out;
    string           text;
  } job_t;

  job_t        jobs        [$];
  int unsigned head_seen;
  string       numpy_check;
  string       numpy_groupby;
  string       dump_dir;

  function automatic longint unsigned ring_base_addr(input int ring);
    return 64'h0000_0001_0000_0000 * ring + 64'h0000_0010_0000;
  endfunction

  function automatic longint unsigned ring_cmpl_addr(input int ring);
    return ring_base_addr(ring) + 64'h0000_0008_0000;
  endfunction

  function automatic void expect_clear();
    exp_data.delete();
    exp_mask.delete();
    dontcare.delete();
    wr_log_clear();
    record_events.delete();
  endfunction

  // Descriptor address of the next job of a ring
  function automatic longint unsigned next_desc(input int ring);
    return u_host.desc_addr(ring, u_host.ring_tail[ring]);
  endfunction

  // Expectation of the job whose descriptor sits at the tail slot
  function automatic void expect_job(input int ring, input string text, output job_t job);
    job.ring      = ring;
    job.index     = u_host.ring_tail[ring];
    job.slot      = u_host.ring_slot(ring, job.index);
    job.desc_addr = u_host.desc_addr(ring, job.index);
    job.text      = text;
    omq_ref_run(tb_mem, job.desc_addr, ring, job.slot, u_host.ring_cmpl[ring], model_caps,
                exp_data, exp_mask, dontcare, job.status, job.rows_out);
    u_host.ring_tail[ring] = (u_host.ring_tail[ring] + 1) & 16'hffff;
    jobs.push_back(job);
  endfunction

  // Record of a job against its expectation
  function automatic void check_record(input job_t job);
    longint unsigned key;
    key = (u_host.ring_cmpl[job.ring] + 32 * job.slot) >> 5;
    if (!exp_data.exists(key)) return;
    if (!tb_mem.exists(key) || tb_mem[key] != exp_data[key])
      tb_error($sformatf(
               "ring %0d index %0d: record %064h, expected %064h (status %02h rows %0d) job: %s",
               job.ring,
               job.index,
               tb_mem.exists(
                   key
               ) ? tb_mem[key] : 256'h0,
               exp_data[key],
               job.status,
               job.rows_out,
               job.text
               ));
  endfunction

  // ==========================================================================
  // Common sequences
  // ==========================================================================

  // The Q-channel controller is reset with the block and drives QREQn low,
  // so a reset taken in run follows Interface Specification, section 9.1, and
  // the block leaves it stopped
  task automatic reset_dut(input int unsigned cycles = 10);
    rst_n       <= 1'b0;
    u_qch.qreqn <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Reset in run, request or denied. The Q-channel controller and the memory
  // model are reset with the block, and the controller drives QREQn low in
  // its own reset. With release_high the controller leaves its reset first
  // and raises QREQn two cycles in, so the block leaves its reset for run.
  task automatic reset_with_qch(input int unsigned cycles, input bit release_high);
    rst_n       <= 1'b0;
    u_qch.qreqn <= 1'b0;
    repeat (2) @(posedge clk);
    if (release_high) u_qch.qreqn <= 1'b1;
    repeat (cycles > 2 ? cycles - 2 : 0) @(posedge clk);
    if (!u_mem.idle()) tb_error("memory model still busy in reset");
    rst_n <= 1'b1;
  endtask

  // Reset, reach run, enable interrupts and set up the four rings
  task automatic bring_up(input int unsigned log2 = 8, input bit run = 1'b1);
    bit ok;
    reset_dut();
    u_qch.to_run(ok);
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), log2, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    if (run) u_host.write32(OMQ_REG_CTRL, 32'h1);
  endtask

  function automatic void knobs_default();
    knobs           = omq_gen_default_knobs();
    knobs.win_base  = WIN_BASE;
    knobs.win_bytes = WIN_BYTES;
  endfunction

  // Wait until every ring has run all its posted jobs
  task automatic wait_drain(input longint unsigned limit = 1_000_000);
    longint unsigned        start;
    bit              [31:0] head;
    bit                     done;
    start = cycle;
    do begin
      done = 1'b1;
      for (int r = 0; r < 4; r++) begin
        u_host.read32(u_host.ring_reg(r, OMQ_RING_HEAD), head);
        if (((head ^ u_host.ring_tail[r]) & ((1 << u_host.ring_log2[r]) - 1)) != 0) done = 1'b0;
      end
      if (!done) u_host.wait_cycles(50);
    end while (!done && cycle - start < limit);
    if (!done) tb_error($sformatf("jobs still pending after %0d cycles", limit));
    u_host.wait_cycles(20);
  endtask

  // Compare every record and the whole written image
  function automatic int check_jobs(input string tag);
    int              mismatches;
    int              first    = tb_errors;
    longint unsigned expected = 0;
    int unsigned     ok_jobs  = 0;
    srt_mutate();
    foreach (jobs[i]) begin
      check_record(jobs[i]);
      if (jobs[i].status == OMQ_ST_OK) ok_jobs++;
      if (jobs[i].status == OMQ_ST_OK) omq_ref_canon(tb_mem, jobs[i].desc_addr, jobs[i].rows_out);
    end
    foreach (exp_mask[k]) expected += $countones(exp_mask[k]);
    mismatches = check_image(tag, exp_data, exp_mask, dontcare);
    $display("%s: %0d jobs (%0d OK), %0d bytes expected, %0d bytes written, %0d errors", tag,
             jobs.size(), ok_jobs, expected, tb_wr_bytes, tb_errors - first);
    return tb_errors - first;
  endfunction

  task automatic clear_done();
    bit [31:0] status;
    u_host.read32(OMQ_REG_INT_STATUS, status);
    u_host.write32(OMQ_REG_INT_STATUS, status);
  endtask

  // Random stalls and reordering on every channel
  task automatic memory_stress(input int unsigned pct);
    u_mem.ar_stall_pct = pct;
    u_mem.aw_stall_pct = pct;
    u_mem.w_stall_pct  = pct;
    u_mem.r_gap_pct    = pct;
    u_mem.b_gap_pct    = pct;
    u_mem.reorder      = pct != 0;
    u_mem.interleave   = pct != 0;
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_sort_tests.svh"
  `include "tb_top_part_tests.svh"
  `include "tb_top_pwr_tests.svh"
  `include "tb_top_pwr2_tests.svh"
  `include "tb_top_like_tests.svh"
  `include "tb_top_like_dir_tests.svh"
  `include "tb_top_flt_tests.svh"
  `include "tb_top_ring_tests.svh"
  `include "tb_top_fault_tests.svh"
  `include "tb_top_err_tests.svh"
  `include "tb_top_bounds_tests.svh"
  `include "tb_top_review_tests.svh"
  `include "tb_top_status_tests.svh"
  `include "tb_top_jobstart_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "registers";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("NUMPY_CHECK=%s", numpy_check)) numpy_check = "dv/numpy/check_filter.py";
    if (!$value$plusargs("DUMP_DIR=%s", dump_dir)) dump_dir = "build/dump";
    if (!$value$plusargs("NUMPY_GROUPBY=%s", numpy_groupby))
      numpy_groupby = "dv/numpy/check_groupby.py";
    void'($urandom(seed));
    omq_gen_seed(seed);
    knobs_default();
    $display("test %s seed %0d", test_name, seed);
    wait (settled);

    case (test_name)
      "registers":       test_registers();
      "filter_directed": test_filter_directed();
      "filter_random":   test_filter_random();
      "rings":           test_rings();
      "abort":           test_abort();
      "abort_commit":    test_abort_commit();
      "cmpl_error":      test_cmpl_error();
      "rw_errors":       test_rw_errors();
      "reset":           test_reset();
      "qchannel":        test_qchannel();
      "acceptance":      test_acceptance();
      "bw_int64_null":   test_bandwidth("int64_null", 0, 100.0);
      "bw_eight_null":   test_bandwidth("eight_null", 1, 100.0);
      "bw_eight_int32":  test_bandwidth("eight_int32", 2, 100.0);
      "bw_four_int16":   test_bandwidth("four_int16", 3, 100.0);
      "bw_eight_int8":   test_bandwidth("eight_int8", 4, 100.0);
      "bw_one_int8":     test_bandwidth("one_int8", 5, 25.0);
      "capacity_sweep":  test_capacity_sweep();
      "qchannel_sweep":  test_qchannel_sweep();
      "join_inner":      test_join_random(OMQ_JOIN_INNER);
      "join_left":       test_join_random(OMQ_JOIN_LEFT);
      "join_semi":       test_join_random(OMQ_JOIN_SEMI);
      "join_anti":       test_join_random(OMQ_JOIN_ANTI);
      "join_directed":   test_join_directed();
      "join_reset":      test_join_reset();
      "join_epoch":      test_join_epoch();
      "join_errors":     test_join_errors();
      "join_abort":      test_join_abort();
      "join_probe_rate": test_join_probe("rate", 0);
      "join_probe_half": test_join_probe("half", 50);
      "groupby_one":          test_groupby_one();
      "groupby_distinct":     test_groupby_distinct();
      "groupby_full":         test_groupby_full();
      "groupby_keys":         test_groupby_keys();
      "groupby_nulls":        test_groupby_nulls();
      "groupby_dec_overflow": test_groupby_dec_overflow();
      "groupby_min_sum":      test_groupby_min_sum();
      "groupby_burst":        test_groupby_burst();
      "groupby_collide":      test_groupby_collide();
      "groupby_alternate":    test_groupby_alternate();
      "groupby_random":       test_groupby_random();
      "groupby_overflow":     test_groupby_overflow();
      "groupby_capacity":     test_groupby_capacity();
      "groupby_malformed":    test_groupby_malformed();
      "groupby_abort":        test_groupby_abort();
      "groupby_rderr":        test_groupby_errors(1'b0);
      "groupby_wrerr":        test_groupby_errors(1'b1);
      "groupby_reset":        test_groupby_reset();
      "groupby_rate_one":     test_groupby_rate("one", 1);
      "groupby_rate_1k":      test_groupby_rate("1k", 1000);
      "groupby_rate_8k":      test_groupby_rate("8k", 8000);
      "like_smoke":           test_like_smoke();
      "like_lag":             test_like_lag();
      "like_rings":           test_like_rings();
      "like_groupby_restart": test_like_groupby_restart();
      default:
      if (part_test_known(test_name)) test_part_named(test_name);
      else if (pwr_test_known(test_name)) test_pwr_named(test_name);
      else if (pwr2_test_known(test_name)) test_pwr2_named(test_name);
      else if (like_test_known(test_name)) test_like_named(test_name);
      else if (flt_test_known(test_name)) test_flt_named(test_name);
      else if (ring_test_known(test_name)) test_ring_named(test_name);
      else if (fault_test_known(test_name)) test_fault_named(test_name);
      else if (err_test_known(test_name)) test_err_named(test_name);
      else if (bounds_test_known(test_name)) test_bounds_named(test_name);
      else if (review_test_known(test_name)) test_review_named(test_name);
      else if (status_test_known(test_name)) test_status_named(test_name);
      else if (jobstart_test_known(test_name)) test_jobstart_named(test_name);
      else test_sort_named(test_name);
    endcase

    repeat (10) @(posedge clk);
    $display("memory: %0d read bursts, %0d write bursts, %0d W beats ahead of their AW (%0d with AWVALID low)",
             u_mem.rd_bursts, u_mem.wr_bursts, u_mem.w_ahead, u_mem.w_ahead_no_aw);
    if (tb_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", tb_errors);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

endmodule
