// ============================================================================
// omq_tbl_chk.sv : hash table port, lock and queue room assertions
// ============================================================================

module omq_tbl_chk #(
  parameter int PORTS    = 4,
  parameter int LANES    = 2,
  parameter int IDX_W    = 14,
  parameter int PAIR_W   = 512,
  parameter int TAG_W    = 6,
  parameter int PLACES   = 16,
  parameter int RD_LAT   = 3,
  parameter int MODE_W   = 4,
  parameter int QUEUE    = 16,
  parameter bit SELFTEST = 1'b0
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    cmd_phase_start_i,
  input logic [      MODE_W-1:0] cmd_phase_mode_i,
  input logic                    cmd_phase_flush_i,
  input logic                    tbl_busy_o,
  input logic [       PORTS-1:0] tbl_req_valid_i,
  input logic [       PORTS-1:0] tbl_req_write_i,
  input logic [       PORTS-1:0] tbl_req_pair_i,
  input logic [       PORTS-1:0] tbl_req_lock_i,
  input logic [       PORTS-1:0] tbl_req_unlock_i,
  input logic [ PORTS*IDX_W-1:0] tbl_req_entry_i,
  input logic [PORTS*PAIR_W-1:0] tbl_req_wdata_i,
  input logic [ PORTS*TAG_W-1:0] tbl_req_tag_i,
  input logic [       PORTS-1:0] tbl_req_ready_o,
  input logic [       PORTS-1:0] tbl_rsp_valid_o,
  input logic [ PORTS*TAG_W-1:0] tbl_rsp_tag_o,
  input logic [       LANES-1:0] tbl_alloc_valid_o,
  input logic [ LANES*IDX_W-1:0] tbl_alloc_entry_o,
  input logic [       LANES-1:0] tbl_alloc_take_i,
  input logic [      PLACES-1:0] lock_valid_i,
  input logic [PLACES*IDX_W-1:0] lock_entry_i,
  input logic                    bmp_room_i,
  input logic [ $clog2(QUEUE):0] bmp_level_i
);

  int fail_count;
  int caught     [string];

  task automatic report(input string rule, input string detail);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s: %s", $time, rule, detail);
    else $error("%m: %s: %s", rule, detail);
  endtask

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int ENTRIES = 1 << IDX_W;
  localparam logic [MODE_W-1:0] MODE_BUILD_A = 4'd1;
  localparam logic [MODE_W-1:0] MODE_AGGREGATE = 4'd6;

  logic [PORTS-1:0] chk_grant;
  logic [PORTS-1:0] chk_release;
  logic [PORTS-1:0] chk_read;
  logic             chk_job_start;
  logic             chk_group_q;

  // Unlock without write is an unlock request, which returns no data
  assign chk_grant = tbl_req_valid_i & tbl_req_ready_o;
  assign chk_release = tbl_req_unlock_i & ~tbl_req_write_i;
  assign chk_read = chk_grant & ~tbl_req_write_i & ~chk_release;
  assign chk_job_start = cmd_phase_start_i &&
                         (cmd_phase_mode_i == MODE_BUILD_A || cmd_phase_mode_i == MODE_AGGREGATE);

  // Group slots are allocated from AGGREGATE to the next job start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_group_q <= 1'b0;
    else if (chk_job_start) chk_group_q <= cmd_phase_mode_i == MODE_AGGREGATE;
  end

  // ==========================================================================
  // Request and response ports
  // ==========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [IDX_W+PAIR_W+TAG_W+3:0] fields;

    assign fields = {
      tbl_req_write_i[port],
      tbl_req_pair_i[port],
      tbl_req_lock_i[port],
      tbl_req_unlock_i[port],
      tbl_req_entry_i[port*IDX_W+:IDX_W],
      tbl_req_wdata_i[port*PAIR_W+:PAIR_W],
      tbl_req_tag_i[port*TAG_W+:TAG_W]
    };

    logic                          held_q;
    logic                          flush_q;
    logic [IDX_W+PAIR_W+TAG_W+3:0] fields_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q  <= 1'b0;
        flush_q <= 1'b0;
      end else begin
        held_q  <= tbl_req_valid_i[port] && !tbl_req_ready_o[port];
        flush_q <= cmd_phase_flush_i;
      end
    end

    // A request left waiting in the cycle of a phase flush may be withdrawn
    // in the next one, but never changed
    always_ff @(posedge clk) begin
      fields_q <= fields;
      if (rst_n && held_q) begin
        a_req_hold :
        assert (tbl_req_valid_i[port] || flush_q)
        else report("req_hold", $sformatf("port %0d request withdrawn before its grant", port));
        a_req_stable :
        assert (!tbl_req_valid_i[port] || fields == fields_q)
        else report("req_stable", $sformatf("port %0d request changed before its grant", port));
      end
    end
  end

  // Reads granted RD_LAT cycles ago
  logic [      PORTS-1:0] chk_read_pipe[RD_LAT];
  logic [PORTS*TAG_W-1:0] chk_tag_pipe [RD_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_pipe <= '{default: '0};
    end else begin
      chk_read_pipe[0] <= chk_read;
      for (int stage = 1; stage < RD_LAT; stage++) chk_read_pipe[stage] <= chk_read_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    chk_tag_pipe[0] <= tbl_req_tag_i;
    for (int stage = 1; stage < RD_LAT; stage++) chk_tag_pipe[stage] <= chk_tag_pipe[stage-1];
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_rsp_latency :
      assert (tbl_rsp_valid_o == chk_read_pipe[RD_LAT-1])
      else
        report("rsp_latency", $sformatf(
               "response valid %b, reads granted %0d cycles ago %b",
               tbl_rsp_valid_o,
               RD_LAT,
               chk_read_pipe[RD_LAT-1]
               ));
      for (int port = 0; port < PORTS; port++) begin
        a_rsp_tag :
        assert (!tbl_rsp_valid_o[port] ||
                tbl_rsp_tag_o[port*TAG_W+:TAG_W] == chk_tag_pipe[RD_LAT-1][port*TAG_W+:TAG_W])
        else report("rsp_tag", $sformatf("port %0d response tag differs from its read", port));
      end
    end
  end

  a_no_grant_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) tbl_busy_o |-> (tbl_req_ready_o == '0))
  else report("no_grant_in_sweep", $sformatf("ready %b", tbl_req_ready_o));

  a_no_grant_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    chk_job_start |-> (tbl_req_ready_o == '0) && (tbl_alloc_valid_o == '0))
  else
    report("no_grant_at_start", $sformatf("ready %b, offers %b", tbl_req_ready_o, tbl_alloc_valid_o
           ));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !$isunknown(
      {tbl_busy_o, tbl_req_ready_o, tbl_rsp_valid_o, tbl_alloc_valid_o}
  ))
  else
    report("known", $sformatf(
           "busy %b, ready %b, response %b, offers %b",
           tbl_busy_o,
           tbl_req_ready_o,
           tbl_rsp_valid_o,
           tbl_alloc_valid_o
           ));

  // ==========================================================================
  // Allocator lanes
  // ==========================================================================

  a_lane_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    tbl_alloc_valid_o[1] |-> tbl_alloc_valid_o[0])
  else report("lane_offer", "lane 1 offered without lane 0");

  a_lane_take :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) tbl_alloc_take_i[1] |-> tbl_alloc_take_i[0])
  else report("lane_take", "lane 1 taken without lane 0");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    ((tbl_alloc_take_i & ~tbl_alloc_valid_o) == '0))
  else report("take_offered", $sformatf("take %b, offers %b", tbl_alloc_take_i, tbl_alloc_valid_o));

  a_lanes_differ :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    tbl_alloc_valid_o[1] |->
      (tbl_alloc_entry_o[IDX_W+:IDX_W] != tbl_alloc_entry_o[0+:IDX_W]))
  else report("lanes_differ", $sformatf("both lanes offer entry %0d", tbl_alloc_entry_o[0+:IDX_W]));

  // ==========================================================================
  // Lock table
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int first = 0; first < PLACES; first++) begin
        for (int second = first + 1; second < PLACES; second++) begin
          a_locked_once :
          assert (!(lock_valid_i[first] && lock_valid_i[second] &&
                    lock_entry_i[first*IDX_W+:IDX_W] == lock_entry_i[second*IDX_W+:IDX_W]))
          else
            report("locked_once", $sformatf(
                   "entry %0d locked twice", lock_entry_i[first*IDX_W+:IDX_W]));
        end
      end
    end
  end

  // ==========================================================================
  // Bitmap update queue room
  // ==========================================================================

  // The room flag must equal the fit of the queue level plus the updates
  // granted in the cycle before, with room left for a whole cycle of
  // updates. Writes without the lock bit and takes are updates.
  localparam int ROOM = QUEUE - PORTS - LANES;

  logic [PORTS-1:0] chk_write;
  logic [LANES-1:0] chk_take;
  int               chk_updates;
  int               chk_updates_q;

  assign chk_write   = chk_grant & tbl_req_write_i & ~tbl_req_lock_i;
  assign chk_take[0] = tbl_alloc_take_i[0] && tbl_alloc_valid_o[0];

  for (genvar lane = 1; lane < LANES; lane++) begin : g_take
    assign chk_take[lane] = chk_take[lane-1] && tbl_alloc_take_i[lane] && tbl_alloc_valid_o[lane];
  end

  assign chk_updates = $countones(chk_write) + $countones(chk_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_updates_q <= 0;
    else if (chk_job_start) chk_updates_q <= 0;
    else chk_updates_q <= chk_updates;
  end

  always_ff @(posedge clk) begin
    if (rst_n && chk_live_q) begin
      a_bmp_room :
      assert (bmp_room_i == (int'(bmp_level_i) + chk_updates_q <= ROOM))
      else
        report("bmp_room", $sformatf(
               "room flag %b, queue level %0d, updates granted %0d",
               bmp_room_i,
               bmp_level_i,
               chk_updates_q
               ));
    end
  end

  // ==========================================================================
  // Shadow occupancy and locks
  // ==========================================================================

  // Kept from the port traffic alone: a granted write without the lock bit
  // or a take occupies its entry, a locking read or a take locks it until
  // the unlocking write or unlock request. In AGGREGATE a take is a group
  // slot: both entries are occupied and the lock is held on the first.
  bit shadow_occ [ENTRIES];
  bit shadow_lock[ENTRIES];

  function automatic int norm(input int entry, input bit pair);
    return pair ? (entry & ~4) : entry;
  endfunction

  // The table sees no edge during reset, so the shadow is also cleared at
  // the first edge after it
  always_ff @(posedge clk) begin
    int entry;
    if (!rst_n || !chk_live_q || chk_job_start) begin
      shadow_occ  <= '{default: 1'b0};
      shadow_lock <= '{default: 1'b0};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (tbl_alloc_valid_o[lane]) begin
          entry = int'(tbl_alloc_entry_o[lane*IDX_W+:IDX_W]);
          a_offer_free :
          assert (!shadow_occ[entry] && !shadow_lock[entry])
          else
            report("offer_free", $sformatf(
                   "entry %0d offered while %s", entry, shadow_occ[entry] ? "occupied" : "locked"));
          if (chk_group_q) begin
            a_offer_slot :
            assert ((entry & 4) == 0 && !shadow_occ[entry+4] && !shadow_lock[entry+4])
            else report("offer_slot", $sformatf("entry %0d offered as a free group slot", entry));
          end
        end
        if (tbl_alloc_take_i[lane] && tbl_alloc_valid_o[lane]) begin
          entry = int'(tbl_alloc_entry_o[lane*IDX_W+:IDX_W]);
          shadow_occ[entry]  <= 1'b1;
          shadow_lock[entry] <= 1'b1;
          if (chk_group_q && (entry & 4) == 0) shadow_occ[entry+4] <= 1'b1;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        entry = norm(int'(tbl_req_entry_i[port*IDX_W+:IDX_W]), tbl_req_pair_i[port]);
        if (chk_grant[port] && tbl_req_write_i[port]) begin
          if (!tbl_req_lock_i[port]) shadow_occ[entry] <= 1'b1;
          if (!tbl_req_lock_i[port] && tbl_req_pair_i[port]) shadow_occ[entry+4] <= 1'b1;
          if (tbl_req_unlock_i[port]) shadow_lock[entry] <= 1'b0;
        end
        if (chk_grant[port] && chk_release[port]) shadow_lock[entry] <= 1'b0;
        if (chk_read[port] && tbl_req_lock_i[port]) begin
          a_lock_free_entry :
          assert (!shadow_lock[entry])
          else
            report("lock_free_entry", $sformatf("locking read of locked entry %0d granted", entry));
          shadow_lock[entry] <= 1'b1;
        end
      end
    end
  end

endmodule
