// ============================================================================
// omq_fifo_rf.v : FIFO in a register file
// ============================================================================

module omq_fifo_rf #(
  parameter WIDTH   = 8,
  parameter DEPTH   = 4,
  parameter LEVEL_W = 3
) (
  input  wire               clk,
  input  wire               rst_n,
  input  wire               in_valid_i,
  output wire               in_ready_o,
  input  wire [  WIDTH-1:0] in_data_i,
  output wire               out_valid_o,
  input  wire               out_ready_i,
  output wire [  WIDTH-1:0] out_data_o,
  output wire [LEVEL_W-1:0] level_o
);

  localparam integer ADDR_W = (DEPTH > 2) ? $clog2(DEPTH) : 1;
  localparam integer ROWS = 1 << ADDR_W;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;

  reg  [ ADDR_W-1:0] fifo_wr_ptr_q;
  reg  [ ADDR_W-1:0] fifo_rd_ptr_q;
  reg  [LEVEL_W-1:0] fifo_level_q;
  reg                fifo_out_valid_q;

  wire               fifo_push;
  wire               fifo_pop;
  wire               fifo_rd_en;
  wire [ ADDR_W-1:0] fifo_rd_addr;

  // Handshakes
  assign in_ready_o = (fifo_level_q != LEVEL_FULL);
  assign fifo_push = in_valid_i && in_ready_o;
  assign fifo_pop = fifo_out_valid_q && out_ready_i;

  // The head that remains after this cycle's pop is read in every cycle, so
  // the register file output shows it in the next one and no output
  // register is needed. An entry is read only from the cycle after its
  // write. The row read is never the row written, because that would need
  // a full FIFO, which takes no write, or a pop at level one, which reads
  // nothing.
  assign fifo_rd_en   = (fifo_level_q != {LEVEL_W{1'b0}}) &&
                        !(fifo_pop && (fifo_level_q == LEVEL_ONE));
  assign fifo_rd_addr = fifo_pop ? fifo_rd_ptr_q + ADDR_ONE : fifo_rd_ptr_q;

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q    <= {ADDR_W{1'b0}};
      fifo_rd_ptr_q    <= {ADDR_W{1'b0}};
      fifo_level_q     <= {LEVEL_W{1'b0}};
      fifo_out_valid_q <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + ADDR_ONE;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + ADDR_ONE;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_level_q <= fifo_level_q + LEVEL_ONE;
      end else if (!fifo_push && fifo_pop) begin
        fifo_level_q <= fifo_level_q - LEVEL_ONE;
      end
      fifo_out_valid_q <= fifo_rd_en;
    end
  end

  // Storage
  omq_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (ROWS),
    .ADDR_W(ADDR_W)
  ) u_ram (
    .clk      (clk),
    .wr_en_i  (fifo_push),
    .wr_addr_i(fifo_wr_ptr_q),
    .wr_data_i(in_data_i),
    .rd_en_i  (fifo_rd_en),
    .rd_addr_i(fifo_rd_addr),
    .rd_data_o(out_data_o)
  );

  assign out_valid_o = fifo_out_valid_q;
  assign level_o     = fifo_level_q;

endmodule
