// ============================================================================
// tb_tbl.sv : omq_tbl unit testbench
// ============================================================================

module tb_tbl;

  localparam int PORTS = 4;
  localparam int LANES = 2;
  localparam int ENTRIES = 16384;
  localparam int IDX_W = 14;
  localparam int ENT_W = 256;
  localparam int PAIR_W = 512;
  localparam int TAG_W = 6;
  localparam int PLACES = 32;
  localparam int RD_LAT = 3;
  localparam int SWEEP = 2048;
  localparam int PARKED = 5;
  localparam logic [3:0] MODE_SCAN = 4'd0;
  localparam logic [3:0] MODE_BUILD_A = 4'd1;
  localparam logic [3:0] MODE_BUILD_B = 4'd2;
  localparam logic [3:0] MODE_PROBE = 4'd3;
  localparam logic [3:0] MODE_AGGREGATE = 4'd6;
  localparam logic [3:0] MODE_GROUP_OUT = 4'd7;
  localparam int SLOTS = ENTRIES / 2;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     errors = 0;
  longint cycle = 0;

  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                    cmd_phase_start = 1'b0;
  logic [             3:0] cmd_phase_mode = MODE_SCAN;
  logic                    tbl_busy;
  logic [       PORTS-1:0] req_valid = '0;
  logic [       PORTS-1:0] req_write = '0;
  logic [       PORTS-1:0] req_pair = '0;
  logic [       PORTS-1:0] req_lock = '0;
  logic [       PORTS-1:0] req_unlock = '0;
  logic [ PORTS*IDX_W-1:0] req_entry = '0;
  logic [PORTS*PAIR_W-1:0] req_wdata = '0;
  logic [ PORTS*TAG_W-1:0] req_tag = '0;
  logic [       PORTS-1:0] req_ready;
  logic [       PORTS-1:0] rsp_valid;
  logic [ PORTS*TAG_W-1:0] rsp_tag;
  logic [PORTS*PAIR_W-1:0] rsp_data;
  logic [       LANES-1:0] alloc_valid;
  logic [ LANES*IDX_W-1:0] alloc_entry;
  logic [       LANES-1:0] alloc_take = '0;
  logic                    park_valid;
  logic [       IDX_W-1:0] park_entry;
  logic                    park_take = 1'b0;

  omq_tbl u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_phase_start_i(cmd_phase_start),
    .cmd_phase_mode_i (cmd_phase_mode),
    .tbl_busy_o       (tbl_busy),
    .tbl_req_valid_i  (req_valid),
    .tbl_req_write_i  (req_write),
    .tbl_req_pair_i   (req_pair),
    .tbl_req_lock_i   (req_lock),
    .tbl_req_unlock_i (req_unlock),
    .tbl_req_entry_i  (req_entry),
    .tbl_req_wdata_i  (req_wdata),
    .tbl_req_tag_i    (req_tag),
    .tbl_req_ready_o  (req_ready),
    .tbl_rsp_valid_o  (rsp_valid),
    .tbl_rsp_tag_o    (rsp_tag),
    .tbl_rsp_data_o   (rsp_data),
    .tbl_alloc_valid_o(alloc_valid),
    .tbl_alloc_entry_o(alloc_entry),
    .tbl_alloc_take_i (alloc_take),
    .tbl_park_valid_o (park_valid),
    .tbl_park_entry_o (park_entry),
    .tbl_park_take_i  (park_take)
  );

  task automatic fail(input string what);
    errors++;
    if (errors < 30) $display("ERROR: cycle %0d: %s", cycle, what);
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Table contents as written, with the epoch of the write in bits 3:0
  logic [ENT_W-1:0] model_mem        [ENTRIES];
  int               model_epoch;
  int               model_busy_left;
  bit               model_locked     [ENTRIES];
  int               model_lock_count;
  int               model_occ_count;
  bit               model_occ        [ENTRIES];
  bit               model_parked     [ENTRIES];
  bit               model_walk_set   [ENTRIES];
  bit               model_walk_done  [ENTRIES];
  int               model_walk_size;
  int               model_walk_taken;
  bit               model_in_build_b;
  bit               model_in_group_out;
  bit               model_group;

  typedef struct {
    longint            due;
    logic [TAG_W-1:0]  tag;
    logic [PAIR_W-1:0] data;
  } rsp_t;

  rsp_t       expect_rsp      [PORTS][$];
  logic [7:0] expect_bank_rd;

  // Statistics
  int         stat_reads;
  int         stat_writes;
  int         stat_lock_reads;
  int         stat_takes;
  int         stat_releases;
  int         stat_park_takes;
  int         stat_write_held;
  int         stat_lock_held;
  int         stat_bank_held;
  int         stat_busy_held;

  function automatic string kind_name(input bit write);
    if (write) return "write";
    return "read";
  endfunction

  function automatic int norm(input int entry, input bit pair);
    return pair ? (entry & ~4) : entry;
  endfunction

  function automatic logic [ENT_W-1:0] model_view(input int entry);
    logic [ENT_W-1:0] word = model_mem[entry];
    return (int'(word[3:0]) == model_epoch) ? word : '0;
  endfunction

  function automatic logic [7:0] banks_of(input int entry, input bit pair);
    logic [7:0] need = 8'(1) << (entry % 8);
    if (pair) need |= need << 4;
    return need;
  endfunction

  function automatic void model_occupy(input int entry);
    if (!model_occ[entry]) model_occ_count++;
    model_occ[entry] = 1'b1;
  endfunction

  task automatic model_reset();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      model_mem[entry]       = '0;
      model_locked[entry]    = 1'b0;
      model_occ[entry]       = 1'b0;
      model_parked[entry]    = 1'b0;
      model_walk_set[entry]  = 1'b0;
      model_walk_done[entry] = 1'b0;
    end
    model_epoch      = 15;
    model_busy_left  = 0;
    model_lock_count = 0;
    model_occ_count  = 0;
    model_in_build_b = 1'b0;
    model_in_group_out = 1'b0;
    model_group = 1'b0;
    for (int port = 0; port < PORTS; port++) expect_rsp[port].delete();
    expect_bank_rd = '0;
  endtask

  // The walk offers the parked entries in BUILD_B and the first entries of
  // occupied group slots in GROUP_OUT, as they stand at the phase start
  task automatic model_phase_start(input logic [3:0] mode);
    model_in_build_b   = (mode == MODE_BUILD_B);
    model_in_group_out = (mode == MODE_GROUP_OUT);
    if (mode == MODE_BUILD_A || mode == MODE_AGGREGATE) begin
      model_group = (mode == MODE_AGGREGATE);
      if (model_epoch == 15) begin
        for (int entry = 0; entry < ENTRIES; entry++) model_mem[entry] = '0;
        model_epoch     = 1;
        model_busy_left = SWEEP + 1;
      end else begin
        model_epoch++;
      end
      for (int entry = 0; entry < ENTRIES; entry++) begin
        model_locked[entry] = 1'b0;
        model_occ[entry]    = 1'b0;
        model_parked[entry] = 1'b0;
      end
      model_lock_count = 0;
      model_occ_count  = 0;
    end
    if (mode == MODE_BUILD_B || mode == MODE_GROUP_OUT) begin
      model_walk_size  = 0;
      model_walk_taken = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        model_walk_set[entry] = (mode == MODE_BUILD_B) ? model_parked[entry] :
            (model_occ[entry] && (entry & 4) == 0);
        model_walk_done[entry] = 1'b0;
        model_walk_size += int'(model_walk_set[entry]);
      end
    end
  endtask

  // ==========================================================================
  // Clients
  // ==========================================================================

  typedef struct {
    bit                valid;
    bit                write;
    bit                pair;
    bit                lock;
    bit                unlock;
    int                entry;
    logic [PAIR_W-1:0] wdata;
    logic [TAG_W-1:0]  tag;
  } req_t;

  // An owed entry at or above ENTRIES is a group slot, owed a pair write
  req_t client                  [PORTS];
  int   client_held             [PORTS];
  bit   client_held_pair        [PORTS];
  int   client_owed             [PORTS] [$];
  int   unpark                  [    $];

  // Traffic shape, set per test
  int   traffic_rate = 60;
  int   entry_mode = 0;
  int   pair_rate = 10;
  int   lock_rate = 25;
  int   take_rate = 50;
  int   park_take_rate = 50;
  int   park_rate = 30;
  bit   traffic_on = 1'b0;
  bit   walk_clear = 1'b0;
  int   range_entries = ENTRIES;

  function automatic logic [PAIR_W-1:0] random_data();
    logic [PAIR_W-1:0] data;
    for (int word = 0; word < PAIR_W / 32; word++) data[word*32+:32] = $urandom;
    data[PARKED] = ($urandom_range(99) < park_rate);
    return data;
  endfunction

  function automatic int random_entry();
    case (entry_mode)
      1:       return ($urandom_range(ENTRIES / 8 - 1) << 3) | 3;
      2:       return ($urandom_range(1) == 0) ? 5 : 13;
      3:       return $urandom_range(63);
      default: return $urandom_range(range_entries - 1);
    endcase
  endfunction

  function automatic int owed_entry(input int owed);
    return owed % ENTRIES;
  endfunction

  function automatic bit owed_pair(input int owed);
    return owed >= ENTRIES;
  endfunction

  // A client holds at most one lock of its own and asks for no other lock
  // until it has released it, by an unlocking write or an unlock request.
  // Port 3 owes the unlocking writes of the taken entries and never asks for
  // a lock, so waits on locks never form a cycle.
  task automatic client_next(input int port);
    int owed;
    req_t req;
    int   roll = $urandom_range(99);
    req.valid  = 1'b1;
    req.write  = 1'b0;
    req.pair   = 1'b0;
    req.lock   = 1'b0;
    req.unlock = 1'b0;
    req.wdata  = random_data();
    req.tag    = TAG_W'($urandom);
    req.entry  = random_entry();
    if (client_owed[port].size() > 0 && roll < 60) begin
      owed       = client_owed[port].pop_front();
      req.write  = 1'b1;
      req.unlock = 1'b1;
      req.entry  = owed_entry(owed);
      req.pair   = owed_pair(owed);
    end else if (client_held[port] >= 0 && roll < 40) begin
      req.write  = ($urandom_range(1) == 1);
      req.unlock = 1'b1;
      req.entry  = client_held[port];
      req.pair   = client_held_pair[port];
    end else if (walk_clear) begin
      if (unpark.size() > 0 && roll < 80) begin
        req.write         = 1'b1;
        req.entry         = unpark.pop_front();
        req.wdata[PARKED] = 1'b0;
      end
    end else begin
      req.pair  = ($urandom_range(99) < pair_rate);
      req.write = ($urandom_range(1) == 1);
      if (!req.write && port != PORTS - 1 && client_held[port] < 0 && $urandom_range(
              99
          ) < lock_rate) begin
        req.lock = 1'b1;
      end
      if (req.write && $urandom_range(9) == 0) req.unlock = 1'b1;
      if (req.write && $urandom_range(9) == 0) req.lock = 1'b1;
    end
    client[port] = req;
  endtask

  task automatic drive_ports();
    for (int port = 0; port < PORTS; port++) begin
      req_valid[port]                = client[port].valid;
      req_write[port]                = client[port].write;
      req_pair[port]                 = client[port].pair;
      req_lock[port]                 = client[port].lock;
      req_unlock[port]               = client[port].unlock;
      req_entry[port*IDX_W+:IDX_W]   = IDX_W'(client[port].entry);
      req_wdata[port*PAIR_W+:PAIR_W] = client[port].wdata;
      req_tag[port*TAG_W+:TAG_W]     = client[port].tag;
    end
  endtask

  // ==========================================================================
  // Cycle: check the outputs, update the model, advance
  // ==========================================================================

  task automatic check_cycle();
    logic [7:0] used = '0;
    logic [7:0] bank_rd = '0;
    int         claims = 0;
    int         released = 0;
    int         entry;
    int         lane_entry   [LANES];
    bit         take_now     [LANES];
    bit         lock_ok;
    bit         eligible;
    bit         release_req;
    bit         job_start;
    logic [7:0] need;
    rsp_t       rsp;
    int         release_list [$];
    int         lock_list    [$];

    job_start = cmd_phase_start &&
        (cmd_phase_mode == MODE_BUILD_A || cmd_phase_mode == MODE_AGGREGATE);

    // Sweep window
    if (tbl_busy !== (model_busy_left > 0))
      fail($sformatf("busy %b, model sweep cycles left %0d", tbl_busy, model_busy_left));

    // Responses due this cycle
    for (int port = 0; port < PORTS; port++) begin
      if (expect_rsp[port].size() > 0 && expect_rsp[port][0].due == cycle) begin
        rsp = expect_rsp[port].pop_front();
        if (rsp_valid[port] !== 1'b1) begin
          fail($sformatf("port %0d: read response missing", port));
        end else if (rsp_tag[port*TAG_W+:TAG_W] !== rsp.tag) begin
          fail($sformatf(
               "port %0d: tag %0d, expected %0d", port, rsp_tag[port*TAG_W+:TAG_W], rsp.tag));
        end else if (rsp_data[port*PAIR_W+:PAIR_W] !== rsp.data) begin
          fail($sformatf(
               "port %0d: tag %0d data %h, expected %h",
               port,
               rsp.tag,
               rsp_data[port*PAIR_W+:64],
               rsp.data[63:0]
               ));
        end
      end else if (rsp_valid[port] !== 1'b0) begin
        fail($sformatf("port %0d: response without a read", port));
      end
    end

    // Bank reads of last cycle's grants
    bank_rd = u_dut.tbl_bank_rd;
    if (bank_rd !== expect_bank_rd)
      fail($sformatf("bank reads %b, expected %b", bank_rd, expect_bank_rd));
    expect_bank_rd = '0;

    // Allocator offers
    for (int lane = 0; lane < LANES; lane++) begin
      lane_entry[lane] = int'(alloc_entry[lane*IDX_W+:IDX_W]);
      take_now[lane]   = alloc_take[lane] && alloc_valid[lane];
      if (alloc_valid[lane]) begin
        if (model_occ[lane_entry[lane]] || model_locked[lane_entry[lane]])
          fail($sformatf(
               "allocator lane %0d offers entry %0d (occupied %0d locked %0d)",
               lane,
               lane_entry[lane],
               model_occ[lane_entry[lane]],
               model_locked[lane_entry[lane]]
               ));
        if (model_lock_count + lane + 1 > PLACES)
          fail($sformatf("allocator lane %0d offered with %0d places held", lane, model_lock_count
               ));
        if (model_group && ((lane_entry[lane] & 4) != 0 || model_occ[lane_entry[lane]+4] ||
                            model_locked[lane_entry[lane]+4]))
          fail($sformatf(
               "allocator lane %0d offers entry %0d, not a free group slot", lane, lane_entry[lane]
               ));
      end
    end
    if (alloc_valid[1] && !alloc_valid[0]) fail("allocator lane 1 without lane 0");
    if (job_start && alloc_valid != '0) fail("allocator offers in a job start cycle");
    if (alloc_valid == 2'b11 && lane_entry[0] == lane_entry[1]) fail("allocator lanes equal");

    // Walk offers
    if (park_valid) begin
      entry = int'(park_entry);
      if (!model_in_build_b && !model_in_group_out)
        fail($sformatf("walk offers entry %0d outside BUILD_B and GROUP_OUT", entry));
      else if (!model_walk_set[entry] || model_walk_done[entry])
        fail($sformatf(
             "walk offers entry %0d (set at start %0d, taken %0d)",
             entry,
             model_walk_set[entry],
             model_walk_done[entry]
             ));
    end

    // Takes come first and claim lock places
    for (int lane = 0; lane < LANES; lane++) begin
      if (take_now[lane]) claims++;
    end

    // Grants, in port order
    for (int port = 0; port < PORTS; port++) begin
      if (!client[port].valid) begin
        if (req_ready[port]) fail($sformatf("port %0d: ready without a request", port));
        continue;
      end
      entry       = norm(client[port].entry, client[port].pair);
      release_req = client[port].unlock && !client[port].write;
      need        = release_req ? 8'd0 : banks_of(entry, client[port].pair);
      lock_ok     = 1'b1;
      if (!client[port].write && !release_req && client[port].lock) begin
        lock_ok = !model_locked[entry] && (model_lock_count + claims < PLACES);
        for (int lane = 0; lane < LANES; lane++)
        if (take_now[lane] && lane_entry[lane] == entry) lock_ok = 1'b0;
      end
      eligible = (model_busy_left == 0) && !job_start && ((need & used) == 0) && lock_ok;
      if (req_ready[port] && !eligible) begin
        fail($sformatf(
             "port %0d: %s of entry %0d granted (busy %0d, banks %b over %b, lock %0d)",
             port,
             kind_name(
                 client[port].write
             ),
             entry,
             model_busy_left,
             need,
             used,
             lock_ok
             ));
      end else if (!req_ready[port] && eligible && !client[port].write) begin
        fail($sformatf("port %0d: %s of entry %0d held without cause", port,
                       release_req ? "unlock request" : "read", entry));
      end
      if (!req_ready[port]) begin
        if (eligible) stat_write_held++;
        else if (model_busy_left > 0 || job_start) stat_busy_held++;
        else if (!lock_ok) stat_lock_held++;
        else stat_bank_held++;
        continue;
      end

      // Granted. Releases take effect after this cycle's lookups.
      used |= need;
      if (release_req) begin
        stat_releases++;
        release_list.push_back(entry);
        if (client_held[port] == entry) client_held[port] = -1;
      end else if (client[port].write) begin
        stat_writes++;
        model_mem[entry] = {client[port].wdata[ENT_W-1:4], 4'(model_epoch)};
        if (client[port].pair) begin
          model_mem[entry+4] = {client[port].wdata[PAIR_W-1:ENT_W+4], 4'(model_epoch)};
        end

        // A write with the lock bit leaves both bitmaps as they are
        if (!client[port].lock) begin
          model_occupy(entry);
          if (client[port].pair) begin
            model_occupy(entry + 4);
            model_parked[entry]   = 1'b0;
            model_parked[entry+4] = 1'b0;
          end else begin
            model_parked[entry] = client[port].wdata[PARKED];
          end
        end
        if (client[port].unlock) release_list.push_back(entry);
        if (client[port].unlock && client_held[port] == entry) client_held[port] = -1;
      end else begin
        stat_reads++;
        rsp.due             = cycle + longint'(RD_LAT);
        rsp.tag             = client[port].tag;
        rsp.data            = '0;
        rsp.data[ENT_W-1:0] = model_view(entry);
        if (client[port].pair) rsp.data[PAIR_W-1:ENT_W] = model_view(entry + 4);
        expect_rsp[port].push_back(rsp);
        expect_bank_rd |= need;
        if (client[port].lock) begin
          stat_lock_reads++;
          lock_list.push_back(entry);
          model_locked[entry] = 1'b1;
          claims++;
          client_held[port]      = entry;
          client_held_pair[port] = client[port].pair;
        end
      end
      client[port].valid = 1'b0;
    end

    // Releases reach only the locks granted in earlier cycles
    foreach (release_list[index]) begin
      if (model_locked[release_list[index]] && !(release_list[index] inside {lock_list})) begin
        model_locked[release_list[index]] = 1'b0;
        released++;
      end
    end

    // Takes lock and occupy their entries, both entries of a group slot
    for (int lane = 0; lane < LANES; lane++) begin
      if (take_now[lane]) begin
        stat_takes++;
        entry               = lane_entry[lane];
        model_locked[entry] = 1'b1;
        model_occupy(entry);
        if (model_group) model_occupy(entry + 4);
        client_owed[PORTS-1].push_back(model_group ? entry + ENTRIES : entry);
      end
    end

    // Walk takes
    if (park_valid && park_take) begin
      stat_park_takes++;
      model_walk_done[int'(park_entry)] = 1'b1;
      model_walk_taken++;
      unpark.push_back(int'(park_entry));
    end

    model_lock_count += claims - released;
    if (model_lock_count > PLACES) fail($sformatf("%0d locks held", model_lock_count));
    if (cmd_phase_start) model_phase_start(cmd_phase_mode);
    if (model_busy_left > 0) model_busy_left--;
  endtask

  // ==========================================================================
  // Driver and checker process
  // ==========================================================================

  bit settle_on = 1'b0;
  bit exhaust_on = 1'b0;
  bit claim_release = 1'b0;
  int claim_rate = 0;
  bit start_pending = 1'b0;
  bit sweep_traffic = 1'b0;
  bit start_take = 1'b0;
  logic [LANES-1:0] take_force = '0;

  function automatic req_t unlock_request(input int entry, input bit pair);
    req_t req;
    req.valid  = 1'b1;
    req.write  = 1'b1;
    req.pair   = pair;
    req.lock   = 1'b0;
    req.unlock = 1'b1;
    req.entry  = entry;
    req.wdata  = random_data();
    req.tag    = TAG_W'($urandom);
    return req;
  endfunction

  // Clients finish what they hold or owe before anything new. In AGGREGATE
  // a claim locks a group slot, and with claim_release set it gives the lock
  // back by an unlock request instead of writing the entry.
  task automatic generate_requests();
    int owed;
    for (int port = 0; port < PORTS; port++) begin
      if (client[port].valid) continue;
      if (settle_on || exhaust_on) begin
        if (client_owed[port].size() > 0) begin
          owed         = client_owed[port].pop_front();
          client[port] = unlock_request(owed_entry(owed), owed_pair(owed));
        end else if (client_held[port] >= 0) begin
          client[port] = unlock_request(client_held[port], client_held_pair[port]);
          if (claim_release) client[port].write = 1'b0;
        end else if (exhaust_on && port == 0 && $urandom_range(99) < claim_rate) begin
          client[port]        = unlock_request($urandom_range(ENTRIES - 1), model_group);
          client[port].write  = 1'b0;
          client[port].lock   = 1'b1;
          client[port].unlock = 1'b0;
        end
      end else if (traffic_on && (model_busy_left == 0 || sweep_traffic) && $urandom_range(
              99
          ) < traffic_rate) begin
        client_next(port);
      end
    end
  endtask

  // New requests and takes at the falling edge, checks just before the
  // rising edge. The offer drops with the start pulse, so a take in the start
  // cycle is driven from the offer after the pulse has settled.
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      generate_requests();
      drive_ports();
      if (start_pending) begin
        cmd_phase_start = 1'b1;
        start_pending   = 1'b0;
        alloc_take      = '0;
        park_take       = 1'b0;
        if (start_take) begin
          #1;
          alloc_take = alloc_valid;
        end
      end else begin
        cmd_phase_start = 1'b0;
        alloc_take[0]   = (alloc_valid[0] && ($urandom_range(99) < take_rate)) || take_force[0];
        alloc_take[1]   = (alloc_take[0] && alloc_valid[1] && ($urandom_range(99) < take_rate)) ||
            take_force[1];
        park_take       = park_valid && ($urandom_range(99) < park_take_rate);
      end
      #1;
      check_cycle();
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic ticks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut();
    @(posedge clk);
    rst_n           = 1'b0;
    traffic_on      = 1'b0;
    settle_on       = 1'b0;
    exhaust_on      = 1'b0;
    cmd_phase_start = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      client[port].valid = 1'b0;
      client_held[port]  = -1;
      client_owed[port].delete();
    end
    unpark.delete();
    drive_ports();
    alloc_take = '0;
    park_take  = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
  endtask

  // The mode is held for four cycles ahead of the start pulse
  task automatic phase(input logic [3:0] mode);
    cmd_phase_mode = mode;
    ticks(4);
    start_pending = 1'b1;
    wait (!start_pending);
    ticks(1);
  endtask

  // Stop new traffic and let every client finish what it holds or owes
  task automatic settle();
    int guard = 0;
    bit pending;
    traffic_on = 1'b0;
    take_rate  = 0;
    settle_on  = 1'b1;
    do begin
      ticks(1);
      pending = 1'b0;
      for (int port = 0; port < PORTS; port++) begin
        if (client[port].valid || client_owed[port].size() > 0 || client_held[port] >= 0)
          pending = 1'b1;
      end
      guard++;
    end while (pending && guard < 20000);
    if (pending) fail("clients did not settle");
    ticks(RD_LAT + 2);
    settle_on = 1'b0;
  endtask

  task automatic wait_sweep();
    int guard = 0;
    ticks(1);
    while (model_busy_left > 0 && guard < 3 * SWEEP) begin
      ticks(1);
      guard++;
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic run_random(input int cycles);
    phase(MODE_BUILD_A);
    traffic_on = 1'b1;
    ticks(cycles);
    settle();
  endtask

  // Every entry is taken from the allocator or claimed as a home exactly once.
  // In AGGREGATE every take is a group slot of two entries.
  task automatic run_exhaust(input int rate, input logic [3:0] mode = MODE_BUILD_A);
    int guard = 0;
    int taken_before;
    int units = (mode == MODE_AGGREGATE) ? SLOTS : ENTRIES;

    // No take before the phase, whose unlocking write would land in the job
    take_rate = 0;
    phase(mode);
    take_rate  = 70;
    claim_rate = rate;
    exhaust_on = 1'b1;
    while (model_occ_count < ENTRIES && guard < 200000) begin
      ticks(1);
      guard++;
    end
    exhaust_on = 1'b0;
    if (model_occ_count < ENTRIES) fail($sformatf("only %0d entries occupied", model_occ_count));
    settle();
    taken_before = stat_takes;
    take_rate    = 100;
    ticks(500);
    if (alloc_valid != '0 || stat_takes != taken_before) fail("allocator offers a full table");
    $display("exhaust: %0d taken, %0d claimed by locking reads, %0d cycles", stat_takes,
             stat_lock_reads, guard);
    if ((rate == 0 || claim_release) && stat_takes != units)
      fail($sformatf("%0d takes for %0d slots or entries", stat_takes, units));
  endtask

  // Entries parked in BUILD_A come back once each in BUILD_B
  task automatic run_walk(input int cycles);
    int guard = 0;
    phase(MODE_BUILD_A);
    traffic_on = 1'b1;
    ticks(cycles);
    settle();
    phase(MODE_BUILD_B);
    traffic_on = 1'b1;
    walk_clear = 1'b1;
    while (model_walk_taken < model_walk_size && guard < 100000) begin
      ticks(1);
      guard++;
    end
    settle();
    walk_clear = 1'b0;
    ticks(200);
    if (model_walk_taken != model_walk_size)
      fail($sformatf("walk gave %0d of %0d parked entries", model_walk_taken, model_walk_size));
    $display("walk: %0d parked entries taken in %0d cycles", model_walk_taken, guard);
    if (model_walk_size < 100) fail("too few parked entries to test the walk");
  endtask

  // Seventeen jobs: the epoch wraps once and the table is swept
  task automatic run_wrap();
    for (int job = 0; job < 17; job++) begin
      // Requests made during the sweep wait for its end
      phase((job % 2 == 0) ? MODE_BUILD_A : MODE_AGGREGATE);
      take_rate     = 50;
      traffic_on    = 1'b1;
      sweep_traffic = 1'b1;
      wait_sweep();
      ticks(400);
      settle();
      sweep_traffic = 1'b0;
      phase(MODE_PROBE);
      lock_rate  = 0;
      traffic_on = 1'b1;
      ticks(200);
      settle();
      lock_rate = 25;
    end
    if (model_epoch != 2) fail($sformatf("model epoch %0d after 17 jobs", model_epoch));
  endtask

  // A take and a locking read of the same entry in one cycle. The read must
  // lose and wait for the unlocking write, which comes from the next port.
  // In AGGREGATE the read is a pair read that names the slot by its second
  // entry, and the unlocking write is a pair write.
  task automatic race_case(input int lane, input int port, input bit pair = 1'b0);
    int                entry;
    int                writer = (port + 1) % PORTS;
    int                hold = $urandom_range(2, 8);
    int                guard = 0;
    longint            granted;
    logic [TAG_W-1:0]  tag = TAG_W'($urandom);
    logic [PAIR_W-1:0] data = '0;
    logic [PAIR_W-1:0] expected = '0;

    // Offer on the lane
    do begin
      @(posedge clk);
      #1;
      guard++;
    end while (!(alloc_valid[0] && alloc_valid[lane]) && guard < 1000);
    if (!alloc_valid[lane]) begin
      fail($sformatf("no allocator offer on lane %0d", lane));
      return;
    end

    // Take and locking read together
    entry               = int'(alloc_entry[lane*IDX_W+:IDX_W]);
    take_force          = (lane == 0) ? 2'b01 : 2'b11;
    client[port]        = unlock_request(pair ? entry + 4 : entry, pair);
    client[port].write  = 1'b0;
    client[port].lock   = 1'b1;
    client[port].unlock = 1'b0;
    client[port].tag    = tag;
    @(negedge clk);
    #2;
    take_force = '0;
    for (int slot = client_owed[PORTS-1].size() - 1; slot >= 0; slot--) begin
      if (owed_entry(client_owed[PORTS-1][slot]) == entry) client_owed[PORTS-1].delete(slot);
    end
    if (req_ready[port]) begin
      fail($sformatf("port %0d: locking read of entry %0d granted with its take on lane %0d",
                     port, entry, lane));
      return;
    end

    // Held by the take's lock
    repeat (hold) begin
      @(negedge clk);
      #2;
      if (req_ready[port]) begin
        fail($sformatf("port %0d: locking read of taken entry %0d granted while locked", port,
                       entry));
        return;
      end
    end

    // Unlocking write
    for (int word = 0; word < PAIR_W / 32; word++) data[word*32+:32] = $urandom;
    data[PARKED]         = 1'b0;
    client[writer]       = unlock_request(entry, pair);
    client[writer].wdata = data;
    guard                = 0;
    do begin
      @(negedge clk);
      #2;
      if (req_ready[port]) begin
        fail($sformatf("port %0d: locking read of taken entry %0d granted before its unlock",
                       port, entry));
        return;
      end
      guard++;
    end while (client[writer].valid && guard < 100);
    if (client[writer].valid) begin
      fail($sformatf("port %0d: unlocking write of entry %0d never granted", writer, entry));
      return;
    end

    // Read follows the write
    guard = 0;
    while (client[port].valid && guard < 100) begin
      @(negedge clk);
      #2;
      guard++;
    end
    if (client[port].valid) begin
      fail($sformatf("port %0d: locking read of entry %0d never granted", port, entry));
      return;
    end
    granted = cycle;

    // Data of the unlocking write
    expected[ENT_W-1:0] = {data[ENT_W-1:4], 4'(model_epoch)};
    if (pair) expected[PAIR_W-1:ENT_W] = {data[PAIR_W-1:ENT_W+4], 4'(model_epoch)};
    while (cycle < granted + longint'(RD_LAT)) begin
      @(negedge clk);
      #2;
    end
    if (rsp_valid[port] !== 1'b1 || rsp_tag[port*TAG_W+:TAG_W] !== tag ||
        rsp_data[port*PAIR_W+:PAIR_W] !== expected)
      fail($sformatf("port %0d: locking read of entry %0d did not return the unlocking write",
                     port, entry));
  endtask

  task automatic run_take_race(input logic [3:0] mode = MODE_BUILD_A);
    take_rate = 0;
    phase(mode);
    wait_sweep();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int port = 0; port < PORTS; port++) begin
        race_case(lane, port, mode == MODE_AGGREGATE);
        settle();
      end
    end
    $display("take_race: %0d races, %0d cycles of locking reads held", LANES * PORTS,
             stat_lock_held);
  endtask

  // Wait until a directly driven request has been granted
  task automatic wait_granted(input int port, input string what);
    int guard = 0;
    // Cycles of a sweep do not count, since the first BUILD_A or AGGREGATE
    // after reset sweeps the table
    while (client[port].valid && guard < 200) begin
      ticks(1);
      if (model_busy_left == 0) guard++;
    end
    if (client[port].valid) fail($sformatf("port %0d: %s never granted", port, what));
  endtask

  function automatic req_t lock_read(input int entry, input bit pair);
    req_t req = unlock_request(entry, pair);
    req.write  = 1'b0;
    req.lock   = 1'b1;
    req.unlock = 1'b0;
    return req;
  endfunction

  function automatic req_t release_request(input int entry, input bit pair);
    req_t req = unlock_request(entry, pair);
    req.write = 1'b0;
    return req;
  endfunction

  // Unlock requests. The grants, holds and the absence of read data are
  // checked cycle by cycle against the model, so the steps below only set up
  // the cases: a release that shares a cycle with a write to the entry's
  // bank and a locking read of the entry, a release of a pair lock named by
  // the second entry, and a stale release of an entry that is not locked.
  task automatic run_unlock();
    int entry;
    int granted;
    take_rate = 0;
    phase(MODE_BUILD_A);
    for (int step = 0; step < 64; step++) begin
      entry = $urandom_range(ENTRIES - 1);

      // Lock on port 0
      client[0] = lock_read(entry, 1'b0);
      wait_granted(0, "locking read");
      ticks($urandom_range(0, 3));

      // Write to the same bank, the release and a locking read together
      client[0]        = unlock_request((entry + 8 * $urandom_range(1, 100)) % ENTRIES, 1'b0);
      client[0].unlock = 1'b0;
      client[1]        = release_request(entry, 1'b0);
      client[2]        = lock_read(entry, 1'b0);
      @(negedge clk);
      #2;
      if (client[1].valid) fail($sformatf("unlock request of entry %0d not granted at once", entry));
      if (!client[2].valid) fail($sformatf("locking read of entry %0d granted with its release", entry));
      granted = stat_lock_reads;
      wait_granted(2, "locking read after the release");
      if (stat_lock_reads != granted + 1) fail("locking read after the release not counted");
      wait_granted(0, "write");

      // Port 2 now holds the lock and hands it back the same way
      client[3] = release_request(entry, 1'b0);
      wait_granted(3, "unlock request");
      client_held[2] = -1;

      // Pair lock released through its second entry
      entry = entry & ~4;
      client[1] = lock_read(entry, 1'b1);
      wait_granted(1, "pair locking read");
      client[2] = release_request(entry + 4, 1'b1);
      client[3] = lock_read(entry, 1'b1);
      wait_granted(2, "pair unlock request");
      wait_granted(3, "pair locking read after the release");
      client[0] = release_request(entry, 1'b1);
      wait_granted(0, "pair unlock request");
      client_held[1] = -1;
      client_held[3] = -1;

      // A release of an entry that holds no lock changes nothing
      client[2] = release_request($urandom_range(ENTRIES - 1), 1'b0);
      wait_granted(2, "stale unlock request");
      ticks(RD_LAT + 1);
      if (model_lock_count != 0) fail($sformatf("%0d locks left", model_lock_count));
    end
    $display("unlock: %0d unlock requests granted", stat_releases);
    if (stat_releases < 64 * 4) fail("too few unlock requests");
  endtask

  // The lock table holds PLACES locks: a locking read past them waits for a
  // release, and the allocator offers nothing while the table is full
  task automatic run_locks();
    int entries[$];
    int entry;
    int guard;
    take_rate = 0;
    phase(MODE_BUILD_A);
    while (entries.size() < PLACES) begin
      entry = $urandom_range(ENTRIES - 1);
      if (entry inside {entries}) continue;
      client[entries.size() % PORTS] = lock_read(entry, 1'b0);
      wait_granted(entries.size() % PORTS, "locking read");
      entries.push_back(entry);
    end
    if (model_lock_count != PLACES) fail($sformatf("%0d locks held", model_lock_count));

    // One more must wait
    do entry = $urandom_range(ENTRIES - 1); while (entry inside {entries});
    client[0] = lock_read(entry, 1'b0);
    take_rate = 100;
    ticks(50);
    if (!client[0].valid) fail("locking read granted with every place held");
    if (alloc_valid != '0) fail("allocator offers with every place held");
    take_rate = 0;
    ticks(2);

    // Until a release frees a place
    client[1] = release_request(entries.pop_front(), 1'b0);
    wait_granted(1, "unlock request");
    wait_granted(0, "locking read after a release");
    entries.push_back(entry);
    for (int index = 0; index < entries.size(); index++) begin
      client[1 + index % (PORTS - 1)] = release_request(entries[index], 1'b0);
      wait_granted(1 + index % (PORTS - 1), "unlock request");
    end
    for (int port = 0; port < PORTS; port++) client_held[port] = -1;
    ticks(RD_LAT + 1);
    if (model_lock_count != 0) fail($sformatf("%0d locks left", model_lock_count));
    guard = 0;
    while (alloc_valid == '0 && guard < 100) begin
      ticks(1);
      guard++;
    end
    if (alloc_valid == '0) fail("allocator offers nothing after the locks are released");
    $display("locks: %0d places filled and released", PLACES);
  endtask

  // A locking read, a write and a take presented in a job start cycle. None
  // may be granted in that cycle, and each must take effect in the new job:
  // the lock holds off a second locking read until its release, the write
  // reads back under the new epoch and the take waits for the next offer.
  task automatic run_start_grab();
    int               locked;
    int               written;
    int               owed_before;
    logic [3:0]       mode;
    logic [PAIR_W-1:0] data;
    for (int step = 0; step < 32; step++) begin
      mode = (step % 2 == 0) ? MODE_BUILD_A : MODE_AGGREGATE;
      take_rate = 0;
      cmd_phase_mode = mode;
      ticks(4);
      #1;
      if (!alloc_valid[0]) fail("no allocator offer ahead of the job start");

      locked = $urandom_range(ENTRIES - 1);
      do written = $urandom_range(ENTRIES - 1); while ((written % 8) == (locked % 8));
      client[0] = lock_read(locked, 1'b0);
      client[2] = unlock_request(written, 1'b0);
      client[2].unlock = 1'b0;
      data = client[2].wdata;
      owed_before = client_owed[PORTS-1].size();
      start_take = 1'b1;
      start_pending = 1'b1;
      wait (!start_pending);
      @(posedge clk);
      #1;
      start_take = 1'b0;
      if (client_owed[PORTS-1].size() != owed_before) fail("take granted in a job start cycle");
      if (!client[0].valid || !client[2].valid) fail("request granted in a job start cycle");

      // The sixteenth start wraps the epoch and sweeps the table first
      if (model_busy_left > 0) wait_sweep();
      wait_granted(0, "locking read after the start");
      wait_granted(2, "write after the start");

      // The lock holds in the new job
      client[1] = lock_read(locked, 1'b0);
      ticks($urandom_range(4, 12));
      if (!client[1].valid) fail($sformatf("entry %0d not locked by its start cycle read", locked));
      client[3] = release_request(locked, 1'b0);
      wait_granted(3, "unlock request");
      wait_granted(1, "locking read after the release");
      client[3] = release_request(locked, 1'b0);
      wait_granted(3, "unlock request");
      client_held[0] = -1;
      client_held[1] = -1;

      // The write reads back, its data checked against the model
      client[1] = unlock_request(written, 1'b0);
      client[1].write = 1'b0;
      client[1].unlock = 1'b0;
      wait_granted(1, "read of the start cycle write");
      if (model_mem[written] != {data[ENT_W-1:4], 4'(model_epoch)})
        fail($sformatf("entry %0d: start cycle write not in the new job", written));

      // A take in the next cycles
      take_rate = 100;
      ticks(4);
      take_rate = 0;
      if (client_owed[PORTS-1].size() == owed_before) fail("no take after the job start");
      settle();
    end
    if (model_lock_count != 0) fail($sformatf("%0d locks left", model_lock_count));
    $display("start_grab: 32 job starts with a locking read, a write and a take");
  endtask

  // AGGREGATE traffic with pair requests, then the walk over the occupied
  // slots in GROUP_OUT
  task automatic run_group_walk(input int cycles);
    int guard = 0;
    phase(MODE_AGGREGATE);
    traffic_on = 1'b1;
    take_rate  = 50;
    ticks(cycles);
    settle();
    group_out_walk();
    if (model_walk_size < 100) fail("too few group slots to test the walk");
  endtask

  // Take every offered slot, then check that the walk stays quiet
  task automatic group_out_walk();
    int guard = 0;
    phase(MODE_GROUP_OUT);
    while (model_walk_taken < model_walk_size && guard < 200000) begin
      ticks(1);
      guard++;
    end
    park_take_rate = 100;
    ticks(500);
    if (park_valid) fail("walk still offers after every slot was taken");
    if (model_walk_taken != model_walk_size)
      fail($sformatf("walk gave %0d of %0d group slots", model_walk_taken, model_walk_size));
    $display("group walk: %0d slots taken in %0d cycles", model_walk_taken, guard);
  endtask

  initial begin
    string test;
    int    seed;
    int    cycles;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("PARK_TAKE=%d", park_take_rate)) park_take_rate = 50;
    reset_dut();
    wait_sweep();
    case (test)
      "random": begin
        run_random(cycles);
        take_rate = 50;
        phase(MODE_AGGREGATE);
        traffic_on = 1'b1;
        ticks(cycles);
        settle();
      end
      "pair": begin
        pair_rate     = 60;
        range_entries = 512;
        run_random(cycles);
      end
      "bank": begin
        entry_mode = 1;
        run_random(cycles);
      end
      "entry": begin
        entry_mode = 2;
        run_random(cycles);
      end
      "word": begin
        entry_mode = 3;
        run_random(cycles);
      end
      "exhaust": run_exhaust(0);
      "claim":   run_exhaust(40);
      "walk": begin
        range_entries = 2048;
        park_rate     = 50;
        run_walk(cycles);
      end
      "wrap": begin
        range_entries = 256;
        run_wrap();
      end
      "reset": begin
        run_random(cycles / 4);
        reset_dut();
        wait_sweep();
        take_rate = 50;
        run_random(cycles / 4);
      end
      "take_race": run_take_race();
      "unlock": run_unlock();
      "locks": run_locks();
      "group_alloc": begin
        run_exhaust(0, MODE_AGGREGATE);
        group_out_walk();
        if (model_walk_size != SLOTS)
          fail($sformatf("full table walk offered %0d slots", model_walk_size));
      end
      "group_claim": begin
        claim_release = 1'b1;
        run_exhaust(40, MODE_AGGREGATE);
      end
      "group_walk": begin
        pair_rate     = 60;
        range_entries = 4096;
        run_group_walk(cycles);

        // An empty table offers nothing
        phase(MODE_AGGREGATE);
        ticks(100);
        group_out_walk();
        if (model_walk_size != 0) fail("empty table has group slots");
      end
      "group_race": run_take_race(MODE_AGGREGATE);
      "start_grab": run_start_grab();
      default:   fail($sformatf("unknown +TEST=%s", test));
    endcase
    ticks(10);
    $display("reads %0d writes %0d locking reads %0d takes %0d parked takes %0d", stat_reads,
             stat_writes, stat_lock_reads, stat_takes, stat_park_takes);
    $display("held: %0d by the sweep, %0d by bank, %0d by lock, %0d writes by the update queue",
             stat_busy_held, stat_bank_held, stat_lock_held, stat_write_held);
    if (stat_reads == 0 && test != "exhaust" && test != "group_alloc" && test != "locks" &&
        test != "unlock")
      fail("no read was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
