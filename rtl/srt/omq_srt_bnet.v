// ============================================================================
// omq_srt_bnet.v : folded bitonic network over blocks of 16
// ============================================================================

module omq_srt_bnet (
  clk,
  rst_n,
  bnet_clear_i,
  rec_valid_i,
  rec_ready_o,
  rec_data_i,
  rec_one_i,
  rec_last_i,
  blk_valid_o,
  blk_ready_i,
  blk_data_o,
  blk_count_o,
  blk_last_o
);

  `include "omq_cfg.vh"

  localparam integer BLOCK = OMQ_SRT_BLOCK;
  localparam integer SLOT_W = 4;
  localparam integer COUNT_W = OMQ_SRT_BCOUNT_W;
  localparam integer STAGES = OMQ_SRT_STAGES;
  localparam integer STAGE_W = 4;
  localparam integer DISTS = 4;
  localparam integer PAIRS = BLOCK / 2;
  localparam integer KEEP_W = OMQ_SRT_KEY_HI + 1;
  localparam integer CMP_W = KEEP_W + 1;
  localparam integer PAD_W = OMQ_SRT_REC_W - 1 - KEEP_W;

  localparam [COUNT_W-1:0] FULL = BLOCK[COUNT_W-1:0];
  localparam [STAGE_W-1:0] LAST_STAGE = STAGES[STAGE_W-1:0] - 4'd1;

  input wire clk;
  input wire rst_n;
  input wire bnet_clear_i;
  input wire rec_valid_i;
  output wire rec_ready_o;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits 255 to 228 of a record are zero outside omq_srt_bnet
  input wire [OMQ_SRT_REC_W-1:0] rec_data_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rec_one_i;
  input wire rec_last_i;
  output wire blk_valid_o;
  input wire blk_ready_i;
  output reg [OMQ_SRT_BLOCK_W-1:0] blk_data_o;
  output wire [COUNT_W-1:0] blk_count_o;
  output wire blk_last_o;

  // Fill array
  reg  [ KEEP_W-1:0] fill_data_q     [0:BLOCK-1];
  reg  [COUNT_W-1:0] fill_count_q;
  reg                fill_closed_q;
  reg                fill_last_q;
  wire               fill_take;
  wire               fill_write;
  wire [ SLOT_W-1:0] fill_slot;
  wire [COUNT_W-1:0] fill_count_d;

  // Sort array
  reg  [ KEEP_W-1:0] sort_data_q     [0:BLOCK-1];
  reg  [  BLOCK-1:0] sort_end_q;
  reg  [COUNT_W-1:0] sort_count_q;
  reg                sort_last_q;
  reg                sort_busy_q;
  reg                sort_run_q;
  reg                sort_offer_q;
  reg  [STAGE_W-1:0] sort_stage_q;
  reg  [  DISTS-1:0] sort_dist_q;
  reg  [  DISTS-1:0] sort_dir_q;
  reg  [  DISTS-1:0] sort_dist_d;
  reg  [  DISTS-1:0] sort_dir_d;
  wire               sort_copy;

  // Network
  reg  [  CMP_W-1:0] cmp_lo          [0:PAIRS-1];
  reg  [  CMP_W-1:0] cmp_hi          [0:PAIRS-1];
  reg  [  PAIRS-1:0] cmp_desc;
  reg  [  PAIRS-1:0] cmp_swap;
  reg  [ KEEP_W-1:0] net_partner     [0:BLOCK-1];
  reg  [  BLOCK-1:0] net_partner_end;
  reg  [  BLOCK-1:0] net_swap;


  // Slot of the lower record of comparator c at distance 2^b
  function automatic integer bnet_lo;
    input integer comparator;
    input integer span;
    begin
      bnet_lo = ((comparator >> span) << (span + 1)) | (comparator & ((1 << span) - 1));
    end
  endfunction

  // Bits 4 to 1 of the lower slot, one per merge size
  function automatic [DISTS-1:0] bnet_dir;
    input integer comparator;
    input integer span;
    /* verilator lint_off UNUSEDSIGNAL */
    // Slots are below 16
    integer lower;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      lower    = bnet_lo(comparator, span);
      bnet_dir = lower[DISTS:1];
    end
  endfunction

  // Comparator that holds slot i at distance 2^b
  function automatic integer bnet_pair;
    input integer index;
    input integer span;
    begin
      bnet_pair = ((index >> (span + 1)) << span) | (index & ((1 << span) - 1));
    end
  endfunction

  // ==========================================================================
  // Fill
  // ==========================================================================

  assign sort_copy = fill_closed_q && !sort_busy_q && !bnet_clear_i;
  assign rec_ready_o = !bnet_clear_i && (!fill_closed_q || sort_copy);
  assign fill_take = rec_valid_i && rec_ready_o;
  assign fill_write = fill_take && rec_one_i;
  assign fill_slot = sort_copy ? {SLOT_W{1'b0}} : fill_count_q[SLOT_W-1:0];
  assign fill_count_d = (sort_copy ? {COUNT_W{1'b0}} : fill_count_q) +
                        {{(COUNT_W - 1) {1'b0}}, fill_write};

  always @(posedge clk) begin
    if (fill_write) begin
      fill_data_q[fill_slot] <= rec_data_i[KEEP_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count_q  <= {COUNT_W{1'b0}};
      fill_closed_q <= 1'b0;
      fill_last_q   <= 1'b0;
    end else if (bnet_clear_i) begin
      fill_count_q  <= {COUNT_W{1'b0}};
      fill_closed_q <= 1'b0;
      fill_last_q   <= 1'b0;
    end else begin
      fill_count_q <= fill_count_d;
      if (fill_take && (rec_last_i || (fill_count_d == FULL))) begin
        fill_closed_q <= 1'b1;
        fill_last_q   <= rec_last_i;
      end else if (sort_copy) begin
        fill_closed_q <= 1'b0;
        fill_last_q   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Stage schedule
  // ==========================================================================

  // Stage s compares at distance 2^b, descending where bit k of the lower
  // slot is set: (b, k) = (0,1) (1,2) (0,2) (2,3) (1,3) (0,3) (3,4) (2,4)
  // (1,4) (0,4). Bit 4 of a slot is always clear, so the last four stages
  // run ascending.
  always @(*) begin
    case (sort_copy ? {STAGE_W{1'b0}} : sort_stage_q + 4'd1)
      4'd0:    {sort_dist_d, sort_dir_d} = {4'b0001, 4'b0001};
      4'd1:    {sort_dist_d, sort_dir_d} = {4'b0010, 4'b0010};
      4'd2:    {sort_dist_d, sort_dir_d} = {4'b0001, 4'b0010};
      4'd3:    {sort_dist_d, sort_dir_d} = {4'b0100, 4'b0100};
      4'd4:    {sort_dist_d, sort_dir_d} = {4'b0010, 4'b0100};
      4'd5:    {sort_dist_d, sort_dir_d} = {4'b0001, 4'b0100};
      4'd6:    {sort_dist_d, sort_dir_d} = {4'b1000, 4'b0000};
      4'd7:    {sort_dist_d, sort_dir_d} = {4'b0100, 4'b0000};
      4'd8:    {sort_dist_d, sort_dir_d} = {4'b0010, 4'b0000};
      4'd9:    {sort_dist_d, sort_dir_d} = {4'b0001, 4'b0000};
      default: {sort_dist_d, sort_dir_d} = {4'b0000, 4'b0000};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sort_busy_q  <= 1'b0;
      sort_run_q   <= 1'b0;
      sort_offer_q <= 1'b0;
      sort_stage_q <= {STAGE_W{1'b0}};
      sort_dist_q  <= {DISTS{1'b0}};
      sort_dir_q   <= {DISTS{1'b0}};
      sort_count_q <= {COUNT_W{1'b0}};
      sort_last_q  <= 1'b0;
    end else if (bnet_clear_i) begin
      sort_busy_q  <= 1'b0;
      sort_run_q   <= 1'b0;
      sort_offer_q <= 1'b0;
      sort_stage_q <= {STAGE_W{1'b0}};
      sort_dist_q  <= {DISTS{1'b0}};
      sort_dir_q   <= {DISTS{1'b0}};
      sort_count_q <= {COUNT_W{1'b0}};
      sort_last_q  <= 1'b0;
    end else begin
      if (sort_copy) begin
        sort_busy_q  <= 1'b1;
        sort_run_q   <= 1'b1;
        sort_stage_q <= {STAGE_W{1'b0}};
        sort_count_q <= fill_count_q;
        sort_last_q  <= fill_last_q;
      end else if (sort_run_q) begin
        sort_stage_q <= sort_stage_q + 4'd1;
        if (sort_stage_q == LAST_STAGE) begin
          sort_run_q   <= 1'b0;
          sort_offer_q <= 1'b1;
        end
      end else if (sort_offer_q && blk_ready_i) begin
        sort_busy_q  <= 1'b0;
        sort_offer_q <= 1'b0;
      end
      sort_dist_q <= sort_dist_d;
      sort_dir_q  <= sort_dir_d;
    end
  end

  // ==========================================================================
  // Compare-exchange
  // ==========================================================================

  // End markers rank above every record through the top compare bit
  always @(*) begin : compare
    integer pair;
    integer level;
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      cmp_lo[pair]   = {CMP_W{1'b0}};
      cmp_hi[pair]   = {CMP_W{1'b0}};
      cmp_desc[pair] = 1'b0;
      for (level = 0; level < DISTS; level = level + 1) begin
        if (sort_dist_q[level]) begin
          cmp_lo[pair] = cmp_lo[pair] |
              {sort_end_q[bnet_lo(pair, level)], sort_data_q[bnet_lo(pair, level)]};
          cmp_hi[pair] = cmp_hi[pair] | {sort_end_q[bnet_lo(pair, level)+(1<<level)],
                                         sort_data_q[bnet_lo(pair, level)+(1<<level)]};
          cmp_desc[pair] = cmp_desc[pair] | ((sort_dir_q & bnet_dir(pair, level)) != {DISTS{1'b0}});
        end
      end
      cmp_swap[pair] = cmp_desc[pair] ? (cmp_lo[pair] < cmp_hi[pair]) :
                                        (cmp_lo[pair] > cmp_hi[pair]);
    end
  end

  // The partner record is chosen while the comparators run, so only the
  // swap bit reaches the slot multiplexer late
  always @(*) begin : partner
    integer slot;
    integer level;
    for (slot = 0; slot < BLOCK; slot = slot + 1) begin
      net_partner[slot]     = {KEEP_W{1'b0}};
      net_partner_end[slot] = 1'b0;
      net_swap[slot]        = 1'b0;
      for (level = 0; level < DISTS; level = level + 1) begin
        if (sort_dist_q[level]) begin
          net_partner[slot]     = net_partner[slot] | sort_data_q[slot^(1<<level)];
          net_partner_end[slot] = net_partner_end[slot] | sort_end_q[slot^(1<<level)];
          net_swap[slot]        = net_swap[slot] | cmp_swap[bnet_pair(slot, level)];
        end
      end
    end
  end

  // Operand isolation: a slot loads data only when a record enters it. Pad
  // slots and a slot that takes an end marker keep their stale data, which
  // ranks below the marker bit and never leaves the network.
  always @(posedge clk) begin : sort_data
    integer slot;
    for (slot = 0; slot < BLOCK; slot = slot + 1) begin
      if (sort_copy) begin
        if (slot < fill_count_q) begin
          sort_data_q[slot] <= fill_data_q[slot];
        end
      end else if (sort_run_q && net_swap[slot] && !net_partner_end[slot]) begin
        sort_data_q[slot] <= net_partner[slot];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : sort_end
    integer slot;
    if (!rst_n) begin
      sort_end_q <= {BLOCK{1'b1}};
    end else begin
      for (slot = 0; slot < BLOCK; slot = slot + 1) begin
        if (sort_copy) begin
          sort_end_q[slot] <= (slot >= fill_count_q);
        end else if (sort_run_q && net_swap[slot]) begin
          sort_end_q[slot] <= net_partner_end[slot];
        end
      end
    end
  end

  // ==========================================================================
  // Block stream
  // ==========================================================================

  // Pad slots hold stale data behind their marker, so the marker alone goes out
  always @(*) begin : block_out
    integer slot;
    for (slot = 0; slot < BLOCK; slot = slot + 1) begin
      if (sort_end_q[slot]) begin
        blk_data_o[slot*OMQ_SRT_REC_W+:OMQ_SRT_REC_W] = {1'b1, {(OMQ_SRT_REC_W - 1) {1'b0}}};
      end else begin
        blk_data_o[slot*OMQ_SRT_REC_W+:OMQ_SRT_REC_W] = {1'b0, {PAD_W{1'b0}}, sort_data_q[slot]};
      end
    end
  end

  assign blk_valid_o = sort_offer_q;
  assign blk_count_o = sort_count_q;
  assign blk_last_o  = sort_last_q;

endmodule
