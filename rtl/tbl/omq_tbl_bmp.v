// ============================================================================
// omq_tbl_bmp.v : occupancy and parked bitmaps with update queue
// ============================================================================

module omq_tbl_bmp (
  clk,
  rst_n,
  clear_i,
  upd_write_i,
  upd_pair_i,
  upd_parked_i,
  upd_entry_i,
  upd_take_i,
  upd_take_entry_i,
  upd_take_pair_i,
  grant_write_i,
  grant_take_i,
  bmp_room_o,
  bmp_room_next_o,
  bmp_idle_o,
  bmp_q_valid_o,
  bmp_q_entry_o,
  bmp_q_pair_o,
  alloc_rd_req_i,
  alloc_rd_word_i,
  walk_rd_req_i,
  walk_rd_word_i,
  bmp_alloc_grant_o,
  bmp_walk_grant_o,
  bmp_rd_alloc_o,
  bmp_rd_walk_o,
  bmp_rd_occ_o,
  bmp_rd_park_o,
  bmp_notfull_o,
  bmp_parkany_o,
  bmp_occany_o
);

  `include "omq_cfg.vh"

  localparam integer PORTS = OMQ_TBL_PORTS;
  localparam integer LANES = OMQ_KEY_LANES;
  localparam integer IDX_W = OMQ_TBL_IDX_W;
  localparam integer WORD_W = 64;
  localparam integer BIT_W = $clog2(WORD_W);
  localparam integer WORDS = OMQ_TBL_ENTRIES / WORD_W;
  localparam integer WADDR_W = IDX_W - BIT_W;
  localparam integer UPDATES = PORTS + LANES;
  localparam integer DEPTH = 16;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer LEVEL_W = PTR_W + 1;
  localparam integer SUM_W = LEVEL_W + 1;
  localparam integer COUNT_W = $clog2(UPDATES + 1);

  // Updates are taken only while a whole cycle of them fits after the ones
  // already queued. Side reads yield to the queue once it is half full.
  localparam integer ROOM = DEPTH - UPDATES;
  localparam integer SIDE = DEPTH / 2;
  localparam [SUM_W-1:0] ROOM_LIMIT = ROOM[SUM_W-1:0];
  localparam [LEVEL_W-1:0] SIDE_LIMIT = SIDE[LEVEL_W-1:0];
  localparam [BIT_W-1:0] PAIR_BIT = 4;

  input wire clk;
  input wire rst_n;
  input wire clear_i;
  input wire [PORTS-1:0] upd_write_i;
  input wire [PORTS-1:0] upd_pair_i;
  input wire [PORTS-1:0] upd_parked_i;
  input wire [PORTS*IDX_W-1:0] upd_entry_i;
  input wire [LANES-1:0] upd_take_i;
  input wire [LANES*IDX_W-1:0] upd_take_entry_i;
  input wire [LANES-1:0] upd_take_pair_i;
  input wire [PORTS-1:0] grant_write_i;
  input wire [LANES-1:0] grant_take_i;
  output wire bmp_room_o;
  output wire bmp_room_next_o;
  output wire bmp_idle_o;
  output wire [DEPTH-1:0] bmp_q_valid_o;
  output wire [DEPTH*IDX_W-1:0] bmp_q_entry_o;
  output wire [DEPTH-1:0] bmp_q_pair_o;
  input wire alloc_rd_req_i;
  input wire [WADDR_W-1:0] alloc_rd_word_i;
  input wire walk_rd_req_i;
  input wire [WADDR_W-1:0] walk_rd_word_i;
  output wire bmp_alloc_grant_o;
  output wire bmp_walk_grant_o;
  output wire bmp_rd_alloc_o;
  output wire bmp_rd_walk_o;
  output wire [WORD_W-1:0] bmp_rd_occ_o;
  output wire [WORD_W-1:0] bmp_rd_park_o;
  output wire [WORDS-1:0] bmp_notfull_o;
  output wire [WORDS-1:0] bmp_parkany_o;
  output wire [WORDS-1:0] bmp_occany_o;

  // Queue
  reg     [  DEPTH-1:0] bmp_q_valid_q;
  reg     [  IDX_W-1:0] bmp_q_entry_q     [  0:DEPTH-1];
  reg     [  DEPTH-1:0] bmp_q_write_q;
  reg     [  DEPTH-1:0] bmp_q_pair_q;
  reg     [  DEPTH-1:0] bmp_q_parked_q;
  reg     [  PTR_W-1:0] bmp_q_head_q;
  reg     [  PTR_W-1:0] bmp_q_tail_q;
  reg     [LEVEL_W-1:0] bmp_q_level_q;
  reg     [  SUM_W-1:0] bmp_in_count;
  reg     [  PTR_W-1:0] bmp_in_rank       [0:UPDATES-1];
  reg     [UPDATES-1:0] bmp_in_valid;
  reg     [  IDX_W-1:0] bmp_in_entry      [0:UPDATES-1];
  reg     [UPDATES-1:0] bmp_in_write;
  reg     [UPDATES-1:0] bmp_in_pair;
  reg     [UPDATES-1:0] bmp_in_parked;
  reg     [  PTR_W-1:0] bmp_in_slot       [0:UPDATES-1];
  wire                  bmp_pop;
  wire                  bmp_side;
  wire    [LEVEL_W-1:0] bmp_q_level_d;
  integer               in_upd;
  integer               push_upd;
  integer               store_upd;

  // Read-modify-write pipeline
  wire    [  IDX_W-1:0] bmp_head_entry;
  wire    [ WORD_W-1:0] bmp_head_bit;
  wire    [ WORD_W-1:0] bmp_head_pair_bit;
  reg                   bmp_upd_s1;
  reg                   bmp_alloc_s1;
  reg                   bmp_walk_s1;
  reg     [WADDR_W-1:0] bmp_word_s1;
  reg     [ WORD_W-1:0] bmp_occ_set_s1;
  reg     [ WORD_W-1:0] bmp_park_set_s1;
  reg     [ WORD_W-1:0] bmp_park_clr_s1;
  wire    [ WORD_W-1:0] bmp_occ_ram;
  wire    [ WORD_W-1:0] bmp_park_ram;
  wire                  bmp_forward;
  wire    [ WORD_W-1:0] bmp_occ_old;
  wire    [ WORD_W-1:0] bmp_park_old;
  wire    [ WORD_W-1:0] bmp_occ_new;
  wire    [ WORD_W-1:0] bmp_park_new;
  reg                   bmp_valid_s2;
  reg     [WADDR_W-1:0] bmp_word_s2;
  reg     [ WORD_W-1:0] bmp_occ_s2;
  reg     [ WORD_W-1:0] bmp_park_s2;
  wire                  bmp_rd_en;
  wire    [WADDR_W-1:0] bmp_rd_addr;

  // Room
  reg     [  UPDATES:0] bmp_fit_d;
  reg     [COUNT_W-1:0] bmp_next_d;
  wire                  bmp_room_d;
  reg                   bmp_room_q;
  integer               fit_count;
  integer               next_upd;

  // Word flags and summaries
  reg     [  WORDS-1:0] bmp_written_q;
  reg     [  WORDS-1:0] bmp_notfull_q;
  reg     [  WORDS-1:0] bmp_parkany_q;

  // ==========================================================================
  // Update queue
  // ==========================================================================

  // Port writes first, then the takes, in a fixed order
  always @(*) begin
    for (in_upd = 0; in_upd < UPDATES; in_upd = in_upd + 1) begin
      if (in_upd < PORTS) begin
        bmp_in_valid[in_upd]  = upd_write_i[in_upd];
        bmp_in_entry[in_upd]  = upd_entry_i[in_upd*IDX_W+:IDX_W];
        bmp_in_write[in_upd]  = 1'b1;
        bmp_in_pair[in_upd]   = upd_pair_i[in_upd];
        bmp_in_parked[in_upd] = upd_parked_i[in_upd];
      end else begin
        bmp_in_valid[in_upd]  = upd_take_i[in_upd-PORTS];
        bmp_in_entry[in_upd]  = upd_take_entry_i[(in_upd-PORTS)*IDX_W+:IDX_W];
        bmp_in_write[in_upd]  = 1'b0;
        bmp_in_pair[in_upd]   = upd_take_pair_i[in_upd-PORTS];
        bmp_in_parked[in_upd] = 1'b0;
      end
    end
    bmp_in_rank[0] = {PTR_W{1'b0}};
    for (in_upd = 1; in_upd < UPDATES; in_upd = in_upd + 1) begin
      bmp_in_rank[in_upd] = bmp_in_rank[in_upd-1] + {{(PTR_W - 1) {1'b0}}, bmp_in_valid[in_upd-1]};
    end
    for (in_upd = 0; in_upd < UPDATES; in_upd = in_upd + 1) begin
      bmp_in_slot[in_upd] = bmp_q_tail_q + bmp_in_rank[in_upd];
    end
    bmp_in_count = {SUM_W{1'b0}};
    for (in_upd = 0; in_upd < UPDATES; in_upd = in_upd + 1) begin
      bmp_in_count = bmp_in_count + {{(SUM_W - 1) {1'b0}}, bmp_in_valid[in_upd]};
    end
  end

  assign bmp_idle_o        = (bmp_q_level_q == {LEVEL_W{1'b0}}) && !(|bmp_in_valid) && !bmp_upd_s1;

  // Read port: the walk, then the allocator, while the queue is short
  assign bmp_side          = (walk_rd_req_i || alloc_rd_req_i) && (bmp_q_level_q < SIDE_LIMIT);
  assign bmp_pop           = !bmp_side && (|bmp_q_valid_q);
  assign bmp_walk_grant_o  = bmp_side && walk_rd_req_i && !clear_i;
  assign bmp_alloc_grant_o = bmp_side && !walk_rd_req_i && !clear_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmp_q_valid_q <= {DEPTH{1'b0}};
      bmp_q_head_q  <= {PTR_W{1'b0}};
      bmp_q_tail_q  <= {PTR_W{1'b0}};
      bmp_q_level_q <= {LEVEL_W{1'b0}};
    end else if (clear_i) begin
      bmp_q_valid_q <= {DEPTH{1'b0}};
      bmp_q_head_q  <= {PTR_W{1'b0}};
      bmp_q_tail_q  <= {PTR_W{1'b0}};
      bmp_q_level_q <= {LEVEL_W{1'b0}};
    end else begin
      if (bmp_pop) begin
        bmp_q_valid_q[bmp_q_head_q] <= 1'b0;
        bmp_q_head_q                <= bmp_q_head_q + 1'b1;
      end
      for (push_upd = 0; push_upd < UPDATES; push_upd = push_upd + 1) begin
        if (bmp_in_valid[push_upd]) begin
          bmp_q_valid_q[bmp_in_slot[push_upd]] <= 1'b1;
        end
      end
      bmp_q_tail_q  <= bmp_q_tail_q + bmp_in_count[PTR_W-1:0];
      bmp_q_level_q <= bmp_q_level_d;
    end
  end

  assign bmp_q_level_d = bmp_q_level_q + bmp_in_count[LEVEL_W-1:0] -
                         {{(LEVEL_W - 1) {1'b0}}, bmp_pop};

  // ==========================================================================
  // Room
  // ==========================================================================

  // Room is level plus the updates of the last grants, at most ROOM_LIMIT.
  // The fit of the next level is decoded for every possible count, and the
  // count of this cycle's grants selects one of them into the room flop. The
  // allocator registers the same selected value into its ready flags.
  always @(*) begin
    for (fit_count = 0; fit_count <= UPDATES; fit_count = fit_count + 1) begin
      bmp_fit_d[fit_count] = ({1'b0, bmp_q_level_d} + fit_count[SUM_W-1:0]) <= ROOM_LIMIT;
    end
    bmp_next_d = {COUNT_W{1'b0}};
    for (next_upd = 0; next_upd < UPDATES; next_upd = next_upd + 1) begin
      if (next_upd < PORTS) begin
        bmp_next_d = bmp_next_d + {{(COUNT_W - 1) {1'b0}}, grant_write_i[next_upd]};
      end else begin
        bmp_next_d = bmp_next_d + {{(COUNT_W - 1) {1'b0}}, grant_take_i[next_upd-PORTS]};
      end
    end
  end

  assign bmp_room_d = bmp_fit_d[bmp_next_d];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmp_room_q <= 1'b1;
    end else if (clear_i) begin
      bmp_room_q <= 1'b1;
    end else begin
      bmp_room_q <= bmp_room_d;
    end
  end

  assign bmp_room_o      = bmp_room_q;
  assign bmp_room_next_o = bmp_room_d;

  always @(posedge clk) begin
    for (store_upd = 0; store_upd < UPDATES; store_upd = store_upd + 1) begin
      if (bmp_in_valid[store_upd]) begin
        bmp_q_entry_q[bmp_in_slot[store_upd]]  <= bmp_in_entry[store_upd];
        bmp_q_write_q[bmp_in_slot[store_upd]]  <= bmp_in_write[store_upd];
        bmp_q_pair_q[bmp_in_slot[store_upd]]   <= bmp_in_pair[store_upd];
        bmp_q_parked_q[bmp_in_slot[store_upd]] <= bmp_in_parked[store_upd];
      end
    end
  end

  genvar out_slot;
  generate
    for (out_slot = 0; out_slot < DEPTH; out_slot = out_slot + 1) begin : g_q_out
      assign bmp_q_entry_o[out_slot*IDX_W+:IDX_W] = bmp_q_entry_q[out_slot];
    end
  endgenerate

  assign bmp_q_valid_o = bmp_q_valid_q;
  assign bmp_q_pair_o = bmp_q_pair_q;

  // ==========================================================================
  // Read stage
  // ==========================================================================

  assign bmp_head_entry = bmp_q_entry_q[bmp_q_head_q];
  assign bmp_head_bit = {{(WORD_W - 1) {1'b0}}, 1'b1} << bmp_head_entry[BIT_W-1:0];
  assign bmp_head_pair_bit = bmp_q_pair_q[bmp_q_head_q] ?
                             ({{(WORD_W - 1) {1'b0}}, 1'b1} <<
                              (bmp_head_entry[BIT_W-1:0] | PAIR_BIT)) : {WORD_W{1'b0}};

  assign bmp_rd_en = bmp_pop || bmp_walk_grant_o || bmp_alloc_grant_o;
  assign bmp_rd_addr = bmp_pop ? bmp_head_entry[IDX_W-1:BIT_W] :
                       walk_rd_req_i ? walk_rd_word_i : alloc_rd_word_i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmp_upd_s1   <= 1'b0;
      bmp_alloc_s1 <= 1'b0;
      bmp_walk_s1  <= 1'b0;
    end else begin
      bmp_upd_s1   <= bmp_pop && !clear_i;
      bmp_alloc_s1 <= bmp_alloc_grant_o;
      bmp_walk_s1  <= bmp_walk_grant_o;
    end
  end

  always @(posedge clk) begin
    bmp_word_s1 <= bmp_rd_addr;
    if (bmp_pop) begin
      bmp_occ_set_s1 <= bmp_head_bit | bmp_head_pair_bit;
      bmp_park_set_s1 <= (bmp_q_write_q[bmp_q_head_q] && !bmp_q_pair_q[bmp_q_head_q] &&
                          bmp_q_parked_q[bmp_q_head_q]) ? bmp_head_bit : {WORD_W{1'b0}};
      bmp_park_clr_s1 <= bmp_q_write_q[bmp_q_head_q] ? (bmp_head_bit | bmp_head_pair_bit) :
                         {WORD_W{1'b0}};
    end
  end

  // ==========================================================================
  // Register files
  // ==========================================================================

  omq_ram_1r1w #(
    .WIDTH (WORD_W),
    .DEPTH (WORDS),
    .ADDR_W(WADDR_W)
  ) u_occ (
    .clk      (clk),
    .wr_en_i  (bmp_upd_s1),
    .wr_addr_i(bmp_word_s1),
    .wr_data_i(bmp_occ_new),
    .rd_en_i  (bmp_rd_en),
    .rd_addr_i(bmp_rd_addr),
    .rd_data_o(bmp_occ_ram)
  );

  omq_ram_1r1w #(
    .WIDTH (WORD_W),
    .DEPTH (WORDS),
    .ADDR_W(WADDR_W)
  ) u_park (
    .clk      (clk),
    .wr_en_i  (bmp_upd_s1),
    .wr_addr_i(bmp_word_s1),
    .wr_data_i(bmp_park_new),
    .rd_en_i  (bmp_rd_en),
    .rd_addr_i(bmp_rd_addr),
    .rd_data_o(bmp_park_ram)
  );

  // ==========================================================================
  // Modify and write
  // ==========================================================================

  // A read of the word written in the same cycle returns X from the register
  // file, so the last written word is forwarded. Words not written in this
  // job read as clear.
  assign bmp_forward = bmp_valid_s2 && (bmp_word_s2 == bmp_word_s1);
  assign bmp_occ_old = bmp_forward ? bmp_occ_s2 :
                       bmp_written_q[bmp_word_s1] ? bmp_occ_ram : {WORD_W{1'b0}};
  assign bmp_park_old = bmp_forward ? bmp_park_s2 :
                        bmp_written_q[bmp_word_s1] ? bmp_park_ram : {WORD_W{1'b0}};
  assign bmp_occ_new = bmp_occ_old | bmp_occ_set_s1;
  assign bmp_park_new = (bmp_park_old & ~bmp_park_clr_s1) | bmp_park_set_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmp_valid_s2  <= 1'b0;
      bmp_written_q <= {WORDS{1'b0}};
      bmp_notfull_q <= {WORDS{1'b1}};
      bmp_parkany_q <= {WORDS{1'b0}};
    end else if (clear_i) begin
      bmp_valid_s2  <= 1'b0;
      bmp_written_q <= {WORDS{1'b0}};
      bmp_notfull_q <= {WORDS{1'b1}};
      bmp_parkany_q <= {WORDS{1'b0}};
    end else begin
      bmp_valid_s2 <= bmp_upd_s1;
      if (bmp_upd_s1) begin
        bmp_written_q[bmp_word_s1] <= 1'b1;
        bmp_notfull_q[bmp_word_s1] <= !(&bmp_occ_new);
        bmp_parkany_q[bmp_word_s1] <= |bmp_park_new;
      end
    end
  end

  always @(posedge clk) begin
    if (bmp_upd_s1) begin
      bmp_word_s2 <= bmp_word_s1;
      bmp_occ_s2  <= bmp_occ_new;
      bmp_park_s2 <= bmp_park_new;
    end
  end

  assign bmp_rd_alloc_o = bmp_alloc_s1;
  assign bmp_rd_walk_o  = bmp_walk_s1;
  assign bmp_rd_occ_o   = bmp_occ_old;
  assign bmp_rd_park_o  = bmp_park_old;
  assign bmp_notfull_o  = bmp_notfull_q;
  assign bmp_parkany_o  = bmp_parkany_q;

  // Every update sets at least one occupancy bit, so a word written in this
  // job holds an occupied entry
  assign bmp_occany_o   = bmp_written_q;

endmodule
