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
  localparam integer USED_A = (ADDR_W < TILE_A) ? ADDR_W : TILE_A;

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

      wire    [    USED_A-1:0] ram_tile_addr;
      wire    [     ROW_W-1:0] ram_row;
      wire    [ROWS*PAD_W-1:0] ram_row_rdata;
      reg     [     ROW_W-1:0] ram_read_row_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // Width padding of the last tile column is never read
      reg     [     PAD_W-1:0] ram_read_word;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                  row;

      // Address split
      assign ram_tile_addr = addr_i[USED_A-1:0];

      if (ADDR_W > TILE_A) begin : g_addr_rows
        assign ram_row = addr_i[ADDR_W-1:TILE_A];
      end else begin : g_addr_one_row
        assign ram_row = 1'b0;
      end

      // Macro tiles
      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = tile_row;

        wire tile_ce;

        assign tile_ce = en_i && (ram_row == ROW_ID);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          localparam integer USED_W = (WIDTH - tile_col * TILE_W < TILE_W) ?
              WIDTH - tile_col * TILE_W : TILE_W;

          wire              tile_ce_dly;
          wire              tile_we_dly;
          wire [USED_A-1:0] tile_addr_dly;
          wire [USED_W-1:0] tile_wdata_dly;
          wire [TILE_A-1:0] tile_addr;
          wire [TILE_W-1:0] tile_wdata;

          // Every synchronous macro input has its own delay cell in
          // synthesis, because the macro's hold time is above the clock to
          // output of a flop at the fast corner.
          omq_dly #(
            .WIDTH(1)
          ) u_ce_dly (
            .data_i(tile_ce),
            .data_o(tile_ce_dly)
          );

          omq_dly #(
            .WIDTH(1)
          ) u_we_dly (
            .data_i(we_i),
            .data_o(tile_we_dly)
          );

          omq_dly #(
            .WIDTH(USED_A)
          ) u_addr_dly (
            .data_i(ram_tile_addr),
            .data_o(tile_addr_dly)
          );

          omq_dly #(
            .WIDTH(USED_W)
          ) u_wdata_dly (
            .data_i(wdata_i[tile_col*TILE_W+:USED_W]),
            .data_o(tile_wdata_dly)
          );

          // Zero padding follows the delay, so that no delay cell drives a
          // constant
          if (USED_A < TILE_A) begin : g_addr_pad
            assign tile_addr = {{(TILE_A - USED_A) {1'b0}}, tile_addr_dly};
          end else begin : g_addr_full
            assign tile_addr = tile_addr_dly;
          end

          if (USED_W < TILE_W) begin : g_wdata_pad
            assign tile_wdata = {{(TILE_W - USED_W) {1'b0}}, tile_wdata_dly};
          end else begin : g_wdata_full
            assign tile_wdata = tile_wdata_dly;
          end

          fakeram7_256x256 u_tile (
            .clk    (clk),
            .ce_in  (tile_ce_dly),
            .we_in  (tile_we_dly),
            .addr_in(tile_addr),
            .wd_in  (tile_wdata),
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
