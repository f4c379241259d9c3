// ============================================================================
// omq_srt_grp.v : block intake, groups and 16-way tree leaves
// ============================================================================

module omq_srt_grp (
  clk,
  rst_n,
  grp_init_i,
  grp_active_i,
  blk_valid_i,
  blk_ready_o,
  blk_data_i,
  blk_count_i,
  blk_last_i,
  page_blk_valid_i,
  page_blk_page_i,
  grp_page_take_o,
  buf_blk_urgent_o,
  buf_blk_mask_o,
  buf_blk_page_o,
  buf_blk_half_o,
  buf_blk_data_o,
  buf_blk_grant_i,
  sub_any_i,
  sub_bank_i,
  buf_rda_valid_o,
  buf_rda_ready_i,
  buf_rda_slot_o,
  buf_rda_tag_o,
  buf_rsa_valid_i,
  buf_rsa_tag_i,
  buf_rsa_data_i,
  mrg_push_valid_i,
  mrg_push_way_i,
  mrg_push_data_i,
  mrg_pop_i,
  mrg_clear_i,
  grp_free_o,
  grp_free_page_o,
  tree_leaf_pop_i,
  grp_leaf_valid_o,
  grp_leaf_data_o,
  grp_end_i,
  grp_last_o,
  grp_in_end_o,
  grp_multi_o,
  grp_idle_o
);

  `include "omq_cfg.vh"

  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer WAYS = OMQ_SRT_WAYS;
  localparam integer WAY_W = OMQ_SRT_WAY_W;
  localparam integer PAGE_W = OMQ_SRT_PAGE_W;
  localparam integer SLOT_W = OMQ_SRT_SLOT_W;
  localparam integer IN_PAGE_W = SLOT_W - PAGE_W;
  localparam integer BANKS = OMQ_SRT_BANKS;
  localparam integer BANK_W = OMQ_SRT_BANK_W;
  localparam integer BLOCK = OMQ_SRT_BLOCK;
  localparam integer ROW_W = BANKS * REC_W;
  localparam integer COUNT_W = OMQ_SRT_BCOUNT_W;
  localparam integer CREDIT_W = $clog2(OMQ_SRT_CREDITS + 1);
  localparam integer HALF_CREDITS = OMQ_SRT_CREDITS / 2;
  localparam integer RUN_GROUPS = OMQ_SRT_SUBRUNS;
  localparam integer IN_GROUP_W = $clog2(RUN_GROUPS);
  localparam integer LAST_GROUP = RUN_GROUPS - 1;

  // Two read ports, so that the reads lost to bank conflicts can be made up
  localparam integer A_PORTS = 2;
  localparam integer LAST_WAY = WAYS - 1;
  localparam [WAY_W-1:0] WAY_LAST = LAST_WAY[WAY_W-1:0];

  // A block offered this many cycles ago goes ahead of 16-way port 0
  localparam integer AGE_W = 2;
  localparam integer URGENT_AGE = 1;
  localparam [AGE_W-1:0] AGE_ONE = 1;
  localparam [AGE_W-1:0] AGE_URGENT = URGENT_AGE[AGE_W-1:0];

  // Four group slots, so that two groups can fill while the tree merges one
  // and drains another. Sequence numbers run to twice the slot count, which
  // tells a slot's own group from the one four groups later.
  localparam integer GSLOTS = 4;
  localparam integer GSLOT_W = 2;
  localparam integer SEQ_W = GSLOT_W + 1;

  // Separator: an end marker with the bit below the end bit set
  localparam [REC_W-1:0] SEP_MARKER = {2'b11, {(REC_W - 2) {1'b0}}};
  localparam [CREDIT_W-1:0] CREDITS_FULL = OMQ_SRT_CREDITS[CREDIT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_ONE = 1;
  localparam [CREDIT_W-1:0] CREDITS_HALF = HALF_CREDITS[CREDIT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] BLOCKS_FULL = OMQ_SRT_GROUP[COUNT_W-1:0];
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [IN_GROUP_W-1:0] IN_GROUP_ONE = 1;
  localparam [IN_GROUP_W-1:0] IN_GROUP_LAST = LAST_GROUP[IN_GROUP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire grp_init_i;
  input wire grp_active_i;
  input wire blk_valid_i;
  output wire blk_ready_o;
  input wire [OMQ_SRT_BLOCK_W-1:0] blk_data_i;
  input wire [COUNT_W-1:0] blk_count_i;
  input wire blk_last_i;
  input wire page_blk_valid_i;
  input wire [PAGE_W-1:0] page_blk_page_i;
  output wire grp_page_take_o;
  output wire buf_blk_urgent_o;
  output wire [BANKS-1:0] buf_blk_mask_o;
  output wire [PAGE_W-1:0] buf_blk_page_o;
  output wire [BANKS-1:0] buf_blk_half_o;
  output wire [ROW_W-1:0] buf_blk_data_o;
  input wire [BANKS-1:0] buf_blk_grant_i;
  input wire sub_any_i;
  input wire [BANK_W-1:0] sub_bank_i;
  output wire [A_PORTS-1:0] buf_rda_valid_o;
  input wire [A_PORTS-1:0] buf_rda_ready_i;
  output wire [A_PORTS*SLOT_W-1:0] buf_rda_slot_o;
  output wire [A_PORTS*WAY_W-1:0] buf_rda_tag_o;
  input wire [A_PORTS-1:0] buf_rsa_valid_i;
  input wire [A_PORTS*WAY_W-1:0] buf_rsa_tag_i;
  input wire [A_PORTS*REC_W-1:0] buf_rsa_data_i;
  input wire mrg_push_valid_i;
  input wire [WAY_W-1:0] mrg_push_way_i;
  input wire [REC_W-1:0] mrg_push_data_i;
  input wire [WAYS-1:0] mrg_pop_i;
  input wire mrg_clear_i;
  output wire [A_PORTS-1:0] grp_free_o;
  output wire [A_PORTS*PAGE_W-1:0] grp_free_page_o;
  input wire [WAYS-1:0] tree_leaf_pop_i;
  output wire [WAYS-1:0] grp_leaf_valid_o;
  output wire [WAYS*REC_W-1:0] grp_leaf_data_o;
  input wire grp_end_i;
  output wire grp_last_o;
  output wire grp_in_end_o;
  output wire grp_multi_o;
  output wire grp_idle_o;

  // Block intake
  reg                   blk_busy_q;
  reg  [    PAGE_W-1:0] blk_page_q;
  reg  [     BLOCK-1:0] blk_pend_q;
  reg  [     AGE_W-1:0] blk_age_q;
  reg                   in_end_q;
  reg                   in_multi_q;
  reg                   in_run_closed_q;
  reg  [IN_GROUP_W-1:0] in_group_q;
  reg  [     SEQ_W-1:0] in_seq_q;
  wire [   GSLOT_W-1:0] in_slot;
  wire                  in_slot_open;
  wire                  blk_empty;
  wire                  blk_start;
  wire                  blk_take;
  wire                  blk_store;
  wire [     BANKS-1:0] blk_pend_lo;
  wire [     BANKS-1:0] blk_pend_hi;
  wire [     BLOCK-1:0] blk_pend;
  wire [     BLOCK-1:0] blk_left;
  wire [   COUNT_W-1:0] blk_index;
  wire                  blk_group_done;

  // Group slots
  reg  [    GSLOTS-1:0] slot_used_q;
  reg  [    GSLOTS-1:0] slot_full_q;
  reg  [    GSLOTS-1:0] slot_last_q;
  reg  [     SEQ_W-1:0] slot_seq_q      [     0:GSLOTS-1];
  reg  [   COUNT_W-1:0] slot_blocks_q   [     0:GSLOTS-1];
  reg  [     SEQ_W-1:0] out_seq_q;
  wire [   GSLOT_W-1:0] out_slot;
  reg  [    PAGE_W-1:0] desc_page_q     [0:GSLOTS*WAYS-1];
  reg  [   COUNT_W-1:0] desc_count_q    [0:GSLOTS*WAYS-1];

  // Leaves
  reg  [     SEQ_W-1:0] rd_seq_q        [       0:WAYS-1];
  reg  [   COUNT_W-1:0] rd_idx_q        [       0:WAYS-1];
  reg  [     SEQ_W-1:0] pop_seq_q       [       0:WAYS-1];
  reg  [   COUNT_W-1:0] pop_idx_q       [       0:WAYS-1];
  reg  [  CREDIT_W-1:0] credit_q        [       0:WAYS-1];
  wire [   COUNT_W-1:0] rd_count        [       0:WAYS-1];
  wire [    PAGE_W-1:0] rd_page         [       0:WAYS-1];
  wire [      WAYS-1:0] rd_have;
  wire [      WAYS-1:0] rd_skip;
  wire [      WAYS-1:0] leaf_sep;
  wire [      WAYS-1:0] leaf_want;
  wire [      WAYS-1:0] leaf_clash;
  wire [      WAYS-1:0] leaf_low;
  wire [      WAYS-1:0] leaf_grant;
  wire [      WAYS-1:0] leaf_push;
  wire [     REC_W-1:0] leaf_push_data;
  wire [      WAYS-1:0] leaf_first;
  wire [      WAYS-1:0] leaf_req;
  wire [      WAYS-1:0] leaf_req_rev;
  wire [     WAY_W-1:0] high_rev;
  wire                  high_any;
  wire [      WAYS-1:0] port_grant      [    0:A_PORTS-1];
  wire [     WAY_W-1:0] port_leaf       [    0:A_PORTS-1];
  wire [   A_PORTS-1:0] port_any;
  wire [   A_PORTS-1:0] read_go;

  genvar l;

  // Records below the count of a block
  function automatic [BLOCK-1:0] blk_mask;
    input [COUNT_W-1:0] count;
    integer k;
    begin
      for (k = 0; k < BLOCK; k = k + 1) begin
        blk_mask[k] = (k < count);
      end
    end
  endfunction

  // ==========================================================================
  // Block intake
  // ==========================================================================

  // A block takes one page. Its records are written a bank at a time into
  // banks the reads leave free, record i and i + 8 sharing bank i, starting
  // in the cycle it is offered. It is taken in the cycle after its last
  // records are granted, so that blk_ready comes from registers and not
  // from the read arbitration of both trees. A group fills the slot of its
  // sequence number, which must be free or already its own.
  assign in_slot = in_seq_q[GSLOT_W-1:0];
  assign in_slot_open = !slot_full_q[in_slot];
  assign blk_empty = (blk_count_i == {COUNT_W{1'b0}});
  assign blk_start      = grp_active_i && blk_valid_i && !blk_empty && !blk_busy_q && !in_end_q &&
                          in_slot_open && page_blk_valid_i;
  assign blk_take       = grp_active_i && blk_valid_i && !in_end_q && in_slot_open &&
                          (blk_busy_q ? (blk_pend_q == {BLOCK{1'b0}}) : blk_empty);
  assign blk_store = blk_take && !blk_empty;
  assign blk_ready_o = blk_take;
  assign blk_index = slot_blocks_q[in_slot];
  assign blk_group_done = blk_take && (blk_last_i ? (blk_index != {COUNT_W{1'b0}}) || !blk_empty :
                                       !blk_empty && (blk_index + COUNT_ONE == BLOCKS_FULL));
  assign grp_page_take_o = blk_start;

  assign blk_pend = blk_busy_q ? blk_pend_q : blk_start ? blk_mask(blk_count_i) : {BLOCK{1'b0}};
  assign blk_pend_lo = blk_pend[BANKS-1:0];
  assign blk_pend_hi = blk_pend[BLOCK-1:BANKS];
  assign blk_left = blk_pend & ~{buf_blk_grant_i & ~blk_pend_lo, buf_blk_grant_i & blk_pend_lo};
  assign buf_blk_page_o = blk_busy_q ? blk_page_q : page_blk_page_i;
  assign buf_blk_mask_o = blk_pend_lo | blk_pend_hi;
  assign buf_blk_urgent_o = (blk_age_q >= AGE_URGENT);
  assign buf_blk_half_o = ~blk_pend_lo;

  generate
    for (l = 0; l < BANKS; l = l + 1) begin : g_blk_bank
      assign buf_blk_data_o[l*REC_W+:REC_W] = blk_pend_lo[l] ? blk_data_i[l*REC_W+:REC_W] :
                                              blk_data_i[(l+BANKS)*REC_W+:REC_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_busy_q      <= 1'b0;
      blk_pend_q      <= {BLOCK{1'b0}};
      blk_age_q       <= {AGE_W{1'b0}};
      in_end_q        <= 1'b0;
      in_multi_q      <= 1'b0;
      in_run_closed_q <= 1'b0;
      in_group_q      <= {IN_GROUP_W{1'b0}};
      in_seq_q        <= {SEQ_W{1'b0}};
    end else if (grp_init_i) begin
      blk_busy_q      <= 1'b0;
      blk_pend_q      <= {BLOCK{1'b0}};
      blk_age_q       <= {AGE_W{1'b0}};
      in_end_q        <= 1'b0;
      in_multi_q      <= 1'b0;
      in_run_closed_q <= 1'b0;
      in_group_q      <= {IN_GROUP_W{1'b0}};
      in_seq_q        <= {SEQ_W{1'b0}};
    end else begin
      if (blk_take) begin
        blk_busy_q <= 1'b0;
      end else if (blk_start) begin
        blk_busy_q <= 1'b1;
      end
      blk_pend_q <= blk_left;
      if (blk_take || !blk_valid_i) begin
        blk_age_q <= {AGE_W{1'b0}};
      end else if (blk_age_q != AGE_URGENT) begin
        blk_age_q <= blk_age_q + AGE_ONE;
      end
      if (blk_take && blk_last_i) begin
        in_end_q <= 1'b1;
      end
      if (blk_store && in_run_closed_q) begin
        in_multi_q <= 1'b1;
      end
      if (blk_group_done) begin
        in_group_q <= in_group_q + IN_GROUP_ONE;
        in_seq_q   <= in_seq_q + SEQ_ONE;
        if (in_group_q == IN_GROUP_LAST) begin
          in_run_closed_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (blk_start) begin
      blk_page_q <= page_blk_page_i;
    end
  end

  // ==========================================================================
  // Group slots
  // ==========================================================================

  // The slot of the group at the tree root is released when its separator
  // leaves the root. Every leaf has popped its own separator by then.
  assign out_slot     = out_seq_q[GSLOT_W-1:0];
  assign grp_last_o   = slot_last_q[out_slot];
  assign grp_in_end_o = in_end_q;
  assign grp_multi_o  = in_multi_q;
  assign grp_idle_o   = (slot_used_q == {GSLOTS{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= {GSLOTS{1'b0}};
      slot_full_q <= {GSLOTS{1'b0}};
      slot_last_q <= {GSLOTS{1'b0}};
      out_seq_q   <= {SEQ_W{1'b0}};
    end else if (grp_init_i) begin
      slot_used_q <= {GSLOTS{1'b0}};
      slot_full_q <= {GSLOTS{1'b0}};
      slot_last_q <= {GSLOTS{1'b0}};
      out_seq_q   <= {SEQ_W{1'b0}};
    end else begin
      if (blk_store) begin
        slot_used_q[in_slot] <= 1'b1;
      end
      if (blk_group_done) begin
        slot_full_q[in_slot] <= 1'b1;
        slot_last_q[in_slot] <= blk_last_i || (in_group_q == IN_GROUP_LAST);
      end
      if (grp_end_i) begin
        slot_used_q[out_slot] <= 1'b0;
        slot_full_q[out_slot] <= 1'b0;
        slot_last_q[out_slot] <= 1'b0;
        out_seq_q             <= out_seq_q + SEQ_ONE;
      end
    end
  end

  generate
    for (l = 0; l < GSLOTS; l = l + 1) begin : g_slot
      localparam [GSLOT_W-1:0] SLOT_ID = l;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_seq_q[l]    <= {SEQ_W{1'b0}};
          slot_blocks_q[l] <= {COUNT_W{1'b0}};
        end else if (grp_init_i) begin
          slot_seq_q[l]    <= {SEQ_W{1'b0}};
          slot_blocks_q[l] <= {COUNT_W{1'b0}};
        end else if (grp_end_i && (out_slot == SLOT_ID)) begin
          slot_blocks_q[l] <= {COUNT_W{1'b0}};
        end else if (blk_store && (in_slot == SLOT_ID)) begin
          slot_seq_q[l]    <= in_seq_q;
          slot_blocks_q[l] <= blk_index + COUNT_ONE;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (blk_store) begin
      desc_page_q[{in_slot, blk_index[WAY_W-1:0]}]  <= buf_blk_page_o;
      desc_count_q[{in_slot, blk_index[WAY_W-1:0]}] <= blk_count_i;
    end
  end

  // ==========================================================================
  // Leaves
  // ==========================================================================

  // Leaf l reads block l of each group in turn, running ahead of the tree
  // by up to its credits. It shows its records of the group at the root
  // and then a separator. The leaf FIFO holds records only, so popping a
  // separator moves the leaf to its next group and frees no credit. A leaf
  // waits while its block of a group may still come, and skips a group
  // that is complete without it.

  // The leaf FIFOs also hold the stage of the merge passes, which
  // omq_srt_mrg fills and pops while run generation is idle. Its records
  // share the write path of read port 0.
  assign leaf_push_data = mrg_push_valid_i ? mrg_push_data_i : buf_rsa_data_i[REC_W-1:0];

  generate
    for (l = 0; l < WAYS; l = l + 1) begin : g_leaf
      localparam [COUNT_W-1:0] LEAF_ID = l;

      wire [GSLOT_W-1:0] rd_slot;
      wire               rd_hold;
      wire               rd_present;
      wire               rd_go;
      wire [GSLOT_W-1:0] pop_slot;
      wire               pop_hold;
      wire               pop_present;
      wire [COUNT_W-1:0] pop_count;
      wire               pop_more;
      wire               pop_rec;
      wire               pop_sep;
      wire               fifo_valid;
      wire [  REC_W-1:0] fifo_data;
      wire [A_PORTS-1:0] push_port;
      wire               push_mrg;

      // Read side
      assign rd_slot = rd_seq_q[l][GSLOT_W-1:0];
      assign rd_hold = slot_used_q[rd_slot] && (slot_seq_q[rd_slot] == rd_seq_q[l]);
      assign rd_present = (LEAF_ID < slot_blocks_q[rd_slot]);
      assign rd_have[l] = rd_hold && rd_present;
      assign rd_skip[l] = rd_hold && slot_full_q[rd_slot] && !rd_present;
      assign rd_count[l] = desc_count_q[{rd_slot, LEAF_ID[WAY_W-1:0]}];
      assign rd_page[l] = desc_page_q[{rd_slot, LEAF_ID[WAY_W-1:0]}];
      assign rd_go = leaf_grant[l];

      assign leaf_want[l] = grp_active_i && rd_have[l] && (credit_q[l] != {CREDIT_W{1'b0}});
      assign leaf_clash[l] = sub_any_i && (rd_idx_q[l][BANK_W-1:0] == sub_bank_i);
      assign leaf_low[l] = (credit_q[l] > CREDITS_HALF);
      assign push_port[0] = buf_rsa_valid_i[0] && (buf_rsa_tag_i[WAY_W-1:0] == LEAF_ID[WAY_W-1:0]);
      assign push_port[1]  = buf_rsa_valid_i[1] &&
                             (buf_rsa_tag_i[2*WAY_W-1:WAY_W] == LEAF_ID[WAY_W-1:0]);
      assign push_mrg = mrg_push_valid_i && (mrg_push_way_i == LEAF_ID[WAY_W-1:0]);
      assign leaf_push[l] = push_port[0] || push_port[1] || push_mrg;

      // Pop side
      assign pop_slot = pop_seq_q[l][GSLOT_W-1:0];
      assign pop_hold = slot_used_q[pop_slot] && (slot_seq_q[pop_slot] == pop_seq_q[l]);
      assign pop_present = (LEAF_ID < slot_blocks_q[pop_slot]);
      assign pop_count = desc_count_q[{pop_slot, LEAF_ID[WAY_W-1:0]}];
      assign pop_more = pop_hold && pop_present && (pop_idx_q[l] != pop_count);
      assign leaf_sep[l] = pop_hold && (pop_present ? (pop_idx_q[l] == pop_count) :
                                        slot_full_q[pop_slot]);
      assign pop_rec = tree_leaf_pop_i[l] && !leaf_sep[l];
      assign pop_sep = tree_leaf_pop_i[l] && leaf_sep[l];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_seq_q[l]  <= {SEQ_W{1'b0}};
          rd_idx_q[l]  <= {COUNT_W{1'b0}};
          pop_seq_q[l] <= {SEQ_W{1'b0}};
          pop_idx_q[l] <= {COUNT_W{1'b0}};
          credit_q[l]  <= CREDITS_FULL;
        end else if (grp_init_i) begin
          rd_seq_q[l]  <= {SEQ_W{1'b0}};
          rd_idx_q[l]  <= {COUNT_W{1'b0}};
          pop_seq_q[l] <= {SEQ_W{1'b0}};
          pop_idx_q[l] <= {COUNT_W{1'b0}};
          credit_q[l]  <= CREDITS_FULL;
        end else begin
          if (rd_go && (rd_idx_q[l] + COUNT_ONE == rd_count[l])) begin
            rd_seq_q[l] <= rd_seq_q[l] + SEQ_ONE;
            rd_idx_q[l] <= {COUNT_W{1'b0}};
          end else if (rd_go) begin
            rd_idx_q[l] <= rd_idx_q[l] + COUNT_ONE;
          end else if (rd_skip[l]) begin
            rd_seq_q[l] <= rd_seq_q[l] + SEQ_ONE;
          end
          if (pop_sep) begin
            pop_seq_q[l] <= pop_seq_q[l] + SEQ_ONE;
            pop_idx_q[l] <= {COUNT_W{1'b0}};
          end else if (pop_rec) begin
            pop_idx_q[l] <= pop_idx_q[l] + COUNT_ONE;
          end
          credit_q[l] <= credit_q[l] + (pop_rec ? CREDIT_ONE : {CREDIT_W{1'b0}}) -
                         (rd_go ? CREDIT_ONE : {CREDIT_W{1'b0}});
        end
      end

      omq_srt_leaf u_leaf (
        .clk             (clk),
        .rst_n           (rst_n),
        .leaf_clear_i    (grp_init_i || mrg_clear_i),
        .leaf_push_i     (leaf_push[l]),
        .leaf_push_data_i(push_port[1] ? buf_rsa_data_i[2*REC_W-1:REC_W] : leaf_push_data),
        .leaf_pop_i      (pop_rec || mrg_pop_i[l]),
        .leaf_valid_o    (fifo_valid),
        .leaf_data_o     (fifo_data)
      );

      assign grp_leaf_valid_o[l]             = leaf_sep[l] || (pop_more && fifo_valid);
      assign grp_leaf_data_o[l*REC_W+:REC_W] = leaf_sep[l] ? SEP_MARKER : fifo_data;
    end
  endgenerate

  // ==========================================================================
  // Read scheduling
  // ==========================================================================

  // Leaves holding at most one record read first, since the tree stalls on
  // an empty leaf. A leaf whose next record shares a bank with the 8-way
  // read waits while another leaf can read. Port 0 takes the round-robin
  // pick and port 1 the highest requesting leaf, and port 1 stays idle when
  // both pick the same leaf. A leaf drained alone, as with sorted input, so
  // reads on port 0. A block page is freed once its last record has been
  // read.
  assign leaf_first = ((leaf_want & leaf_low) != {WAYS{1'b0}}) ? (leaf_want & leaf_low) : leaf_want;
  assign leaf_req   = ((leaf_first & ~leaf_clash) != {WAYS{1'b0}}) ?
                      (leaf_first & ~leaf_clash) : leaf_first;

  omq_rr_arb #(
    .N    (WAYS),
    .IDX_W(WAY_W)
  ) u_arb (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_i        (leaf_req),
    .advance_i    (read_go[0]),
    .grant_o      (port_grant[0]),
    .grant_idx_o  (port_leaf[0]),
    .grant_valid_o(port_any[0])
  );

  generate
    for (l = 0; l < WAYS; l = l + 1) begin : g_reverse
      assign leaf_req_rev[l] = leaf_req[WAYS-1-l];
    end
  endgenerate

  omq_prio_enc #(
    .N    (WAYS),
    .IDX_W(WAY_W)
  ) u_high (
    .req_i  (leaf_req_rev),
    .idx_o  (high_rev),
    .valid_o(high_any)
  );

  assign port_leaf[1] = WAY_LAST - high_rev;
  assign port_any[1]  = high_any && (port_leaf[1] != port_leaf[0]);

  generate
    for (l = 0; l < WAYS; l = l + 1) begin : g_grant
      localparam [WAY_W-1:0] LEAF_ID = l;

      assign port_grant[1][l] = port_any[1] && (port_leaf[1] == LEAF_ID);
      assign leaf_grant[l] = (read_go[0] && port_grant[0][l]) || (read_go[1] && port_grant[1][l]);
    end

    for (l = 0; l < A_PORTS; l = l + 1) begin : g_port
      assign buf_rda_valid_o[l] = port_any[l] && !grp_init_i;
      assign buf_rda_slot_o[l*SLOT_W+:SLOT_W] = {
        rd_page[port_leaf[l]], rd_idx_q[port_leaf[l]][IN_PAGE_W-1:0]
      };
      assign buf_rda_tag_o[l*WAY_W+:WAY_W] = port_leaf[l];
      assign read_go[l] = buf_rda_valid_o[l] && buf_rda_ready_i[l];
      assign grp_free_o[l]                     = read_go[l] &&
                                                 (rd_idx_q[port_leaf[l]] + COUNT_ONE ==
                                                  rd_count[port_leaf[l]]);
      assign grp_free_page_o[l*PAGE_W+:PAGE_W] = rd_page[port_leaf[l]];
    end
  endgenerate

endmodule
