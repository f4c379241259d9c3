// ============================================================================
// omq_tbl_walk.v : parked entry and group slot walk
// ============================================================================

module omq_tbl_walk (
  clk,
  rst_n,
  walk_start_i,
  walk_stop_i,
  walk_group_i,
  walk_idle_i,
  walk_parkany_i,
  walk_occany_i,
  walk_rd_req_o,
  walk_rd_word_o,
  walk_rd_grant_i,
  walk_rd_valid_i,
  walk_rd_park_i,
  walk_rd_occ_i,
  walk_valid_o,
  walk_entry_o,
  walk_take_i
);

  `include "omq_cfg.vh"

  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer WORD_W = 64;
  localparam integer BIT_W = $clog2(WORD_W);
  localparam integer WORDS = OMQ_TBL_ENTRIES / WORD_W;
  localparam integer WADDR_W = IDX_W - BIT_W;
  localparam integer SLOTS = 3;
  localparam integer SLOT_W = $clog2(SLOTS + 1);
  localparam [SLOT_W-1:0] SLOT_LIMIT = SLOTS[SLOT_W-1:0];
  localparam [WORD_W-1:0] FIRST_BITS = {(WORD_W / 8) {8'h0F}};

  input wire clk;
  input wire rst_n;
  input wire walk_start_i;
  input wire walk_stop_i;
  input wire walk_group_i;
  input wire walk_idle_i;
  input wire [WORDS-1:0] walk_parkany_i;
  input wire [WORDS-1:0] walk_occany_i;
  output wire walk_rd_req_o;
  output wire [WADDR_W-1:0] walk_rd_word_o;
  input wire walk_rd_grant_i;
  input wire walk_rd_valid_i;
  input wire [WORD_W-1:0] walk_rd_park_i;
  input wire [WORD_W-1:0] walk_rd_occ_i;
  output wire walk_valid_o;
  output wire [IDX_W-1:0] walk_entry_o;
  input wire walk_take_i;

  reg                   walk_arm_q;
  reg                   walk_group_q;
  wire    [ WORD_W-1:0] walk_rd_bits;
  reg                   walk_run_q;
  reg     [  WORDS-1:0] walk_left_q;
  wire                  walk_any_left;
  reg     [WADDR_W-1:0] walk_rd_word_q;
  reg     [ SLOT_W-1:0] walk_count_q;
  reg     [WADDR_W-1:0] walk_word_q    [0:SLOTS-1];
  reg     [ WORD_W-1:0] walk_bits_q    [0:SLOTS-1];
  wire    [  BIT_W-1:0] walk_bit_idx;
  wire                  walk_bit_valid;
  wire    [ WORD_W-1:0] walk_head_left;
  wire                  walk_head_done;
  wire                  walk_push;
  reg     [ SLOT_W-1:0] walk_count_d;
  reg     [WADDR_W-1:0] walk_word_d    [0:SLOTS-1];
  reg     [ WORD_W-1:0] walk_bits_d    [0:SLOTS-1];
  integer               next_slot;
  integer               store_slot;

  // ==========================================================================
  // Word fetch
  // ==========================================================================

  // BUILD_B walks the parked bits and GROUP_OUT the occupancy bits of the
  // first entries of group slots. The summary is taken once the updates of
  // the phase before have all landed, and every offered entry was set at
  // that point.
  //
  // The walk has no end marker. Once every entry has been taken, walk_valid_o
  // stays low until the next phase start, so the client counts the entries
  // it expects: the parked records of BUILD_A, or the group slots it filled
  // in AGGREGATE (an empty table offers nothing). A phase start of any other
  // mode ends the walk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_group_q <= 1'b0;
    end else if (walk_start_i) begin
      walk_group_q <= walk_group_i;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_arm_q  <= 1'b0;
      walk_run_q  <= 1'b0;
      walk_left_q <= {WORDS{1'b0}};
    end else if (walk_stop_i) begin
      walk_arm_q  <= 1'b0;
      walk_run_q  <= 1'b0;
      walk_left_q <= {WORDS{1'b0}};
    end else if (walk_start_i) begin
      walk_arm_q  <= 1'b1;
      walk_run_q  <= 1'b0;
      walk_left_q <= {WORDS{1'b0}};
    end else if (walk_arm_q && walk_idle_i) begin
      walk_arm_q  <= 1'b0;
      walk_run_q  <= 1'b1;
      walk_left_q <= walk_group_q ? walk_occany_i : walk_parkany_i;
    end else if (walk_rd_grant_i) begin
      walk_left_q[walk_rd_word_o] <= 1'b0;
    end
  end

  omq_prio_enc #(
    .N    (WORDS),
    .IDX_W(WADDR_W)
  ) u_word (
    .req_i  (walk_left_q),
    .idx_o  (walk_rd_word_o),
    .valid_o(walk_any_left)
  );

  // A slot is held for every read in flight
  assign walk_rd_req_o = walk_run_q && walk_any_left && !walk_start_i && !walk_stop_i &&
                         ((walk_count_q + {{(SLOT_W - 1) {1'b0}}, walk_rd_valid_i}) < SLOT_LIMIT);

  // ==========================================================================
  // Offer
  // ==========================================================================

  omq_prio_enc #(
    .N    (WORD_W),
    .IDX_W(BIT_W)
  ) u_bit (
    .req_i  (walk_bits_q[0]),
    .idx_o  (walk_bit_idx),
    .valid_o(walk_bit_valid)
  );

  assign walk_valid_o = walk_run_q && (walk_count_q != {SLOT_W{1'b0}}) && walk_bit_valid;
  assign walk_entry_o = {walk_word_q[0], walk_bit_idx};
  assign walk_head_left = walk_bits_q[0] &
                          ~({{(WORD_W - 1) {1'b0}}, walk_take_i && walk_valid_o} << walk_bit_idx);
  assign walk_head_done = (walk_count_q != {SLOT_W{1'b0}}) && (walk_head_left == {WORD_W{1'b0}});
  assign walk_rd_bits = walk_group_q ? (walk_rd_occ_i & FIRST_BITS) : walk_rd_park_i;
  assign walk_push = walk_rd_valid_i && (walk_rd_bits != {WORD_W{1'b0}});

  // Words with parked entries queue up behind the head word
  always @(*) begin
    walk_count_d = walk_count_q;
    for (next_slot = 0; next_slot < SLOTS; next_slot = next_slot + 1) begin
      walk_word_d[next_slot] = walk_word_q[next_slot];
      walk_bits_d[next_slot] = walk_bits_q[next_slot];
    end
    walk_bits_d[0] = walk_head_left;
    if (walk_head_done) begin
      for (next_slot = 0; next_slot < SLOTS - 1; next_slot = next_slot + 1) begin
        walk_word_d[next_slot] = walk_word_q[next_slot+1];
        walk_bits_d[next_slot] = walk_bits_q[next_slot+1];
      end
      walk_count_d = walk_count_d - 1'b1;
    end
    if (walk_push) begin
      for (next_slot = 0; next_slot < SLOTS; next_slot = next_slot + 1) begin
        if (walk_count_d == next_slot[SLOT_W-1:0]) begin
          walk_word_d[next_slot] = walk_rd_word_q;
          walk_bits_d[next_slot] = walk_rd_bits;
        end
      end
      walk_count_d = walk_count_d + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (walk_rd_grant_i) begin
      walk_rd_word_q <= walk_rd_word_o;
    end
    for (store_slot = 0; store_slot < SLOTS; store_slot = store_slot + 1) begin
      walk_word_q[store_slot] <= walk_word_d[store_slot];
      walk_bits_q[store_slot] <= walk_bits_d[store_slot];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_count_q <= {SLOT_W{1'b0}};
    end else if (walk_stop_i || walk_start_i) begin
      walk_count_q <= {SLOT_W{1'b0}};
    end else begin
      walk_count_q <= walk_count_d;
    end
  end

endmodule
