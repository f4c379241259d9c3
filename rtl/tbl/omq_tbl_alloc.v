// ============================================================================
// omq_tbl_alloc.v : free entry scan and prefetch buffer
// ============================================================================

module omq_tbl_alloc (
  clk,
  rst_n,
  clear_i,
  enable_i,
  enable_next_i,
  hold_i,
  pair_i,
  alc_lane_room_i,
  alc_room_next_i,
  alc_take_i,
  alc_s1_touch_i,
  alc_s1_pair_i,
  alc_s1_entry_i,
  alc_s1_take_i,
  alc_s1_take_entry_i,
  alc_now_touch_i,
  alc_now_pair_i,
  alc_now_entry_i,
  alc_lock_valid_i,
  alc_lock_entry_i,
  alc_q_valid_i,
  alc_q_entry_i,
  alc_q_pair_i,
  alc_notfull_i,
  alc_rd_req_o,
  alc_rd_word_o,
  alc_rd_grant_i,
  alc_rd_valid_i,
  alc_rd_occ_i,
  alc_valid_o,
  alc_entry_o
);

  `include "omq_cfg.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer PLACES = OMQ_TBL_LOCKS;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer WORD_W = 64;
  localparam integer BIT_W = $clog2(WORD_W);
  localparam integer WORDS = OMQ_TBL_ENTRIES / WORD_W;
  localparam integer WADDR_W = IDX_W - BIT_W;
  localparam integer DEPTH = 16;
  localparam integer SLOTS = 4;
  localparam integer SLOT_W = $clog2(SLOTS + 1);
  localparam integer CANDS = SLOTS + LANES;
  localparam integer CAND_W = IDX_W + 1;
  localparam [BIT_W-1:0] PAIR_BIT = 4;
  localparam [IDX_W-1:0] PAIR_ENTRY = 4;
  localparam [WORD_W-1:0] FIRST_BITS = {(WORD_W / 8) {8'h0F}};
  localparam integer ROOM_TWO = SLOTS - 2;
  localparam integer ROOM_ONE = SLOTS - 1;

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire enable_i;
  input wire enable_next_i;
  input wire hold_i;
  input wire pair_i;
  input wire [LANES-1:0] alc_lane_room_i;
  input wire alc_room_next_i;
  input wire [LANES-1:0] alc_take_i;
  input wire [PORTS-1:0] alc_s1_touch_i;
  input wire [PORTS-1:0] alc_s1_pair_i;
  input wire [PORTS*IDX_W-1:0] alc_s1_entry_i;
  input wire [LANES-1:0] alc_s1_take_i;
  input wire [LANES*IDX_W-1:0] alc_s1_take_entry_i;
  input wire [PORTS-1:0] alc_now_touch_i;
  input wire [PORTS-1:0] alc_now_pair_i;
  input wire [PORTS*IDX_W-1:0] alc_now_entry_i;
  input wire [PLACES-1:0] alc_lock_valid_i;
  input wire [PLACES*IDX_W-1:0] alc_lock_entry_i;
  input wire [DEPTH-1:0] alc_q_valid_i;
  input wire [DEPTH*IDX_W-1:0] alc_q_entry_i;
  input wire [DEPTH-1:0] alc_q_pair_i;
  input wire [WORDS-1:0] alc_notfull_i;
  output wire alc_rd_req_o;
  output wire [WADDR_W-1:0] alc_rd_word_o;
  input wire alc_rd_grant_i;
  input wire alc_rd_valid_i;
  input wire [WORD_W-1:0] alc_rd_occ_i;
  output wire [LANES-1:0] alc_valid_o;
  output wire [LANES*IDX_W-1:0] alc_entry_o;

  // Scan word
  reg     [      WORD_W-1:0] alc_free_q;
  reg     [     WADDR_W-1:0] alc_word_q;
  reg     [     WADDR_W-1:0] alc_ptr_q;
  reg     [      WORD_W-1:0] alc_load_mask;
  reg     [      WORD_W-1:0] alc_s1_mask;
  wire    [      WORD_W-1:0] alc_s1_block;
  wire    [      WORD_W-1:0] alc_loaded;
  wire    [      WORD_W-1:0] alc_avail;
  reg     [      WORD_W-1:0] alc_avail_rev;
  wire    [       WORDS-1:0] alc_upper;
  wire    [     WADDR_W-1:0] alc_upper_idx;
  wire                       alc_upper_valid;
  wire    [     WADDR_W-1:0] alc_any_idx;
  wire                       alc_any_valid;
  wire    [       BIT_W-1:0] alc_low_idx;
  wire                       alc_low_valid;
  wire    [       BIT_W-1:0] alc_high_rev_idx;
  wire                       alc_high_valid;
  wire    [       BIT_W-1:0] alc_high_idx;
  wire                       alc_pick_low;
  wire                       alc_pick_high;
  wire    [      WORD_W-1:0] alc_picked;
  integer                    load_src;
  integer                    s1_src;
  integer                    bit_idx;

  // Prefetch buffer
  reg     [       SLOTS-1:0] alc_buf_valid_q;
  reg     [       IDX_W-1:0] alc_buf_entry_q  [0:SLOTS-1];
  reg     [       CANDS-1:0] alc_cand_valid;
  reg     [       CANDS-1:0] alc_cand_touch;
  reg     [       IDX_W-1:0] alc_cand_entry   [0:CANDS-1];
  wire    [       SLOTS-1:0] alc_buf_valid_d;
  reg     [       LANES-1:0] alc_buf_touch_d;
  reg     [       IDX_W-1:0] alc_buf_entry_d  [0:SLOTS-1];
  reg     [      SLOT_W-1:0] alc_buf_count;
  wire                       alc_room_two;
  wire                       alc_room_one;
  integer                    count_slot;
  integer                    next_cand;
  integer                    next_slot;
  integer                    store_slot;

  // Candidates and slots of the packing, touch flag above the entry
  reg     [CANDS*CAND_W-1:0] alc_cand_flat;
  wire    [SLOTS*CAND_W-1:0] alc_slot_flat;

  // Offer
  reg     [       LANES-1:0] alc_ready_q;
  reg     [       LANES-1:0] alc_ready_d;
  integer                    ready_lane;

  // Word bits an entry (or a pair) covers within its word
  function automatic [WORD_W-1:0] entry_bits;
    input [BIT_W-1:0] position;
    input pair;
    begin
      entry_bits = {{(WORD_W - 1) {1'b0}}, 1'b1} << position;
      if (pair) begin
        entry_bits = entry_bits | ({{(WORD_W - 1) {1'b0}}, 1'b1} << (position | PAIR_BIT));
      end
    end
  endfunction

  // The entry (or the slot from it) was locked or written by last cycle's
  // grants
  function automatic touched;
    input [IDX_W-1:0] entry;
    input entry_pair;
    input [PORTS-1:0] touch;
    input [PORTS-1:0] pair;
    input [PORTS*IDX_W-1:0] port_entry;
    integer index;
    begin
      touched = 1'b0;
      for (index = 0; index < PORTS; index = index + 1) begin
        if (touch[index] && ((entry == port_entry[index*IDX_W+:IDX_W]) ||
                             ((entry_pair || pair[index]) &&
                              ((entry | PAIR_ENTRY) ==
                               (port_entry[index*IDX_W+:IDX_W] | PAIR_ENTRY))))) begin
          touched = 1'b1;
        end
      end
    end
  endfunction

  // Group slots: a first entry stands for its slot, which is blocked when
  // either entry is and free only when both are
  function automatic [WORD_W-1:0] slot_blocked;
    input [WORD_W-1:0] mask;
    begin
      slot_blocked = (mask | (mask >> PAIR_BIT)) & FIRST_BITS;
    end
  endfunction

  function automatic [WORD_W-1:0] slot_free;
    input [WORD_W-1:0] free;
    begin
      slot_free = free & (free >> PAIR_BIT) & FIRST_BITS;
    end
  endfunction

  // ==========================================================================
  // Word fetch
  // ==========================================================================

  // The scan rotates over the words that are not full. A word whose free
  // entries are all held elsewhere is passed over until its summary clears.
  assign alc_upper = {WORDS{1'b1}} << alc_ptr_q;

  omq_prio_enc #(
    .N    (WORDS),
    .IDX_W(WADDR_W)
  ) u_word_upper (
    .req_i  (alc_notfull_i & alc_upper),
    .idx_o  (alc_upper_idx),
    .valid_o(alc_upper_valid)
  );

  omq_prio_enc #(
    .N    (WORDS),
    .IDX_W(WADDR_W)
  ) u_word_any (
    .req_i  (alc_notfull_i),
    .idx_o  (alc_any_idx),
    .valid_o(alc_any_valid)
  );

  assign alc_rd_word_o = alc_upper_valid ? alc_upper_idx : alc_any_idx;
  assign alc_rd_req_o = enable_i && !clear_i && alc_any_valid && !alc_rd_valid_i &&
                        (alc_free_q == {WORD_W{1'b0}}) && !(&alc_buf_valid_q);

  // ==========================================================================
  // Excluded entries
  // ==========================================================================

  // A loaded word drops every entry that is queued for occupancy, locked,
  // touched by last cycle's grants or already in the buffer
  always @(*) begin
    alc_load_mask = {WORD_W{1'b0}};
    for (load_src = 0; load_src < DEPTH; load_src = load_src + 1) begin
      if (alc_q_valid_i[load_src] && (alc_q_entry_i[load_src*IDX_W+BIT_W+:WADDR_W] == alc_word_q)) begin
        alc_load_mask = alc_load_mask |
            entry_bits(alc_q_entry_i[load_src*IDX_W+:BIT_W], alc_q_pair_i[load_src]);
      end
    end
    for (load_src = 0; load_src < PLACES; load_src = load_src + 1) begin
      if (alc_lock_valid_i[load_src] &&
          (alc_lock_entry_i[load_src*IDX_W+BIT_W+:WADDR_W] == alc_word_q)) begin
        alc_load_mask = alc_load_mask | entry_bits(alc_lock_entry_i[load_src*IDX_W+:BIT_W], 1'b0);
      end
    end
    for (load_src = 0; load_src < SLOTS; load_src = load_src + 1) begin
      if (alc_buf_valid_q[load_src] && (alc_buf_entry_q[load_src][IDX_W-1:BIT_W] == alc_word_q)) begin
        alc_load_mask = alc_load_mask | entry_bits(alc_buf_entry_q[load_src][BIT_W-1:0], 1'b0);
      end
    end
  end

  // Last cycle's grants and takes, applied to the held word every cycle
  always @(*) begin
    alc_s1_mask = {WORD_W{1'b0}};
    for (s1_src = 0; s1_src < PORTS; s1_src = s1_src + 1) begin
      if (alc_s1_touch_i[s1_src] && (alc_s1_entry_i[s1_src*IDX_W+BIT_W+:WADDR_W] == alc_word_q)) begin
        alc_s1_mask = alc_s1_mask |
            entry_bits(alc_s1_entry_i[s1_src*IDX_W+:BIT_W], alc_s1_pair_i[s1_src]);
      end
    end
    for (s1_src = 0; s1_src < LANES; s1_src = s1_src + 1) begin
      if (alc_s1_take_i[s1_src] &&
          (alc_s1_take_entry_i[s1_src*IDX_W+BIT_W+:WADDR_W] == alc_word_q)) begin
        alc_s1_mask = alc_s1_mask | entry_bits(alc_s1_take_entry_i[s1_src*IDX_W+:BIT_W], pair_i);
      end
    end
  end

  // ==========================================================================
  // Pick
  // ==========================================================================

  // In AGGREGATE the held word keeps only the first entries of free slots
  assign alc_s1_block = pair_i ? slot_blocked(alc_s1_mask) : alc_s1_mask;
  assign alc_loaded = pair_i ? slot_free(
      ~alc_rd_occ_i
  ) & ~slot_blocked(
      alc_load_mask | alc_s1_mask
  ) : ~alc_rd_occ_i & ~alc_load_mask & ~alc_s1_mask;
  assign alc_avail = alc_free_q & ~alc_s1_block;

  always @(*) begin
    for (bit_idx = 0; bit_idx < WORD_W; bit_idx = bit_idx + 1) begin
      alc_avail_rev[bit_idx] = alc_avail[WORD_W-1-bit_idx];
    end
  end

  omq_prio_enc #(
    .N    (WORD_W),
    .IDX_W(BIT_W)
  ) u_pick_low (
    .req_i  (alc_avail),
    .idx_o  (alc_low_idx),
    .valid_o(alc_low_valid)
  );

  omq_prio_enc #(
    .N    (WORD_W),
    .IDX_W(BIT_W)
  ) u_pick_high (
    .req_i  (alc_avail_rev),
    .idx_o  (alc_high_rev_idx),
    .valid_o(alc_high_valid)
  );

  always @(*) begin
    alc_buf_count = {SLOT_W{1'b0}};
    for (count_slot = 0; count_slot < SLOTS; count_slot = count_slot + 1) begin
      alc_buf_count = alc_buf_count + {{(SLOT_W - 1) {1'b0}}, alc_buf_valid_q[count_slot]};
    end
  end

  assign alc_room_two = alc_buf_count <= ROOM_TWO[SLOT_W-1:0];
  assign alc_room_one = alc_buf_count <= ROOM_ONE[SLOT_W-1:0];
  assign alc_high_idx = ~alc_high_rev_idx;
  assign alc_pick_low = alc_low_valid && alc_room_one;
  assign alc_pick_high = alc_high_valid && (alc_high_idx != alc_low_idx) && alc_room_two;
  assign alc_picked = ({WORD_W{alc_pick_low}} & entry_bits(
      alc_low_idx, 1'b0
  )) | ({WORD_W{alc_pick_high}} & entry_bits(
      alc_high_idx, 1'b0
  ));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_free_q <= {WORD_W{1'b0}};
      alc_word_q <= {WADDR_W{1'b0}};
      alc_ptr_q  <= {WADDR_W{1'b0}};
    end else if (clear_i) begin
      alc_free_q <= {WORD_W{1'b0}};
      alc_word_q <= {WADDR_W{1'b0}};
      alc_ptr_q  <= {WADDR_W{1'b0}};
    end else begin
      if (alc_rd_valid_i) begin
        alc_free_q <= alc_loaded;
      end else begin
        alc_free_q <= alc_avail & ~alc_picked;
      end
      if (alc_rd_grant_i) begin
        alc_word_q <= alc_rd_word_o;
        alc_ptr_q  <= alc_rd_word_o + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Prefetch buffer
  // ==========================================================================

  // Entries leave by a take or one cycle after a grant locks or writes them.
  // The buffer stays packed from slot 0.
  always @(*) begin
    for (next_cand = 0; next_cand < CANDS; next_cand = next_cand + 1) begin
      if (next_cand < SLOTS) begin
        alc_cand_entry[next_cand] = alc_buf_entry_q[next_cand];
        alc_cand_valid[next_cand] = alc_buf_valid_q[next_cand] &&
                               !((next_cand < LANES) && alc_take_i[next_cand%LANES]);
      end else if (next_cand == SLOTS) begin
        alc_cand_entry[next_cand] = {alc_word_q, alc_low_idx};
        alc_cand_valid[next_cand] = alc_pick_low;
      end else begin
        alc_cand_entry[next_cand] = {alc_word_q, alc_high_idx};
        alc_cand_valid[next_cand] = alc_pick_high;
      end
      if (touched(
              alc_cand_entry[next_cand], pair_i, alc_s1_touch_i, alc_s1_pair_i, alc_s1_entry_i
          )) begin
        alc_cand_valid[next_cand] = 1'b0;
      end
      alc_cand_touch[next_cand] = touched(alc_cand_entry[next_cand], pair_i, alc_now_touch_i,
                                          alc_now_pair_i, alc_now_entry_i);
      alc_cand_flat[next_cand*CAND_W+:CAND_W] = {
        alc_cand_touch[next_cand], alc_cand_entry[next_cand]
      };
    end
  end

  omq_tbl_pack #(
    .CANDS(CANDS),
    .SLOTS(SLOTS),
    .WIDTH(CAND_W)
  ) u_pack (
    .pck_cand_valid_i(alc_cand_valid),
    .pck_cand_data_i (alc_cand_flat),
    .pck_slot_free_i ({SLOTS{1'b1}}),
    .pck_slot_load_o (alc_buf_valid_d),
    .pck_slot_data_o (alc_slot_flat)
  );

  always @(*) begin
    for (next_slot = 0; next_slot < SLOTS; next_slot = next_slot + 1) begin
      alc_buf_entry_d[next_slot] = alc_buf_valid_d[next_slot] ?
                                   alc_slot_flat[next_slot*CAND_W+:IDX_W] :
                                   alc_buf_entry_q[next_slot];
    end
    for (next_slot = 0; next_slot < LANES; next_slot = next_slot + 1) begin
      alc_buf_touch_d[next_slot] = alc_buf_valid_d[next_slot] &&
                                   alc_slot_flat[next_slot*CAND_W+IDX_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_buf_valid_q <= {SLOTS{1'b0}};
    end else if (clear_i) begin
      alc_buf_valid_q <= {SLOTS{1'b0}};
    end else begin
      alc_buf_valid_q <= alc_buf_valid_d;
    end
  end

  always @(posedge clk) begin
    for (store_slot = 0; store_slot < SLOTS; store_slot = store_slot + 1) begin
      alc_buf_entry_q[store_slot] <= alc_buf_entry_d[store_slot];
    end
  end

  // ==========================================================================
  // Offer
  // ==========================================================================

  // An entry that a grant has just locked or written is no longer offered,
  // and lane 1 goes with lane 0. The match against the grants is made in
  // their own cycle, and the mode is left out to keep the offer path short.
  // Enable, queue room and the buffer state of a lane and the lanes below it
  // are decoded from their next values into one flop, so each offer is a
  // single gate of that flop, the lock lanes and the phase start. Nothing is
  // offered in a phase start cycle (hold_i), because a take in a job start
  // would miss the cleared lock table.
  always @(*) begin
    for (ready_lane = 0; ready_lane < LANES; ready_lane = ready_lane + 1) begin
      if (ready_lane == 0) begin
        alc_ready_d[ready_lane] = enable_next_i && alc_room_next_i;
      end else begin
        alc_ready_d[ready_lane] = alc_ready_d[ready_lane-1];
      end
      alc_ready_d[ready_lane] = alc_ready_d[ready_lane] && alc_buf_valid_d[ready_lane] &&
                                !alc_buf_touch_d[ready_lane];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_ready_q <= {LANES{1'b0}};
    end else if (clear_i) begin
      alc_ready_q <= {LANES{1'b0}};
    end else begin
      alc_ready_q <= alc_ready_d;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign alc_valid_o[lane] = !hold_i && alc_ready_q[lane] && (&alc_lane_room_i[lane:0]);
      assign alc_entry_o[lane*IDX_W+:IDX_W] = alc_buf_entry_q[lane];
    end
  endgenerate

endmodule
