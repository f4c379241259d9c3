// ============================================================================
// omq_tbl_lock.v : in-flight lock table of the hash table
// ============================================================================

module omq_tbl_lock (
  clk,
  rst_n,
  clear_i,
  lck_port_entry_i,
  lck_port_hit_o,
  lck_lock_i,
  lck_unlock_i,
  lck_take_i,
  lck_take_entry_i,
  lck_room_o,
  lck_lane_o,
  lck_valid_o,
  lck_entry_o
);

  `include "omq_cfg.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer PLACES = OMQ_TBL_LOCKS;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer COUNT_W = $clog2(PLACES + 1);
  localparam integer INSERTS = LANES + PORTS;
  localparam integer TALLY_W = $clog2(INSERTS + 1);
  localparam integer LEVELS = 2 * INSERTS;
  localparam integer SHIFT_W = $clog2(LEVELS + PORTS);
  localparam [SHIFT_W-1:0] SHIFT_BASE = PORTS[SHIFT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire [PORTS*IDX_W-1:0] lck_port_entry_i;
  output reg [PORTS-1:0] lck_port_hit_o;
  input wire [PORTS-1:0] lck_lock_i;
  input wire [PORTS-1:0] lck_unlock_i;
  input wire [LANES-1:0] lck_take_i;
  input wire [LANES*IDX_W-1:0] lck_take_entry_i;
  output reg [INSERTS-1:0] lck_room_o;
  output wire [LANES-1:0] lck_lane_o;
  output wire [PLACES-1:0] lck_valid_o;
  output wire [PLACES*IDX_W-1:0] lck_entry_o;

  // Table
  reg     [             PLACES-1:0] lck_valid_q;
  reg     [              IDX_W-1:0] lck_entry_q       [ 0:PLACES-1];
  reg     [             PLACES-1:0] lck_valid_d;
  reg     [              IDX_W-1:0] lck_entry_d       [ 0:PLACES-1];

  // Last cycle's grants, applied to the table in this cycle
  reg     [              PORTS-1:0] lck_lock_s1;
  reg     [              PORTS-1:0] lck_unlock_s1;
  reg     [              LANES-1:0] lck_take_s1;
  reg     [        PORTS*IDX_W-1:0] lck_port_entry_s1;
  reg     [        LANES*IDX_W-1:0] lck_take_entry_s1;
  reg     [            INSERTS-1:0] lck_ins_valid;
  reg     [              IDX_W-1:0] lck_ins_entry     [0:INSERTS-1];
  reg     [      INSERTS*IDX_W-1:0] lck_ins_flat;
  reg     [             PLACES-1:0] lck_release;
  wire    [             PLACES-1:0] lck_place_load;
  wire    [       PLACES*IDX_W-1:0] lck_place_entry;
  reg     [            COUNT_W-1:0] lck_open;
  reg     [             LEVELS-1:0] lck_level_d;
  reg     [            TALLY_W-1:0] lck_taken_d;
  reg     [            TALLY_W-1:0] lck_freed_d;
  reg                               lck_repeat;

  // Room
  reg     [             LEVELS-1:0] lck_level_q;
  reg     [            TALLY_W-1:0] lck_taken_q;
  reg     [            TALLY_W-1:0] lck_freed_q;
  reg     [              LANES-1:0] lck_lane_q;
  reg     [              LANES-1:0] lck_lane_d;
  wire    [LANES+INSERTS+PORTS-1:0] lck_lane_next;
  wire    [            SHIFT_W-1:0] lck_shift;
  wire    [       LEVELS+PORTS-1:0] lck_room_line;
  integer                           room_ins;
  integer                           room_lane;
  integer                           lane_taken;
  integer                           lane_freed;
  integer                           look_port;
  integer                           look_place;
  integer                           look_ins;
  integer                           open_place;
  integer                           grab_port;
  integer                           grab_lane;
  integer                           free_port;
  integer                           prior_port;
  integer                           level;
  integer                           rel_port;
  integer                           rel_place;
  integer                           rank_ins;
  integer                           next_place;
  integer                           store_place;

  // ==========================================================================
  // Grant stage
  // ==========================================================================

  // Inserts and releases are registered first, so that the place search is
  // off the grant path. Lookups see the table and this stage together.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lck_lock_s1   <= {PORTS{1'b0}};
      lck_unlock_s1 <= {PORTS{1'b0}};
      lck_take_s1   <= {LANES{1'b0}};
    end else if (clear_i) begin
      lck_lock_s1   <= {PORTS{1'b0}};
      lck_unlock_s1 <= {PORTS{1'b0}};
      lck_take_s1   <= {LANES{1'b0}};
    end else begin
      lck_lock_s1   <= lck_lock_i;
      lck_unlock_s1 <= lck_unlock_i;
      lck_take_s1   <= lck_take_i;
    end
  end

  always @(posedge clk) begin
    lck_port_entry_s1 <= lck_port_entry_i;
    lck_take_entry_s1 <= lck_take_entry_i;
  end

  // Takes first, then the ports in order
  always @(*) begin
    for (rank_ins = 0; rank_ins < INSERTS; rank_ins = rank_ins + 1) begin
      if (rank_ins < LANES) begin
        lck_ins_valid[rank_ins] = lck_take_s1[rank_ins];
        lck_ins_entry[rank_ins] = lck_take_entry_s1[rank_ins*IDX_W+:IDX_W];
      end else begin
        lck_ins_valid[rank_ins] = lck_lock_s1[rank_ins-LANES];
        lck_ins_entry[rank_ins] = lck_port_entry_s1[(rank_ins-LANES)*IDX_W+:IDX_W];
      end
      lck_ins_flat[rank_ins*IDX_W+:IDX_W] = lck_ins_entry[rank_ins];
    end
  end

  // Places released by last cycle's unlocking writes and unlock requests. A
  // release finds only locks granted before its own cycle.
  always @(*) begin
    lck_release = {PLACES{1'b0}};
    for (rel_place = 0; rel_place < PLACES; rel_place = rel_place + 1) begin
      for (rel_port = 0; rel_port < PORTS; rel_port = rel_port + 1) begin
        if (lck_unlock_s1[rel_port] && lck_valid_q[rel_place] &&
            (lck_entry_q[rel_place] == lck_port_entry_s1[rel_port*IDX_W+:IDX_W])) begin
          lck_release[rel_place] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  always @(*) begin
    lck_port_hit_o = {PORTS{1'b0}};
    for (look_port = 0; look_port < PORTS; look_port = look_port + 1) begin
      for (look_place = 0; look_place < PLACES; look_place = look_place + 1) begin
        if (lck_valid_q[look_place] && !lck_release[look_place] &&
            (lck_entry_q[look_place] == lck_port_entry_i[look_port*IDX_W+:IDX_W])) begin
          lck_port_hit_o[look_port] = 1'b1;
        end
      end
      for (look_ins = 0; look_ins < INSERTS; look_ins = look_ins + 1) begin
        if (lck_ins_valid[look_ins] &&
            (lck_ins_entry[look_ins] == lck_port_entry_i[look_port*IDX_W+:IDX_W])) begin
          lck_port_hit_o[look_port] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Room
  // ==========================================================================

  // Only the two small counts are taken from the grant. The level of free
  // places comes from the table state alone, as the request stage will
  // leave it, and is thermometer coded (bit j set when more than j are free).
  // Two ports releasing one entry free one place.
  always @(*) begin
    lck_open = {COUNT_W{1'b0}};
    for (open_place = 0; open_place < PLACES; open_place = open_place + 1) begin
      lck_open = lck_open + {{(COUNT_W - 1) {1'b0}}, !lck_valid_d[open_place]};
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      lck_level_d[level] = lck_open > level[COUNT_W-1:0];
    end

    lck_taken_d = {TALLY_W{1'b0}};
    for (grab_port = 0; grab_port < PORTS; grab_port = grab_port + 1) begin
      lck_taken_d = lck_taken_d + {{(TALLY_W - 1) {1'b0}}, lck_lock_i[grab_port]};
    end
    for (grab_lane = 0; grab_lane < LANES; grab_lane = grab_lane + 1) begin
      lck_taken_d = lck_taken_d + {{(TALLY_W - 1) {1'b0}}, lck_take_i[grab_lane]};
    end

    lck_freed_d = {TALLY_W{1'b0}};
    for (free_port = 0; free_port < PORTS; free_port = free_port + 1) begin
      lck_repeat = 1'b0;
      for (prior_port = 0; prior_port < free_port; prior_port = prior_port + 1) begin
        if (lck_unlock_i[prior_port] && lck_port_hit_o[prior_port] &&
            (lck_port_entry_i[prior_port*IDX_W+:IDX_W] == lck_port_entry_i[free_port*IDX_W+:IDX_W])) begin
          lck_repeat = 1'b1;
        end
      end
      lck_freed_d = lck_freed_d + {{(TALLY_W - 1) {1'b0}},
                                   lck_unlock_i[free_port] && lck_port_hit_o[free_port] && !lck_repeat};
    end
  end

  // The lane flags of the allocator are decoded here from the level about
  // to be registered and the two counts, and registered themselves, so that
  // tbl_alloc_valid leaves from flops
  assign lck_lane_next = {lck_level_d[LANES+INSERTS-1:0], {PORTS{1'b1}}};

  always @(*) begin
    for (room_lane = 0; room_lane < LANES; room_lane = room_lane + 1) begin
      lck_lane_d[room_lane] = 1'b0;
      for (lane_taken = 0; lane_taken <= INSERTS; lane_taken = lane_taken + 1) begin
        for (lane_freed = 0; lane_freed <= PORTS; lane_freed = lane_freed + 1) begin
          if ((lck_taken_d == lane_taken[TALLY_W-1:0]) && (lck_freed_d == lane_freed[TALLY_W-1:0])) begin
            lck_lane_d[room_lane] = lck_lane_next[room_lane+lane_taken+PORTS-lane_freed];
          end
        end
      end
    end
  end

  // A job start clears the table, and the clear wins over the counts of its
  // cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lck_level_q <= {LEVELS{1'b1}};
      lck_taken_q <= {TALLY_W{1'b0}};
      lck_freed_q <= {TALLY_W{1'b0}};
      lck_lane_q  <= {LANES{1'b1}};
    end else if (clear_i) begin
      lck_level_q <= {LEVELS{1'b1}};
      lck_taken_q <= {TALLY_W{1'b0}};
      lck_freed_q <= {TALLY_W{1'b0}};
      lck_lane_q  <= {LANES{1'b1}};
    end else begin
      lck_level_q <= lck_level_d;
      lck_taken_q <= lck_taken_d;
      lck_freed_q <= lck_freed_d;
      lck_lane_q  <= lck_lane_d;
    end
  end

  // The level is shifted down by the places taken at the last grant and up
  // by those freed, so room flag k is level bit k + taken - freed, and set
  // below bit 0
  assign lck_shift    = SHIFT_BASE + {{(SHIFT_W - TALLY_W) {1'b0}}, lck_taken_q} -
                        {{(SHIFT_W - TALLY_W) {1'b0}}, lck_freed_q};
  assign lck_room_line = {lck_level_q, {PORTS{1'b1}}};
  assign lck_lane_o = lck_lane_q;

  always @(*) begin
    for (room_ins = 0; room_ins < INSERTS; room_ins = room_ins + 1) begin
      lck_room_o[room_ins] = lck_room_line[lck_shift+room_ins[SHIFT_W-1:0]];
    end
  end

  // ==========================================================================
  // Table update
  // ==========================================================================

  // The k-th insert goes to the k-th place that was free at the start of
  // the cycle. The free count leaves room for every insert.
  omq_tbl_pack #(
    .CANDS(INSERTS),
    .SLOTS(PLACES),
    .WIDTH(IDX_W)
  ) u_pack (
    .pck_cand_valid_i(lck_ins_valid),
    .pck_cand_data_i (lck_ins_flat),
    .pck_slot_free_i (~lck_valid_q),
    .pck_slot_load_o (lck_place_load),
    .pck_slot_data_o (lck_place_entry)
  );

  always @(*) begin
    for (next_place = 0; next_place < PLACES; next_place = next_place + 1) begin
      lck_valid_d[next_place] = (lck_valid_q[next_place] && !lck_release[next_place]) ||
                                lck_place_load[next_place];
      lck_entry_d[next_place] = lck_place_load[next_place] ?
                                lck_place_entry[next_place*IDX_W+:IDX_W] : lck_entry_q[next_place];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lck_valid_q <= {PLACES{1'b0}};
    end else if (clear_i) begin
      lck_valid_q <= {PLACES{1'b0}};
    end else begin
      lck_valid_q <= lck_valid_d;
    end
  end

  always @(posedge clk) begin
    for (store_place = 0; store_place < PLACES; store_place = store_place + 1) begin
      lck_entry_q[store_place] <= lck_entry_d[store_place];
    end
  end

  // ==========================================================================
  // Places for the allocator
  // ==========================================================================

  genvar out_place;
  generate
    for (out_place = 0; out_place < PLACES; out_place = out_place + 1) begin : g_out
      assign lck_entry_o[out_place*IDX_W+:IDX_W] = lck_entry_q[out_place];
    end
  endgenerate

  assign lck_valid_o = lck_valid_q;

endmodule
