// ============================================================================
// omq_srt_buf.v : sort buffer banks and their arbiter
// ============================================================================

module omq_srt_buf (
  clk,
  rst_n,
  buf_rdb_valid_i,
  buf_rdb_ready_o,
  buf_rdb_slot_i,
  buf_rdb_tag_i,
  buf_rda_valid_i,
  buf_rda_ready_o,
  buf_rda_slot_i,
  buf_rda_tag_i,
  buf_wra_urgent_i,
  buf_wra_mask_i,
  buf_wra_row_i,
  buf_wra_data_i,
  buf_wra_grant_o,
  buf_blk_urgent_i,
  buf_blk_mask_i,
  buf_blk_page_i,
  buf_blk_half_i,
  buf_blk_data_i,
  buf_blk_grant_o,
  buf_rsb_valid_o,
  buf_rsb_tag_o,
  buf_rsb_data_o,
  buf_rsa_valid_o,
  buf_rsa_tag_o,
  buf_rsa_data_o
);

  `include "omq_cfg.vh"

  parameter integer TAG_A_W = OMQ_SRT_WAY_W;
  parameter integer TAG_B_W = OMQ_SRT_WAY_W;

  localparam integer BANKS = OMQ_SRT_BANKS;
  localparam integer REC_W = OMQ_SRT_REC_W;
  localparam integer ROW_W = BANKS * REC_W;
  localparam integer BANK_W = OMQ_SRT_BANK_W;
  localparam integer SLOT_W = OMQ_SRT_SLOT_W;
  localparam integer ADDR_W = OMQ_SRT_ROWADDR_W;
  localparam integer PAGE_W = OMQ_SRT_PAGE_W;

  // Two read ports of the 16-way tree
  localparam integer A_PORTS = 2;
  localparam integer A_SLOT_W = A_PORTS * SLOT_W;
  localparam integer A_TAG_W = A_PORTS * TAG_A_W;
  localparam integer A_REC_W = A_PORTS * REC_W;

  input wire clk;
  input wire rst_n;
  input wire buf_rdb_valid_i;
  output wire buf_rdb_ready_o;
  input wire [SLOT_W-1:0] buf_rdb_slot_i;
  input wire [TAG_B_W-1:0] buf_rdb_tag_i;
  input wire [A_PORTS-1:0] buf_rda_valid_i;
  output wire [A_PORTS-1:0] buf_rda_ready_o;
  input wire [A_SLOT_W-1:0] buf_rda_slot_i;
  input wire [A_TAG_W-1:0] buf_rda_tag_i;
  input wire buf_wra_urgent_i;
  input wire [BANKS-1:0] buf_wra_mask_i;
  input wire [ADDR_W-1:0] buf_wra_row_i;
  input wire [ROW_W-1:0] buf_wra_data_i;
  output wire [BANKS-1:0] buf_wra_grant_o;
  input wire buf_blk_urgent_i;
  input wire [BANKS-1:0] buf_blk_mask_i;
  input wire [PAGE_W-1:0] buf_blk_page_i;
  input wire [BANKS-1:0] buf_blk_half_i;
  input wire [ROW_W-1:0] buf_blk_data_i;
  output wire [BANKS-1:0] buf_blk_grant_o;
  output reg buf_rsb_valid_o;
  output reg [TAG_B_W-1:0] buf_rsb_tag_o;
  output wire [REC_W-1:0] buf_rsb_data_o;
  output reg [A_PORTS-1:0] buf_rsa_valid_o;
  output reg [A_TAG_W-1:0] buf_rsa_tag_o;
  output wire [A_REC_W-1:0] buf_rsa_data_o;

  wire [ BANK_W-1:0] buf_rdb_bank;
  wire [ BANK_W-1:0] buf_rda_bank   [0:A_PORTS-1];
  wire               buf_rdb_go;
  wire [A_PORTS-1:0] buf_rda_go;
  wire [  BANKS-1:0] buf_read_used;
  wire [  BANKS-1:0] buf_bank_en;
  wire [  BANKS-1:0] buf_bank_we;
  wire [ ADDR_W-1:0] buf_bank_addr  [  0:BANKS-1];
  wire [  REC_W-1:0] buf_bank_wdata [  0:BANKS-1];
  wire [  REC_W-1:0] buf_bank_rdata [  0:BANKS-1];

  reg  [ BANK_W-1:0] buf_rsb_bank_q;
  reg  [ BANK_W-1:0] buf_rsa_bank_q [0:A_PORTS-1];

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Each bank serves one request a cycle, in this order: the 8-way read,
  // the 16-way read of port 0, the block write, the sub-run row write and
  // the 16-way read of port 1. An urgent write goes ahead of port 0, the
  // block write first. A block is urgent from the cycle after it is offered,
  // because omq_srt_bnet needs its array back five cycles after offering
  // it, and the rows are urgent while both row buffers wait, because the
  // 16-way tree then stops. Port 1 comes last because it only makes up
  // reads that port 0 has lost.
  assign buf_rdb_bank = buf_rdb_slot_i[BANK_W-1:0];
  assign buf_rda_bank[0] = buf_rda_slot_i[BANK_W-1:0];
  assign buf_rda_bank[1] = buf_rda_slot_i[SLOT_W+BANK_W-1:SLOT_W];

  assign buf_rdb_ready_o = 1'b1;
  assign buf_rda_ready_o[0] = !(buf_rdb_valid_i && (buf_rdb_bank == buf_rda_bank[0])) &&
                              !(buf_blk_urgent_i && buf_blk_mask_i[buf_rda_bank[0]]) &&
                              !(buf_wra_urgent_i && buf_wra_mask_i[buf_rda_bank[0]]);
  assign buf_rda_ready_o[1] = !(buf_rdb_valid_i && (buf_rdb_bank == buf_rda_bank[1])) &&
                              !(buf_rda_valid_i[0] && (buf_rda_bank[0] == buf_rda_bank[1])) &&
                              !buf_blk_mask_i[buf_rda_bank[1]] &&
                              !buf_wra_mask_i[buf_rda_bank[1]];
  assign buf_rdb_go = buf_rdb_valid_i;
  assign buf_rda_go = buf_rda_valid_i & buf_rda_ready_o;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = b;

      wire rdb_here;
      wire rda_here;
      wire rdc_here;

      assign rdb_here = buf_rdb_go && (buf_rdb_bank == BANK_ID);
      assign rda_here = buf_rda_go[0] && (buf_rda_bank[0] == BANK_ID);
      assign rdc_here = buf_rda_go[1] && (buf_rda_bank[1] == BANK_ID);
      assign buf_read_used[b] = rdb_here || rda_here || rdc_here;
      assign buf_blk_grant_o[b] = buf_blk_mask_i[b] && !rdb_here &&
                                  (buf_blk_urgent_i ||
                                   (!rda_here && !(buf_wra_urgent_i && buf_wra_mask_i[b])));
      assign buf_wra_grant_o[b] = buf_wra_mask_i[b] && !rdb_here && !buf_blk_grant_o[b] &&
                                  (buf_wra_urgent_i || !rda_here);

      assign buf_bank_en[b] = buf_read_used[b] || buf_wra_grant_o[b] || buf_blk_grant_o[b];
      assign buf_bank_we[b] = buf_wra_grant_o[b] || buf_blk_grant_o[b];
      assign buf_bank_addr[b]   = rdb_here ? buf_rdb_slot_i[SLOT_W-1:BANK_W] :
                                  buf_blk_grant_o[b] ? {buf_blk_page_i, buf_blk_half_i[b]} :
                                  buf_wra_grant_o[b] ? buf_wra_row_i :
                                  rda_here ? buf_rda_slot_i[SLOT_W-1:BANK_W] :
                                  buf_rda_slot_i[2*SLOT_W-1:SLOT_W+BANK_W];
      assign buf_bank_wdata[b]  = buf_blk_grant_o[b] ? buf_blk_data_i[b*REC_W+:REC_W] :
                                  buf_wra_data_i[b*REC_W+:REC_W];

      // Every read word is taken in the cycle after its read, so the banks
      // keep no hold register
      omq_ram_1p #(
        .WIDTH (REC_W),
        .DEPTH (OMQ_SRT_BANK_ROWS),
        .ADDR_W(ADDR_W),
        .HOLD  (0)
      ) u_bank (
        .clk    (clk),
        .en_i   (buf_bank_en[b]),
        .we_i   (buf_bank_we[b]),
        .addr_i (buf_bank_addr[b]),
        .wdata_i(buf_bank_wdata[b]),
        .rdata_o(buf_bank_rdata[b])
      );
    end
  endgenerate

  // ==========================================================================
  // Read returns
  // ==========================================================================

  // Data and tag come out in the cycle after the grant, straight from the
  // bank, because the leaf credit loop has only one cycle to spare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rsb_valid_o <= 1'b0;
      buf_rsa_valid_o <= {A_PORTS{1'b0}};
    end else begin
      buf_rsb_valid_o <= buf_rdb_go;
      buf_rsa_valid_o <= buf_rda_go;
    end
  end

  always @(posedge clk) begin
    if (buf_rdb_go) begin
      buf_rsb_bank_q <= buf_rdb_bank;
      buf_rsb_tag_o  <= buf_rdb_tag_i;
    end
    if (buf_rda_go[0]) begin
      buf_rsa_bank_q[0]          <= buf_rda_bank[0];
      buf_rsa_tag_o[TAG_A_W-1:0] <= buf_rda_tag_i[TAG_A_W-1:0];
    end
    if (buf_rda_go[1]) begin
      buf_rsa_bank_q[1]                <= buf_rda_bank[1];
      buf_rsa_tag_o[A_TAG_W-1:TAG_A_W] <= buf_rda_tag_i[A_TAG_W-1:TAG_A_W];
    end
  end

  assign buf_rsb_data_o                  = buf_bank_rdata[buf_rsb_bank_q];
  assign buf_rsa_data_o[REC_W-1:0]       = buf_bank_rdata[buf_rsa_bank_q[0]];
  assign buf_rsa_data_o[A_REC_W-1:REC_W] = buf_bank_rdata[buf_rsa_bank_q[1]];

endmodule
