// ============================================================================
// omq_join_bld_ent.v : build entry files and write data merge
// ============================================================================

module omq_join_bld_ent (
  clk,
  wr_en_i,
  wr_ctx_i,
  wr_data_i,
  wq_any_i,
  wq_valid_i,
  wq_grant_i,
  wq_ctx_i,
  wq_pick_i,
  wq_take_i,
  wq_file_i,
  wq_data_i,
  wq_wdata_o
);

  `include "omq_cfg.vh"
  `include "omq_tbl.vh"

  localparam integer FILES = 2;
  localparam integer PORTS = 2;
  localparam integer ENT_W = OMQ_TBL_ENTRY_W;
  localparam integer CTXS = OMQ_TBL_LOCKS / 2;
  localparam integer CTX_W = $clog2(CTXS);
  localparam integer TAKE_W = OMQ_JOIN_TAKE_W;

  // Field groups by bit range of the entry
  localparam integer DUP_LO = OMQ_ENT_DUP_VALID;
  localparam integer NEXT_LO = OMQ_ENT_NEXT_VALID;
  localparam integer DIR0_LO = OMQ_ENT_DIR0_VALID;
  localparam integer DIR1_LO = OMQ_ENT_DIR1_VALID;
  localparam integer MORE_LO = OMQ_ENT_DIR1_MORE;
  localparam integer REC_HI_LO = OMQ_ENT_DIR1_MORE + 1;

  input wire clk;
  input wire [FILES-1:0] wr_en_i;
  input wire [FILES*CTX_W-1:0] wr_ctx_i;
  input wire [FILES*ENT_W-1:0] wr_data_i;
  input wire wq_any_i;
  input wire [PORTS-1:0] wq_valid_i;
  input wire [PORTS-1:0] wq_grant_i;
  input wire [PORTS*CTX_W-1:0] wq_ctx_i;
  input wire [PORTS*CTX_W-1:0] wq_pick_i;
  input wire [PORTS*TAKE_W-1:0] wq_take_i;
  input wire [PORTS-1:0] wq_file_i;
  input wire [PORTS*ENT_W-1:0] wq_data_i;
  output wire [PORTS*ENT_W-1:0] wq_wdata_o;

  wire [            PORTS-1:0] ent_rd_en;
  wire [      PORTS*CTX_W-1:0] ent_rd_ctx;
  wire [FILES*PORTS*ENT_W-1:0] ent_rd_data;
  wire [      PORTS*ENT_W-1:0] ent_port_data;

  // ==========================================================================
  // Files
  // ==========================================================================

  // Each file holds 4,096 bits, the wrapper's flop limit, so the limit is set
  // to zero to map them to register-file macros. A file has one copy per
  // write port, so either port can take any write. The macro returns no data
  // in a cycle without a read, so a held request reads its context again.
  // The address follows only the port's own ready, which arrives late. A
  // port that does not load after all reads its pick for nothing.
  genvar file;
  genvar copy;
  generate
    for (copy = 0; copy < PORTS; copy = copy + 1) begin : g_read
      assign ent_rd_en[copy] = wq_any_i || (wq_valid_i[copy] && !wq_grant_i[copy]);
      assign ent_rd_ctx[copy*CTX_W+:CTX_W] = (wq_valid_i[copy] && !wq_grant_i[copy]) ?
          wq_ctx_i[copy*CTX_W+:CTX_W] : wq_pick_i[copy*CTX_W+:CTX_W];
      assign ent_port_data[copy*ENT_W+:ENT_W] = wq_file_i[copy] ?
          ent_rd_data[(PORTS+copy)*ENT_W+:ENT_W] : ent_rd_data[copy*ENT_W+:ENT_W];
    end

    for (file = 0; file < FILES; file = file + 1) begin : g_file
      for (copy = 0; copy < PORTS; copy = copy + 1) begin : g_copy
        omq_ram_1r1w #(
          .WIDTH    (ENT_W),
          .DEPTH    (CTXS),
          .ADDR_W   (CTX_W),
          .FLOP_BITS(0)
        ) u_ram (
          .clk      (clk),
          .wr_en_i  (wr_en_i[file]),
          .wr_addr_i(wr_ctx_i[file*CTX_W+:CTX_W]),
          .wr_data_i(wr_data_i[file*ENT_W+:ENT_W]),
          .rd_en_i  (ent_rd_en[copy]),
          .rd_addr_i(ent_rd_ctx[copy*CTX_W+:CTX_W]),
          .rd_data_o(ent_rd_data[(file*PORTS+copy)*ENT_W+:ENT_W])
        );
      end
    end
  endgenerate

  // ==========================================================================
  // Write data
  // ==========================================================================

  genvar port;
  genvar ent_bit;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      for (ent_bit = 0; ent_bit < ENT_W; ent_bit = ent_bit + 1) begin : g_bit
        localparam integer GROUP = (ent_bit >= REC_HI_LO) ? OMQ_JOIN_TAKE_REC :
                                   (ent_bit >= MORE_LO) ? OMQ_JOIN_TAKE_MORE :
                                   (ent_bit >= DIR1_LO) ? OMQ_JOIN_TAKE_DIR1 :
                                   (ent_bit >= DIR0_LO) ? OMQ_JOIN_TAKE_DIR0 :
                                   (ent_bit >= NEXT_LO) ? OMQ_JOIN_TAKE_NEXT :
                                   (ent_bit >= DUP_LO) ? OMQ_JOIN_TAKE_DUP : OMQ_JOIN_TAKE_REC;

        assign wq_wdata_o[port*ENT_W+ent_bit] = wq_take_i[port*TAKE_W+GROUP] ?
            ent_port_data[port*ENT_W+ent_bit] : wq_data_i[port*ENT_W+ent_bit];
      end
    end
  endgenerate

endmodule
