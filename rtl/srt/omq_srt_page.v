// ============================================================================
// omq_srt_page.v : sort buffer page free list and links
// ============================================================================

module omq_srt_page (
  clk,
  rst_n,
  page_init_i,
  page_active_i,
  page_free_a_i,
  page_free_a_page_i,
  page_free_b_i,
  page_free_b_page_i,
  page_sub_valid_o,
  page_sub_page_o,
  page_sub_take_i,
  page_blk_valid_o,
  page_blk_page_o,
  page_blk_take_i,
  page_link_i,
  page_link_from_i,
  page_link_to_i,
  page_walk_i,
  page_walk_next_o
);

  `include "omq_cfg.vh"

  localparam integer PAGES = OMQ_SRT_PAGES;
  localparam integer PAGE_W = OMQ_SRT_PAGE_W;
  localparam integer SUBS = OMQ_SRT_SUBRUNS;
  localparam integer FILL_W = PAGE_W + 1;
  localparam integer A_PORTS = 2;
  localparam integer FREES = A_PORTS + 1;

  localparam [FILL_W-1:0] FILL_ONE = 1;
  localparam [FILL_W-1:0] PAGES_ALL = PAGES[FILL_W-1:0];
  localparam [PAGE_W-1:0] PAGE_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire page_init_i;
  input wire page_active_i;
  input wire [A_PORTS-1:0] page_free_a_i;
  input wire [A_PORTS*PAGE_W-1:0] page_free_a_page_i;
  input wire page_free_b_i;
  input wire [PAGE_W-1:0] page_free_b_page_i;
  output wire page_sub_valid_o;
  output wire [PAGE_W-1:0] page_sub_page_o;
  input wire page_sub_take_i;
  output wire page_blk_valid_o;
  output wire [PAGE_W-1:0] page_blk_page_o;
  input wire page_blk_take_i;
  input wire page_link_i;
  input wire [PAGE_W-1:0] page_link_from_i;
  input wire [PAGE_W-1:0] page_link_to_i;
  input wire [SUBS*PAGE_W-1:0] page_walk_i;
  output wire [SUBS*PAGE_W-1:0] page_walk_next_o;

  reg  [PAGE_W-1:0] free_mem_q      [0:PAGES-1];
  reg  [PAGE_W-1:0] free_head_q;
  reg  [PAGE_W-1:0] free_tail_q;
  reg  [FILL_W-1:0] free_fill_q;
  reg  [FILL_W-1:0] fresh_q;
  reg               pf_sub_valid_q;
  reg  [PAGE_W-1:0] pf_sub_page_q;
  reg               pf_blk_valid_q;
  reg  [PAGE_W-1:0] pf_blk_page_q;
  reg  [PAGE_W-1:0] next_page_q     [0:PAGES-1];
  wire              alloc_avail;
  wire [PAGE_W-1:0] alloc_page;
  wire              alloc_sub;
  wire              alloc_blk;
  wire              alloc_go;
  wire              alloc_from_list;
  reg  [ FREES-1:0] free_go_q;
  reg  [PAGE_W-1:0] free_page_q     [0:FREES-1];
  wire [ FREES-1:0] free_go;
  wire [PAGE_W-1:0] free_page       [0:FREES-1];
  wire [PAGE_W-1:0] free_at         [0:FREES-1];
  wire [FILL_W-1:0] free_count;

  genvar l;

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // The list starts every phase empty, and pages nobody has used yet come
  // from the fresh counter. The sub-run writer is served first because its
  // progress is what frees block pages.
  assign alloc_from_list  = (free_fill_q != {FILL_W{1'b0}});
  assign alloc_avail      = alloc_from_list || (fresh_q != PAGES_ALL);
  assign alloc_page       = alloc_from_list ? free_mem_q[free_head_q] : fresh_q[PAGE_W-1:0];
  assign alloc_sub        = page_active_i && alloc_avail && !pf_sub_valid_q;
  assign alloc_blk        = page_active_i && alloc_avail && !pf_blk_valid_q && !alloc_sub;
  assign alloc_go         = alloc_sub || alloc_blk;

  assign page_sub_valid_o = pf_sub_valid_q;
  assign page_sub_page_o  = pf_sub_page_q;
  assign page_blk_valid_o = pf_blk_valid_q;
  assign page_blk_page_o  = pf_blk_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head_q    <= {PAGE_W{1'b0}};
      free_tail_q    <= {PAGE_W{1'b0}};
      free_fill_q    <= {FILL_W{1'b0}};
      fresh_q        <= {FILL_W{1'b0}};
      pf_sub_valid_q <= 1'b0;
      pf_blk_valid_q <= 1'b0;
    end else if (page_init_i) begin
      free_head_q    <= {PAGE_W{1'b0}};
      free_tail_q    <= {PAGE_W{1'b0}};
      free_fill_q    <= {FILL_W{1'b0}};
      fresh_q        <= {FILL_W{1'b0}};
      pf_sub_valid_q <= 1'b0;
      pf_blk_valid_q <= 1'b0;
    end else begin
      if (alloc_go && alloc_from_list) begin
        free_head_q <= free_head_q + PAGE_ONE;
      end
      if (alloc_go && !alloc_from_list) begin
        fresh_q <= fresh_q + FILL_ONE;
      end
      free_tail_q <= free_tail_q + free_count[PAGE_W-1:0];
      free_fill_q <= free_fill_q + free_count -
                     ((alloc_go && alloc_from_list) ? FILL_ONE : {FILL_W{1'b0}});
      if (alloc_sub) begin
        pf_sub_valid_q <= 1'b1;
      end else if (page_sub_take_i) begin
        pf_sub_valid_q <= 1'b0;
      end
      if (alloc_blk) begin
        pf_blk_valid_q <= 1'b1;
      end else if (page_blk_take_i) begin
        pf_blk_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Free list and prefetch
  // ==========================================================================

  // Up to three pages are freed in a cycle, block pages of both 16-way
  // read ports and one sub-run page, and go to the tail in that order. The
  // frees are registered first, because they come at the end of the read
  // arbitration of both trees.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_go_q <= {FREES{1'b0}};
    end else if (page_init_i) begin
      free_go_q <= {FREES{1'b0}};
    end else begin
      free_go_q <= {page_free_b_i, page_free_a_i};
    end
  end

  always @(posedge clk) begin
    free_page_q[0] <= page_free_a_page_i[PAGE_W-1:0];
    free_page_q[1] <= page_free_a_page_i[2*PAGE_W-1:PAGE_W];
    free_page_q[2] <= page_free_b_page_i;
  end

  assign free_go = free_go_q;
  assign free_page[0] = free_page_q[0];
  assign free_page[1] = free_page_q[1];
  assign free_page[2] = free_page_q[2];
  assign free_at[0] = free_tail_q;
  assign free_at[1] = free_tail_q + {{(PAGE_W - 1) {1'b0}}, free_go[0]};
  assign free_at[2] = free_at[1] + {{(PAGE_W - 1) {1'b0}}, free_go[1]};
  assign free_count   = {{(FILL_W - 1) {1'b0}}, free_go[0]} +
                        {{(FILL_W - 1) {1'b0}}, free_go[1]} +
                        {{(FILL_W - 1) {1'b0}}, free_go[2]};

  always @(posedge clk) begin
    if (free_go[0]) begin
      free_mem_q[free_at[0]] <= free_page[0];
    end
    if (free_go[1]) begin
      free_mem_q[free_at[1]] <= free_page[1];
    end
    if (free_go[2]) begin
      free_mem_q[free_at[2]] <= free_page[2];
    end
    if (alloc_sub) begin
      pf_sub_page_q <= alloc_page;
    end
    if (alloc_blk) begin
      pf_blk_page_q <= alloc_page;
    end
  end

  // ==========================================================================
  // Next-page table
  // ==========================================================================

  always @(posedge clk) begin
    if (page_link_i) begin
      next_page_q[page_link_from_i] <= page_link_to_i;
    end
  end

  generate
    for (l = 0; l < SUBS; l = l + 1) begin : g_walk
      assign page_walk_next_o[l*PAGE_W+:PAGE_W] = next_page_q[page_walk_i[l*PAGE_W+:PAGE_W]];
    end
  endgenerate

endmodule
