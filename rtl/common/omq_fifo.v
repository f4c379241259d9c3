// ============================================================================
// omq_fifo.v : flop FIFO with registered output
// ============================================================================

module omq_fifo #(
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

  // The head entry sits in the output register and the other DEPTH - 1 in
  // the array.
  localparam integer ARRAY_DEPTH = DEPTH - 1;
  localparam integer PTR_W = (ARRAY_DEPTH > 1) ? $clog2(ARRAY_DEPTH) : 1;
  localparam integer LAST_ENTRY = ARRAY_DEPTH - 1;
  localparam integer FULL_COUNT = DEPTH;
  localparam [LEVEL_W-1:0] LEVEL_FULL = FULL_COUNT[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_ENTRY[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;

  reg  [  WIDTH-1:0] fifo_mem_q       [0:ARRAY_DEPTH-1];
  reg  [  PTR_W-1:0] fifo_wr_ptr_q;
  reg  [  PTR_W-1:0] fifo_rd_ptr_q;
  reg  [LEVEL_W-1:0] fifo_used_q;
  reg  [LEVEL_W-1:0] fifo_level_q;
  reg                fifo_out_valid_q;
  reg  [  WIDTH-1:0] fifo_out_data_q;

  wire               fifo_push;
  wire               fifo_pop;
  wire               fifo_array_empty;
  wire               fifo_load_in;
  wire               fifo_load_array;
  wire               fifo_array_write;

  // Handshakes
  assign in_ready_o       = (fifo_level_q != LEVEL_FULL);
  assign fifo_push        = in_valid_i && in_ready_o;
  assign fifo_pop         = fifo_out_valid_q && out_ready_i;

  // Entry routing
  assign fifo_array_empty = (fifo_used_q == {LEVEL_W{1'b0}});
  assign fifo_load_in     = fifo_push && fifo_array_empty && (!fifo_out_valid_q || fifo_pop);
  assign fifo_load_array  = fifo_pop && !fifo_array_empty;
  assign fifo_array_write = fifo_push && !fifo_load_in;

  // Control state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q    <= {PTR_W{1'b0}};
      fifo_rd_ptr_q    <= {PTR_W{1'b0}};
      fifo_used_q      <= {LEVEL_W{1'b0}};
      fifo_level_q     <= {LEVEL_W{1'b0}};
      fifo_out_valid_q <= 1'b0;
    end else begin
      if (fifo_array_write) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_wr_ptr_q + PTR_ONE;
      end
      if (fifo_load_array) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : fifo_rd_ptr_q + PTR_ONE;
      end
      if (fifo_array_write && !fifo_load_array) begin
        fifo_used_q <= fifo_used_q + LEVEL_ONE;
      end else if (!fifo_array_write && fifo_load_array) begin
        fifo_used_q <= fifo_used_q - LEVEL_ONE;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_level_q <= fifo_level_q + LEVEL_ONE;
      end else if (!fifo_push && fifo_pop) begin
        fifo_level_q <= fifo_level_q - LEVEL_ONE;
      end
      if (fifo_load_in || fifo_load_array) begin
        fifo_out_valid_q <= 1'b1;
      end else if (fifo_pop) begin
        fifo_out_valid_q <= 1'b0;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_array_write) begin
      fifo_mem_q[fifo_wr_ptr_q] <= in_data_i;
    end
    if (fifo_load_in) begin
      fifo_out_data_q <= in_data_i;
    end else if (fifo_load_array) begin
      fifo_out_data_q <= fifo_mem_q[fifo_rd_ptr_q];
    end
  end

  assign out_valid_o = fifo_out_valid_q;
  assign out_data_o  = fifo_out_data_q;
  assign level_o     = fifo_level_q;

endmodule
