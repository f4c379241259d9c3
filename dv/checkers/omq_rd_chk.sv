// ============================================================================
// omq_rd_chk.sv : read engine tag, AXI and stream checks
// ============================================================================

module omq_rd_chk (
    input logic clk,
    input logic rst_n,

    // AXI4 read channels
    input logic [ 5:0] m_axi_arid,
    input logic [47:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 5:0] m_axi_rid,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,

    // Phases and control reads
    input logic         cmd_phase_start_i,
    input logic         cmd_phase_flush_i,
    input logic         rd_done_o,
    input logic         rd_ack_o,
    input logic         rd_err_o,
    input logic         cmd_ctl_req_valid_i,
    input logic         cmd_ctl_req_ready_o,
    input logic [ 11:0] cmd_ctl_req_bytes_i,
    input logic         rd_ctl_valid_o,
    input logic         rd_ctl_ready_i,
    input logic [255:0] rd_ctl_data_o,
    input logic         rd_ctl_last_o,
    input logic [  1:0] rd_ctl_resp_o,

    // Unpacker side
    input logic [23:0] eng_ctx_avail_o,
    input logic [23:0] unp_ctx_pop_i,
    input logic        unp_rob_rd_en_i,
    input logic        unp_str_valid_i,
    input logic [ 2:0] unp_str_col_i,
    input logic [31:0] unp_str_first_i,
    input logic [31:0] unp_str_limit_i,

    // Engine internals
    input logic         rd_start,
    input logic [ 16:0] rd_act,
    input logic [231:0] rd_val_blocks_q,
    input logic [231:0] rd_nul_blocks_q,
    input logic [  2:0] rd_like_col_q,
    input logic         rd_flush_q,
    input logic         rd_flush_end,
    input logic         rd_alloc,
    input logic [ 17:0] rd_alloc_walker,
    input logic [  5:0] rd_alloc_tag,
    input logic [ 17:0] rd_pop,
    input logic [107:0] rd_head,
    input logic [ 17:0] rd_avail,
    input logic [125:0] rd_count,
    input logic         rd_ctl_rob_en,
    input logic [ 63:0] rd_drop,
    input logic [ 17:0] rd_active,
    input logic [ 15:0] rec_run_load_i,
    input logic [ 30:0] rec_run_blocks_i,
    input logic         rd_clear,
    input logic         ph_merge_q,
    input logic [ 15:0] rec_pop_i,
    input logic         rd_grant_pool_q,
    input logic [ 15:0] rd_spare_q
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int WALKERS = 18;
  localparam int STR_WALKER = 16;
  localparam int TAGS = 64;

  // --------------------------------------------------------------------------
  // AR channel
  // --------------------------------------------------------------------------

  logic [73:0] ar_payload;
  logic        ar_fire;
  logic        r_fire;

  assign ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ));

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    m_axi_arvalid |-> (m_axi_arsize == 3'd5) && (m_axi_arburst == 2'b01) &&
                      (m_axi_arcache == 4'b0011) && (m_axi_arprot == 3'b000));

  a_ar_block :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    m_axi_arvalid |-> (m_axi_arlen <= 8'd3) && (m_axi_araddr[4:0] == 5'd0) &&
                      ({1'b0, m_axi_araddr[6:5]} + m_axi_arlen[2:0] <= 3'd3));

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) $past(rst_n) |-> m_axi_rready);

  // --------------------------------------------------------------------------
  // Outstanding reads by ARID
  // --------------------------------------------------------------------------

  logic [TAGS-1:0] id_busy_q;
  logic [     2:0] id_beats_q[TAGS];
  logic [     2:0] id_len_q  [TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
      for (int id = 0; id < TAGS; id++) begin
        id_beats_q[id] <= '0;
        id_len_q[id]   <= '0;
      end
    end else begin
      if (r_fire && id_busy_q[m_axi_rid]) begin
        if (id_beats_q[m_axi_rid] == id_len_q[m_axi_rid]) begin
          id_busy_q[m_axi_rid]  <= 1'b0;
          id_beats_q[m_axi_rid] <= '0;
        end else begin
          id_beats_q[m_axi_rid] <= id_beats_q[m_axi_rid] + 3'd1;
        end
      end
      if (ar_fire) begin
        id_busy_q[m_axi_arid]  <= 1'b1;
        id_beats_q[m_axi_arid] <= '0;
        id_len_q[m_axi_arid]   <= m_axi_arlen[2:0];
      end
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) ar_fire |-> !id_busy_q[m_axi_arid]);

  a_rid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) r_fire |-> id_busy_q[m_axi_rid]);

  // --------------------------------------------------------------------------
  // Tag allocation and release
  // --------------------------------------------------------------------------

  logic [TAGS-1:0] tag_held_q;
  logic [TAGS-1:0] tag_popped;
  logic [     6:0] count_sum;

  always_comb begin
    tag_popped  = '0;
    count_sum   = '0;
    for (int walker = 0; walker < WALKERS; walker++) begin
      if (rd_pop[walker]) tag_popped[rd_head[walker*6+:6]] = 1'b1;
      count_sum = count_sum + rd_count[walker*7+:7];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_held_q <= '0;
    end else if (rd_flush_end) begin
      tag_held_q <= '0;
    end else begin
      tag_held_q <= (tag_held_q & ~tag_popped) | (rd_alloc ? (TAGS'(1) << rd_alloc_tag) : '0);
    end
  end

  a_tag_once :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_alloc |-> !tag_held_q[rd_alloc_tag]);

  a_alloc_active :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_alloc |-> ((rd_alloc_walker[15:0] & ~rd_active[15:0]) == '0));

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_alloc |-> $onehot(rd_alloc_walker));

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (tag_popped & ~tag_held_q) == '0);

  // --------------------------------------------------------------------------
  // Pool tags of a merge pass
  // --------------------------------------------------------------------------

  logic [15:0] run_popped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_popped_q <= '0;
    end else begin
      for (int run = 0; run < 16; run++) begin
        if (rd_clear || rd_start || rec_run_load_i[run]) run_popped_q[run] <= 1'b0;
        else if (ph_merge_q && rec_pop_i[run]) run_popped_q[run] <= 1'b1;
        else if (rd_alloc && rd_alloc_walker[run] && rd_grant_pool_q) run_popped_q[run] <= 1'b0;
      end
    end
  end

  a_spare_one :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) $onehot0(rd_spare_q));

  a_spare_merge :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_spare_q != '0 |-> ph_merge_q);

  // A run takes a pool tag only once popped since its last one, or as the
  // spare run
  a_pool_popped :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_alloc && rd_grant_pool_q && ph_merge_q && !$past(rd_clear || rd_start) |->
      (rd_alloc_walker[15:0] & ~$past(run_popped_q | rd_spare_q)) == '0);

  a_pop_avail_walker :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (rd_pop & ~rd_avail) == '0);

  a_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (unp_ctx_pop_i & ~eng_ctx_avail_o) == '0);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) $countones(tag_held_q) == count_sum);

  // Dropped reads belong to held tags, and after a flush only an AR left
  // waiting on the bus may stay valid
  a_drop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (rd_drop & ~tag_held_q) == '0);

  a_flush_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (cmd_phase_flush_i || rd_flush_q) && !(m_axi_arvalid && !m_axi_arready) |=> !m_axi_arvalid);

  a_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_start |-> (count_sum == '0));

  // --------------------------------------------------------------------------
  // Context lengths
  // --------------------------------------------------------------------------

  logic [30:0] walk_issued_q    [16];
  logic [30:0] walk_limit_q     [16];
  logic [25:0] str_issued_q;
  logic [24:0] str_first_q;
  logic        str_first_seen_q;
  logic        str_ahead_done_q;
  logic [25:0] str_end;

  assign str_end = {1'b0, unp_str_limit_i[31:7]} + {25'd0, |unp_str_limit_i[6:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      str_issued_q     <= '0;
      str_first_seen_q <= 1'b0;
      str_ahead_done_q <= 1'b0;
      str_first_q      <= '0;
      for (int walker = 0; walker < 16; walker++) begin
        walk_issued_q[walker] <= '0;
        walk_limit_q[walker]  <= '0;
      end
    end else if (rd_start) begin
      str_issued_q     <= '0;
      str_first_seen_q <= 1'b0;
      str_ahead_done_q <= 1'b0;
      for (int walker = 0; walker < 16; walker++) begin
        walk_issued_q[walker] <= '0;
        walk_limit_q[walker]  <= !rd_act[walker] ? 31'd0 :
                                 (walker < 8) ? {2'd0, rd_val_blocks_q[walker*29+:29]} :
                                                {2'd0, rd_nul_blocks_q[(walker-8)*29+:29]};
      end
    end else begin
      for (int walker = 0; walker < 16; walker++) begin
        if (rec_run_load_i[walker]) begin
          walk_issued_q[walker] <= '0;
          walk_limit_q[walker]  <= rec_run_blocks_i;
        end else if (rd_alloc && rd_alloc_walker[walker]) begin
          walk_issued_q[walker] <= walk_issued_q[walker] + 1;
        end
      end
      // The first string-bytes tag of a phase reads the offsets block of
      // offset[ROWS_A] and is not part of the byte range
      if (rd_alloc && rd_alloc_walker[STR_WALKER]) begin
        if (str_ahead_done_q) str_issued_q <= str_issued_q + 1;
        str_ahead_done_q <= 1'b1;
      end
      if (unp_str_valid_i && !str_first_seen_q) begin
        str_first_seen_q <= 1'b1;
        str_first_q      <= unp_str_first_i[31:7];
      end
    end
  end

  generate
    for (genvar walker = 0; walker < 16; walker++) begin : g_len
      a_walk_length :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
        rd_alloc && rd_alloc_walker[walker] |-> walk_issued_q[walker] < walk_limit_q[walker]);
    end
  endgenerate

  a_str_length :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_alloc && rd_alloc_walker[STR_WALKER] && str_ahead_done_q |->
      str_first_seen_q && ({1'b0, str_first_q} + str_issued_q < str_end));

  a_str_col :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    unp_str_valid_i |-> (unp_str_col_i == rd_like_col_q));

  a_str_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    unp_str_valid_i |-> (unp_str_limit_i >= unp_str_first_i));

  // --------------------------------------------------------------------------
  // Control return stream
  // --------------------------------------------------------------------------

  logic [258:0] ctl_payload;
  logic [  6:0] ctl_beats_q [$];
  logic [  6:0] ctl_seen_q;
  logic         ctl_fire;

  assign ctl_payload = {rd_ctl_data_o, rd_ctl_last_o, rd_ctl_resp_o};
  assign ctl_fire    = rd_ctl_valid_o && rd_ctl_ready_i;

  a_ctl_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_ctl_valid_o && !rd_ctl_ready_i && !cmd_phase_flush_i |=>
      rd_ctl_valid_o && $stable(
      ctl_payload
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_beats_q.delete();
      ctl_seen_q <= '0;
    end else if (cmd_phase_flush_i || rd_flush_q) begin
      ctl_beats_q.delete();
      ctl_seen_q <= '0;
    end else begin
      if (ctl_fire) begin
        a_ctl_open :
        assert (ctl_beats_q.size() != 0)
        else $error("omq_rd_chk: control beat without a request");
        if (ctl_beats_q.size() != 0) begin
          a_ctl_last :
          assert (rd_ctl_last_o == (ctl_seen_q + 7'd1 == ctl_beats_q[0]))
          else $error("omq_rd_chk: control beat %0d of %0d has last %0b", ctl_seen_q + 7'd1,
                      ctl_beats_q[0], rd_ctl_last_o);
        end
        if (rd_ctl_last_o) begin
          if (ctl_beats_q.size() != 0) void'(ctl_beats_q.pop_front());
          ctl_seen_q <= '0;
        end else begin
          ctl_seen_q <= ctl_seen_q + 7'd1;
        end
      end
      if (cmd_ctl_req_valid_i && cmd_ctl_req_ready_o) begin
        ctl_beats_q.push_back(cmd_ctl_req_bytes_i[11:5]);
      end
    end
  end

  a_ctl_request :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_ctl_req_valid_i && cmd_ctl_req_ready_o |->
      (cmd_ctl_req_bytes_i[4:0] == 5'd0) && (cmd_ctl_req_bytes_i != 12'd0) &&
      (cmd_ctl_req_bytes_i <= 12'd2048));

  // --------------------------------------------------------------------------
  // Buffer port and pulses
  // --------------------------------------------------------------------------

  a_rob_port :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !(unp_rob_rd_en_i && rd_ctl_rob_en));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_done_o |=> !rd_done_o);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_ack_o |=> !rd_ack_o);

  a_err_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_err_o |=> !rd_err_o);

  a_ack_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rd_ack_o |-> (id_busy_q == '0));

  a_no_start_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_phase_start_i |-> !rd_flush_q);

endmodule

// ============================================================================
// Record stream of a merge pass
// ============================================================================

module omq_rd_rec_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_phase_start_i,
    input logic         cmd_phase_flush_i,
    input logic         eng_ph_merge_i,
    input logic         srt_ctx_valid_i,
    input logic         srt_ctx_ready_o,
    input logic [  3:0] srt_ctx_idx_i,
    input logic [ 47:0] srt_ctx_addr_i,
    input logic [ 37:0] srt_ctx_bytes_i,
    input logic         srt_ctx_end_i,
    input logic [ 15:0] eng_ctx_avail_i,
    input logic         rec_rob_rd_en_o,
    input logic [ 15:0] rec_ctx_pop_o,
    input logic         rec_done_o,
    input logic         rd_rec_valid_o,
    input logic [  3:0] rd_rec_ctx_o,
    input logic         rd_rec_last_o,
    input logic [ 15:0] srt_rec_pop_i
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  `include "omq_cfg.vh"

  localparam int WAYS = 16;
  localparam int CREDITS = OMQ_SRT_RD_DEPTH;

  logic       take;
  logic       merge_q;
  logic       end_seen_q;
  int         credit_q   [WAYS];
  logic [WAYS-1:0] open_q;
  longint     left_q     [WAYS];

  assign take = srt_ctx_valid_i && srt_ctx_ready_o;

  // Credits and records left per context, from the port alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_q    <= 1'b0;
      end_seen_q <= 1'b0;
      open_q     <= '0;
      for (int c = 0; c < WAYS; c++) begin
        credit_q[c] <= 0;
        left_q[c]   <= 0;
      end
    end else if (cmd_phase_flush_i) begin
      merge_q    <= 1'b0;
      end_seen_q <= 1'b0;
      open_q     <= '0;
      for (int c = 0; c < WAYS; c++) credit_q[c] <= 0;
    end else begin
      if (cmd_phase_start_i) begin
        merge_q    <= eng_ph_merge_i;
        end_seen_q <= 1'b0;
      end
      if (rec_done_o) merge_q <= 1'b0;
      if (take && srt_ctx_end_i) end_seen_q <= 1'b1;
      for (int c = 0; c < WAYS; c++) begin
        int credit;
        credit = credit_q[c] + int'(srt_rec_pop_i[c]);
        if (rd_rec_valid_o && rd_rec_ctx_o == c) begin
          credit = credit - 1;
          left_q[c] <= left_q[c] - 1;
          if (rd_rec_last_o) open_q[c] <= 1'b0;
        end
        if (take && !srt_ctx_end_i && srt_ctx_idx_i == c) begin
          credit = CREDITS;
          open_q[c] <= 1'b1;
          left_q[c] <= longint'(srt_ctx_bytes_i) / 32;
        end
        credit_q[c] <= credit;
      end
    end
  end

  a_rec_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_rec_valid_o |-> credit_q[rd_rec_ctx_o] > 0);

  a_rec_open :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_rec_valid_o |-> open_q[rd_rec_ctx_o] && merge_q);

  a_rec_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rd_rec_valid_o |-> rd_rec_last_o == (left_q[rd_rec_ctx_o] == 1));

  // Entries of a group wait for every record of the group before
  a_ctx_group :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    take && !srt_ctx_end_i |-> !open_q[srt_ctx_idx_i] && merge_q && !end_seen_q);

  a_ctx_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    take && !srt_ctx_end_i |-> (srt_ctx_addr_i[6:0] == 7'd0) && (srt_ctx_bytes_i[4:0] == 5'd0) &&
                               (srt_ctx_bytes_i != '0));

  a_ctx_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) srt_ctx_ready_o |-> merge_q);

  a_end_last :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rec_done_o |-> end_seen_q && (open_q == '0));

  a_rec_pop_avail :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (rec_ctx_pop_o & ~eng_ctx_avail_i) == '0);

  a_rec_pop_read :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) (rec_ctx_pop_o != '0) |-> rec_rob_rd_en_o &&
                                                                                 $onehot(rec_ctx_pop_o));

  a_rec_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_phase_flush_i |-> !rec_rob_rd_en_o && (rec_ctx_pop_o == '0) && !rd_rec_valid_o);

endmodule
