// ============================================================================
// tb_pwr.sv : omq_pwr unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_pwr;

  `include "omq_cfg.vh"
  `include "omq_stream.vh"

  localparam int MAX_PRINTS = 20;

  `define TB_UNIT_NO_CFG
  `include "tb_unit.svh"

  localparam int GATES = OMQ_UNITS + 2;
  localparam int GATE_TBL = OMQ_UNITS;
  localparam int GATE_CMD = OMQ_UNITS + 1;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  logic                  qreqn = 1'b0;
  logic                  lite_awvalid = 1'b0;
  logic                  lite_wvalid = 1'b0;
  logic                  lite_arvalid = 1'b0;
  logic                  arvalid = 1'b0;
  logic                  arready = 1'b0;
  logic                  rvalid = 1'b0;
  logic                  rready = 1'b0;
  logic                  rlast = 1'b0;
  logic                  awvalid = 1'b0;
  logic                  awready = 1'b0;
  logic                  wvalid = 1'b0;
  logic                  bvalid = 1'b0;
  logic                  bready = 1'b0;
  logic                  job = 1'b0;
  logic                  work = 1'b0;
  logic                  run = 1'b0;
  logic                  lite_busy = 1'b0;
  logic                  fetch = 1'b0;
  logic                  cfg_open = 1'b0;
  logic [ OMQ_UNITS-1:0] job_units = '0;
  logic                  phase = 1'b0;
  logic [OMQ_MODE_W-1:0] mode = OMQ_MODE_SCAN;
  logic                  spill = 1'b0;
  logic                  record = 1'b0;
  logic                  start = 1'b0;
  logic                  drain = 1'b0;
  logic                  flush = 1'b0;
  logic                  wr_flush = 1'b0;
  logic [   OMQ_UNITS:0] busy = '0;
  logic [ OMQ_UNITS-1:0] done_in = '0;
  logic [ OMQ_UNITS-1:0] ack_in = '0;
  logic [ OMQ_UNITS-1:0] err_in = '0;

  wire                   qacceptn;
  wire                   qdeny;
  wire                   qactive;
  wire  [ OMQ_UNITS-1:0] done_out;
  wire  [ OMQ_UNITS-1:0] ack_out;
  wire  [ OMQ_UNITS-1:0] err_out;
  wire  [     GATES-1:0] en;
  wire                   qch_run;
  wire                   lite_open;

  omq_pwr u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .qreqn            (qreqn),
    .qacceptn         (qacceptn),
    .qdeny            (qdeny),
    .qactive          (qactive),
    .s_axil_awvalid   (lite_awvalid),
    .s_axil_wvalid    (lite_wvalid),
    .s_axil_arvalid   (lite_arvalid),
    .m_axi_arvalid    (arvalid),
    .m_axi_arready    (arready),
    .m_axi_rvalid     (rvalid),
    .m_axi_rready     (rready),
    .m_axi_rlast      (rlast),
    .m_axi_awvalid    (awvalid),
    .m_axi_awready    (awready),
    .m_axi_wvalid     (wvalid),
    .m_axi_bvalid     (bvalid),
    .m_axi_bready     (bready),
    .cmd_job_i        (job),
    .cmd_work_i       (work),
    .cmd_run_i        (run),
    .cmd_lite_busy_i  (lite_busy),
    .cmd_fetch_i      (fetch),
    .cmd_cfg_open_i   (cfg_open),
    .cmd_job_units_i  (job_units),
    .cmd_phase_i      (phase),
    .cmd_phase_mode_i (mode),
    .cmd_phase_spill_i(spill),
    .cmd_record_i     (record),
    .cmd_phase_start_i(start),
    .cmd_phase_drain_i(drain),
    .cmd_phase_flush_i(flush),
    .cmd_wr_flush_i   (wr_flush),
    .unit_busy_i      (busy),
    .unit_done_i      (done_in),
    .unit_ack_i       (ack_in),
    .unit_err_i       (err_in),
    .pwr_done_o       (done_out),
    .pwr_ack_o        (ack_out),
    .pwr_err_o        (err_out),
    .pwr_en_o         (en),
    .pwr_qch_run_o    (qch_run),
    .pwr_lite_open_o  (lite_open)
  );

  // ==========================================================================
  // Reference of the enables and the Q-channel
  // ==========================================================================

  typedef enum logic [1:0] {
    M_STOPPED,
    M_RUN,
    M_REQUEST,
    M_DENIED
  } qch_t;

  qch_t                    m_state;
  logic        [     11:0] m_wait;
  logic        [      1:0] m_sync;
  logic        [GATES-1:0] m_en;
  logic        [GATES-1:0] m_reason_q;
  int                      m_rd_out;
  int                      m_wr_out;
  int unsigned             accepts;
  int unsigned             denies;

  // Units of each mode as listed in the Microarchitecture, section 7.2
  function automatic logic [OMQ_UNITS:0] takes_part(input logic [OMQ_MODE_W-1:0] m, input logic s);
    logic [OMQ_UNITS:0] u = '0;
    case (m)
      OMQ_MODE_SCAN: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = 1;
        u[OMQ_UNIT_WR]   = 1;
        u[OMQ_UNIT_LIKE] = 1;
      end
      OMQ_MODE_BUILD_A: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = !s;
        u[OMQ_UNIT_HSH]  = 1;
        u[OMQ_UNIT_JOIN] = 1;
        u[OMQ_UNIT_PART] = s;
        u[GATE_TBL]      = 1;
      end
      OMQ_MODE_BUILD_B: begin
        u[OMQ_UNIT_JOIN] = 1;
        u[GATE_TBL]      = 1;
      end
      OMQ_MODE_PROBE: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = !s;
        u[OMQ_UNIT_WR]   = 1;
        u[OMQ_UNIT_HSH]  = 1;
        u[OMQ_UNIT_JOIN] = 1;
        u[OMQ_UNIT_PART] = s;
        u[GATE_TBL]      = 1;
      end
      OMQ_MODE_AGGREGATE: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = !s;
        u[OMQ_UNIT_LIKE] = !s;
        u[OMQ_UNIT_HSH]  = 1;
        u[OMQ_UNIT_AGG]  = 1;
        u[OMQ_UNIT_PART] = s;
        u[GATE_TBL]      = 1;
      end
      OMQ_MODE_GROUP_OUT: begin
        u[OMQ_UNIT_WR]  = 1;
        u[OMQ_UNIT_AGG] = 1;
        u[GATE_TBL]     = 1;
      end
      OMQ_MODE_RUN_GEN: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = 1;
        u[OMQ_UNIT_WR]   = 1;
        u[OMQ_UNIT_LIKE] = 1;
        u[OMQ_UNIT_SRT]  = 1;
      end
      OMQ_MODE_MERGE: begin
        u[OMQ_UNIT_RD]  = 1;
        u[OMQ_UNIT_WR]  = 1;
        u[OMQ_UNIT_SRT] = 1;
      end
      OMQ_MODE_HISTOGRAM: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = 1;
        u[OMQ_UNIT_LIKE] = 1;
        u[OMQ_UNIT_HSH]  = 1;
        u[OMQ_UNIT_PART] = 1;
      end
      OMQ_MODE_SCATTER: begin
        u[OMQ_UNIT_RD]   = 1;
        u[OMQ_UNIT_FLT]  = 1;
        u[OMQ_UNIT_WR]   = 1;
        u[OMQ_UNIT_LIKE] = 1;
        u[OMQ_UNIT_HSH]  = 1;
        u[OMQ_UNIT_PART] = 1;
      end
      default: u = '0;
    endcase
    return u;
  endfunction

  // From a phase flush until the write flush, omq_wr is clocked
  logic m_wr_flush_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_wr_flush_wait <= 1'b0;
    else if (wr_flush || !phase) m_wr_flush_wait <= 1'b0;
    else if (flush) m_wr_flush_wait <= 1'b1;
  end

  function automatic logic [GATES-1:0] reasons();
    logic [  GATES-1:0] r = '0;
    logic [OMQ_UNITS:0] used;
    used = {job_units[OMQ_UNIT_JOIN] | job_units[OMQ_UNIT_AGG], job_units};
    if (cfg_open) r[OMQ_UNITS-1:0] = job_units;
    if (phase) r[OMQ_UNITS:0] |= takes_part(mode, spill) & used;
    r[OMQ_UNITS:0] |= busy;
    if (fetch) r[OMQ_UNIT_RD] = 1'b1;
    if (record || m_wr_flush_wait || wr_flush) r[OMQ_UNIT_WR] = 1'b1;
    r[GATE_CMD] = lite_awvalid | lite_wvalid | lite_arvalid | lite_busy | job | (work & run);
    return r;
  endfunction

  function automatic bit burst_out();
    return m_rd_out != 0 || m_wr_out != 0 || arvalid || awvalid || wvalid;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    qch_t next;
    if (!rst_n) begin
      m_state    <= M_STOPPED;
      m_wait     <= '0;
      m_sync     <= '0;
      m_en       <= '0;
      m_reason_q <= '0;
      m_rd_out   <= 0;
      m_wr_out   <= 0;
    end else begin
      next = m_state;
      case (m_state)
        M_RUN:   if (!m_sync[1]) next = M_REQUEST;
        M_REQUEST: begin
          if (m_sync[1]) next = M_RUN;
          else if (job || work) next = M_DENIED;
          else if (m_wait == 12'hfff && lite_busy && !burst_out()) next = M_DENIED;
          else if (!lite_busy && !burst_out()) next = M_STOPPED;
        end
        default: if (m_sync[1]) next = M_RUN;
      endcase
      if (m_state == M_REQUEST && next == M_STOPPED) accepts++;
      if (m_state == M_REQUEST && next == M_DENIED) denies++;
      m_wait     <= (m_state == M_REQUEST) ? (m_wait == 12'hfff ? m_wait : m_wait + 1) : '0;
      m_state    <= next;
      m_sync     <= {m_sync[0], qreqn};
      m_en       <= (next == M_STOPPED) ? '0 : reasons() | m_reason_q;
      m_reason_q <= (next == M_STOPPED) ? '0 : reasons();
      m_rd_out   <= m_rd_out + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      m_wr_out   <= m_wr_out + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  // Done, ack and err: the unit's own while it takes part in the phase,
  // otherwise a pulse one cycle after the start or flush (drain or write
  // flush for omq_wr)
  logic [OMQ_UNITS-1:0] m_take;
  logic                 m_start_q;
  logic                 m_drain_q;
  logic                 m_flush_q;
  logic                 m_wr_flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_take       <= '0;
      m_start_q    <= 1'b0;
      m_drain_q    <= 1'b0;
      m_flush_q    <= 1'b0;
      m_wr_flush_q <= 1'b0;
    end else begin
      if (phase)
        m_take <= takes_part(
            mode, spill
        ) & {job_units[OMQ_UNIT_JOIN] | job_units[OMQ_UNIT_AGG], job_units};
      m_start_q    <= start;
      m_drain_q    <= drain;
      m_flush_q    <= flush;
      m_wr_flush_q <= wr_flush;
    end
  end

  function automatic logic [OMQ_UNITS-1:0] substitute(input logic pulse, input logic wr_pulse);
    logic [OMQ_UNITS-1:0] value = {OMQ_UNITS{pulse}};
    value[OMQ_UNIT_WR] = wr_pulse;
    return value;
  endfunction

  // Outputs against the reference in every cycle
  bit checking = 1'b1;

  always @(negedge clk) begin
    logic [OMQ_UNITS-1:0] want_done;
    logic [OMQ_UNITS-1:0] want_ack;
    want_done = (m_take & done_in) | (~m_take & substitute(m_start_q, m_drain_q));
    want_ack  = (m_take & ack_in) | (~m_take & substitute(m_flush_q, m_wr_flush_q));
    if (checking && rst_n) begin
      if (done_out !== want_done) fail($sformatf("done %b, expected %b", done_out, want_done));
      if (ack_out !== want_ack) fail($sformatf("ack %b, expected %b", ack_out, want_ack));
      if (err_out !== (m_take & err_in)) fail($sformatf("err %b passed", err_out));
    end
  end

  always @(negedge clk) begin
    if (checking && rst_n) begin
      if (en !== m_en) fail($sformatf("enables %b, expected %b", en, m_en));
      if (lite_open !== m_en[GATE_CMD]) fail("pwr_lite_open differs from the cmd enable");
      if (qacceptn !== (m_state != M_STOPPED))
        fail($sformatf("qacceptn %b in reference state %s", qacceptn, m_state.name()));
      if (qdeny !== (m_state == M_DENIED))
        fail($sformatf("qdeny %b in reference state %s", qdeny, m_state.name()));
      if (qch_run !== (m_state == M_RUN || m_state == M_DENIED))
        fail($sformatf("qch_run %b in reference state %s", qch_run, m_state.name()));
      if (m_state == M_STOPPED && en !== '0) fail("enable high while stopped");
    end
  end

  // ==========================================================================
  // Steps of a job
  // ==========================================================================

  task automatic expect_state(input string name, input qch_t state);
    if (m_state != state || qacceptn !== (state != M_STOPPED) || qdeny !== (state == M_DENIED))
      fail($sformatf(
           "%s: state %s, qacceptn %b qdeny %b, expected %s",
           name,
           m_state.name(),
           qacceptn,
           qdeny,
           state.name()
           ));
  endtask

  task automatic expect_en(input string name, input logic [GATES-1:0] want);
    if (en !== want) fail($sformatf("%s: enables %b, expected %b", name, en, want));
  endtask

  function automatic logic [GATES-1:0] gate(input int unit);
    return GATES'(1) << unit;
  endfunction

  // Lets combinational outputs follow an input changed in this time step
  task automatic settle();
    #0.1;
  endtask

  // Reset released just after a rising edge, as omq_rst_sync releases it in
  // the block
  task automatic reset_block(input int cycles = 4);
    rst_n = 1'b0;
    step(cycles);
    @(posedge clk);
    #0.1 rst_n = 1'b1;
    step();
  endtask

  // Exit from STOPPED to RUN
  task automatic exit_stopped();
    qreqn = 1'b1;
    step(3);
    expect_state("exit", M_RUN);
  endtask

  // Request with QREQn low until an accept or a deny
  task automatic request(output bit accepted, input int limit = 10000);
    int n = 0;
    qreqn = 1'b0;
    do begin
      step();
      n++;
    end while (qacceptn && !qdeny && n < limit);
    accepted = !qacceptn;
    if (qacceptn && !qdeny) fail("request got neither accept nor deny");
  endtask

  task automatic withdraw();
    qreqn = 1'b1;
    step(3);
    expect_state("withdraw", M_RUN);
  endtask

  // One phase: S_MODE for four cycles, S_START, run, drain and end
  task automatic run_phase(input logic [OMQ_MODE_W-1:0] m, input logic s, input int cycles);
    logic [  OMQ_UNITS:0] part;
    logic [  OMQ_UNITS:0] used;
    logic [OMQ_UNITS-1:0] substitute;
    used  = {job_units[OMQ_UNIT_JOIN] | job_units[OMQ_UNIT_AGG], job_units};
    part  = takes_part(m, s) & used;
    mode  = m;
    spill = s;
    phase = 1'b1;
    step();
    if ((en & GATES'(part)) !== GATES'(part))
      fail($sformatf("phase %0d: enables %b, units taking part %b", m, en, part));
    step(4);
    start = 1'b1;
    step();
    start      = 1'b0;

    // The substitute done of each unit outside the phase follows the start
    substitute = ~part[OMQ_UNITS-1:0] & ~(OMQ_UNITS'(1) << OMQ_UNIT_WR);
    if (done_out !== substitute)
      fail($sformatf("done after start %b, units taking part %b", done_out, part));
    done_in = part[OMQ_UNITS-1:0];
    settle();
    if (done_out !== (substitute | part[OMQ_UNITS-1:0]))
      fail("done of the units taking part is not passed through");
    step();
    done_in = '0;
    settle();
    if (done_out !== '0) fail($sformatf("substitute done longer than one cycle: %b", done_out));
    step(cycles);
    drain = 1'b1;
    step();
    drain = 1'b0;
    if (done_out[OMQ_UNIT_WR] !== !part[OMQ_UNIT_WR]) fail("wr done after drain");
    step();
    phase = 1'b0;
  endtask

  task automatic run_job(input int opcode_units, input logic [OMQ_MODE_W-1:0] modes[$],
                         input logic spills[$]);
    job   = 1'b1;
    work  = 1'b0;
    fetch = 1'b1;
    step();
    expect_en("fetch", gate(GATE_CMD) | gate(OMQ_UNIT_RD));
    step();
    step(20);
    fetch     = 1'b0;
    cfg_open  = 1'b1;
    job_units = OMQ_UNITS'(opcode_units);
    step(3);
    expect_en("configuration", gate(GATE_CMD) | GATES'(job_units));
    step(40);
    cfg_open = 1'b0;
    step(3);
    expect_en("between windows", gate(GATE_CMD));
    foreach (modes[index]) run_phase(modes[index], spills[index], 30);
    record = 1'b1;
    step(10);
    expect_en("record", gate(GATE_CMD) | gate(OMQ_UNIT_WR));
    record = 1'b0;
    job    = 1'b0;
    step(3);
    expect_en("after the job", '0);
    job_units = '0;
  endtask

  localparam int FILTER_UNITS = (1 << OMQ_UNIT_RD) | (1 << OMQ_UNIT_FLT) | (1 << OMQ_UNIT_WR);
  localparam int JOIN_UNITS = FILTER_UNITS | (1 << OMQ_UNIT_HSH) | (1 << OMQ_UNIT_JOIN);
  localparam int PART_JOIN_UNITS = JOIN_UNITS | (1 << OMQ_UNIT_PART);
  localparam int GROUP_UNITS = FILTER_UNITS | (1 << OMQ_UNIT_HSH) | (1 << OMQ_UNIT_AGG) |
                               (1 << OMQ_UNIT_PART);
  localparam int SORT_UNITS = FILTER_UNITS | (1 << OMQ_UNIT_SRT);

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Each opcode through its windows, with the enables checked every cycle
  task automatic test_jobs();
    exit_stopped();
    step(5);
    expect_en("idle", '0);
    run = 1'b1;
    run_job(FILTER_UNITS, '{OMQ_MODE_SCAN}, '{1'b0});
    run_job(FILTER_UNITS | (1 << OMQ_UNIT_LIKE), '{OMQ_MODE_SCAN}, '{1'b0});
    run_job(JOIN_UNITS, '{OMQ_MODE_BUILD_A, OMQ_MODE_BUILD_B, OMQ_MODE_PROBE}, '{1'b0, 1'b0, 1'b0});
    run_job(PART_JOIN_UNITS,
            '{
                OMQ_MODE_HISTOGRAM,
                OMQ_MODE_SCATTER,
                OMQ_MODE_HISTOGRAM,
                OMQ_MODE_SCATTER,
                OMQ_MODE_BUILD_A,
                OMQ_MODE_BUILD_B,
                OMQ_MODE_PROBE
            },
            '{0, 0, 0, 0, 1, 1, 1});
    run_job(GROUP_UNITS, '{OMQ_MODE_AGGREGATE, OMQ_MODE_GROUP_OUT}, '{1'b0, 1'b0});
    run_job(GROUP_UNITS,
            '{
                OMQ_MODE_AGGREGATE,
                OMQ_MODE_HISTOGRAM,
                OMQ_MODE_SCATTER,
                OMQ_MODE_AGGREGATE,
                OMQ_MODE_GROUP_OUT
            },
            '{0, 0, 0, 1, 1});
    run_job(SORT_UNITS, '{OMQ_MODE_RUN_GEN, OMQ_MODE_MERGE, OMQ_MODE_MERGE}, '{0, 0, 0});

    // A failed fetch uses omq_rd and then omq_wr for its record
    job   = 1'b1;
    fetch = 1'b1;
    step(10);
    fetch  = 1'b0;
    record = 1'b1;
    step(10);
    expect_en("record of a failed fetch", gate(GATE_CMD) | gate(OMQ_UNIT_WR));
    record = 1'b0;
    job    = 1'b0;
    step(3);
    expect_en("idle after a failed fetch", '0);
  endtask

  // Busy holds a gate open outside every window, and an enable stays on for
  // exactly two cycles after its last reason
  task automatic test_busy();
    exit_stopped();
    for (int unit = 0; unit <= OMQ_UNITS; unit++) begin
      busy[unit] = 1'b1;
      step();
      expect_en("busy", gate(unit));
      step($urandom_range(1, 20));
      busy[unit] = 1'b0;
      step();
      expect_en("busy hold", gate(unit));
      step();
      expect_en("busy released", '0);
    end

    // Ring work opens the cmd gate only with CTRL.RUN
    work = 1'b1;
    step(3);
    expect_en("work without run", '0);
    run = 1'b1;
    step(2);
    expect_en("work with run", gate(GATE_CMD));
    work = 1'b0;
    run  = 1'b0;
    step(3);
    expect_en("work gone", '0);

    // Flush and write flush acks for units outside the phase
    job_units = OMQ_UNITS'(GROUP_UNITS);
    phase     = 1'b1;
    mode      = OMQ_MODE_GROUP_OUT;
    spill     = 1'b0;
    step(2);
    flush = 1'b1;
    step();
    flush = 1'b0;
    if (ack_out !== ~(OMQ_UNITS'((1 << OMQ_UNIT_WR) | (1 << OMQ_UNIT_AGG))))
      fail($sformatf("acks after a flush %b", ack_out));
    err_in = '1;
    settle();
    if (err_out !== OMQ_UNITS'((1 << OMQ_UNIT_WR) | (1 << OMQ_UNIT_AGG)))
      fail($sformatf("errors of used outside the phase passed: %b", err_out));
    err_in = '0;
    step();
    wr_flush = 1'b1;
    step();
    wr_flush = 1'b0;
    if (ack_out[OMQ_UNIT_WR] !== 1'b0) fail("wr ack substituted in a phase it takes part in");
    ack_in = OMQ_UNITS'(1 << OMQ_UNIT_WR);
    settle();
    if (ack_out[OMQ_UNIT_WR] !== 1'b1) fail("wr ack not passed through");
    ack_in = '0;
    step();
    phase     = 1'b0;
    job_units = '0;
    step(3);
  endtask

  // The cases of the Microarchitecture, section 7.6, at the ports of omq_pwr
  task automatic test_cases();
    bit accepted;
    exit_stopped();
    run       = 1'b1;

    // TAIL write to an enabled ring: BVALID and the ring's work rise
    // together while the write is still in progress
    lite_busy = 1'b1;
    qreqn     = 1'b0;
    step(4);
    expect_state("tail write", M_REQUEST);
    work = 1'b1;
    step(2);
    lite_busy = 1'b0;
    request(accepted);
    if (accepted) fail("accepted with an enabled ring holding work");
    withdraw();
    work      = 1'b0;

    // TAIL write to a disabled ring: wait for B, then accept
    lite_busy = 1'b1;
    qreqn     = 1'b0;
    step(10);
    expect_state("disabled ring write", M_REQUEST);
    lite_busy = 1'b0;
    step();
    expect_state("after B", M_STOPPED);
    if (en !== '0) fail("enables after the accept");
    exit_stopped();

    // Register read held by RREADY low past the wait count
    lite_busy = 1'b1;
    request(accepted, 6000);
    if (accepted) fail("accepted with a register read in progress");
    if (denies == 0) fail("no deny counted");
    lite_busy = 1'b0;
    withdraw();

    // Register read presented after the fence: accept, qactive in STOPPED,
    // cmd enable from the last STOPPED cycle on
    qreqn = 1'b0;
    step(4);
    expect_state("idle request", M_STOPPED);
    if (qactive) fail("qactive high while idle");
    lite_arvalid = 1'b1;
    step();
    expect_en("valid in STOPPED", '0);
    step();
    if (!qactive) fail("qactive low with an AXI4-Lite valid in STOPPED");
    qreqn = 1'b1;
    step(2);
    expect_state("last STOPPED cycle", M_STOPPED);
    step();
    expect_state("first RUN cycle", M_RUN);
    expect_en("valid waiting through STOPPED", gate(GATE_CMD));
    lite_arvalid = 1'b0;
    step(3);

    // Job running or started in the first REQUEST cycle
    job = 1'b1;
    request(accepted);
    if (accepted) fail("accepted with a job running");
    withdraw();
    job   = 1'b0;
    qreqn = 1'b0;
    step(3);
    job = 1'b1;
    step();
    expect_state("job in the first REQUEST cycle", M_DENIED);
    withdraw();
    job = 1'b0;
    step(3);

    // Bursts: AR taken, R last held back, and a write with its B late
    arvalid = 1'b1;
    arready = 1'b1;
    step();
    arvalid = 1'b0;
    awvalid = 1'b1;
    awready = 1'b1;
    step();
    awvalid = 1'b0;
    wvalid  = 1'b1;
    step();
    wvalid = 1'b0;
    qreqn  = 1'b0;
    step(5000);
    expect_state("bursts outstanding", M_REQUEST);
    rvalid = 1'b1;
    rready = 1'b1;
    rlast  = 1'b1;
    step();
    rvalid = 1'b0;
    step(3);
    expect_state("B outstanding", M_REQUEST);
    bvalid = 1'b1;
    step();
    bvalid = 1'b0;
    expect_state("B valid without ready", M_REQUEST);
    bready = 1'b1;
    bvalid = 1'b1;
    step();
    bvalid = 1'b0;
    step();
    expect_state("after the last B", M_STOPPED);
    exit_stopped();
    bready  = 1'b0;

    // Valid without a handshake counts as outstanding
    awvalid = 1'b1;
    awready = 1'b0;
    qreqn   = 1'b0;
    step(10);
    expect_state("AWVALID held", M_REQUEST);
    awvalid = 1'b0;
    step();
    expect_state("AWVALID dropped", M_STOPPED);

    // Busy used and a closed block: every gate closed in STOPPED
    busy = '1;
    step(20);
    expect_en("busy while stopped", '0);
    exit_stopped();
    step();
    expect_en("busy after the exit", {1'b0, {(OMQ_UNITS + 1) {1'b1}}});
    busy = '0;
    step(3);

    // Only a disabled ring holds descriptors
    work = 1'b0;
    request(accepted);
    if (!accepted) fail("denied with no enabled ring holding work");
    exit_stopped();
  endtask

  // Reset while stopped and while running leaves the block stopped
  task automatic test_reset();
    exit_stopped();
    busy = '1;
    job  = 1'b1;
    step(5);
    reset_block(3);
    step();
    expect_state("after reset", M_STOPPED);
    expect_en("after reset", '0);
    step(2);
    expect_state("QREQn high after reset", M_RUN);
    busy = '0;
    job  = 1'b0;
    step(3);
    qreqn = 1'b0;
    reset_block(3);
    step(10);
    expect_state("QREQn low after reset", M_STOPPED);
    exit_stopped();
  endtask

  initial begin
    string test;
    test = test_plusargs();
    reset_block();
    case (test)
      "jobs":  test_jobs();
      "busy":  test_busy();
      "cases": test_cases();
      "reset": test_reset();
      default: fail($sformatf("unknown test %s", test));
    endcase
    step(5);
    $display("Q-channel: %0d accepts, %0d denies", accepts, denies);
    test_verdict();
  end

  // Watchdog
  initial begin
    #10ms;
    fail("watchdog");
    test_verdict();
  end

endmodule
