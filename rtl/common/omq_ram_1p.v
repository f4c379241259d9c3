// ============================================================================
// omq_ram_1p.v : single-port RAM wrapper
// ============================================================================

module omq_ram_1p #(
  parameter WIDTH  = 32,
  parameter DEPTH  = 64,
  parameter ADDR_W = 6,
  parameter HOLD   = 1
) (
  input  wire              clk,
  input  wire              en_i,
  input  wire              we_i,
  input  wire [ADDR_W-1:0] addr_i,
  input  wire [ WIDTH-1:0] wdata_i,
  output wire [ WIDTH-1:0] rdata_o
);

  // Flop limit and macro tile
  localparam integer FLOP_BITS = 4096;
  localparam integer TILE_W = 256;
  localparam integer TILE_D = 256;
  localparam integer TILE_A = 8;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer ROW_W = (ADDR_W > TILE_A) ? ADDR_W - TILE_A : 1;
  localparam integer PAD_W = COLS * TILE_W;

  wire ram_read;

  assign ram_read = en_i && !we_i;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops

      // Flop array
      reg [WIDTH-1:0] ram_mem_q   [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (en_i && we_i) begin
          ram_mem_q[addr_i] <= wdata_i;
        end
        if (ram_read) begin
          ram_rdata_q <= ram_mem_q[addr_i];
        end
      end

      assign rdata_o = ram_rdata_q;

    end else begin : g_macros

      wire    [    TILE_A-1:0] ram_tile_addr;
      wire    [     ROW_W-1:0] ram_row;
      wire    [     PAD_W-1:0] ram_wdata;
      wire    [ROWS*PAD_W-1:0] ram_row_rdata;
      reg     [     ROW_W-1:0] ram_read_row_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // Width padding of the last tile column is never read
      reg     [     PAD_W-1:0] ram_read_word;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                  row;

      // Address split
      if (ADDR_W > TILE_A) begin : g_addr_rows
        assign ram_tile_addr = addr_i[TILE_A-1:0];
        assign ram_row       = addr_i[ADDR_W-1:TILE_A];
      end else if (ADDR_W == TILE_A) begin : g_addr_full
        assign ram_tile_addr = addr_i;
        assign ram_row       = 1'b0;
      end else begin : g_addr_short
        assign ram_tile_addr = {{(TILE_A - ADDR_W) {1'b0}}, addr_i};
        assign ram_row       = 1'b0;
      end

      // Width padding
      if (PAD_W > WIDTH) begin : g_wdata_pad
        assign ram_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
      end else begin : g_wdata_full
        assign ram_wdata = wdata_i;
      end

      // Macro tiles
      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = tile_row;

        wire tile_ce;

        assign tile_ce = en_i && (ram_row == ROW_ID);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (tile_ce),
            .we_in  (we_i),
            .addr_in(ram_tile_addr),
            .wd_in  (ram_wdata[tile_col*TILE_W+:TILE_W]),
            .rd_out (ram_row_rdata[tile_row*PAD_W+tile_col*TILE_W+:TILE_W])
          );
        end
      end

      // The macro output is undefined after a write or an idle cycle, so the
      // last read word is held here. The wrapper has no reset, and the read
      // flag is defined from the first clock with a known en_i. A user that
      // takes every read word in the cycle after its read sets HOLD to zero
      // and sees the undefined output in the other cycles.
      always @(posedge clk) begin
        if (ram_read) begin
          ram_read_row_q <= ram_row;
        end
      end

      if (HOLD != 0) begin : g_hold
        reg             ram_read_q;
        reg [WIDTH-1:0] ram_hold_q;

        always @(posedge clk) begin
          ram_read_q <= ram_read;
          if (ram_read_q) begin
            ram_hold_q <= ram_read_word[WIDTH-1:0];
          end
        end

        assign rdata_o = ram_read_q ? ram_read_word[WIDTH-1:0] : ram_hold_q;
      end else begin : g_no_hold
        assign rdata_o = ram_read_word[WIDTH-1:0];
      end

      // Row select
      always @(*) begin
        ram_read_word = {PAD_W{1'b0}};
        for (row = 0; row < ROWS; row = row + 1) begin
          if (ram_read_row_q == row[ROW_W-1:0]) begin
            ram_read_word = ram_row_rdata[row*PAD_W+:PAD_W];
          end
        end
      end

    end
  endgenerate

endmodule
