// ============================================================================
// tb_top_tests.svh : top-level test bodies
// ============================================================================

// ==========================================================================
// Registers
// ==========================================================================

typedef struct {
  bit [11:0] offset;
  bit [31:0] mask;
  bit        locked;
} ring_reg_t;

task automatic test_registers();
  bit [11:0] unmapped[] = '{
      12'h01c,
      12'h020,
      12'h0fc,
      12'h124,
      12'h13c,
      12'h1fc,
      12'h200,
      12'h400,
      12'hffc
  };
  ring_reg_t regs[$];
  bit [31:0] data;
  bit [31:0] value;
  bit ok;

  // Access in the first cycle after reset, held until the Q-channel runs
  u_host.max_delay = 0;
  rst_n <= 1'b0;
  repeat (10) @(posedge clk);
  rst_n <= 1'b1;
  fork
    u_host.write32(u_host.ring_reg(1, OMQ_RING_BASE_LO), 32'h1234_5640);
    begin
      repeat (30) @(posedge clk);
      if (qacceptn) tb_error("Q-channel left the stopped state with QREQn low");
      u_qch.to_run(ok);
    end
  join
  u_host.expect32(u_host.ring_reg(1, OMQ_RING_BASE_LO), 32'h1234_5640);
  u_host.max_delay = 3;

  // Read in the first cycle after a second reset, QREQn already high
  u_host.max_delay = 0;
  reset_with_qch(5, 1'b1);
  u_host.read32(OMQ_REG_ID, data);
  if (data != OMQ_ID_VALUE) tb_error($sformatf("ID after reset read 0x%08h", data));
  u_host.max_delay = 3;

  // Reset values
  u_host.expect32(OMQ_REG_ID, OMQ_ID_VALUE);
  u_host.expect32(OMQ_REG_VERSION, OMQ_VERSION_VALUE);
  u_host.expect32(OMQ_REG_CTRL, 32'h0);
  u_host.expect32(OMQ_REG_STATUS, 32'h0);
  u_host.expect32(OMQ_REG_INT_STATUS, 32'h0);
  u_host.expect32(OMQ_REG_INT_ENABLE, 32'h0);
  u_host.expect32(OMQ_REG_CAPS, CAPS);
  for (int r = 0; r < 4; r++)
    for (int o = 0; o <= 12'h20; o += 4) u_host.expect32(u_host.ring_reg(r, 12'(o)), 32'h0);

  // Word addressing
  u_host.expect32(OMQ_REG_ID | 12'h1, OMQ_ID_VALUE);
  u_host.expect32(OMQ_REG_VERSION | 12'h3, OMQ_VERSION_VALUE);

  // Read-only registers ignore writes
  u_host.write32(OMQ_REG_ID, 32'hffff_ffff);
  u_host.write32(OMQ_REG_VERSION, 32'h0);
  u_host.write32(OMQ_REG_STATUS, 32'hffff_ffff);
  u_host.write32(OMQ_REG_CAPS, 32'hffff_ffff);
  u_host.expect32(OMQ_REG_ID, OMQ_ID_VALUE);
  u_host.expect32(OMQ_REG_VERSION, OMQ_VERSION_VALUE);
  u_host.expect32(OMQ_REG_STATUS, 32'h0);
  u_host.expect32(OMQ_REG_CAPS, CAPS);

  // Global read-write fields
  for (int i = 0; i < 8; i++) begin
    value = $urandom;
    u_host.write32(OMQ_REG_INT_ENABLE, value);
    u_host.expect32(OMQ_REG_INT_ENABLE, value, 32'hff);
    value = $urandom & 32'hfffffffe;
    u_host.write32(OMQ_REG_CTRL, value);
    u_host.expect32(OMQ_REG_CTRL, 32'h0, 32'h1);
  end
  u_host.write32(OMQ_REG_INT_ENABLE, 32'h0);

  // INT_STATUS cannot be set from the bus
  u_host.write32(OMQ_REG_INT_STATUS, 32'hff);
  u_host.expect32(OMQ_REG_INT_STATUS, 32'h0, 32'hff);
  u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
  u_host.wait_cycles(5);
  if (irq) tb_error("irq high with INT_STATUS clear");
  u_host.write32(OMQ_REG_INT_ENABLE, 32'h0);

  // Ring fields
  regs.push_back('{OMQ_RING_BASE_LO, 32'hffff_ffc0, 1'b1});
  regs.push_back('{OMQ_RING_BASE_HI, 32'h0000_ffff, 1'b1});
  regs.push_back('{OMQ_RING_SIZE, 32'h0000_000f, 1'b1});
  regs.push_back('{OMQ_RING_HEAD, 32'h0000_ffff, 1'b1});
  regs.push_back('{OMQ_RING_TAIL, 32'h0000_ffff, 1'b0});
  regs.push_back('{OMQ_RING_CMPL_LO, 32'hffff_ffe0, 1'b1});
  regs.push_back('{OMQ_RING_CMPL_HI, 32'h0000_ffff, 1'b1});
  for (int r = 0; r < 4; r++) begin
    foreach (regs[i]) begin
      for (int k = 0; k < 3; k++) begin
        value = k == 0 ? 32'hffff_ffff : $urandom;
        u_host.write32(u_host.ring_reg(r, regs[i].offset), value);
        u_host.read32(u_host.ring_reg(r, regs[i].offset), data);
        if (data != (value & regs[i].mask))
          tb_error($sformatf(
                   "ring %0d reg 0x%02h wrote 0x%08h read 0x%08h, expected 0x%08h",
                   r,
                   regs[i].offset,
                   value,
                   data,
                   value & regs[i].mask
                   ));
      end
    end

    // Byte strobes
    u_host.write32(u_host.ring_reg(r, OMQ_RING_BASE_LO), 32'h0);
    u_host.write32(u_host.ring_reg(r, OMQ_RING_BASE_LO), 32'haabb_ccc0, 4'b1010);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_BASE_LO), 32'haa00_cc00);

    // CTRL: priority and enable, ABORT reads zero, ACTIVE idle
    u_host.write32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h6);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h6, 32'h1f);
    u_host.write32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h9);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h0, 32'h19);
    u_host.write32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h3);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h3, 32'h1f);

    // Locked fields while enabled, TAIL still open
    foreach (regs[i]) begin
      u_host.read32(u_host.ring_reg(r, regs[i].offset), data);
      value = ~data;
      u_host.write32(u_host.ring_reg(r, regs[i].offset), value);
      u_host.expect32(u_host.ring_reg(r, regs[i].offset),
                      regs[i].locked ? data : value & regs[i].mask, regs[i].mask);
    end

    // Work pending on an enabled ring with RUN clear
    u_host.write32(u_host.ring_reg(r, OMQ_RING_TAIL), 32'h0);
    u_host.read32(u_host.ring_reg(r, OMQ_RING_HEAD), data);
    u_host.write32(u_host.ring_reg(r, OMQ_RING_TAIL), data + 1);
    u_host.read32(u_host.ring_reg(r, OMQ_RING_SIZE), value);
    u_host.expect32(OMQ_REG_STATUS, (value[3:0] != 0) ? 32'h8 : 32'h0, 32'h9);
    if (value[3:0] != 0 && !qactive) tb_error("qactive low with an enabled ring holding work");
    u_host.write32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h8);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_CTRL), 32'h0, 32'h1f);
    u_host.expect32(OMQ_REG_STATUS, 32'h0, 32'h9);

    // Unlocked again
    u_host.write32(u_host.ring_reg(r, OMQ_RING_HEAD), 32'h5);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_HEAD), 32'h5, 32'hffff);

    // ERR clears on a write of bit 31
    u_host.write32(u_host.ring_reg(r, OMQ_RING_ERR), 32'h8000_0000);
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_ERR), 32'h0);
  end

  // Unmapped addresses read zero and ignore writes
  foreach (unmapped[i]) begin
    bit [11:0] addr;
    addr = unmapped[i];
    u_host.write32(addr, 32'hdead_beef);
    u_host.expect32(addr, 32'h0);
  end
  u_host.expect32(OMQ_REG_ID, OMQ_ID_VALUE);
  u_host.expect32(OMQ_REG_CTRL, 32'h0, 32'h1);
  u_host.expect32(OMQ_REG_INT_ENABLE, 32'h0, 32'hff);

  // Back-to-back traffic with reads and writes overlapping
  u_host.max_delay = 0;
  fork
    for (int i = 0; i < 50; i++) u_host.write32(u_host.ring_reg(i % 4, OMQ_RING_CMPL_HI), 32'(i));
    for (int i = 0; i < 50; i++) u_host.expect32(OMQ_REG_ID, OMQ_ID_VALUE);
  join
  for (int r = 0; r < 4; r++)
    u_host.expect32(u_host.ring_reg(r, OMQ_RING_CMPL_HI), 32'(r < 2 ? 48 + r : 44 + r));
endtask

// ==========================================================================
// FILTER, directed
// ==========================================================================

// Post one generated job on a ring and record its expectation
task automatic post_job(input int ring, input omq_gen_info_t info, input bit write_tail = 1'b1);
  job_t job;
  expect_job(ring, info.text, job);
  if (write_tail) u_host.write_tail(ring);
endtask

function automatic longint unsigned pick_const(input byte unsigned type_code);
  int  step;
  real value;
  if (type_code != OMQ_TYPE_DOUBLE)
    return omq_gen_const_of(type_code, omq_gen_value(type_code, $urandom_range(2)));
  if (omq_gen_chance(50)) return omq_gen_special_double();
  step  = $urandom_range(80);
  value = (step - 40) / 4.0;
  return $realtobits(value);
endfunction

// Post a batch on ring 0 up to its capacity, then run it and check it
task automatic flush_batch(input string tag, input bit force_run = 1'b0);
  int unsigned pending;
  pending = (u_host.ring_tail[0] - head_seen) & 16'hffff;
  if (!force_run && pending < (1 << u_host.ring_log2[0]) - 2) return;
  u_host.write_tail(0);
  wait_drain();
  head_seen = u_host.ring_tail[0];
  void'(check_jobs(tag));
  expect_clear();
  jobs.delete();
  mem_clear_data();
endtask

function automatic void mem_clear_data();
  tb_mem.delete();
  used.delete();
endfunction

task automatic add_job(input string tag, input omq_gen_info_t info);
  job_t job;
  expect_job(0, {tag, " ", info.text}, job);
  flush_batch(tag);
endtask

task automatic test_filter_directed();
  int unsigned   edge_rows[] = '{0, 1, 2, 7, 8, 9, 31, 32, 33, 63, 65, 127, 129, 255, 257};
  omq_gen_info_t info;
  bring_up(5);
  expect_clear();
  head_seen = 0;

  // Every type with every operator
  for (int t = OMQ_TYPE_INT8; t <= OMQ_TYPE_DOUBLE; t++)
    for (int n = 0; n < 2; n++)
      for (int op = OMQ_CMP_EQ; op <= OMQ_CMP_NOT_NULL; op++) begin
        longint unsigned a;
        longint unsigned b;
        a = pick_const(t);
        b = pick_const(t);
        omq_gen_single_leaf(tb_mem, used, knobs, next_desc(0), omq_gen_range(1, 300), t, n, op, a,
                            b, info);
        add_job($sformatf("type %0d nullable %0d oper %0d", t, n, op), info);
      end

  // NOT on edges and root, full chains over 16 leaves
  knobs.not_pct = 60;
  for (int i = 0; i < 12; i++) begin
    omq_gen_chain(tb_mem, used, knobs, next_desc(0), omq_gen_range(1, 600), info);
    add_job("chain", info);
  end
  for (int i = 0; i < 20; i++) begin
    omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
    add_job("tree", info);
  end
  knobs_default();

  // Eight columns and packed narrow columns
  for (int t = OMQ_TYPE_INT8; t <= OMQ_TYPE_DOUBLE; t++) begin
    omq_gen_uniform(tb_mem, used, knobs, next_desc(0), omq_gen_range(100, 700), 8, t, t % 2, 1'b1,
                    info);
    add_job("eight columns", info);
  end
  omq_gen_uniform(tb_mem, used, knobs, next_desc(0), 999, 4, OMQ_TYPE_INT16, 1'b1, 1'b1, info);
  add_job("four int16", info);
  omq_gen_uniform(tb_mem, used, knobs, next_desc(0), 1000, 2, OMQ_TYPE_INT32, 1'b0, 1'b1, info);
  add_job("two int32", info);
  knobs.max_cols = 8;
  for (int i = 0; i < 10; i++) begin
    knobs.string_pct = 0;
    omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
    add_job("mixed", info);
  end
  knobs_default();

  // Row counts around batch and beat edges
  foreach (edge_rows[i]) begin
    int unsigned rows;
    rows = edge_rows[i];
    omq_gen_uniform(tb_mem, used, knobs, next_desc(0), rows, 1 + i % 8, i % 4, i % 2, 1'b1, info);
    add_job($sformatf("rows %0d", rows), info);
  end

  // Capacity overflow
  for (int i = 0; i < 4; i++) begin
    omq_gen_capacity(tb_mem, used, knobs, next_desc(0), info);
    add_job("capacity", info);
  end

  // Malformed descriptors and unsupported operators
  omq_gen_bad_opcode(tb_mem, used, knobs, next_desc(0), info);
  add_job("bad opcode", info);
  for (int v = 0; v < 5; v++) begin
    omq_gen_bad_block(tb_mem, used, knobs, next_desc(0), v, info);
    add_job($sformatf("bad block %0d", v), info);
  end
  omq_gen_too_many_cols(tb_mem, used, knobs, next_desc(0), info);
  add_job("too many cols", info);
  omq_gen_too_many_leaves(tb_mem, used, knobs, next_desc(0), info);
  add_job("too many leaves", info);
  omq_gen_pattern_long(tb_mem, used, knobs, next_desc(0), info);
  add_job("pattern long", info);
  for (int v = 0; v < 2; v++) begin
    omq_gen_key_wide(tb_mem, used, knobs, next_desc(0), v, info);
    add_job("key wide", info);
  end
  omq_gen_sort_key_wide(tb_mem, used, knobs, next_desc(0), info);
  add_job("sort key wide", info);
  omq_gen_sum_on_double(tb_mem, used, knobs, next_desc(0), info);
  add_job("sum on double", info);
  for (int v = 0; v < 4; v++) begin
    omq_gen_unsupported(tb_mem, used, knobs, next_desc(0), v, info);
    add_job($sformatf("unsupported %0d", v), info);
  end
  for (int v = 0; v < OMQ_GEN_BAD_FIELDS; v++) begin
    omq_gen_bad_field(tb_mem, used, knobs, next_desc(0), v, info);
    add_job($sformatf("bad field %0d", v), info);
  end
  flush_batch("directed", 1'b1);
endtask

// ==========================================================================
// FILTER, random
// ==========================================================================

task automatic test_filter_random();
  omq_gen_info_t info;
  int unsigned   njobs;
  bring_up(4);
  memory_stress(15);
  u_mem.rd_latency = 60;
  knobs.max_rows   = 1500;
  njobs            = 120;
  for (int batch = 0; batch < njobs / 12; batch++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int i = 0; i < 12; i++) begin
      int ring;
      ring = $urandom_range(3);
      omq_gen_filter(tb_mem, used, knobs, next_desc(ring), info);
      post_job(ring, info, 1'b0);
    end
    for (int r = 0; r < 4; r++) u_host.write_tail(r);
    u_mem.rd_latency = $urandom_range(1, 250);
    wait_drain();
    void'(check_jobs($sformatf("random batch %0d", batch)));
  end
endtask

// ==========================================================================
// Rings
// ==========================================================================

// Expected order of ring service from the arbitration rules
function automatic void arb_order(input int unsigned prio[4], input int unsigned count[4],
                                  input int last, ref int order[$]);
  int unsigned left[4];
  left = count;
  order.delete();
  forever begin
    int best = -1;
    for (int k = 1; k <= 4; k++) begin
      int r;
      r = (last + k) % 4;
      if (left[r] == 0) continue;
      if (best < 0 || prio[r] > prio[best]) best = r;
    end
    if (best < 0) break;
    order.push_back(best);
    left[best]--;
    last = best;
  end
endfunction

task automatic run_order_case(input string tag, input int unsigned prio[4],
                              input int unsigned count[4]);
  omq_gen_info_t info;
  int            order[$];
  int            last;
  knobs.max_rows = 64;

  // Ring 3 runs alone first so that the round-robin start is known
  expect_clear();
  jobs.delete();
  u_host.write32(OMQ_REG_CTRL, 32'h0);
  for (int r = 0; r < 4; r++) u_host.ring_ctrl(r, prio[r], 1'b1);
  omq_gen_uniform(tb_mem, used, knobs, next_desc(3), 16, 1, OMQ_TYPE_INT32, 1'b0, 1'b1, info);
  post_job(3, info);
  u_host.write32(OMQ_REG_CTRL, 32'h1);
  wait_drain();
  last = 3;
  record_events.delete();

  // Every ring loaded while RUN is clear, then released
  u_host.write32(OMQ_REG_CTRL, 32'h0);
  for (int r = 0; r < 4; r++)
    for (int i = 0; i < count[r]; i++) begin
      omq_gen_uniform(tb_mem, used, knobs, next_desc(r), omq_gen_range(1, 64), 1, OMQ_TYPE_INT32,
                      1'b0, 1'b1, info);
      post_job(r, info, 1'b0);
    end
  for (int r = 0; r < 4; r++) u_host.write_tail(r);
  u_host.write32(OMQ_REG_CTRL, 32'h1);
  wait_drain();
  arb_order(prio, count, last, order);
  if (record_events.size() != order.size())
    tb_error($sformatf(
             "%s: %0d completion records, expected %0d", tag, record_events.size(), order.size()));
  foreach (order[i]) begin
    if (i >= record_events.size()) break;
    if (record_events[i].ring != order[i])
      tb_error($sformatf(
               "%s: completion %0d from ring %0d, expected ring %0d",
               tag,
               i,
               record_events[i].ring,
               order[i]
               ));
  end
  void'(check_jobs(tag));
endtask

task automatic test_rings();
  omq_gen_info_t        info;
  bit            [31:0] data;
  bring_up(3);

  run_order_case("equal priorities", '{0, 0, 0, 0}, '{3, 3, 3, 3});
  run_order_case("mixed priorities", '{1, 3, 3, 0}, '{2, 2, 2, 2});
  run_order_case("one high ring", '{2, 2, 3, 2}, '{3, 1, 3, 2});
  run_order_case("uneven counts", '{1, 1, 1, 1}, '{1, 4, 0, 2});

  // Wrap: 20 jobs through a ring of 4 entries, 3 at a time
  expect_clear();
  jobs.delete();
  u_host.write32(u_host.ring_reg(2, OMQ_RING_CTRL), 32'h0);
  u_host.ring_setup(2, ring_base_addr(2), 2, ring_cmpl_addr(2), 0, 16'hfff8);
  for (int i = 0; i < 20; i++) begin
    omq_gen_uniform(tb_mem, used, knobs, next_desc(2), omq_gen_range(1, 100), 2, OMQ_TYPE_INT16,
                    1'b1, 1'b1, info);
    post_job(2, info, 1'b0);
    if (i % 3 == 2 || i == 19) begin
      u_host.write_tail(2);
      wait_drain();
      u_host.read32(u_host.ring_reg(2, OMQ_RING_HEAD), data);
      if ((data & 3) != (u_host.ring_tail[2] & 3))
        tb_error($sformatf("wrap: HEAD 0x%04h, tail 0x%04h", data, u_host.ring_tail[2]));
      foreach (jobs[j]) check_record(jobs[j]);
      jobs.delete();
    end
  end
  void'(check_jobs("wrap"));

  // DONE bits and the interrupt line
  u_host.read32(OMQ_REG_INT_STATUS, data);
  if (data[7:0] != 8'h0f) tb_error($sformatf("INT_STATUS 0x%02h, expected 0x0f", data[7:0]));
  if (!irq) tb_error("irq low with DONE bits set and enabled");
  u_host.write32(OMQ_REG_INT_ENABLE, 32'h0);
  u_host.wait_cycles(3);
  if (irq) tb_error("irq high with every enable clear");
  u_host.write32(OMQ_REG_INT_ENABLE, 32'h4);
  u_host.write32(OMQ_REG_INT_STATUS, 32'h4);
  u_host.wait_cycles(3);
  if (irq) tb_error("irq high after its only enabled bit was cleared");
  u_host.expect32(OMQ_REG_INT_STATUS, 32'h0b, 32'hff);
  u_host.write32(OMQ_REG_INT_STATUS, 32'h0b);
  u_host.expect32(OMQ_REG_INT_STATUS, 32'h0, 32'hff);
endtask

// ==========================================================================
// Abort
// ==========================================================================

// Wait until a ring reports ACTIVE
task automatic wait_active(input int ring, output bit seen);
  bit [31:0] data;
  seen = 1'b0;
  for (int i = 0; i < 2000 && !seen; i++) begin
    u_host.read32(u_host.ring_reg(ring, OMQ_RING_CTRL), data);
    seen = data[OMQ_RCTRL_ACTIVE];
  end
  if (!seen) tb_error($sformatf("ring %0d never became ACTIVE", ring));
endtask

// Expectation for a job that may end ABORTED or with its own status
function automatic void settle_abort(input string tag, input job_t job, input omq_mem_t own,
                                     input omq_mask_t own_mask);
  longint unsigned         key;
  bit              [255:0] seen;
  key  = (u_host.ring_cmpl[job.ring] + 32 * job.slot) >> 5;
  seen = tb_mem.exists(key) ? tb_mem[key] : '0;
  if (seen[8*OMQ_CMPL_STATUS+:8] == OMQ_ST_ABORTED && job.status != OMQ_ST_ABORTED) begin
    foreach (own_mask[k]) if (k != key) exp_mask.delete(k);
    omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
    omq_ref_record(tb_mem, job.desc_addr, job.ring, job.slot, u_host.ring_cmpl[job.ring],
                   OMQ_ST_ABORTED, 0, 1'b1, exp_data, exp_mask);
    $display("%s: ring %0d index %0d ended ABORTED", tag, job.ring, job.index);
  end else begin
    $display("%s: ring %0d index %0d ended with status 0x%02h", tag, job.ring, job.index,
             seen[8*OMQ_CMPL_STATUS+:8]);
  end
endfunction

task automatic test_abort();
  omq_gen_info_t        info;
  job_t                 job;
  bit                   seen;
  bit            [31:0] data;
  bring_up(4);
  check_reads_drained = 1'b1;
  for (int n = 0; n < 12; n++) begin
    int ring;
    int other;
    ring  = $urandom_range(3);
    other = (ring + 1 + $urandom_range(2)) % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 3 == 0 ? 0 : 10);
    u_mem.rd_latency = n % 2 ? 200 : 40;

    // Long job, aborted after a random delay
    omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(3000, 20000), 4,
                    $urandom_range(6), 1'b1, 1'b1, info);
    exp_data.delete();
    exp_mask.delete();
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);
    wait_active(ring, seen);
    u_host.wait_cycles($urandom_range(0, 3000));
    u_host.ring_abort(ring);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_CTRL), 32'h0, 32'h9);
    wait_drain();
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), (job.index + 1) & 16'hffff, 32'hffff);
    settle_abort($sformatf("abort %0d", n), job, exp_data, exp_mask);

    // Next job on another ring
    omq_gen_filter(tb_mem, used, knobs, next_desc(other), info);
    post_job(other, info);
    wait_drain();
    void'(check_jobs($sformatf("abort %0d", n)));
    if (record_events.size() != 2)
      tb_error($sformatf("abort %0d: %0d completion records, expected 2", n, record_events.size()));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end

  // Abort of an idle ring and of a ring holding work with RUN clear
  u_host.write32(OMQ_REG_CTRL, 32'h0);
  expect_clear();
  omq_gen_uniform(tb_mem, used, knobs, next_desc(1), 50, 1, OMQ_TYPE_INT64, 1'b0, 1'b1, info);
  u_host.ring_tail[1]++;
  u_host.write_tail(1);
  u_host.ring_abort(0);
  u_host.ring_abort(1);
  u_host.write32(OMQ_REG_CTRL, 32'h1);
  u_host.wait_cycles(2000);
  if (tb_wr_log.size() != 0) tb_error("abort of an idle ring wrote memory");
  u_host.expect32(u_host.ring_reg(1, OMQ_RING_HEAD), (u_host.ring_tail[1] - 1) & 16'hffff,
                  32'hffff);
  u_host.expect32(OMQ_REG_STATUS, 32'h0, 32'h9);
endtask

// Abort in each cycle around the completion record AW and B
task automatic test_abort_commit();
  omq_gen_info_t   info;
  job_t            job;
  longint unsigned t_tail;
  longint unsigned t_aw;
  longint unsigned t_b;
  int              aborted = 0;
  int              own = 0;
  bring_up(8);
  check_reads_drained = 1'b1;
  knobs.max_rows      = 200;
  u_host.max_delay    = 0;

  // Reference run for the timing of the record
  expect_clear();
  omq_gen_uniform(tb_mem, used, knobs, next_desc(0), 150, 2, OMQ_TYPE_INT32, 1'b0, 1'b1, info);
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  t_tail = cycle;
  wait_drain();
  void'(check_jobs("abort commit reference"));
  if (record_events.size() != 1) begin
    tb_error("abort commit: reference job wrote no record");
    return;
  end
  t_aw = record_events[0].aw_cycle - t_tail;
  t_b  = record_events[0].b_cycle - t_tail;
  $display("abort commit: record AW at +%0d, B at +%0d", t_aw, t_b);

  for (longint offset = longint'(t_aw) - 12; offset <= longint'(t_b) + 6; offset++) begin
    longint unsigned         t_abort;
    longint unsigned         t_done;
    bit              [ 31:0] head;
    bit              [255:0] seen;
    longint unsigned         key;
    omq_mem_t                own_data;
    omq_mask_t               own_mask;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    u_host.ring_ctrl(0, 0, 1'b1);
    omq_gen_uniform(tb_mem, used, knobs, next_desc(0), 150, 2, OMQ_TYPE_INT32, 1'b0, 1'b1, info);
    expect_job(0, info.text, job);
    u_host.write_tail(0);
    t_tail = cycle;
    while (cycle < t_tail + offset) @(posedge clk);
    t_abort = cycle;
    u_host.ring_abort(0);
    t_done = cycle;
    wait_drain();
    u_host.read32(u_host.ring_reg(0, OMQ_RING_HEAD), head);
    if (head[15:0] != ((job.index + 1) & 16'hffff))
      tb_error($sformatf(
               "abort at +%0d: HEAD 0x%04h, expected 0x%04h",
               offset,
               head[15:0],
               (job.index + 1) & 16'hffff
               ));
    if (record_events.size() != 1)
      tb_error($sformatf("abort at +%0d: %0d records written", offset, record_events.size()));
    key  = (u_host.ring_cmpl[0] + 32 * job.slot) >> 5;
    seen = tb_mem.exists(key) ? tb_mem[key] : '0;
    if (seen[8*OMQ_CMPL_STATUS+:8] == OMQ_ST_ABORTED) begin
      aborted++;
      if (record_events.size() > 0 && record_events[0].aw_cycle < t_abort)
        tb_error($sformatf("abort at +%0d: ABORTED record though its AW preceded the abort", offset
                 ));
    end else begin
      own++;
      if (record_events.size() > 0 && record_events[0].aw_cycle > t_done)
        tb_error($sformatf("abort at +%0d: own status though the abort completed first", offset));
    end
    settle_abort($sformatf("abort at +%0d", offset), job, exp_data, exp_mask);
    void'(check_jobs($sformatf("abort at +%0d", offset)));
  end
  $display("abort commit: %0d ABORTED, %0d own status", aborted, own);
  if (aborted == 0 || own == 0) tb_error("abort commit: the sweep did not reach both outcomes");
endtask

// ==========================================================================
// Completion record write error
// ==========================================================================

task automatic test_cmpl_error();
  omq_gen_info_t        info;
  job_t                 job;
  bit            [31:0] data;
  bring_up(4);
  for (int n = 0; n < 4; n++) begin
    int                    ring;
    bit              [1:0] resp;
    bit              [7:0] code;
    longint unsigned       record_addr;
    ring = n;
    resp = n % 2 ? 2'b11 : 2'b10;
    code = n % 2 ? OMQ_ST_WRITE_DECERR : OMQ_ST_WRITE_SLVERR;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    clear_done();

    omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(10, 500), 2, OMQ_TYPE_INT64,
                    1'b1, 1'b1, info);
    expect_job(ring, info.text, job);
    record_addr = u_host.ring_cmpl[ring] + 32 * job.slot;
    err_add(record_addr, 32, resp, 1'b1);
    exp_data.delete(record_addr >> 5);
    exp_mask.delete(record_addr >> 5);
    dontcare.push_back('{record_addr, 32});
    u_host.write_tail(ring);
    u_host.wait_irq(200000, data[0]);
    if (!data[0]) tb_error("no interrupt after a failed record write");
    u_host.wait_cycles(50);

    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_ERR), {1'b1, 7'd0, code, 16'(job.index)});
    u_host.expect32(OMQ_REG_INT_STATUS, 32'h10 << ring, 32'hff);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_CTRL), 32'h0, 32'h11);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), job.index, 32'hffff);
    void'(check_jobs($sformatf("record error %0d", n)));

    // Clear the error and run the same descriptor again
    err_clear();
    u_host.write32(u_host.ring_reg(ring, OMQ_RING_ERR), 32'h8000_0000);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_ERR), 32'h0);
    u_host.write32(OMQ_REG_INT_STATUS, 32'h10 << ring);
    if (irq) tb_error("irq still high after ERR was cleared");
    expect_clear();
    u_host.ring_tail[ring] = job.index;
    expect_job(ring, info.text, job);
    u_host.ring_ctrl(ring, 0, 1'b1);
    wait_drain();
    void'(check_jobs($sformatf("rerun after record error %0d", n)));
    u_host.expect32(OMQ_REG_INT_STATUS, 32'h1 << ring, 32'hff);
  end
endtask

// ==========================================================================
// Read and write errors in mid-burst
// ==========================================================================

task automatic test_rw_errors();
  omq_gen_info_t info;
  job_t          job;
  bring_up(4);
  memory_stress(5);
  for (int n = 0; n < 14; n++) begin
    int                    kind;
    longint unsigned       addr;
    bit              [1:0] resp;
    byte unsigned          status;
    bit                    desc_read;
    kind = n % 7;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    knobs.sel_pct = 60;
    omq_gen_uniform(tb_mem, used, knobs, next_desc(0), omq_gen_range(2000, 6000), 3, OMQ_TYPE_INT32,
                    1'b1, 1'b1, info);
    knobs_default();
    desc_read = 1'b1;
    case (kind)
      0: begin
        addr = info.values_addr[1] + 128 * omq_gen_range(2, 40) + 64;
        resp = 2'b10;
      end
      1: begin
        addr = info.nulls_addr[0] + 128 * omq_gen_range(0, 1) + 32;
        resp = 2'b11;
      end
      2: begin
        addr = info.values_addr[2] + 128 * omq_gen_range(2, 40);
        resp = 2'b11;
      end
      3: begin
        addr = info.out_addr + 128 * omq_gen_range(1, 10) + 32;
        resp = 2'b10;
      end
      4: begin
        addr = info.out_values_addr[1] + 128 * omq_gen_range(1, 10);
        resp = 2'b11;
      end
      5: begin
        addr      = next_desc(0) + 32;
        resp      = 2'b10;
        desc_read = 1'b0;
      end
      default: begin
        addr = info.job_addr + 64;
        resp = 2'b11;
      end
    endcase
    status = (kind == 3 || kind == 4) ? (resp == 2'b10 ? OMQ_ST_WRITE_SLVERR :
                                                            OMQ_ST_WRITE_DECERR) :
                                          (resp == 2'b10 ? OMQ_ST_READ_SLVERR :
                                                            OMQ_ST_READ_DECERR);
    err_add(addr, 32, resp, kind == 3 || kind == 4);

    // Record with the injected status, outputs undefined
    job.ring      = 0;
    job.index     = u_host.ring_tail[0];
    job.slot      = u_host.ring_slot(0, job.index);
    job.desc_addr = next_desc(0);
    job.status    = status;
    job.rows_out  = 0;
    job.text      = $sformatf("error kind %0d at 0x%0h: %s", kind, addr, info.text);
    omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
    omq_ref_record(tb_mem, job.desc_addr, 0, job.slot, u_host.ring_cmpl[0], status, 0, desc_read,
                   exp_data, exp_mask);
    jobs.push_back(job);
    u_host.ring_tail[0]++;
    u_host.write_tail(0);
    wait_drain();
    void'(check_jobs(job.text));

    // Clean job afterwards
    err_clear();
    omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
    post_job(0, info);
    wait_drain();
    void'(check_jobs($sformatf("job after error kind %0d", kind)));
  end
endtask

// ==========================================================================
// Reset in mid-job
// ==========================================================================

task automatic test_reset();
  omq_gen_info_t info;
  job_t          job;
  bit            ok;
  bit            seen;
  bring_up(4);
  for (int n = 0; n < 6; n++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    omq_gen_uniform(tb_mem, used, knobs, next_desc(n % 4), omq_gen_range(4000, 20000), 3,
                    $urandom_range(6), 1'b1, 1'b1, info);
    expect_job(n % 4, info.text, job);
    u_host.write_tail(n % 4);
    wait_active(n % 4, seen);
    u_host.wait_cycles($urandom_range(10, 2000));

    // Reset with QREQn high at the release on even passes, low on odd ones
    reset_with_qch($urandom_range(1, 5) + 5, n % 2 == 0);
    if (n % 2) begin
      u_host.wait_cycles(20);
      if (qacceptn) tb_error("Q-channel left stopped with QREQn low");
    end
    u_qch.to_run(ok);

    // Registers back at reset values
    u_host.expect32(OMQ_REG_CTRL, 32'h0);
    u_host.expect32(OMQ_REG_INT_STATUS, 32'h0);
    u_host.expect32(u_host.ring_reg(n % 4, OMQ_RING_HEAD), 32'h0);
    u_host.expect32(u_host.ring_reg(n % 4, OMQ_RING_TAIL), 32'h0);

    // Fresh job on a fresh setup
    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    omq_gen_filter(tb_mem, used, knobs, next_desc((n + 1) % 4), info);
    post_job((n + 1) % 4, info);
    wait_drain();
    void'(check_jobs($sformatf("job after reset %0d", n)));
  end
endtask

// ==========================================================================
// Q-channel
// ==========================================================================

task automatic test_qchannel();
  omq_gen_info_t info;
  bit            denied;
  bit            accepted;
  bit            seen;
  bring_up(4);

  // Idle: quiet, and every request accepted
  u_host.wait_cycles(20);
  if (qactive) tb_error("qactive high while idle");
  repeat (3) begin
    u_qch.request_any(accepted, $urandom_range(1, 50));
    if (!accepted) tb_error("Q-channel denied a request while idle");
  end

  // During register traffic either answer is allowed, and every access
  // completes
  fork
    for (int i = 0; i < 100; i++) begin
      u_host.write32(OMQ_REG_INT_ENABLE, 32'(i));
      u_host.expect32(OMQ_REG_INT_ENABLE, 32'(i), 32'hff);
    end
    repeat (10) begin
      u_host.wait_cycles($urandom_range(0, 30));
      u_qch.request_any(accepted, $urandom_range(1, 50));
    end
  join
  u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);

  // While a job runs and while its writes are in flight
  for (int n = 0; n < 4; n++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    knobs.sel_pct    = 50;
    u_mem.wr_latency = 60;
    omq_gen_uniform(tb_mem, used, knobs, next_desc(n), omq_gen_range(5000, 15000), 4,
                    OMQ_TYPE_INT64, 1'b1, 1'b1, info);
    knobs_default();
    post_job(n, info);
    wait_active(n, seen);
    if (!qactive) tb_error("qactive low while a job runs");
    repeat (4) begin
      u_host.wait_cycles($urandom_range(0, 200));
      u_qch.request_deny(denied);
    end
    begin
      int waited = 0;
      while (u_mem.wr_outstanding == 0 && waited < 100000) begin
        @(posedge clk);
        waited++;
      end
      if (u_mem.wr_outstanding == 0) tb_error("no writes in flight were seen");
      else u_qch.request_deny(denied);
    end
    wait_drain();
    void'(check_jobs($sformatf("job under Q-channel requests %0d", n)));
  end
  u_host.wait_cycles(50);
  if (qactive) tb_error("qactive high after every job ended");
  if (u_qch.accepts < 3) tb_error($sformatf("Q-channel: %0d accepts", u_qch.accepts));
  $display("Q-channel: %0d requests accepted, %0d denied", u_qch.accepts, u_qch.denies);
endtask

// ==========================================================================
// Acceptance and bandwidth
// ==========================================================================

task automatic test_acceptance();
  omq_gen_info_t   info;
  job_t            job;
  longint unsigned total = 0;
  int              part = 0;
  string           dir;
  int              rc;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(5);
  u_mem.rd_latency    = 200;
  knobs.string_pct    = 0;
  knobs.small_cap_pct = 0;
  knobs.exact_cap_pct = 0;
  knobs.max_cols      = 4;
  while (total < 1_000_000) begin
    int unsigned rows;
    rows = total + 250_000 > 1_000_000 ? 1_000_000 - total : 250_000;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    knobs.min_rows = rows;
    knobs.max_rows = rows;
    knobs.sel_pct  = 25;
    case (part)
      0:
      omq_gen_uniform(tb_mem, used, knobs, next_desc(0), rows, 4, OMQ_TYPE_INT32, 1'b1, 1'b1, info);
      1:
      omq_gen_uniform(tb_mem, used, knobs, next_desc(0), rows, 3, OMQ_TYPE_DOUBLE, 1'b1, 1'b1,
                      info);
      2:
      omq_gen_uniform(tb_mem, used, knobs, next_desc(0), rows, 2, OMQ_TYPE_INT64, 1'b0, 1'b1, info);
      default: omq_gen_filter(tb_mem, used, knobs, next_desc(0), info);
    endcase
    if (info.rows != rows) tb_error($sformatf("acceptance: job has %0d rows", info.rows));
    expect_job(0, info.text, job);
    begin
      omq_mem_t inputs;
      inputs = tb_mem;
      u_host.write_tail(0);
      wait_drain(8_000_000);
      void'(check_jobs($sformatf("acceptance part %0d", part)));
      dir = $sformatf("%s/acceptance_%0d_%0d", dump_dir, seed, part);
      if (!omq_dump_pkg::omq_dump_job(
              dir, inputs, tb_mem, job.desc_addr, 0, job.slot, u_host.ring_cmpl[0], CAPS
          ))
        tb_error("acceptance: job could not be dumped for the NumPy checker");
      rc = $system({"python3 ", numpy_check, " ", dir});
      if (rc != 0) tb_error($sformatf("NumPy checker failed on %s (status %0d)", dir, rc));
    end
    $display("acceptance part %0d: %0d rows, %0d selected, status %02h", part, info.rows,
             job.rows_out, job.status);
    total += info.rows;
    part++;
  end
endtask

task automatic test_bandwidth(input string name, input int unsigned variant, input real bound);
  omq_gen_info_t info;
  job_t          job;
  omq_region_t   data_regions[$];
  real           pct;
  real           target;
  max_cycles = 4_000_000;
  bring_up(4);
  memory_stress(0);
  u_mem.rd_latency = 200;
  expect_clear();
  knobs.sel_pct = 25;
  omq_gen_bandwidth(tb_mem, used, knobs, next_desc(0), 65536, variant, info);
  for (int c = 0; c < info.ncols; c++) begin
    data_regions.push_back('{info.values_addr[c], 65536 * omq_ref_width(info.col_type[c])});
    if (info.nullable[c]) data_regions.push_back('{info.nulls_addr[c], 65536 / 8});
  end
  bw_regions = data_regions;
  u_mem.bw_start();
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  wait_drain(2_000_000);
  void'(check_jobs({"bandwidth ", name}));
  pct    = u_mem.bw_percent();
  target = BW_TARGET * bound / 100.0;
  $display("BANDWIDTH %s %0.1f", name, pct);
  $display("bandwidth %s: %0d beats, first data AR at %0d, last data R at %0d, target %0.1f", name,
           u_mem.bw_beats, u_mem.bw_first_ar, u_mem.bw_last_r, target);
  if (pct < target)
    tb_error($sformatf("bandwidth %s %0.1f percent, below the target of %0.1f", name, pct, target));
endtask

// ==========================================================================
// Capacity sweep
// ==========================================================================

// Projected INT8, INT16, INT32 and INT64 columns and one nullable column.
// Without leaves every row is selected.
function automatic void capacity_spec(input int unsigned rows, input int unsigned capacity,
                                      input int unsigned cap_mode, input bit half,
                                      output omq_gen_spec_t spec);
  omq_gen_plain_spec(rows, 5, OMQ_TYPE_INT8, 1'b0, 1'b1, spec);
  spec.type_code[1] = OMQ_TYPE_INT16;
  spec.type_code[2] = OMQ_TYPE_INT32;
  spec.type_code[3] = OMQ_TYPE_INT64;
  spec.type_code[4] = $urandom % 7;
  spec.nullable[4]  = 1'b1;
  spec.null_pct[4]  = omq_gen_range(5, 60);
  for (int c = 0; c < 5; c++) spec.spread[c] = $urandom % 3;
  spec.cap_mode = cap_mode;
  spec.capacity = capacity;
  if (half) begin
    spec.leaf_col[0] = 3;
    spec.spread[3]   = 1;
    spec.sel_pct     = 50;
  end else begin
    spec.nleaves = 0;
  end
endfunction

// Overflow job, clean job and exact-fit job on one ring
task automatic capacity_group(input int unsigned capacity, input bit half, input int ring,
                              output bit overflowed, output bit exact_fit);
  omq_gen_spec_t spec;
  omq_gen_info_t info;
  job_t          job;
  int unsigned   rows;
  string         tag;
  tag = $sformatf("capacity %0d at %0d percent", capacity, half ? 50 : 100);
  expect_clear();
  mem_clear_data();
  jobs.delete();
  memory_stress(omq_gen_range(0, 30));
  u_mem.rd_latency = omq_gen_range(1, 200);
  u_mem.wr_latency = omq_gen_range(1, 60);

  // Overflow
  rows = half ? 2 * capacity + omq_gen_range(2, 80) : capacity + omq_gen_range(1, 40);
  capacity_spec(rows, capacity, OMQ_CAP_GIVEN, half, spec);
  omq_gen_build(tb_mem, used, knobs, next_desc(ring), spec, info);
  expect_job(ring, {tag, " overflow: ", info.text}, job);
  overflowed = job.status == OMQ_ST_CAPACITY;
  if (!half && !overflowed)
    tb_error($sformatf("%s: the model gives status %02h, not CAPACITY", tag, job.status));

  // Clean job behind it
  capacity_spec(omq_gen_range(1, 300), 0, OMQ_CAP_ENOUGH, omq_gen_chance(50), spec);
  omq_gen_build(tb_mem, used, knobs, next_desc(ring), spec, info);
  expect_job(ring, {tag, " clean: ", info.text}, job);
  if (job.status != OMQ_ST_OK)
    tb_error($sformatf("%s: the model gives status %02h to the clean job", tag, job.status));

  // Selected count equal to CAPACITY
  if (half) begin
    capacity_spec(2 * capacity + omq_gen_range(0, 3), 0, OMQ_CAP_EXACT, 1'b1, spec);
  end else begin
    capacity_spec(capacity, capacity, OMQ_CAP_GIVEN, 1'b0, spec);
  end
  omq_gen_build(tb_mem, used, knobs, next_desc(ring), spec, info);
  expect_job(ring, {tag, " exact: ", info.text}, job);
  exact_fit = job.status == OMQ_ST_OK && info.selected == info.capacity;
  if (!exact_fit)
    tb_error($sformatf(
             "%s: exact job has status %02h, %0d selected, CAPACITY %0d",
             tag,
             job.status,
             info.selected,
             info.capacity
             ));

  u_host.write_tail(ring);
  wait_drain();
  if (record_events.size() != 3)
    tb_error($sformatf("%s: %0d records written, expected 3", tag, record_events.size()));
  void'(check_jobs(tag));
endtask

task automatic test_capacity_sweep();
  int unsigned capacities    [$];
  int unsigned overflows = 0;
  int unsigned exact = 0;
  int unsigned groups = 0;
  bit          overflowed;
  bit          exact_fit;
  max_cycles = 20_000_000;
  bring_up(4);
  for (int c = 0; c <= 70; c++) capacities.push_back(c);
  capacities.push_back(127);
  capacities.push_back(128);
  capacities.push_back(129);
  capacities.push_back(255);
  capacities.push_back(256);
  capacities.push_back(257);
  capacities.push_back(1023);

  foreach (capacities[i])
    for (int half = 0; half < 2; half++) begin
      capacity_group(capacities[i], half, i % 4, overflowed, exact_fit);
      groups++;
      if (overflowed) overflows++;
      if (exact_fit) exact++;
    end
  $display("capacity sweep: %0d groups, %0d overflow jobs, %0d exact-fit jobs", groups, overflows,
           exact);
  if (overflows < capacities.size())
    tb_error($sformatf("capacity sweep: only %0d overflow jobs", overflows));
endtask

// ==========================================================================
// Q-channel sweep
// ==========================================================================

function automatic bit record_done(input int ring);
  foreach (record_events[i])
  if (record_events[i].ring == ring && record_events[i].b_cycle != 0) return 1'b1;
  return 1'b0;
endfunction

// A request at each offset from the TAIL write that starts a job (kind 0)
// and from a register read while the job starts (kind 1)
task automatic test_qchannel_sweep();
  bit          stop = 1'b0;
  int          watch_ring = -1;
  int unsigned requests = 0;
  int unsigned watched = 0;
  bring_up(4);
  u_host.max_delay = 0;
  fork
    begin
      for (int kind = 0; kind < 2; kind++)
      for (int offset = 0; offset <= 40; offset++) begin
        omq_gen_info_t        info;
        job_t                 job;
        bit                   denied;
        bit                   accepted;
        bit            [31:0] data;
        int                   ring;
        int unsigned          watched_before;
        string                tag;
        ring = offset % 4;
        tag  = $sformatf("request at +%0d from the TAIL write", offset);
        if (kind == 1) tag = $sformatf("request at +%0d from the TAIL read", offset);
        expect_clear();
        mem_clear_data();
        jobs.delete();
        memory_stress(omq_gen_range(0, 20));
        u_mem.rd_latency = omq_gen_range(1, 80);
        knobs.sel_pct    = 50;
        omq_gen_uniform(tb_mem, used, knobs, next_desc(ring), omq_gen_range(50, 600), 2,
                        $urandom_range(3), 1'b1, 1'b1, info);
        knobs_default();
        expect_job(ring, {tag, ": ", info.text}, job);
        watched_before = watched;

        // A request decided before the TAIL write is taken is accepted, and
        // the write waits for the exit
        if (kind == 0) begin
          fork
            begin
              u_host.write_tail(ring);
              watch_ring = ring;
            end
            begin
              repeat (offset) @(posedge clk);
              u_qch.request_any(accepted, $urandom_range(1, 30));
              denied = !accepted;
            end
          join
        end else begin
          u_host.write_tail(ring);
          watch_ring = ring;
          fork
            u_host.read32(u_host.ring_reg(ring, OMQ_RING_TAIL), data);
            begin
              repeat (offset) @(posedge clk);
              u_qch.request_deny(denied);
            end
          join
          if (data[15:0] != 16'(u_host.ring_tail[ring]))
            tb_error($sformatf(
                     "%s: TAIL read 0x%04h, expected 0x%04h",
                     tag,
                     data[15:0],
                     16'(u_host.ring_tail[ring])
                     ));
        end
        requests++;
        if (kind == 1 && !denied) tb_error($sformatf("%s: request not denied", tag));

        u_host.expect32(u_host.ring_reg(ring, OMQ_RING_TAIL), u_host.ring_tail[ring], 32'hffff);
        wait_drain();
        watch_ring = -1;
        if (watched == watched_before) tb_error($sformatf("%s: qactive never watched", tag));
        if (record_events.size() != 1)
          tb_error($sformatf("%s: %0d records written, expected 1", tag, record_events.size()));
        void'(check_jobs(tag));
      end
      stop = 1'b1;
    end

    // Run state held and QACTIVE high until the record's write response
    while (!stop) begin
      @(posedge clk);
      if (!qacceptn && watch_ring >= 0)
        tb_error($sformatf("Q-channel stopped while ring %0d holds a job", watch_ring));
      if (watch_ring >= 0 && !record_done(watch_ring)) begin
        watched++;
        if (!qactive) tb_error($sformatf("qactive low while ring %0d holds a job", watch_ring));
      end
    end
  join

  u_host.wait_cycles(50);
  if (qactive) tb_error("qactive high after every job ended");
  if (u_qch.denies + u_qch.accepts != requests)
    tb_error($sformatf("Q-channel: %0d denies and %0d accepts for %0d requests", u_qch.denies,
                       u_qch.accepts, requests));
  $display("Q-channel sweep: %0d requests, %0d accepted, %0d denied, qactive watched for %0d cycles",
           requests, u_qch.accepts, u_qch.denies, watched);
endtask

// ==========================================================================
// JOIN
// ==========================================================================

// Run every posted job, check them and start afresh
task automatic join_check(input string tag, input longint unsigned limit = 1_000_000);
  for (int r = 0; r < 4; r++) u_host.write_tail(r);
  wait_drain(limit);
  void'(check_jobs(tag));
  expect_clear();
  mem_clear_data();
  jobs.delete();
endtask

// One job alone, timed from its TAIL write to its record's write response
task automatic join_timed(input string tag, input int ring, input omq_gen_info_t info,
                          output longint unsigned cycles);
  job_t            job;
  longint unsigned start;
  expect_job(ring, {tag, ": ", info.text}, job);
  start = cycle;
  u_host.write_tail(ring);
  wait_drain(4_000_000);
  cycles = 0;
  foreach (record_events[i])
    if (record_events[i].ring == ring && record_events[i].b_cycle != 0)
      cycles = record_events[i].b_cycle - start;
  if (cycles == 0) tb_error($sformatf("%s: no completion record seen", tag));
  void'(check_jobs(tag));
  expect_clear();
  mem_clear_data();
  jobs.delete();
endtask

function automatic void distinct_keys(input int unsigned count, ref longint unsigned keys[$],
                                      ref bit taken[longint unsigned]);
  keys.delete();
  while (keys.size() < count) begin
    longint unsigned value;
    value = omq_gen_rand64();
    if (taken.exists(value)) continue;
    taken[value] = 1'b1;
    keys.push_back(value);
  end
endfunction

function automatic longint unsigned fresh_key(ref bit taken[longint unsigned]);
  longint unsigned value;
  do value = omq_gen_rand64(); while (taken.exists(value));
  return value;
endfunction

// Random joins of one type in batches over the four rings
task automatic test_join_random(input int unsigned jtype);
  omq_gen_info_t info;
  max_cycles     = 20_000_000;
  bring_up(4);
  knobs.max_rows = 1500;
  for (int batch = 0; batch < 8; batch++) begin
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(batch % 4 == 0 ? 0 : 15);
    u_mem.rd_latency = $urandom_range(1, 250);
    for (int i = 0; i < 6; i++) begin
      int ring;
      ring = $urandom_range(3);
      omq_gen_join(tb_mem, used, knobs, next_desc(ring), jtype, i % 2, info);
      post_job(ring, info, 1'b0);
    end
    join_check($sformatf("join type %0d batch %0d", jtype, batch), 4_000_000);
  end
endtask

task automatic test_join_directed();
  omq_gen_info_t      info;
  omq_gen_join_spec_t spec;
  omq_gen_key_knobs_t kk;
  longint unsigned    build      [];
  bit                 build_ok   [];
  longint unsigned    probe      [];
  bit                 probe_ok   [];
  longint unsigned    keys       [$];
  longint unsigned    mates      [$];
  bit                 taken      [longint unsigned];
  longint unsigned    cycles;
  longint unsigned    reference;
  longint unsigned    bound;
  int unsigned        rows;
  max_cycles = 40_000_000;
  bring_up(4);
  memory_stress(10);
  expect_clear();
  mem_clear_data();
  jobs.delete();

  // Chain of 200 consecutive rows of one key among 100 other keys
  distinct_keys(101, keys, taken);
  build = new[300];
  foreach (build[i]) build[i] = i >= 50 && i < 250 ? keys[0] : keys[1+(i<50 ? i : i-200)];
  probe = new[40];
  foreach (probe[i]) probe[i] = i < 8 ? keys[0] : i < 30 ? keys[1+$urandom%100] : fresh_key(taken);
  for (int jtype = 0; jtype < 4; jtype++) begin
    omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), jtype, build, probe, info);
    post_job(0, info, 1'b0);
  end
  join_check("duplicate chain");

  // Null keys on both sides, zero stored under them and zero as a key
  omq_gen_join_plain_spec(7, 6, 1, OMQ_TYPE_INT32, OMQ_JOIN_INNER, spec);
  spec.nullable[0] = 1'b1;
  spec.nullable[4] = 1'b1;
  build            = '{0, 0, 5, 0, 0, 7, 0};
  build_ok         = '{1, 0, 1, 0, 1, 1, 0};
  probe            = '{0, 0, 0, 5, 0, 9};
  probe_ok         = '{0, 1, 0, 1, 1, 0};
  for (int jtype = 0; jtype < 4; jtype++) begin
    spec.jtype = jtype;
    omq_gen_join_build(tb_mem, used, knobs, next_desc(0), spec, build, build_ok, probe, probe_ok,
                       info);
    post_job(0, info, 1'b0);
  end
  omq_gen_join_plain_spec(200, 200, 2, OMQ_TYPE_INT16, OMQ_JOIN_LEFT, spec);
  spec.type_code[1] = OMQ_TYPE_INT64;
  spec.type_code[5] = OMQ_TYPE_DOUBLE;
  for (int c = 0; c < 8; c++) spec.nullable[c] = c % 4 < 2;
  kk               = omq_gen_key_default(4);
  kk.null_pct      = 40;
  kk.zero_null_pct = 100;
  for (int jtype = 0; jtype < 4; jtype++) begin
    spec.jtype = jtype;
    omq_gen_join_keys(spec, kk, build, build_ok, probe, probe_ok);
    omq_gen_join_build(tb_mem, used, knobs, next_desc(0), spec, build, build_ok, probe, probe_ok,
                       info);
    post_job(0, info, 1'b0);
  end
  join_check("null keys");

  // Empty build side, then empty probe side
  taken.delete();
  distinct_keys(50, keys, taken);
  for (int side = 0; side < 2; side++)
    for (int jtype = 0; jtype < 4; jtype++) begin
      build = new[side == 0 ? 0 : 50];
      probe = new[side == 0 ? 50 : 0];
      foreach (build[i]) build[i] = keys[i];
      foreach (probe[i]) probe[i] = keys[i];
      omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), jtype, build, probe, info);
      post_job(0, info, 1'b0);
    end
  join_check("empty side");

  // A build that fills all 16,384 entries
  taken.delete();
  distinct_keys(OMQ_TBL_ENTRIES, keys, taken);
  build = new[OMQ_TBL_ENTRIES];
  probe = new[4096];
  foreach (build[i]) build[i] = keys[i];
  foreach (probe[i]) probe[i] = i % 2 ? keys[$urandom%OMQ_TBL_ENTRIES] : fresh_key(taken);
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_INNER, build, probe, info);
  post_job(0, info, 1'b0);
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_ANTI, build, probe, info);
  post_job(0, info, 1'b0);
  join_check("full table");

  // Every build key on one home, probed with them and with absent keys of
  // the same home
  omq_gen_home_keys($urandom % OMQ_TBL_ENTRIES, 64, keys);
  omq_gen_home_mates(keys, mates);
  build = new[128];
  probe = new[128];
  foreach (build[i]) build[i] = keys[(i*37)%64];
  foreach (probe[i]) probe[i] = i % 2 ? keys[i/2] : mates[i/2];
  for (int jtype = 0; jtype < 4; jtype++) begin
    omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), jtype, build, probe, info);
    post_job(0, info, 1'b0);
  end
  join_check("one home");

  // Crafted keys against random keys of the same counts, on a quiet memory
  memory_stress(0);
  u_mem.rd_latency = 200;
  rows             = 4096;

  // Twenty cycles a row of either side, and a fixed allowance for the
  // descriptor fetch, the read latency and the last write responses
  bound            = 20 * 2 * rows + 4000;
  taken.delete();
  distinct_keys(rows, keys, taken);
  build = new[rows];
  probe = new[rows];
  foreach (build[i]) build[i] = keys[i];
  foreach (probe[i]) probe[i] = i % 2 ? keys[$urandom%rows] : fresh_key(taken);
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_INNER, build, probe, info);
  join_timed("random int64 keys", 0, info, reference);

  foreach (build[i]) build[i] = 64'(OMQ_TBL_ENTRIES) * i;
  foreach (probe[i]) probe[i] = 64'(OMQ_TBL_ENTRIES) * (i % 2 ? $urandom % rows : rows + i);
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_INNER, build, probe, info);
  join_timed("multiples of 16,384", 0, info, cycles);
  $display("join timing: multiples of 16,384 took %0d cycles, random keys %0d, bound %0d", cycles,
           reference, bound);
  if (cycles > bound)
    tb_error($sformatf("multiples of 16,384: %0d cycles, above %0d", cycles, bound));

  omq_gen_join_plain_spec(rows, rows, 2, OMQ_TYPE_INT64, OMQ_JOIN_INNER, spec);
  build    = new[2 * rows];
  build_ok = new[2 * rows];
  probe    = new[2 * rows];
  probe_ok = new[2 * rows];
  foreach (build_ok[i]) build_ok[i] = 1'b1;
  foreach (probe_ok[i]) probe_ok[i] = 1'b1;
  for (int unsigned r = 0; r < rows; r++) begin
    build[r]      = 64'h0123_4567_89AB_CDEF;
    probe[r]      = 64'h0123_4567_89AB_CDEF;
    build[rows+r] = keys[r];
    probe[rows+r] = r % 2 ? keys[$urandom%rows] : fresh_key(taken);
  end
  omq_gen_join_build(tb_mem, used, knobs, next_desc(0), spec, build, build_ok, probe, probe_ok,
                     info);
  join_timed("constant low column", 0, info, cycles);
  $display("join timing: constant low column took %0d cycles, random keys %0d, bound %0d", cycles,
           reference, bound);
  if (cycles > bound)
    tb_error($sformatf("constant low column: %0d cycles, above %0d", cycles, bound));
  if (reference > bound)
    tb_error($sformatf("random int64 keys: %0d cycles, above %0d", reference, bound));
  memory_stress(10);

  // CAPACITY below, at and above the record count
  for (int mode = 0; mode < 3; mode++) begin
    omq_gen_join_plain_spec(300, 300, 1, OMQ_TYPE_INT32, mode == 2 ? OMQ_JOIN_LEFT : OMQ_JOIN_INNER,
                            spec);
    spec.cap_mode = mode == 1 ? OMQ_CAP_EXACT : OMQ_CAP_SMALL;
    kk            = omq_gen_key_default(100);
    kk.hit_pct    = 100;
    omq_gen_join_keys(spec, kk, build, build_ok, probe, probe_ok);
    omq_gen_join_build(tb_mem, used, knobs, next_desc(0), spec, build, build_ok, probe, probe_ok,
                       info);
    post_job(0, info, 1'b0);
    if (info.intended != (mode == 1 ? OMQ_ST_OK : OMQ_ST_CAPACITY))
      tb_error($sformatf("capacity case %0d: generator aimed at status %02h", mode, info.intended));
  end
  join_check("capacity");

  // Malformed jobs
  for (int v = 0; v < OMQ_GEN_JOIN_BAD; v++) begin
    omq_gen_join_bad(tb_mem, used, knobs, next_desc(0), v, info);
    post_job(0, info, 1'b0);
    if (v % 8 == 7) join_check($sformatf("malformed join up to %0d", v));
  end
endtask

// Reset while the probe runs, then keys of the same homes and the old keys
// probed again
task automatic test_join_reset();
  omq_gen_info_t   info;
  job_t            job;
  bit              ok;
  longint unsigned keys    [$];
  longint unsigned mates   [$];
  bit              taken   [longint unsigned];
  longint unsigned build   [];
  longint unsigned probe   [];
  max_cycles = 20_000_000;
  bring_up(4);
  for (int n = 0; n < 4; n++) begin
    int ring;
    int unsigned waited;
    ring = n % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    taken.delete();
    distinct_keys(2000, keys, taken);
    build = new[2000];
    probe = new[16000];
    foreach (build[i]) build[i] = keys[i];
    foreach (probe[i]) probe[i] = keys[$urandom%2000];
    omq_gen_join_int64(tb_mem, used, knobs, next_desc(ring), OMQ_JOIN_INNER, build, probe, info);
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);
    waited = 0;
    while (!probe_phase && waited < 4_000_000) begin
      @(posedge clk);
      waited++;
    end
    u_host.wait_cycles($urandom_range(20, 600));
    if (!probe_phase) tb_error($sformatf("join reset %0d: PROBE not running at the reset", n));

    reset_with_qch(5, 1'b1);
    u_qch.to_run(ok);

    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    omq_gen_home_mates(keys, mates);
    build = new[2000];
    probe = new[4000];
    foreach (build[i]) build[i] = mates[i];
    foreach (probe[i]) probe[i] = i % 2 ? keys[$urandom%2000] : mates[$urandom%2000];
    omq_gen_join_int64(tb_mem, used, knobs, next_desc((n + 1) % 4), n % 2 ? OMQ_JOIN_ANTI :
                       OMQ_JOIN_INNER, build, probe, info);
    post_job((n + 1) % 4, info, 1'b0);
    join_check($sformatf("join after reset %0d", n), 4_000_000);
  end
endtask

// Twenty joins back to back across the epoch wrap. Job j probes its own
// keys and the keys of job j - 15, which had the same epoch before the wrap,
// or of an earlier job.
task automatic test_join_epoch();
  omq_gen_info_t   info;
  longint unsigned history [$];
  longint unsigned keys    [$];
  bit              taken   [longint unsigned];
  longint unsigned build   [];
  longint unsigned probe   [];
  int unsigned     per_job = 300;
  max_cycles = 20_000_000;
  bring_up(5);
  memory_stress(10);
  expect_clear();
  mem_clear_data();
  jobs.delete();
  for (int j = 0; j < 20; j++) begin
    distinct_keys(per_job, keys, taken);
    build = new[per_job];
    probe = new[2 * per_job];
    foreach (build[i]) build[i] = keys[i];
    foreach (probe[i]) begin
      int old;
      old = j >= 15 ? j - 15 : j > 0 ? $urandom % j : -1;
      if (i % 2 == 0 || old < 0) probe[i] = keys[$urandom%per_job];
      else probe[i] = history[old*per_job+$urandom%per_job];
    end
    foreach (keys[i]) history.push_back(keys[i]);
    omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), j % 4, build, probe, info);
    post_job(0, info, 1'b0);
  end
  join_check("epoch wrap", 10_000_000);
endtask

// Read errors on build and probe keys and a write error on the output,
// each followed by a clean join
task automatic test_join_errors();
  omq_gen_info_t   info;
  longint unsigned keys  [$];
  bit              taken [longint unsigned];
  longint unsigned build [];
  longint unsigned probe [];
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(5);
  for (int n = 0; n < 6; n++) begin
    int                    kind;
    job_t                  job;
    longint unsigned       addr;
    bit              [1:0] resp;
    byte unsigned          status;
    kind = n % 3;
    resp = n < 3 ? 2'b10 : 2'b11;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    taken.delete();
    distinct_keys(3000, keys, taken);
    build = new[3000];
    probe = new[3000];
    foreach (build[i]) build[i] = keys[i];
    foreach (probe[i]) probe[i] = keys[$urandom%3000];
    omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_INNER, build, probe, info);
    case (kind)
      0:       addr = info.values_addr[0] + 128 * omq_gen_range(2, 40);
      1:       addr = info.values_addr[4] + 128 * omq_gen_range(2, 40);
      default: addr = info.out_addr + 128 * omq_gen_range(1, 40) + 32;
    endcase
    if (kind == 2) status = resp == 2'b10 ? OMQ_ST_WRITE_SLVERR : OMQ_ST_WRITE_DECERR;
    else status = resp == 2'b10 ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
    err_add(addr, 32, resp, kind == 2);

    job.ring      = 0;
    job.index     = u_host.ring_tail[0];
    job.slot      = u_host.ring_slot(0, job.index);
    job.desc_addr = next_desc(0);
    job.status    = status;
    job.rows_out  = 0;
    job.text      = $sformatf("join error kind %0d at 0x%0h: %s", kind, addr, info.text);
    omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
    omq_ref_record(tb_mem, job.desc_addr, 0, job.slot, u_host.ring_cmpl[0], status, 0, 1'b1,
                   exp_data, exp_mask);
    jobs.push_back(job);
    u_host.ring_tail[0]++;
    u_host.write_tail(0);
    wait_drain(4_000_000);
    void'(check_jobs(job.text));

    expect_clear();
    jobs.delete();
    err_clear();
    omq_gen_join(tb_mem, used, knobs, next_desc(0), $urandom % 4, n % 2, info);
    post_job(0, info, 1'b0);
    join_check($sformatf("join after error kind %0d", kind), 4_000_000);
  end
endtask

// Abort in BUILD_A, BUILD_B and PROBE, then a join on another ring
task automatic test_join_abort();
  bit [OMQ_MODE_W-1:0] phases [3];
  int unsigned         landed [3];
  omq_gen_info_t       info;
  longint unsigned     keys   [$];
  bit                  taken  [longint unsigned];
  longint unsigned     build  [];
  longint unsigned     probe  [];
  phases     = '{OMQ_MODE_BUILD_A, OMQ_MODE_BUILD_B, OMQ_MODE_PROBE};
  landed     = '{0, 0, 0};
  max_cycles = 40_000_000;
  bring_up(4);
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  for (int n = 0; n < 12; n++) begin
    int                  target;
    int                  ring;
    int                  other;
    int unsigned         waited;
    job_t                job;
    bit [OMQ_MODE_W-1:0] start_mode;
    bit [OMQ_MODE_W-1:0] end_mode;
    bit [255:0]          seen;
    target = n % 3;
    ring   = $urandom_range(3);
    other  = (ring + 1 + $urandom_range(2)) % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    taken.delete();
    distinct_keys(8000, keys, taken);
    build = new[8000];
    probe = new[8000];
    foreach (build[i]) build[i] = keys[i];
    foreach (probe[i]) probe[i] = i % 2 ? keys[$urandom%8000] : fresh_key(taken);
    omq_gen_join_int64(tb_mem, used, knobs, next_desc(ring), OMQ_JOIN_INNER, build, probe, info);
    exp_data.delete();
    exp_mask.delete();
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);

    // The mode of the previous job stays until BUILD_A, so wait for that first
    waited = 0;
    while (u_dut.cmd_phase_mode != OMQ_MODE_BUILD_A && waited < 4_000_000) begin
      @(posedge clk);
      waited++;
    end
    while (u_dut.cmd_phase_mode != phases[target] && waited < 4_000_000) begin
      @(posedge clk);
      waited++;
    end
    case (target)
      0:       u_host.wait_cycles($urandom_range(10, 400));
      1:       u_host.wait_cycles($urandom_range(6, 60));
      default: u_host.wait_cycles($urandom_range(10, 1000));
    endcase
    start_mode = u_dut.cmd_phase_mode;
    u_host.ring_abort(ring);
    end_mode = u_dut.cmd_phase_mode;
    wait_drain(4_000_000);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), (job.index + 1) & 16'hffff, 32'hffff);
    settle_abort($sformatf("join abort %0d", n), job, exp_data, exp_mask);
    seen = '0;
    if (tb_mem.exists((u_host.ring_cmpl[ring] + 32 * job.slot) >> 5))
      seen = tb_mem[(u_host.ring_cmpl[ring] + 32 * job.slot) >> 5];
    if (seen[8*OMQ_CMPL_STATUS+:8] == OMQ_ST_ABORTED && start_mode == phases[target] &&
        end_mode == phases[target])
      landed[target]++;

    omq_gen_join(tb_mem, used, knobs, next_desc(other), $urandom % 4, n % 2, info);
    post_job(other, info);
    wait_drain(4_000_000);
    void'(check_jobs($sformatf("join abort %0d", n)));
    if (record_events.size() != 2)
      tb_error($sformatf("join abort %0d: %0d completion records, expected 2", n,
                         record_events.size()));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
  $display("join abort: %0d in BUILD_A, %0d in BUILD_B, %0d in PROBE", landed[0], landed[1],
           landed[2]);
  foreach (landed[i])
    if (landed[i] == 0) tb_error($sformatf("join abort: no abort landed in phase mode %0d",
                                           phases[i]));
endtask

// Probe rate and table reads a row over an 8,192-key build at 50 percent
// load, miss_pct of the probe keys absent from the build
task automatic test_join_probe(input string name, input int unsigned miss_pct);
  omq_gen_info_t   info;
  job_t            job;
  longint unsigned keys  [$];
  bit              taken [longint unsigned];
  longint unsigned build [];
  longint unsigned probe [];
  real             rate;
  real             reads;
  max_cycles = 8_000_000;
  bring_up(4);
  memory_stress(0);
  u_mem.rd_latency = 200;
  expect_clear();
  distinct_keys(8192, keys, taken);
  build = new[8192];
  probe = new[65536];
  foreach (build[i]) build[i] = keys[i];
  foreach (probe[i]) probe[i] = omq_gen_chance(miss_pct) ? fresh_key(taken) : keys[$urandom%8192];
  omq_gen_join_int64(tb_mem, used, knobs, next_desc(0), OMQ_JOIN_INNER, build, probe, info);
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  wait_drain(4_000_000);
  void'(check_jobs({"probe ", name}));

  if (probe_rows != probe.size())
    tb_error($sformatf("probe %s: %0d rows on the key stream in PROBE, expected %0d", name,
                       probe_rows, probe.size()));
  rate  = probe_rows / real'(probe_last - probe_first + 1);
  reads = probe_reads / real'(probe.size());
  $display("PROBE_RATE %s %0.3f", name, rate);
  $display("PROBE_READS %s %0.3f", name, reads);
  $display("probe %s: %0d rows from cycle %0d to %0d, %0d table reads, %0d records", name,
           probe_rows, probe_first, probe_last, probe_reads, job.rows_out);
  if (rate < 1.6) tb_error($sformatf("probe %s: %0.3f rows a cycle, below 1.6", name, rate));
  if (reads > 1.25 && miss_pct == 0)
    tb_error($sformatf("probe %s: %0.3f table reads a row, above 1.25", name, reads));
  else if (reads > 1.25)
    $display("probe %s: %0.3f table reads a row is above the 1.25 bound", name, reads);
endtask

// ==========================================================================
// GROUPBY
// ==========================================================================

int unsigned grp_dumps;

// Dump every GROUPBY job of the list and run the NumPy checker over them
function automatic void grp_numpy(input string tag, ref omq_mem_t inputs);
  string dir;
  int    dumped = 0;
  int    rc;
  dir = $sformatf("%s/%s_%0d_%0d", dump_dir, test_name, seed, grp_dumps++);
  void'($system({"rm -rf ", dir}));
  foreach (jobs[i]) begin
    omq_desc_t desc;
    omq_job_t  job;
    omq_ref_load(inputs, jobs[i].desc_addr, desc, job);
    if (desc.opcode != OMQ_OP_GROUPBY) continue;
    if (omq_dump_pkg::omq_dump_job($sformatf("%s/job%0d", dir, i), inputs, tb_mem,
                                   jobs[i].desc_addr, jobs[i].ring, jobs[i].slot,
                                   u_host.ring_cmpl[jobs[i].ring], CAPS))
      dumped++;
  end
  if (dumped == 0) return;
  $fflush();
  rc = $system({"python3 -B ", numpy_groupby, " ", dir});
  if (rc != 0) tb_error($sformatf("%s: NumPy checker failed on %s (status %0d)", tag, dir, rc));
endfunction

// Wait for every posted job. A stuck engine stops the test, because every
// later job would wait out its limit as well.
task automatic grp_drain(input string tag, input longint unsigned limit);
  bit [31:0] head;
  int        pending;
  wait_drain(limit);
  pending = 0;
  for (int r = 0; r < 4; r++) begin
    u_host.read32(u_host.ring_reg(r, OMQ_RING_HEAD), head);
    pending += (u_host.ring_tail[r] - head) & ((1 << u_host.ring_log2[r]) - 1);
  end
  if (pending == 0) return;
  tb_error($sformatf("%s: %0d jobs still pending, phase mode %0d, test stopped", tag, pending,
                     u_dut.cmd_phase_mode));
  void'(check_jobs(tag));
  $display("TEST FAILED");
  $fatal(1);
endtask

// Run every posted job, check them against the model and NumPy, start
// afresh. Without a limit the wait allows 20 cycles a row and 100,000 more.
task automatic grp_run(input string tag, input longint unsigned limit = 0,
                       input bit numpy = 1'b1);
  omq_mem_t        inputs;
  longint unsigned rows = 0;
  foreach (jobs[i]) rows += omq_mem_rd(tb_mem, jobs[i].desc_addr + OMQ_DESC_ROWS_A, 4);
  if (limit == 0) limit = 100_000 + 20 * rows;
  if (numpy) inputs = tb_mem;
  $display("%s: %0d jobs, %0d rows posted at cycle %0d", tag, jobs.size(), rows, cycle);
  $fflush();
  for (int r = 0; r < 4; r++) u_host.write_tail(r);
  grp_drain(tag, limit);
  void'(check_jobs(tag));
  if (numpy) grp_numpy(tag, inputs);
  expect_clear();
  mem_clear_data();
  jobs.delete();
endtask

// Job whose key column 0 is given row by row, other columns drawn from spec
task automatic grp_build_keys(input int ring, input omq_gen_grp_spec_t spec,
                              input longint unsigned keys[], output omq_gen_info_t info);
  longint unsigned values[];
  bit              valid [];
  spec.rows   = keys.size();
  spec.groups = 1;
  omq_gen_grp_values(spec, values, valid);
  foreach (keys[r]) values[r] = keys[r];
  omq_gen_grp_build(tb_mem, used, knobs, next_desc(ring), spec, values, valid, info);
endtask

task automatic grp_post_keys(input int ring, input omq_gen_grp_spec_t spec,
                             input longint unsigned keys[], output omq_gen_info_t info);
  grp_build_keys(ring, spec, keys, info);
  post_job(ring, info, 1'b0);
endtask

task automatic grp_post(input int ring, input omq_gen_grp_spec_t spec,
                        output omq_gen_info_t info);
  omq_gen_grp_job(tb_mem, used, knobs, next_desc(ring), spec, info);
  post_job(ring, info, 1'b0);
endtask

// COUNT(*), a nullable SUM and the MIN and MAX of a DECIMAL64 column
function automatic void grp_aggs(ref omq_gen_grp_spec_t spec, input int unsigned spread = 1);
  omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
  omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, 10, spread);
  omq_gen_grp_add_agg(spec, $urandom % 2 ? OMQ_AGG_MIN : OMQ_AGG_MAX, 8, OMQ_TYPE_DECIMAL64,
                      1'b0, 0, spread);
endfunction

task automatic grp_expect(input omq_gen_info_t info, input byte unsigned status,
                          input string tag);
  if (info.intended != status)
    tb_error($sformatf("%s: generator aimed at status %02h, not %02h (%s)", tag, info.intended,
                       status, info.text));
endtask

// One group: every row on one key, several key types and row counts
task automatic test_groupby_one();
  byte unsigned      types [] = '{OMQ_TYPE_INT8, OMQ_TYPE_INT64, OMQ_TYPE_DOUBLE, OMQ_TYPE_DATE,
                                  OMQ_TYPE_INT16};
  int unsigned       rows  [] = '{1, 2, 7, 8, 9, 1000, 20000};
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(10);
  foreach (rows[i]) begin
    omq_gen_grp_plain_spec(rows[i], 1, types[i%types.size()], 1, spec);
    spec.nullable[0] = i % 3 == 2;
    spec.null_pct[0] = 0;
    grp_aggs(spec);
    grp_post(i % 4, spec, info);
    if (info.selected != 1) tb_error($sformatf("one group: %0d groups generated", info.selected));
  end
  grp_run("one group");
endtask

// Every row a group of its own
task automatic test_groupby_distinct();
  int unsigned       rows [] = '{2, 100, 3000, 8192};
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(10);
  foreach (rows[i]) begin
    omq_gen_grp_plain_spec(rows[i], i % 2 + 1, OMQ_TYPE_INT64, rows[i], spec);
    grp_aggs(spec);
    grp_post(i % 4, spec, info);
    if (info.selected != rows[i])
      tb_error($sformatf("distinct: %0d groups for %0d rows", info.selected, rows[i]));
  end
  grp_run("distinct");
endtask

// Exactly 8,192 groups, over as many rows and over more
task automatic test_groupby_full();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 40_000_000;
  bring_up(4);
  memory_stress(10);
  for (int n = 0; n < 4; n++) begin
    omq_gen_grp_plain_spec(n < 2 ? OMQ_MAX_GROUPS : 30000, n % 2 ? 2 : 1, OMQ_TYPE_INT64,
                           OMQ_MAX_GROUPS, spec);
    if (n % 2) spec.type_code[1] = OMQ_TYPE_INT32;
    spec.skewed = n == 3;
    grp_aggs(spec);
    grp_post(n, spec, info);
    grp_expect(info, OMQ_ST_OK, "full");
    if (info.selected != OMQ_MAX_GROUPS)
      tb_error($sformatf("full: %0d groups generated", info.selected));
    grp_run($sformatf("full %0d", n));
  end
endtask

// One to four key columns of mixed widths, DOUBLE, DATE and DECIMAL64 keys
task automatic test_groupby_keys();
  byte unsigned      sets  [6][4];
  int unsigned       count [6];
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(10);
  sets[0] = '{OMQ_TYPE_DOUBLE, OMQ_TYPE_INT64, 0, 0};
  sets[1] = '{OMQ_TYPE_INT8, OMQ_TYPE_INT16, OMQ_TYPE_INT32, OMQ_TYPE_INT64};
  sets[2] = '{OMQ_TYPE_DATE, OMQ_TYPE_DECIMAL64, OMQ_TYPE_INT32, 0};
  sets[3] = '{OMQ_TYPE_INT32, OMQ_TYPE_DATE, OMQ_TYPE_INT32, OMQ_TYPE_INT32};
  sets[4] = '{OMQ_TYPE_INT64, OMQ_TYPE_INT8, OMQ_TYPE_INT8, OMQ_TYPE_INT16};
  sets[5] = '{OMQ_TYPE_INT16, OMQ_TYPE_DOUBLE, 0, 0};
  count   = '{2, 4, 3, 4, 4, 2};
  for (int n = 0; n < 6; n++) begin
    omq_gen_grp_plain_spec(omq_gen_range(500, 4000), count[n], OMQ_TYPE_INT8,
                           omq_gen_range(1, 400), spec);
    for (int c = 0; c < count[n]; c++) begin
      spec.type_code[c] = sets[n][c];
      spec.spread[c]    = spec.groups > 30 ? 1 : $urandom % 3;
    end
    grp_aggs(spec);
    grp_post(n % 4, spec, info);
  end
  grp_run("key sets");

  // Random layouts, each key count in turn
  for (int batch = 0; batch < 4; batch++) begin
    for (int k = 1; k <= 4; k++) begin
      do omq_gen_grp_random_spec(knobs, spec); while (spec.keys != k);
      spec.cap_mode = OMQ_CAP_ENOUGH;
      spec.home     = $urandom % 8192;
      grp_post($urandom_range(3), spec, info);
    end
    grp_run($sformatf("random keys %0d", batch));
  end
endtask

// Nullable keys at every null rate, nullable aggregate columns
task automatic test_groupby_nulls();
  int unsigned       rates [] = '{0, 1, 10, 50, 90, 100};
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(10);
  foreach (rates[i]) begin
    omq_gen_grp_plain_spec(omq_gen_range(200, 3000), i % 3 + 1, OMQ_TYPE_INT32,
                           omq_gen_range(1, 50), spec);
    spec.type_code[1] = OMQ_TYPE_INT8;
    spec.type_code[2] = OMQ_TYPE_DOUBLE;
    for (int c = 0; c < spec.keys; c++) begin
      spec.nullable[c] = 1'b1;
      spec.null_pct[c] = c == 0 ? rates[i] : rates[(i+c)%rates.size()];
      spec.spread[c]   = 0;
    end
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 0, 0, 0, 0, 0);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b1, rates[(i+3)%rates.size()], 1);
    omq_gen_grp_add_agg(spec, OMQ_AGG_MIN, 8, OMQ_TYPE_DECIMAL64, 1'b1, 100 - rates[i], 1);
    grp_post(i % 4, spec, info);
  end
  grp_run("nulls");
endtask

// Sums of extreme INT64 and DECIMAL64 values that pass the int64 range
task automatic test_groupby_dec_overflow();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  int unsigned       flagged;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(10);
  flagged = 0;
  for (int n = 0; n < 6; n++) begin
    omq_gen_grp_plain_spec(omq_gen_range(100, 5000), 1, n % 2 ? OMQ_TYPE_INT16 : OMQ_TYPE_INT64,
                           omq_gen_range(1, 20), spec);
    spec.spread[0] = 0;
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_DECIMAL64, 1'b1, 5, OMQ_GRP_EXTREME);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b0, 0, OMQ_GRP_EXTREME);
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_DECIMAL64, 1'b0, 0, 0);
    grp_post(n % 4, spec, info);

    // The stimulus must pass the range in some group
    for (int g = 0; g < info.selected; g++) begin
      longint unsigned at;
      at = info.out_addr + 64 * g + 18;
      if (exp_mask.exists(at >> 5) && exp_data[at>>5][8*at[4:0]+:8] != 0) flagged++;
    end
  end
  $display("decimal overflow: %0d groups with an overflow flag expected", flagged);
  if (flagged == 0) tb_error("decimal overflow: no group passes the int64 range");
  grp_run("decimal overflow");
endtask

// 65,536 rows of -2^63 under three SUMs: -2^79 in each, low bits zero
task automatic test_groupby_min_sum();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   rec;
  bit [255:0]        word;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(5);
  omq_gen_grp_plain_spec(65536, 1, OMQ_TYPE_INT64, 1, spec);
  for (int a = 0; a < 3; a++)
    omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, a == 1 ? OMQ_TYPE_DECIMAL64 : OMQ_TYPE_INT64, 1'b0,
                        0, OMQ_GRP_MIN_ONLY);
  grp_post(0, spec, info);

  // Key, no null bits, overflow bits 0x07 and all-zero fields
  rec  = info.out_addr;
  word = exp_data.exists(rec >> 5) ? exp_data[rec>>5] : '0;
  if (word[8*18+:8] != 8'h07 || word[8*16+:16] != 0)
    tb_error($sformatf("min sum: model record flags %h", word[8*16+:24]));
  word = exp_data.exists((rec + 32) >> 5) ? exp_data[(rec+32)>>5] : '1;
  if (word != '0) tb_error($sformatf("min sum: model aggregates %h", word));
  grp_run("min sum");
endtask

// Runs of one group back to back in both lanes
task automatic test_groupby_burst();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   keys  [];
  longint unsigned   pool  [$];
  bit                taken [longint unsigned];
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(0);
  distinct_keys(20, pool, taken);

  // Runs of 1 to 40 rows over three keys, runs of two, one key throughout
  for (int n = 0; n < 3; n++) begin
    int unsigned row;
    keys = new[20000];
    row  = 0;
    while (row < keys.size()) begin
      int unsigned run;
      longint unsigned key;
      run = n == 0 ? omq_gen_range(1, 40) : n == 1 ? 2 : keys.size();
      key = pool[$urandom%3];
      for (int i = 0; i < run && row < keys.size(); i++) keys[row++] = key;
    end
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    grp_aggs(spec);
    grp_post_keys(0, spec, keys, info);
  end

  // One key throughout, a predicate taking every third row
  omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
  omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT_STAR, 0, 0, 0, 0, 0);
  omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b0, 0, 0);
  keys = new[9001];
  foreach (keys[i]) keys[i] = pool[5];
  grp_build_keys(1, spec, keys, info);
  begin
    int sec;
    sec = OMQ_SEC_LEAF0 * OMQ_SECTION_BYTES;
    omq_mem_wr(tb_mem, info.job_addr + OMQ_HDR_NLEAVES, 1, 1);
    omq_mem_wr(tb_mem, info.job_addr + OMQ_HDR_NNODES, 1, 0);
    omq_mem_wr(tb_mem, info.job_addr + OMQ_HDR_ROOT, 1, 0);
    omq_mem_wr(tb_mem, info.job_addr + sec + OMQ_LEAF_COLUMN, 1, 1);
    omq_mem_wr(tb_mem, info.job_addr + sec + OMQ_LEAF_OPER, 1, OMQ_CMP_GT);
    omq_mem_wr(tb_mem, info.job_addr + sec + OMQ_LEAF_CONST_A, 8, 0);
    for (int r = 0; r < keys.size(); r++)
      omq_mem_wr(tb_mem, info.values_addr[1] + 8 * r, 8, r % 3 == 0 ? 5 : -64'sd5);
  end
  post_job(1, info, 1'b0);
  grp_run("bursts");
endtask

// Groups whose home slots share one bank pair, and groups on one home slot
task automatic test_groupby_collide();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 40_000_000;
  bring_up(4);
  memory_stress(10);
  for (int n = 0; n < 8; n++) begin
    bit same_home;
    same_home = n % 2;
    omq_gen_grp_plain_spec(omq_gen_range(2000, 6000), n < 4 ? 1 : 2, OMQ_TYPE_INT64,
                           same_home ? omq_gen_range(8, 48) : omq_gen_range(200, 2000), spec);
    if (n >= 4) spec.type_code[1] = OMQ_TYPE_INT32;
    spec.collide = same_home ? OMQ_GRP_SAME_HOME : OMQ_GRP_SAME_PAIR;
    spec.home    = $urandom % 8192;
    spec.skewed  = n % 4 >= 2;
    grp_aggs(spec);
    grp_post(n % 4, spec, info);
    if (n % 2) grp_run($sformatf("collide %0d", n / 2));
  end
endtask

// Pairs of groups in turn: A B A B, A A B B and A B C, on distinct homes
// and on one home
task automatic test_groupby_alternate();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  longint unsigned   keys  [];
  longint unsigned   pool  [$];
  bit                taken [longint unsigned];
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(0);
  for (int n = 0; n < 6; n++) begin
    if (n < 3) distinct_keys(3, pool, taken);
    else omq_gen_home_keys($urandom % OMQ_TBL_ENTRIES, 3, pool);
    keys = new[12000];
    foreach (keys[i]) begin
      case (n % 3)
        0:       keys[i] = pool[i%2];
        1:       keys[i] = pool[(i/2)%2];
        default: keys[i] = pool[i%3];
      endcase
    end
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    grp_aggs(spec);
    grp_post_keys(n % 4, spec, keys, info);
    if (n % 3 == 2) grp_run($sformatf("alternate %0d", n / 3));
  end
endtask

// Random jobs over the four rings under random memory stalls
task automatic test_groupby_random();
  omq_gen_info_t info;
  max_cycles     = 40_000_000;
  bring_up(4);
  knobs.max_rows = 3000;
  for (int batch = 0; batch < 10; batch++) begin
    memory_stress(batch % 4 == 0 ? 0 : 15);
    u_mem.rd_latency = $urandom_range(1, 250);
    for (int i = 0; i < 6; i++) begin
      int ring;
      ring = $urandom_range(3);
      omq_gen_groupby(tb_mem, used, knobs, next_desc(ring), info);
      post_job(ring, info, 1'b0);
    end
    grp_run($sformatf("random batch %0d", batch));
  end
endtask

// More groups than the table holds, then a clean job
task automatic test_groupby_overflow();
  int unsigned       groups [] = '{OMQ_MAX_GROUPS + 1, OMQ_MAX_GROUPS + 1, 12000};
  int unsigned       rows   [] = '{OMQ_MAX_GROUPS + 1, 30000, 12000};
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 40_000_000;
  bring_up(4);
  memory_stress(10);
  foreach (groups[i]) begin
    omq_gen_grp_plain_spec(rows[i], 1, OMQ_TYPE_INT64, groups[i], spec);
    grp_aggs(spec);
    grp_post(i % 4, spec, info);
    grp_expect(info, OMQ_ST_PART_OVERFLOW, "overflow");
    omq_gen_grp_plain_spec(5000, 2, OMQ_TYPE_INT32, 3000, spec);
    grp_aggs(spec);
    grp_post((i + 1) % 4, spec, info);
    grp_run($sformatf("overflow %0d", i));
  end
endtask

// CAPACITY below, at and above the group count
task automatic test_groupby_capacity();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 20_000_000;
  bring_up(4);
  memory_stress(10);
  for (int n = 0; n < 9; n++) begin
    omq_gen_grp_plain_spec(omq_gen_range(700, 3000), 1, OMQ_TYPE_INT32, omq_gen_range(2, 600),
                           spec);
    grp_aggs(spec);
    spec.cap_mode = n % 3 == 0 ? OMQ_CAP_SMALL : n % 3 == 1 ? OMQ_CAP_EXACT : OMQ_CAP_GIVEN;
    spec.capacity = n % 3 == 2 ? spec.groups + 1 : 0;
    if (n == 6) begin
      spec.cap_mode = OMQ_CAP_GIVEN;
      spec.capacity = spec.groups - 1;
    end
    grp_post(n % 4, spec, info);
    grp_expect(info, n % 3 == 0 || n == 6 ? OMQ_ST_CAPACITY : OMQ_ST_OK, "capacity");
  end
  omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT32, 1, spec);
  spec.cap_mode = OMQ_CAP_GIVEN;
  spec.capacity = 0;
  grp_post(0, spec, info);
  grp_run("capacity");
endtask

// Faults found before the job starts
task automatic test_groupby_malformed();
  omq_gen_info_t info;
  max_cycles = 20_000_000;
  bring_up(5);
  memory_stress(10);
  for (int rep = 0; rep < 2; rep++)
    for (int v = 0; v < OMQ_GEN_GRP_BAD; v++) begin
      omq_gen_grp_bad(tb_mem, used, knobs, next_desc(0), v, info);
      post_job(0, info, 1'b0);
      if (v % 7 == 6) grp_run($sformatf("malformed up to %0d", v), 0, 1'b0);
    end
endtask

// Wait until the mode reads target, after AGGREGATE was seen
task automatic grp_wait_mode(input bit [OMQ_MODE_W-1:0] target, output bit found);
  int unsigned waited;
  waited = 0;
  while (u_dut.cmd_phase_mode != OMQ_MODE_AGGREGATE && waited < 4_000_000) begin
    @(posedge clk);
    waited++;
  end
  while (u_dut.cmd_phase_mode != target && waited < 4_000_000) begin
    @(posedge clk);
    waited++;
  end
  found = u_dut.cmd_phase_mode == target;
endtask

// Abort in AGGREGATE and in GROUP_OUT, then a job on another ring
task automatic test_groupby_abort();
  bit [OMQ_MODE_W-1:0] phases [2];
  int unsigned         landed [2];
  omq_gen_grp_spec_t   spec;
  omq_gen_info_t       info;
  phases     = '{OMQ_MODE_AGGREGATE, OMQ_MODE_GROUP_OUT};
  landed     = '{0, 0};
  max_cycles = 40_000_000;
  bring_up(4);
  check_reads_drained = 1'b1;
  u_host.max_delay    = 0;
  for (int n = 0; n < 12; n++) begin
    int                  target;
    int                  ring;
    int                  other;
    bit                  found;
    job_t                job;
    bit [OMQ_MODE_W-1:0] start_mode;
    bit [OMQ_MODE_W-1:0] end_mode;
    bit [255:0]          seen;
    target = n % 2;
    ring   = $urandom_range(3);
    other  = (ring + 1 + $urandom_range(2)) % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 3 ? 10 : 0);
    omq_gen_grp_plain_spec(20000, 1, OMQ_TYPE_INT64, 8000, spec);
    grp_aggs(spec);
    omq_gen_grp_job(tb_mem, used, knobs, next_desc(ring), spec, info);
    exp_data.delete();
    exp_mask.delete();
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);
    grp_wait_mode(phases[target], found);
    if (!found) tb_error($sformatf("groupby abort %0d: phase mode %0d never seen", n,
                                   phases[target]));
    u_host.wait_cycles(target == 0 ? $urandom_range(10, 8000) : $urandom_range(10, 3000));
    start_mode = u_dut.cmd_phase_mode;
    u_host.ring_abort(ring);
    end_mode = u_dut.cmd_phase_mode;
    grp_drain(test_name, 1_000_000);
    u_host.expect32(u_host.ring_reg(ring, OMQ_RING_HEAD), (job.index + 1) & 16'hffff, 32'hffff);
    settle_abort($sformatf("groupby abort %0d", n), job, exp_data, exp_mask);
    seen = '0;
    if (tb_mem.exists((u_host.ring_cmpl[ring] + 32 * job.slot) >> 5))
      seen = tb_mem[(u_host.ring_cmpl[ring] + 32 * job.slot) >> 5];
    if (seen[8*OMQ_CMPL_STATUS+:8] == OMQ_ST_ABORTED && start_mode == phases[target] &&
        end_mode == phases[target])
      landed[target]++;

    omq_gen_groupby(tb_mem, used, knobs, next_desc(other), info);
    post_job(other, info);
    grp_drain(test_name, 1_000_000);
    void'(check_jobs($sformatf("groupby abort %0d", n)));
    if (record_events.size() != 2)
      tb_error($sformatf("groupby abort %0d: %0d completion records, expected 2", n,
                         record_events.size()));
    u_host.ring_ctrl(ring, 0, 1'b1);
  end
  $display("groupby abort: %0d in AGGREGATE, %0d in GROUP_OUT", landed[0], landed[1]);
  foreach (landed[i])
    if (landed[i] == 0)
      tb_error($sformatf("groupby abort: no abort landed in phase mode %0d", phases[i]));
endtask

// Read error on an input column in AGGREGATE, or write error on the records
// in GROUP_OUT, each followed by a clean job
task automatic test_groupby_errors(input bit write);
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  max_cycles = 40_000_000;
  bring_up(4);
  memory_stress(5);
  for (int n = 0; n < 6; n++) begin
    job_t                  job;
    longint unsigned       addr;
    bit              [1:0] resp;
    byte unsigned          status;
    resp = n < 3 ? 2'b10 : 2'b11;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    err_clear();
    omq_gen_grp_plain_spec(8000, 1, OMQ_TYPE_INT64, 3000, spec);
    grp_aggs(spec);
    omq_gen_grp_job(tb_mem, used, knobs, next_desc(0), spec, info);
    if (write) addr = info.out_addr + 128 * omq_gen_range(1, 64 * info.selected / 128 - 2) + 32;
    else if (n % 2) addr = info.values_addr[0] + 128 * omq_gen_range(2, 400);
    else addr = info.values_addr[1 + $urandom % 2] + 128 * omq_gen_range(2, 400);
    if (write) status = resp == 2'b10 ? OMQ_ST_WRITE_SLVERR : OMQ_ST_WRITE_DECERR;
    else status = resp == 2'b10 ? OMQ_ST_READ_SLVERR : OMQ_ST_READ_DECERR;
    err_add(addr, 32, resp, write);

    job.ring      = 0;
    job.index     = u_host.ring_tail[0];
    job.slot      = u_host.ring_slot(0, job.index);
    job.desc_addr = next_desc(0);
    job.status    = status;
    job.rows_out  = 0;
    job.text      = $sformatf("groupby %s error at 0x%0h: %s", write ? "write" : "read", addr,
                              info.text);
    omq_ref_out_regions(tb_mem, job.desc_addr, dontcare);
    omq_ref_record(tb_mem, job.desc_addr, 0, job.slot, u_host.ring_cmpl[0], status, 0, 1'b1,
                   exp_data, exp_mask);
    jobs.push_back(job);
    u_host.ring_tail[0]++;
    u_host.write_tail(0);
    grp_drain(test_name, 1_000_000);
    void'(check_jobs(job.text));

    expect_clear();
    jobs.delete();
    err_clear();
    omq_gen_groupby(tb_mem, used, knobs, next_desc(0), info);
    post_job(0, info, 1'b0);
    grp_run($sformatf("groupby after %s error %0d", write ? "write" : "read", n));
  end
endtask

// Keys on the group home slots of the given keys, none equal to them
function automatic void grp_mates(ref longint unsigned keys[$], ref longint unsigned mates[$]);
  longint unsigned spare [int unsigned];
  bit              taken [longint unsigned];
  foreach (keys[i]) taken[keys[i]] = 1'b1;
  mates.delete();
  foreach (keys[i]) begin
    int unsigned home;
    home = omq_ref_group_home({64'd0, keys[i]});
    while (!spare.exists(home)) begin
      longint unsigned value;
      int unsigned     at;
      value = omq_gen_rand64();
      at    = omq_ref_group_home({64'd0, value});
      if (!taken.exists(value) && !spare.exists(at)) spare[at] = value;
    end
    taken[spare[home]] = 1'b1;
    mates.push_back(spare[home]);
    spare.delete(home);
  end
endfunction

// Reset in mid-aggregation, then keys of the same homes and the old keys
task automatic test_groupby_reset();
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  job_t              job;
  bit                ok;
  bit                found;
  longint unsigned   pool  [$];
  longint unsigned   mates [$];
  bit                taken [longint unsigned];
  longint unsigned   keys  [];
  max_cycles = 40_000_000;
  bring_up(4);
  for (int n = 0; n < 4; n++) begin
    int ring;
    ring = n % 4;
    expect_clear();
    mem_clear_data();
    jobs.delete();
    memory_stress(n % 2 ? 10 : 0);
    taken.delete();
    distinct_keys(1000, pool, taken);
    keys = new[20000];
    foreach (keys[i]) keys[i] = pool[$urandom%1000];
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    grp_aggs(spec);
    grp_build_keys(ring, spec, keys, info);
    expect_job(ring, info.text, job);
    u_host.write_tail(ring);
    grp_wait_mode(OMQ_MODE_AGGREGATE, found);
    u_host.wait_cycles($urandom_range(20, 6000));
    if (!agg_phase) tb_error($sformatf("groupby reset %0d: AGGREGATE not running at the reset", n));

    reset_with_qch(5, 1'b1);
    u_qch.to_run(ok);

    expect_clear();
    mem_clear_data();
    jobs.delete();
    for (int r = 0; r < 4; r++) u_host.ring_setup(r, ring_base_addr(r), 4, ring_cmpl_addr(r));
    u_host.write32(OMQ_REG_INT_ENABLE, 32'hff);
    u_host.write32(OMQ_REG_CTRL, 32'h1);
    grp_mates(pool, mates);
    keys = new[6000];
    foreach (keys[i]) keys[i] = i % 2 ? pool[$urandom%1000] : mates[$urandom%1000];
    omq_gen_grp_plain_spec(0, 1, OMQ_TYPE_INT64, 1, spec);
    omq_gen_grp_add_agg(spec, OMQ_AGG_MAX, 8, OMQ_TYPE_INT64, 1'b1, 30, 1);
    omq_gen_grp_add_agg(spec, OMQ_AGG_COUNT, 1, 0, 0, 0, 0);
    grp_post_keys((n + 1) % 4, spec, keys, info);
    grp_run($sformatf("groupby after reset %0d", n));
  end
endtask

// Rows a cycle into omq_agg over 65,536 rows of an INT64 key and one SUM
task automatic test_groupby_rate(input string name, input int unsigned groups);
  omq_gen_grp_spec_t spec;
  omq_gen_info_t     info;
  job_t              job;
  real               rate;
  longint            lost;
  max_cycles = 8_000_000;
  bring_up(4);
  memory_stress(0);
  u_mem.rd_latency = 200;
  expect_clear();
  omq_gen_grp_plain_spec(65536, 1, OMQ_TYPE_INT64, groups, spec);
  omq_gen_grp_add_agg(spec, OMQ_AGG_SUM, 8, OMQ_TYPE_INT64, 1'b0, 0, 1);
  omq_gen_grp_job(tb_mem, used, knobs, next_desc(0), spec, info);
  agg_split_rows = groups;
  if (info.selected != groups)
    tb_error($sformatf("rate %s: %0d groups generated", name, info.selected));
  expect_job(0, info.text, job);
  u_host.write_tail(0);
  grp_drain(test_name, 1_000_000);
  void'(check_jobs({"groupby rate ", name}));

  if (agg_rows != spec.rows)
    tb_error($sformatf("rate %s: %0d rows into omq_agg in AGGREGATE, expected %0d", name, agg_rows,
                       spec.rows));
  rate = agg_rows / real'(agg_last - agg_first + 1);
  $display("GROUPBY_RATE %s %0.3f", name, rate);
  $display("groupby rate %s: %0d rows from cycle %0d to %0d, %0d groups", name, agg_rows,
           agg_first, agg_last, job.rows_out);
  lost = longint'(agg_last - agg_first + 2) - longint'(agg_rows);
  $display("groupby rate %s: %0d cycles lost, %0d by the end of the table sweep (%0d cycles)", name,
           lost, agg_sweep_lost, agg_sweep_cycles);
  $display("groupby rate %s: %0d with no row offered, %0d held by omq_agg after the sweep", name,
           agg_starved, lost - agg_sweep_lost - agg_starved);
  $display("groupby rate %s: %0d lost by row %0d, where every group has been seen, %0d after", name,
           agg_split_lost, groups, lost - agg_split_lost);
  if (rate < 0.99) tb_error($sformatf("rate %s: %0.3f rows a cycle, below 0.99", name, rate));
endtask
