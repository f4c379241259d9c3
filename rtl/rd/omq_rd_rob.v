// ============================================================================
// omq_rd_rob.v : read reorder buffer with registered read data
// ============================================================================

module omq_rd_rob (
  clk,
  rst_n,
  rd_wr_en_i,
  rd_wr_addr_i,
  rd_wr_data_i,
  unp_rd_en_i,
  unp_rd_addr_i,
  ctl_rd_en_i,
  ctl_rd_addr_i,
  rd_rd_data_o
);

  `include "omq_cfg.vh"

  input wire clk;
  input wire rst_n;

  // Return writes
  input wire rd_wr_en_i;
  input wire [OMQ_ROB_ADDR_W-1:0] rd_wr_addr_i;
  input wire [OMQ_DATA_W-1:0] rd_wr_data_i;

  // Reads by the unpacker and the control context
  input wire unp_rd_en_i;
  input wire [OMQ_ROB_ADDR_W-1:0] unp_rd_addr_i;
  input wire ctl_rd_en_i;
  input wire [OMQ_ROB_ADDR_W-1:0] ctl_rd_addr_i;
  output wire [OMQ_DATA_W-1:0] rd_rd_data_o;

  reg                   rd_read_q;
  reg  [OMQ_DATA_W-1:0] rd_data_q;
  wire                  rd_en;
  wire [           7:0] rd_addr;
  wire [OMQ_DATA_W-1:0] rd_ram_data;

  assign rd_en   = unp_rd_en_i || ctl_rd_en_i;
  assign rd_addr = unp_rd_en_i ? unp_rd_addr_i : ctl_rd_addr_i;

  omq_ram_1r1w #(
    .WIDTH (OMQ_DATA_W),
    .DEPTH (OMQ_ROB_BEATS),
    .ADDR_W(OMQ_ROB_ADDR_W)
  ) u_ram (
    .clk      (clk),
    .wr_en_i  (rd_wr_en_i),
    .wr_addr_i(rd_wr_addr_i),
    .wr_data_i(rd_wr_data_i),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_ram_data)
  );

  // Output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_read_q <= 1'b0;
    end else begin
      rd_read_q <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (rd_read_q) begin
      rd_data_q <= rd_ram_data;
    end
  end

  assign rd_rd_data_o = rd_data_q;

endmodule
