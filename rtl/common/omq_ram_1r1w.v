// ============================================================================
// omq_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module omq_ram_1r1w #(
  parameter WIDTH     = 32,
  parameter DEPTH     = 64,
  parameter ADDR_W    = 6,
  parameter FLOP_BITS = 4096
) (
  input  wire              clk,
  input  wire              wr_en_i,
  input  wire [ADDR_W-1:0] wr_addr_i,
  input  wire [ WIDTH-1:0] wr_data_i,
  input  wire              rd_en_i,
  input  wire [ADDR_W-1:0] rd_addr_i,
  output wire [ WIDTH-1:0] rd_data_o
);

  // Macro tile
  localparam integer TILE_W = 64;
  localparam integer TILE_D = 128;
  localparam integer TILE_A = 7;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer ROW_W = (ADDR_W > TILE_A) ? ADDR_W - TILE_A : 1;
  localparam integer PAD_W = COLS * TILE_W;
  localparam integer USED_A = (ADDR_W < TILE_A) ? ADDR_W : TILE_A;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops

      // Flop array
      reg [WIDTH-1:0] ram_mem_q   [0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (wr_en_i) begin
          ram_mem_q[wr_addr_i] <= wr_data_i;
        end
        if (rd_en_i) begin
          ram_rdata_q <= ram_mem_q[rd_addr_i];
        end
      end

      assign rd_data_o = ram_rdata_q;

    end else begin : g_macros

      wire    [    USED_A-1:0] ram_wr_tile_addr;
      wire    [    USED_A-1:0] ram_rd_tile_addr;
      wire    [     ROW_W-1:0] ram_wr_row;
      wire    [     ROW_W-1:0] ram_rd_row;
      wire    [ROWS*PAD_W-1:0] ram_row_rdata;
      reg     [     ROW_W-1:0] ram_read_row_q;
      /* verilator lint_off UNUSEDSIGNAL */
      // Width padding of the last tile column is never read
      reg     [     PAD_W-1:0] ram_read_word;
      /* verilator lint_on UNUSEDSIGNAL */
      integer                  row;

      // Address split
      assign ram_wr_tile_addr = wr_addr_i[USED_A-1:0];
      assign ram_rd_tile_addr = rd_addr_i[USED_A-1:0];

      if (ADDR_W > TILE_A) begin : g_addr_rows
        assign ram_wr_row = wr_addr_i[ADDR_W-1:TILE_A];
        assign ram_rd_row = rd_addr_i[ADDR_W-1:TILE_A];
      end else begin : g_addr_one_row
        assign ram_wr_row = 1'b0;
        assign ram_rd_row = 1'b0;
      end

      // Macro tiles
      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = tile_row;

        wire tile_wen;
        wire tile_ren;

        assign tile_wen = wr_en_i && (ram_wr_row == ROW_ID);
        assign tile_ren = rd_en_i && (ram_rd_row == ROW_ID);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : g_col
          localparam integer USED_W = (WIDTH - tile_col * TILE_W < TILE_W) ?
              WIDTH - tile_col * TILE_W : TILE_W;

          wire              tile_wen_dly;
          wire              tile_ren_dly;
          wire [USED_A-1:0] tile_waddr_dly;
          wire [USED_A-1:0] tile_raddr_dly;
          wire [USED_W-1:0] tile_wdata_dly;
          wire [TILE_A-1:0] tile_waddr;
          wire [TILE_A-1:0] tile_raddr;
          wire [TILE_W-1:0] tile_wdata;

          // Every synchronous macro input has its own delay cell in
          // synthesis, because the macro's hold time is above the clock to
          // output of a flop at the fast corner. The write mask is a
          // constant and has none.
          omq_dly #(
            .WIDTH(1)
          ) u_wen_dly (
            .data_i(tile_wen),
            .data_o(tile_wen_dly)
          );

          omq_dly #(
            .WIDTH(1)
          ) u_ren_dly (
            .data_i(tile_ren),
            .data_o(tile_ren_dly)
          );

          omq_dly #(
            .WIDTH(USED_A)
          ) u_waddr_dly (
            .data_i(ram_wr_tile_addr),
            .data_o(tile_waddr_dly)
          );

          omq_dly #(
            .WIDTH(USED_A)
          ) u_raddr_dly (
            .data_i(ram_rd_tile_addr),
            .data_o(tile_raddr_dly)
          );

          omq_dly #(
            .WIDTH(USED_W)
          ) u_wdata_dly (
            .data_i(wr_data_i[tile_col*TILE_W+:USED_W]),
            .data_o(tile_wdata_dly)
          );

          // Zero padding follows the delay, so that no delay cell drives a
          // constant
          if (USED_A < TILE_A) begin : g_addr_pad
            assign tile_waddr = {{(TILE_A - USED_A) {1'b0}}, tile_waddr_dly};
            assign tile_raddr = {{(TILE_A - USED_A) {1'b0}}, tile_raddr_dly};
          end else begin : g_addr_full
            assign tile_waddr = tile_waddr_dly;
            assign tile_raddr = tile_raddr_dly;
          end

          if (USED_W < TILE_W) begin : g_wdata_pad
            assign tile_wdata = {{(TILE_W - USED_W) {1'b0}}, tile_wdata_dly};
          end else begin : g_wdata_full
            assign tile_wdata = tile_wdata_dly;
          end

          fakeregfile_128x64 u_tile (
            .rclk     (clk),
            .ren_in   (tile_ren_dly),
            .raddr_in (tile_raddr),
            .rdata_out(ram_row_rdata[tile_row*PAD_W+tile_col*TILE_W+:TILE_W]),
            .wclk     (clk),
            .wen_in   (tile_wen_dly),
            .waddr_in (tile_waddr),
            .wdata_in (tile_wdata),
            .wmask_in ({TILE_W{1'b1}})
          );
        end
      end

      // Row select
      always @(posedge clk) begin
        if (rd_en_i) begin
          ram_read_row_q <= ram_rd_row;
        end
      end

      always @(*) begin
        ram_read_word = {PAD_W{1'b0}};
        for (row = 0; row < ROWS; row = row + 1) begin
          if (ram_read_row_q == row[ROW_W-1:0]) begin
            ram_read_word = ram_row_rdata[row*PAD_W+:PAD_W];
          end
        end
      end

      assign rd_data_o = ram_read_word[WIDTH-1:0];

    end
  endgenerate

endmodule
