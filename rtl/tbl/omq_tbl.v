// ============================================================================
// omq_tbl.v : shared on-chip hash table
// ============================================================================

module omq_tbl (
  clk,
  rst_n,
  cmd_phase_start_i,
  cmd_phase_mode_i,
  tbl_busy_o,
  tbl_work_o,
  tbl_req_valid_i,
  tbl_req_write_i,
  tbl_req_pair_i,
  tbl_req_lock_i,
  tbl_req_unlock_i,
  tbl_req_entry_i,
  tbl_req_wdata_i,
  tbl_req_tag_i,
  tbl_req_ready_o,
  tbl_rsp_valid_o,
  tbl_rsp_tag_o,
  tbl_rsp_data_o,
  tbl_alloc_valid_o,
  tbl_alloc_entry_o,
  tbl_alloc_take_i,
  tbl_park_valid_o,
  tbl_park_entry_o,
  tbl_park_take_i
);

  `include "omq_cfg.vh"
  `include "omq_stream.vh"
  `include "omq_tbl.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer BANKS = OMQ_TBL_BANKS;
  localparam integer BANK_W = OMQ_TBL_BANK_W;
  localparam integer ROW_W = OMQ_TBL_ROW_W;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer ENT_W = OMQ_TBL_ENTRY_W;
  localparam integer PAIR_W = OMQ_TBL_PAIR_W;
  localparam integer TAG_W = OMQ_TBL_TAG_W;
  localparam integer EPOCH_W = OMQ_TBL_EPOCH_W;
  localparam integer PLACES = OMQ_TBL_LOCKS;
  localparam integer MODE_W = OMQ_MODE_W;
  localparam integer WORD_W = 64;
  localparam integer WORDS = OMQ_TBL_ENTRIES / WORD_W;
  localparam integer WADDR_W = IDX_W - $clog2(WORD_W);
  localparam integer DEPTH = 16;
  localparam integer HALF = BANKS / 2;
  localparam [BANK_W-1:0] HIGH_BANKS = HALF[BANK_W-1:0];
  localparam [EPOCH_W-1:0] EPOCH_LAST = {EPOCH_W{1'b1}};
  localparam [EPOCH_W-1:0] EPOCH_FIRST = 1;
  localparam [ROW_W-1:0] ROW_LAST = {ROW_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire cmd_phase_start_i;
  input wire [MODE_W-1:0] cmd_phase_mode_i;
  output wire tbl_busy_o;
  output wire tbl_work_o;
  input wire [PORTS-1:0] tbl_req_valid_i;
  input wire [PORTS-1:0] tbl_req_write_i;
  input wire [PORTS-1:0] tbl_req_pair_i;
  input wire [PORTS-1:0] tbl_req_lock_i;
  input wire [PORTS-1:0] tbl_req_unlock_i;
  input wire [PORTS*IDX_W-1:0] tbl_req_entry_i;
  input wire [PORTS*PAIR_W-1:0] tbl_req_wdata_i;
  input wire [PORTS*TAG_W-1:0] tbl_req_tag_i;
  output wire [PORTS-1:0] tbl_req_ready_o;
  output wire [PORTS-1:0] tbl_rsp_valid_o;
  output wire [PORTS*TAG_W-1:0] tbl_rsp_tag_o;
  output wire [PORTS*PAIR_W-1:0] tbl_rsp_data_o;
  output wire [LANES-1:0] tbl_alloc_valid_o;
  output wire [LANES*IDX_W-1:0] tbl_alloc_entry_o;
  input wire [LANES-1:0] tbl_alloc_take_i;
  output wire tbl_park_valid_o;
  output wire [IDX_W-1:0] tbl_park_entry_o;
  input wire tbl_park_take_i;

  // Phases, epoch and sweep
  wire                       tbl_job_start;
  wire                       tbl_walk_start;
  wire                       tbl_walk_stop;
  wire                       tbl_walk_group;
  wire                       tbl_sweep_start;
  reg                        tbl_group_q;
  reg     [     EPOCH_W-1:0] tbl_epoch_q;
  reg                        tbl_sweep_q;
  wire                       tbl_sweep_next;
  reg     [       ROW_W-1:0] tbl_sweep_row_q;

  // Arbitration
  wire    [ PORTS*IDX_W-1:0] tbl_entry;
  wire    [       LANES-1:0] tbl_take;
  wire    [       PORTS-1:0] tbl_lock_read;
  wire    [       PORTS-1:0] tbl_keep;
  wire    [       PORTS-1:0] tbl_release;
  wire    [       PORTS-1:0] tbl_bank_req;
  wire    [       PORTS-1:0] tbl_lock_hit;
  reg     [       PORTS-1:0] tbl_take_hit;
  wire    [       LANES-1:0] tbl_lock_lanes;
  wire    [ LANES+PORTS-1:0] tbl_lock_room;
  wire                       tbl_bmp_room;
  wire                       tbl_bmp_room_next;
  reg     [       PORTS-1:0] tbl_grant;
  reg     [ PORTS*BANKS-1:0] tbl_need;
  reg     [       PORTS-1:0] tbl_alone;
  reg     [ PORTS*PORTS-1:0] tbl_conflict;
  reg     [ LANES+PORTS-1:0] tbl_room;
  integer                    hit_port;
  integer                    hit_lane;
  integer                    need_port;
  integer                    other_port;
  integer                    prior_port;
  integer                    grant_port;
  integer                    stage_port;
  integer                    resp_port;
  integer                    mux_port;
  integer                    mux_bank;

  // Grant stage
  reg     [       PORTS-1:0] tbl_valid_s1;
  reg     [       PORTS-1:0] tbl_write_s1;
  reg     [       PORTS-1:0] tbl_pair_s1;
  reg     [       PORTS-1:0] tbl_lock_s1;
  reg     [       PORTS-1:0] tbl_keep_s1;
  reg     [ PORTS*IDX_W-1:0] tbl_entry_s1;
  reg     [ PORTS*TAG_W-1:0] tbl_tag_s1;
  reg     [PORTS*PAIR_W-1:0] tbl_wdata_s1;
  reg     [       LANES-1:0] tbl_take_s1;
  reg     [ LANES*IDX_W-1:0] tbl_take_entry_s1;
  wire    [       PORTS-1:0] tbl_parked_s1;

  // Banks
  wire    [       BANKS-1:0] tbl_bank_en;
  wire    [       BANKS-1:0] tbl_bank_we;
  wire    [ BANKS*ROW_W-1:0] tbl_bank_row;
  wire    [ BANKS*ENT_W-1:0] tbl_bank_wdata;
  wire    [ BANKS*ENT_W-1:0] tbl_bank_rdata;
  wire    [ BANKS*ENT_W-1:0] tbl_bank_view;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bank reads are counted by the testbenches
  wire    [       BANKS-1:0] tbl_bank_rd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response
  reg     [       PORTS-1:0] tbl_valid_s2;
  reg     [       PORTS-1:0] tbl_pair_s2;
  reg     [PORTS*BANK_W-1:0] tbl_bank_s2;
  reg     [ PORTS*TAG_W-1:0] tbl_tag_s2;
  reg     [       PORTS-1:0] tbl_valid_s3;
  reg     [ PORTS*TAG_W-1:0] tbl_tag_s3;
  reg     [PORTS*PAIR_W-1:0] tbl_data_s3;
  reg     [PORTS*PAIR_W-1:0] tbl_rsp_data;

  // Bitmaps, allocator and walk
  wire    [      PLACES-1:0] tbl_lock_valid;
  wire    [PLACES*IDX_W-1:0] tbl_lock_entry;
  wire                       tbl_bmp_idle;
  wire    [       DEPTH-1:0] tbl_q_valid;
  wire    [ DEPTH*IDX_W-1:0] tbl_q_entry;
  wire    [       DEPTH-1:0] tbl_q_pair;
  wire    [       LANES-1:0] tbl_take_pair;
  wire                       tbl_alloc_rd_req;
  wire    [     WADDR_W-1:0] tbl_alloc_rd_word;
  wire                       tbl_walk_rd_req;
  wire    [     WADDR_W-1:0] tbl_walk_rd_word;
  wire                       tbl_alloc_grant;
  wire                       tbl_walk_grant;
  wire                       tbl_rd_alloc;
  wire                       tbl_rd_walk;
  wire    [      WORD_W-1:0] tbl_rd_occ;
  wire    [      WORD_W-1:0] tbl_rd_park;
  wire    [       WORDS-1:0] tbl_notfull;
  wire    [       WORDS-1:0] tbl_parkany;
  wire    [       WORDS-1:0] tbl_occany;

  // ==========================================================================
  // Epoch and sweep
  // ==========================================================================

  assign tbl_job_start   = cmd_phase_start_i && ((cmd_phase_mode_i == OMQ_MODE_BUILD_A) ||
                                                 (cmd_phase_mode_i == OMQ_MODE_AGGREGATE));
  assign tbl_walk_group = cmd_phase_mode_i == OMQ_MODE_GROUP_OUT;
  assign tbl_walk_start  = cmd_phase_start_i && ((cmd_phase_mode_i == OMQ_MODE_BUILD_B) ||
                                                 tbl_walk_group);
  assign tbl_walk_stop = cmd_phase_start_i && !tbl_walk_start;
  assign tbl_sweep_start = tbl_job_start && (tbl_epoch_q == EPOCH_LAST);
  assign tbl_sweep_next = tbl_sweep_start || (tbl_sweep_q && (tbl_sweep_row_q != ROW_LAST));

  // The epoch skips 0 on a wrap. It resets to its last value, so the first
  // BUILD_A or AGGREGATE after reset sweeps the banks as a wrap does and an
  // idle engine leaves reset with nothing to do.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_epoch_q     <= EPOCH_LAST;
      tbl_group_q     <= 1'b0;
      tbl_sweep_q     <= 1'b0;
      tbl_sweep_row_q <= {ROW_W{1'b0}};
    end else begin
      if (tbl_job_start) begin
        tbl_epoch_q <= tbl_sweep_start ? EPOCH_FIRST : tbl_epoch_q + 1'b1;
        tbl_group_q <= cmd_phase_mode_i == OMQ_MODE_AGGREGATE;
      end
      tbl_sweep_q <= tbl_sweep_next;
      if (tbl_sweep_start) begin
        tbl_sweep_row_q <= {ROW_W{1'b0}};
      end else if (tbl_sweep_q) begin
        tbl_sweep_row_q <= tbl_sweep_row_q + 1'b1;
      end
    end
  end

  assign tbl_busy_o = tbl_sweep_q;

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // A pair request uses the slot at entry bit 2 clear, banks b and b + 4
  genvar gport;
  generate
    for (gport = 0; gport < PORTS; gport = gport + 1) begin : g_entry
      wire [IDX_W-1:0] raw;

      assign raw = tbl_req_entry_i[gport*IDX_W+:IDX_W];
      assign tbl_entry[gport*IDX_W+:IDX_W] = tbl_req_pair_i[gport] ?
                                             {raw[IDX_W-1:BANK_W], 1'b0, raw[BANK_W-2:0]} : raw;
    end
  endgenerate

  assign tbl_take[0]   = tbl_alloc_take_i[0] && tbl_alloc_valid_o[0];
  assign tbl_take[1]   = tbl_alloc_take_i[1] && tbl_alloc_valid_o[1] && tbl_take[0];

  // An unlock request (unlock without write) only releases its lock. It
  // needs no bank and no queue room, and any lock bit on it is ignored.
  assign tbl_release   = tbl_req_unlock_i & ~tbl_req_write_i;
  assign tbl_bank_req  = ~tbl_release;
  assign tbl_lock_read = tbl_req_lock_i & ~tbl_req_write_i & ~tbl_req_unlock_i;

  // A write with the lock bit names an occupied entry, so it leaves the
  // bitmaps alone and needs no queue room
  assign tbl_keep      = tbl_req_lock_i & tbl_req_write_i;

  // A take wins over a locking read of the same entry
  always @(*) begin
    for (hit_port = 0; hit_port < PORTS; hit_port = hit_port + 1) begin
      tbl_take_hit[hit_port] = 1'b0;
      for (hit_lane = 0; hit_lane < LANES; hit_lane = hit_lane + 1) begin
        if (tbl_take[hit_lane] && (tbl_alloc_entry_o[hit_lane*IDX_W+:IDX_W] ==
                               tbl_entry[hit_port*IDX_W+:IDX_W])) begin
          tbl_take_hit[hit_port] = 1'b1;
        end
      end
    end
  end

  // Banks, bank conflicts and the grant of each port on its own
  always @(*) begin
    for (need_port = 0; need_port < PORTS; need_port = need_port + 1) begin
      tbl_need[need_port*BANKS+:BANKS] = {{(BANKS - 1) {1'b0}}, 1'b1} <<
                                         tbl_entry[need_port*IDX_W+:BANK_W];
      if (tbl_req_pair_i[need_port]) begin
        tbl_need[need_port*BANKS+:BANKS] = tbl_need[need_port*BANKS+:BANKS] |
                                           (tbl_need[need_port*BANKS+:BANKS] << HALF);
      end
      if (tbl_release[need_port]) begin
        tbl_need[need_port*BANKS+:BANKS] = {BANKS{1'b0}};
      end
      tbl_alone[need_port] = tbl_req_valid_i[need_port] && !tbl_sweep_q && !tbl_job_start &&
                             (!tbl_req_write_i[need_port] || tbl_keep[need_port] ||
                              tbl_bmp_room) &&
                             (!tbl_lock_read[need_port] ||
                              (!tbl_lock_hit[need_port] && !tbl_take_hit[need_port]));
    end
    for (need_port = 0; need_port < PORTS; need_port = need_port + 1) begin
      for (other_port = 0; other_port < PORTS; other_port = other_port + 1) begin
        tbl_conflict[need_port*PORTS+other_port] = |(tbl_need[need_port*BANKS+:BANKS] &
                                                     tbl_need[other_port*BANKS+:BANKS]);
      end
    end
  end

  // Fixed priority from port 0. Takes claim lock places ahead of the ports,
  // and each granted locking read shifts the room flags down by one place.
  always @(*) begin
    tbl_room = tbl_take[1] ? (tbl_lock_room >> 2) :
               tbl_take[0] ? (tbl_lock_room >> 1) : tbl_lock_room;
    for (grant_port = 0; grant_port < PORTS; grant_port = grant_port + 1) begin
      tbl_grant[grant_port] = tbl_alone[grant_port] && (!tbl_lock_read[grant_port] || tbl_room[0]);
      for (prior_port = 0; prior_port < grant_port; prior_port = prior_port + 1) begin
        if (tbl_grant[prior_port] && tbl_conflict[prior_port*PORTS+grant_port]) begin
          tbl_grant[grant_port] = 1'b0;
        end
      end
      if (tbl_grant[grant_port] && tbl_lock_read[grant_port]) begin
        tbl_room = tbl_room >> 1;
      end
    end
  end

  assign tbl_req_ready_o = tbl_grant;

  // ==========================================================================
  // Lock table
  // ==========================================================================

  omq_tbl_lock u_lock (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear_i         (tbl_job_start),
    .lck_port_entry_i(tbl_entry),
    .lck_port_hit_o  (tbl_lock_hit),
    .lck_lock_i      (tbl_grant & tbl_lock_read),
    .lck_unlock_i    (tbl_grant & tbl_req_unlock_i),
    .lck_take_i      (tbl_take),
    .lck_take_entry_i(tbl_alloc_entry_o),
    .lck_room_o      (tbl_lock_room),
    .lck_lane_o      (tbl_lock_lanes),
    .lck_valid_o     (tbl_lock_valid),
    .lck_entry_o     (tbl_lock_entry)
  );

  // ==========================================================================
  // Grant stage
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_s1 <= {PORTS{1'b0}};
      tbl_take_s1  <= {LANES{1'b0}};
    end else begin
      tbl_valid_s1 <= tbl_grant & tbl_bank_req;
      tbl_take_s1  <= tbl_take;
    end
  end

  // Fields load under valid rather than the grant, so that the grant
  // enables no data flops. They are used only under tbl_valid_s1.
  always @(posedge clk) begin
    for (stage_port = 0; stage_port < PORTS; stage_port = stage_port + 1) begin
      if (tbl_req_valid_i[stage_port]) begin
        tbl_write_s1[stage_port]                <= tbl_req_write_i[stage_port];
        tbl_pair_s1[stage_port]                 <= tbl_req_pair_i[stage_port];
        tbl_lock_s1[stage_port]                 <= tbl_lock_read[stage_port];
        tbl_keep_s1[stage_port]                 <= tbl_keep[stage_port];
        tbl_entry_s1[stage_port*IDX_W+:IDX_W]   <= tbl_entry[stage_port*IDX_W+:IDX_W];
        tbl_tag_s1[stage_port*TAG_W+:TAG_W]     <= tbl_req_tag_i[stage_port*TAG_W+:TAG_W];
        tbl_wdata_s1[stage_port*PAIR_W+:PAIR_W] <= tbl_req_wdata_i[stage_port*PAIR_W+:PAIR_W];
      end
    end
    tbl_take_entry_s1 <= tbl_alloc_entry_o;
  end

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Bank b takes the low half of a port that addresses it, or the high half
  // of a pair at bank b - 4. Only the upper banks need the second leg.
  genvar gbank;
  generate
    for (gbank = 0; gbank < BANKS; gbank = gbank + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = gbank;

      reg     [PORTS-1:0] low_hit;
      reg     [PORTS-1:0] high_hit;
      reg     [ROW_W-1:0] row;
      reg     [ENT_W-1:0] wdata;
      wire                we;
      integer             src;

      always @(*) begin
        row   = {ROW_W{1'b0}};
        wdata = {ENT_W{1'b0}};
        for (src = 0; src < PORTS; src = src + 1) begin
          low_hit[src] = tbl_valid_s1[src] && (tbl_entry_s1[src*IDX_W+:BANK_W] == BANK_ID);
          high_hit[src] = (gbank >= HALF) && tbl_valid_s1[src] && tbl_pair_s1[src] &&
                          (tbl_entry_s1[src*IDX_W+:BANK_W] == (BANK_ID ^ HIGH_BANKS));
          if (low_hit[src] || high_hit[src]) begin
            row = row | tbl_entry_s1[src*IDX_W+BANK_W+:ROW_W];
          end
          if (low_hit[src]) begin
            wdata = wdata | tbl_wdata_s1[src*PAIR_W+:ENT_W];
          end
          if (high_hit[src]) begin
            wdata = wdata | tbl_wdata_s1[src*PAIR_W+ENT_W+:ENT_W];
          end
        end
        wdata[OMQ_ENT_EPOCH_LO+:EPOCH_W] = tbl_epoch_q & {EPOCH_W{we}};
      end

      assign tbl_bank_en[gbank]                 = tbl_sweep_q || (|(low_hit | high_hit));
      // The epoch is gated by each bank's own write enable, so that no one
      // net drives the epoch bits of every macro
      assign we                                 = |((low_hit | high_hit) & tbl_write_s1);
      assign tbl_bank_we[gbank]                 = tbl_sweep_q || we;
      assign tbl_bank_rd[gbank]                 = tbl_bank_en[gbank] && !tbl_bank_we[gbank];
      assign tbl_bank_row[gbank*ROW_W+:ROW_W]   = tbl_sweep_q ? tbl_sweep_row_q : row;
      assign tbl_bank_wdata[gbank*ENT_W+:ENT_W] = tbl_sweep_q ? {ENT_W{1'b0}} : wdata;

      omq_ram_1p #(
        .WIDTH (ENT_W),
        .DEPTH (OMQ_TBL_ROWS),
        .ADDR_W(ROW_W)
      ) u_bank (
        .clk    (clk),
        .en_i   (tbl_bank_en[gbank]),
        .we_i   (tbl_bank_we[gbank]),
        .addr_i (tbl_bank_row[gbank*ROW_W+:ROW_W]),
        .wdata_i(tbl_bank_wdata[gbank*ENT_W+:ENT_W]),
        .rdata_o(tbl_bank_rdata[gbank*ENT_W+:ENT_W])
      );

      // Entries of another epoch read as zero
      assign tbl_bank_view[gbank*ENT_W+:ENT_W] =
          (tbl_bank_rdata[gbank*ENT_W+OMQ_ENT_EPOCH_LO+:EPOCH_W] == tbl_epoch_q) ?
          tbl_bank_rdata[gbank*ENT_W+:ENT_W] : {ENT_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Response
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid_s2 <= {PORTS{1'b0}};
      tbl_valid_s3 <= {PORTS{1'b0}};
    end else begin
      tbl_valid_s2 <= tbl_valid_s1 & ~tbl_write_s1;
      tbl_valid_s3 <= tbl_valid_s2;
    end
  end

  always @(posedge clk) begin
    for (resp_port = 0; resp_port < PORTS; resp_port = resp_port + 1) begin
      tbl_pair_s2[resp_port]                <= tbl_pair_s1[resp_port];
      tbl_bank_s2[resp_port*BANK_W+:BANK_W] <= tbl_entry_s1[resp_port*IDX_W+:BANK_W];
      tbl_tag_s2[resp_port*TAG_W+:TAG_W]    <= tbl_tag_s1[resp_port*TAG_W+:TAG_W];
    end
    tbl_tag_s3  <= tbl_tag_s2;
    tbl_data_s3 <= tbl_rsp_data;
  end

  // Low half from any bank, high half from the upper banks
  always @(*) begin
    tbl_rsp_data = {(PORTS * PAIR_W) {1'b0}};
    for (mux_port = 0; mux_port < PORTS; mux_port = mux_port + 1) begin
      for (mux_bank = 0; mux_bank < BANKS; mux_bank = mux_bank + 1) begin
        if (tbl_bank_s2[mux_port*BANK_W+:BANK_W] == mux_bank[BANK_W-1:0]) begin
          tbl_rsp_data[mux_port*PAIR_W+:ENT_W] = tbl_bank_view[mux_bank*ENT_W+:ENT_W];
        end
        if ((mux_bank >= HALF) && tbl_pair_s2[mux_port] &&
            ((tbl_bank_s2[mux_port*BANK_W+:BANK_W] | HIGH_BANKS) == mux_bank[BANK_W-1:0])) begin
          tbl_rsp_data[mux_port*PAIR_W+ENT_W+:ENT_W] = tbl_bank_view[mux_bank*ENT_W+:ENT_W];
        end
      end
    end
  end

  assign tbl_rsp_valid_o = tbl_valid_s3;
  assign tbl_rsp_tag_o   = tbl_tag_s3;
  assign tbl_rsp_data_o  = tbl_data_s3;

  // ==========================================================================
  // Bitmaps
  // ==========================================================================

  generate
    for (gport = 0; gport < PORTS; gport = gport + 1) begin : g_parked
      assign tbl_parked_s1[gport] = tbl_wdata_s1[gport*PAIR_W+OMQ_ENT_PARKED];
    end
  endgenerate

  omq_tbl_bmp u_bmp (
    .clk              (clk),
    .rst_n            (rst_n),
    .clear_i          (tbl_job_start),
    .upd_write_i      (tbl_valid_s1 & tbl_write_s1 & ~tbl_keep_s1),
    .upd_pair_i       (tbl_pair_s1),
    .upd_parked_i     (tbl_parked_s1),
    .upd_entry_i      (tbl_entry_s1),
    .upd_take_i       (tbl_take_s1),
    .upd_take_entry_i (tbl_take_entry_s1),
    .upd_take_pair_i  (tbl_take_pair),
    .grant_write_i    (tbl_grant & tbl_bank_req & tbl_req_write_i & ~tbl_keep),
    .grant_take_i     (tbl_take),
    .bmp_room_o       (tbl_bmp_room),
    .bmp_room_next_o  (tbl_bmp_room_next),
    .bmp_idle_o       (tbl_bmp_idle),
    .bmp_q_valid_o    (tbl_q_valid),
    .bmp_q_entry_o    (tbl_q_entry),
    .bmp_q_pair_o     (tbl_q_pair),
    .alloc_rd_req_i   (tbl_alloc_rd_req),
    .alloc_rd_word_i  (tbl_alloc_rd_word),
    .walk_rd_req_i    (tbl_walk_rd_req),
    .walk_rd_word_i   (tbl_walk_rd_word),
    .bmp_alloc_grant_o(tbl_alloc_grant),
    .bmp_walk_grant_o (tbl_walk_grant),
    .bmp_rd_alloc_o   (tbl_rd_alloc),
    .bmp_rd_walk_o    (tbl_rd_walk),
    .bmp_rd_occ_o     (tbl_rd_occ),
    .bmp_rd_park_o    (tbl_rd_park),
    .bmp_notfull_o    (tbl_notfull),
    .bmp_parkany_o    (tbl_parkany),
    .bmp_occany_o     (tbl_occany)
  );

  // ==========================================================================
  // Allocator
  // ==========================================================================

  // A take of a group slot occupies both of its entries
  assign tbl_take_pair = {LANES{tbl_group_q}};

  omq_tbl_alloc u_alloc (
    .clk                (clk),
    .rst_n              (rst_n),
    .clear_i            (tbl_job_start),
    .enable_i           (!tbl_sweep_q),
    .enable_next_i      (!tbl_sweep_next),
    .hold_i             (cmd_phase_start_i),
    .pair_i             (tbl_group_q),
    .alc_lane_room_i    (tbl_lock_lanes),
    .alc_room_next_i    (tbl_bmp_room_next),
    .alc_take_i         (tbl_take),
    .alc_s1_touch_i     (tbl_valid_s1 & (tbl_write_s1 | tbl_lock_s1)),
    .alc_s1_pair_i      (tbl_pair_s1),
    .alc_s1_entry_i     (tbl_entry_s1),
    .alc_s1_take_i      (tbl_take_s1),
    .alc_s1_take_entry_i(tbl_take_entry_s1),
    .alc_now_touch_i    (tbl_grant & tbl_bank_req & (tbl_req_write_i | tbl_lock_read)),
    .alc_now_pair_i     (tbl_req_pair_i),
    .alc_now_entry_i    (tbl_entry),
    .alc_lock_valid_i   (tbl_lock_valid),
    .alc_lock_entry_i   (tbl_lock_entry),
    .alc_q_valid_i      (tbl_q_valid),
    .alc_q_entry_i      (tbl_q_entry),
    .alc_q_pair_i       (tbl_q_pair),
    .alc_notfull_i      (tbl_notfull),
    .alc_rd_req_o       (tbl_alloc_rd_req),
    .alc_rd_word_o      (tbl_alloc_rd_word),
    .alc_rd_grant_i     (tbl_alloc_grant),
    .alc_rd_valid_i     (tbl_rd_alloc),
    .alc_rd_occ_i       (tbl_rd_occ),
    .alc_valid_o        (tbl_alloc_valid_o),
    .alc_entry_o        (tbl_alloc_entry_o)
  );

  // ==========================================================================
  // Parked walk and group slot walk
  // ==========================================================================

  omq_tbl_walk u_walk (
    .clk            (clk),
    .rst_n          (rst_n),
    .walk_start_i   (tbl_walk_start),
    .walk_stop_i    (tbl_walk_stop),
    .walk_group_i   (tbl_walk_group),
    .walk_idle_i    (tbl_bmp_idle),
    .walk_parkany_i (tbl_parkany),
    .walk_occany_i  (tbl_occany),
    .walk_rd_req_o  (tbl_walk_rd_req),
    .walk_rd_word_o (tbl_walk_rd_word),
    .walk_rd_grant_i(tbl_walk_grant),
    .walk_rd_valid_i(tbl_rd_walk),
    .walk_rd_park_i (tbl_rd_park),
    .walk_rd_occ_i  (tbl_rd_occ),
    .walk_valid_o   (tbl_park_valid_o),
    .walk_entry_o   (tbl_park_entry_o),
    .walk_take_i    (tbl_park_take_i)
  );

  // Work for the clock enable: the sweep, the bitmap queue and reads in flight
  assign tbl_work_o = tbl_sweep_q || !tbl_bmp_idle || (|tbl_valid_s1) || (|tbl_valid_s2) ||
                      (|tbl_valid_s3);

endmodule
