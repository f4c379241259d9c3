// ============================================================================
// omq_rd_tags.v : read tag lists, beat arrival and return path
// ============================================================================

module omq_rd_tags (
  clk,
  rst_n,
  rd_alloc_i,
  rd_alloc_walker_i,
  rd_alloc_tag_i,
  rd_alloc_len_i,
  rd_alloc_ctl_i,
  rd_alloc_last_i,
  rd_drop_i,
  rd_pop_i,
  rd_clear_i,
  m_axi_rid,
  m_axi_rdata,
  m_axi_rresp,
  m_axi_rvalid,
  m_axi_rready,
  pwr_en_i,
  rd_rob_wr_en_o,
  rd_rob_wr_addr_o,
  rd_rob_wr_data_o,
  rd_head_o,
  rd_avail_o,
  rd_count_o,
  rd_freed_o,
  rd_all_complete_o,
  rd_ctl_len_o,
  rd_ctl_last_o,
  rd_resp_addr_i,
  rd_resp_o,
  rd_err_o,
  rd_err_resp_o
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;

  // Allocation, applied one cycle after the grant
  input wire rd_alloc_i;
  input wire [OMQ_RD_WALKERS-1:0] rd_alloc_walker_i;
  input wire [OMQ_RD_TAG_W-1:0] rd_alloc_tag_i;
  input wire [OMQ_BURST_BEAT_W-1:0] rd_alloc_len_i;
  input wire rd_alloc_ctl_i;
  input wire rd_alloc_last_i;
  input wire [OMQ_RD_TAGS-1:0] rd_drop_i;

  // Drain and flush
  input wire [OMQ_RD_WALKERS-1:0] rd_pop_i;
  input wire rd_clear_i;

  // AXI4 read data
  input wire [OMQ_ID_W-1:0] m_axi_rid;
  input wire [OMQ_DATA_W-1:0] m_axi_rdata;
  input wire [OMQ_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire pwr_en_i;

  // Reorder buffer write
  output wire rd_rob_wr_en_o;
  output wire [OMQ_ROB_ADDR_W-1:0] rd_rob_wr_addr_o;
  output wire [OMQ_DATA_W-1:0] rd_rob_wr_data_o;

  // Walker lists
  output wire [OMQ_RD_WALKERS*OMQ_RD_TAG_W-1:0] rd_head_o;
  output wire [OMQ_RD_WALKERS-1:0] rd_avail_o;
  output wire [OMQ_RD_WALKERS*OMQ_RD_COUNT_W-1:0] rd_count_o;
  output wire [OMQ_RD_TAGS-1:0] rd_freed_o;
  output wire rd_all_complete_o;

  // Control context lookups
  output wire [OMQ_BURST_BEAT_W-1:0] rd_ctl_len_o;
  output wire rd_ctl_last_o;
  input wire [OMQ_ROB_ADDR_W-1:0] rd_resp_addr_i;
  output wire [OMQ_RESP_W-1:0] rd_resp_o;

  // Data read errors
  output wire rd_err_o;
  output wire [OMQ_RESP_W-1:0] rd_err_resp_o;

  localparam integer WALKERS = OMQ_RD_WALKERS;
  localparam integer CTL_WALKER = OMQ_RD_CTL_WALKER;
  localparam integer TAG_W = OMQ_RD_TAG_W;
  localparam integer TAGS = OMQ_RD_TAGS;
  localparam integer COUNT_W = OMQ_RD_COUNT_W;
  localparam integer REF_W = OMQ_RD_WALKER_W;

  localparam [COUNT_W-1:0] COUNT_ZERO = 7'd0;
  localparam [COUNT_W-1:0] COUNT_ONE = 7'd1;
  localparam [COUNT_W-1:0] COUNT_TWO = 7'd2;
  localparam [3:0] BEATS_ALL = 4'hF;

  // --------------------------------------------------------------------------
  // Return stage 1: registered R channel
  // --------------------------------------------------------------------------

  reg                  rd_rready_q;
  reg                  rd_r1_valid_q;
  reg [     TAG_W-1:0] rd_r1_id_q;
  reg [OMQ_DATA_W-1:0] rd_r1_data_q;
  reg [           1:0] rd_r1_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rready_q   <= 1'b0;
      rd_r1_valid_q <= 1'b0;
    end else begin
      rd_rready_q   <= 1'b1;
      rd_r1_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always @(posedge clk) begin
    rd_r1_id_q   <= m_axi_rid;
    rd_r1_data_q <= m_axi_rdata;
    rd_r1_resp_q <= m_axi_rresp;
  end

  // RREADY is low while the gate of omq_rd is closed, so no beat is taken
  // at an edge the unit does not see
  assign m_axi_rready = rd_rready_q && pwr_en_i;

  // --------------------------------------------------------------------------
  // Per-tag state
  // --------------------------------------------------------------------------

  wire [    TAGS*4-1:0] rd_arrived;
  wire [TAGS*TAG_W-1:0] rd_next;
  wire [    TAGS*2-1:0] rd_len;
  wire [    TAGS*8-1:0] rd_resp_store;
  wire [      TAGS-1:0] rd_last;
  wire [      TAGS-1:0] rd_ctl;
  wire [      TAGS-1:0] rd_held;
  wire [      TAGS-1:0] rd_complete;
  reg  [      TAGS-1:0] rd_freed_now;

  wire [           3:0] rd_r1_arrived;
  reg  [           1:0] rd_r1_beat;
  wire                  rd_r1_accept;
  wire [           3:0] rd_r1_merged;
  wire                  rd_r1_complete;

  reg                   rd_r2_valid_q;
  reg                   rd_r2_complete_q;
  reg                   rd_r2_err_q;
  reg  [     TAG_W-1:0] rd_r2_id_q;
  reg  [           1:0] rd_r2_beat_q;
  reg  [           1:0] rd_r2_resp_q;
  reg  [OMQ_DATA_W-1:0] rd_r2_data_q;

  wire                  rd_next_wr;
  wire [     TAG_W-1:0] rd_next_wr_idx;

  // Arrival of a beat at the first missing position
  assign rd_r1_arrived = rd_arrived[rd_r1_id_q*4+:4];
  assign rd_r1_accept  = rd_r1_valid_q && rd_held[rd_r1_id_q] && (rd_r1_arrived != BEATS_ALL);

  always @(*) begin
    casez (rd_r1_arrived)
      4'b???0: rd_r1_beat = 2'd0;
      4'b??01: rd_r1_beat = 2'd1;
      4'b?011: rd_r1_beat = 2'd2;
      default: rd_r1_beat = 2'd3;
    endcase
  end

  assign rd_r1_merged   = rd_r1_arrived | (4'b0001 << rd_r1_beat);
  assign rd_r1_complete = rd_r1_accept && (rd_r1_merged == BEATS_ALL);

  genvar tag;
  generate
    for (tag = 0; tag < TAGS; tag = tag + 1) begin : g_tag
      localparam [TAG_W-1:0] TAG_ID = tag;

      reg  [      3:0] arrived_q;
      reg  [TAG_W-1:0] next_q;
      reg  [      1:0] len_q;
      reg  [      7:0] resp_q;
      reg              last_q;
      reg              ctl_q;
      reg              held_q;
      wire             alloc_hit;
      wire             beat_hit;

      assign alloc_hit = rd_alloc_i && (rd_alloc_tag_i == TAG_ID);
      assign beat_hit  = rd_r1_accept && (rd_r1_id_q == TAG_ID);

      // Beats of short control bursts are marked present at allocation
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arrived_q <= BEATS_ALL;
          held_q    <= 1'b0;
        end else begin
          if (alloc_hit) begin
            arrived_q <= ~(4'b1111 >> (2'd3 - rd_alloc_len_i));
          end else if (rd_drop_i[tag]) begin
            arrived_q <= BEATS_ALL;
          end else if (beat_hit) begin
            arrived_q <= rd_r1_merged;
          end
          if (rd_clear_i) begin
            held_q <= 1'b0;
          end else if (alloc_hit) begin
            held_q <= 1'b1;
          end else if (rd_freed_now[tag]) begin
            held_q <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (alloc_hit) begin
          len_q  <= rd_alloc_len_i;
          last_q <= rd_alloc_last_i;
          ctl_q  <= rd_alloc_ctl_i;
        end
        if (rd_next_wr && (rd_next_wr_idx == TAG_ID)) begin
          next_q <= rd_alloc_tag_i;
        end
        if (rd_r2_valid_q && (rd_r2_id_q == TAG_ID)) begin
          resp_q[rd_r2_beat_q*2+:2] <= rd_r2_resp_q;
        end
      end

      assign rd_arrived[tag*4+:4]      = arrived_q;
      assign rd_next[tag*TAG_W+:TAG_W] = next_q;
      assign rd_len[tag*2+:2]          = len_q;
      assign rd_resp_store[tag*8+:8]   = resp_q;
      assign rd_last[tag]              = last_q;
      assign rd_ctl[tag]               = ctl_q;
      assign rd_held[tag]              = held_q;
      assign rd_complete[tag]          = (arrived_q == BEATS_ALL);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Return stage 2: buffer write and completion event
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_r2_valid_q    <= 1'b0;
      rd_r2_complete_q <= 1'b0;
      rd_r2_err_q      <= 1'b0;
    end else begin
      rd_r2_valid_q    <= rd_r1_accept;
      rd_r2_complete_q <= rd_r1_complete;
      rd_r2_err_q      <= rd_r1_accept && (rd_r1_resp_q != OMQ_RESP_OKAY) && !rd_ctl[rd_r1_id_q];
    end
  end

  always @(posedge clk) begin
    rd_r2_id_q   <= rd_r1_id_q;
    rd_r2_beat_q <= rd_r1_beat;
    rd_r2_resp_q <= rd_r1_resp_q;
    rd_r2_data_q <= rd_r1_data_q;
  end

  assign rd_rob_wr_en_o    = rd_r2_valid_q;
  assign rd_rob_wr_addr_o  = {rd_r2_id_q, rd_r2_beat_q};
  assign rd_rob_wr_data_o  = rd_r2_data_q;
  assign rd_err_o          = rd_r2_err_q;
  assign rd_err_resp_o     = rd_r2_resp_q;
  assign rd_all_complete_o = &(~rd_held | rd_complete);

  // --------------------------------------------------------------------------
  // Refresh of the second entry of a list
  // --------------------------------------------------------------------------

  wire [WALKERS*TAG_W-1:0] rd_head_flat;
  wire [      WALKERS-1:0] rd_refresh_req;
  wire [      WALKERS-1:0] rd_next_wr_walker;
  wire [WALKERS*TAG_W-1:0] rd_next_wr_tail;
  wire [        REF_W-1:0] rd_refresh_idx;
  wire                     rd_refresh_valid;
  reg                      rd_ref_valid_q;
  reg  [        REF_W-1:0] rd_ref_walker_q;
  reg  [        TAG_W-1:0] rd_ref_tag_q;
  wire [        TAG_W-1:0] rd_ref_next;
  wire                     rd_ref_complete;

  omq_prio_enc #(
    .N    (WALKERS),
    .IDX_W(REF_W)
  ) u_refresh_enc (
    .req_i  (rd_refresh_req),
    .idx_o  (rd_refresh_idx),
    .valid_o(rd_refresh_valid)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ref_valid_q <= 1'b0;
    end else begin
      rd_ref_valid_q <= rd_refresh_valid && !rd_clear_i;
    end
  end

  always @(posedge clk) begin
    rd_ref_walker_q <= rd_refresh_idx;
    rd_ref_tag_q    <= rd_head_flat[rd_refresh_idx*TAG_W+:TAG_W];
  end

  assign rd_ref_next = rd_next[rd_ref_tag_q*TAG_W+:TAG_W];
  assign rd_ref_complete = rd_complete[rd_ref_next] ||
                           (rd_r2_complete_q && (rd_r2_id_q == rd_ref_next));

  // --------------------------------------------------------------------------
  // Per-walker lists
  // --------------------------------------------------------------------------

  wire [WALKERS-1:0] rd_free_head;

  genvar walker;
  generate
    for (walker = 0; walker < WALKERS; walker = walker + 1) begin : g_walker
      localparam [REF_W-1:0] WALKER_ID = walker;

      reg  [  TAG_W-1:0] head_q;
      reg  [  TAG_W-1:0] tail_q;
      reg  [  TAG_W-1:0] second_q;
      reg                head_valid_q;
      reg                second_valid_q;
      reg                head_done_q;
      reg                second_done_q;
      reg  [COUNT_W-1:0] count_q;
      wire               append;
      wire               pop;
      wire               refresh_hit;
      wire               head_event;
      wire               second_event;
      wire               take_second;
      wire               take_refresh;

      assign append       = rd_alloc_i && rd_alloc_walker_i[walker];
      assign pop          = rd_pop_i[walker];
      assign refresh_hit  = rd_ref_valid_q && (rd_ref_walker_q == WALKER_ID);
      assign head_event   = rd_r2_complete_q && (rd_r2_id_q == head_q);
      assign second_event = rd_r2_complete_q && (rd_r2_id_q == second_q);

      // A refresh result goes to the head when the head was popped before its
      // successor was known
      assign take_second  = pop && (count_q != COUNT_ONE) && second_valid_q;
      assign take_refresh = refresh_hit && (!head_valid_q || (pop && !second_valid_q));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q        <= COUNT_ZERO;
          head_valid_q   <= 1'b0;
          second_valid_q <= 1'b0;
          head_done_q    <= 1'b0;
          second_done_q  <= 1'b0;
        end else if (rd_clear_i) begin
          count_q        <= COUNT_ZERO;
          head_valid_q   <= 1'b0;
          second_valid_q <= 1'b0;
          head_done_q    <= 1'b0;
          second_done_q  <= 1'b0;
        end else begin
          count_q <= count_q + {6'd0, append} - {6'd0, pop};

          // Head
          if (pop && (count_q == COUNT_ONE)) begin
            head_valid_q <= append;
            head_done_q  <= 1'b0;
          end else if (take_second) begin
            head_done_q <= second_done_q || second_event;
          end else if (take_refresh) begin
            head_valid_q <= 1'b1;
            head_done_q  <= rd_ref_complete;
          end else if (pop) begin
            head_valid_q <= 1'b0;
          end else if (append && (count_q == COUNT_ZERO)) begin
            head_valid_q <= 1'b1;
            head_done_q  <= 1'b0;
          end else if (head_event) begin
            head_done_q <= 1'b1;
          end

          // Second entry
          if (take_second) begin
            second_valid_q <= append && (count_q == COUNT_TWO);
            second_done_q  <= 1'b0;
          end else if (pop || take_refresh) begin
            second_valid_q <= 1'b0;
          end else if (refresh_hit) begin
            second_valid_q <= 1'b1;
            second_done_q  <= rd_ref_complete;
          end else if (append && (count_q == COUNT_ONE) && head_valid_q) begin
            second_valid_q <= 1'b1;
            second_done_q  <= 1'b0;
          end else if (second_event) begin
            second_done_q <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (pop && (count_q == COUNT_ONE)) begin
          head_q <= rd_alloc_tag_i;
        end else if (take_second) begin
          head_q <= second_q;
        end else if (take_refresh) begin
          head_q <= rd_ref_next;
        end else if (!pop && append && (count_q == COUNT_ZERO)) begin
          head_q <= rd_alloc_tag_i;
        end
        if (take_second) begin
          second_q <= rd_alloc_tag_i;
        end else if (refresh_hit && !take_refresh && !pop) begin
          second_q <= rd_ref_next;
        end else if (!pop && append && (count_q == COUNT_ONE)) begin
          second_q <= rd_alloc_tag_i;
        end
        if (append) begin
          tail_q <= rd_alloc_tag_i;
        end
      end

      // A popped head is freed once its successor link has been read
      assign rd_free_head[walker] = (pop && ((count_q == COUNT_ONE) || second_valid_q ||
                                             refresh_hit)) ||
                                    (!pop && refresh_hit && !head_valid_q);

      assign rd_next_wr_walker[walker] = append && (count_q != COUNT_ZERO);
      assign rd_next_wr_tail[walker*TAG_W+:TAG_W] = rd_next_wr_walker[walker] ? tail_q :
                                                    {TAG_W{1'b0}};

      assign rd_refresh_req[walker] = ((!head_valid_q && (count_q != COUNT_ZERO)) ||
                                       (head_valid_q && !second_valid_q &&
                                        (count_q >= COUNT_TWO))) &&
                                      !(rd_ref_valid_q && (rd_ref_walker_q == WALKER_ID));

      assign rd_head_flat[walker*TAG_W+:TAG_W] = head_q;
      assign rd_count_o[walker*COUNT_W+:COUNT_W] = count_q;
      assign rd_avail_o[walker] = head_valid_q && head_done_q;
    end
  endgenerate

  // Link write, at most one a cycle
  reg     [TAG_W-1:0] rd_tail_or;
  integer             link;

  always @(*) begin
    rd_tail_or = {TAG_W{1'b0}};
    for (link = 0; link < WALKERS; link = link + 1) begin
      rd_tail_or = rd_tail_or | rd_next_wr_tail[link*TAG_W+:TAG_W];
    end
  end

  assign rd_next_wr     = |rd_next_wr_walker;
  assign rd_next_wr_idx = rd_tail_or;

  // --------------------------------------------------------------------------
  // Freed tags
  // --------------------------------------------------------------------------

  reg     [TAGS-1:0] rd_freed_q;
  integer            drain;

  always @(*) begin
    rd_freed_now = {TAGS{1'b0}};
    for (drain = 0; drain < WALKERS; drain = drain + 1) begin
      if (rd_free_head[drain]) begin
        rd_freed_now = rd_freed_now | ({{(TAGS - 1) {1'b0}}, 1'b1} <<
                                       rd_head_flat[drain*TAG_W+:TAG_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_freed_q <= {TAGS{1'b0}};
    end else begin
      rd_freed_q <= rd_clear_i ? {TAGS{1'b0}} : rd_freed_now;
    end
  end

  assign rd_freed_o = rd_freed_q;
  assign rd_head_o  = rd_head_flat;

  // --------------------------------------------------------------------------
  // Control context lookups
  // --------------------------------------------------------------------------

  wire [TAG_W-1:0] rd_ctl_head;

  assign rd_ctl_head   = rd_head_flat[CTL_WALKER*TAG_W+:TAG_W];
  assign rd_ctl_len_o  = rd_len[rd_ctl_head*2+:2];
  assign rd_ctl_last_o = rd_last[rd_ctl_head];
  assign rd_resp_o     = rd_resp_store[rd_resp_addr_i*2+:2];

endmodule
