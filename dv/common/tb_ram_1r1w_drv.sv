// ============================================================================
// tb_ram_1r1w_drv.sv : random traffic and reference for omq_ram_1r1w
// ============================================================================

module tb_ram_1r1w_drv #(
  parameter int WIDTH  = 32,
  parameter int DEPTH  = 64,
  parameter int ADDR_W = 6
) (
  input  logic clk,
  input  logic start,
  output int   errors,
  output int   reads_checked,
  output logic done
);

  logic              wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [ WIDTH-1:0] wr_data = '0;
  logic              rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] model               [DEPTH];
  bit                written             [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_known = 1'b0;

  omq_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
  ) u_ram (
    .clk      (clk),
    .wr_en_i  (wr_en),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_idx = 0; bit_idx < WIDTH; bit_idx += 32) word[bit_idx+:32] = $urandom;
    return word;
  endfunction

  // Read and write every cycle where possible, never on the same row, since
  // that read is undefined.
  initial begin
    errors        = 0;
    reads_checked = 0;
    done          = 1'b0;
    wait (start);
    for (int cycle = 0; cycle < 6000; cycle++) begin
      @(negedge clk);
      if (expect_known) begin
        reads_checked++;
        if (rd_data !== expected) begin
          errors++;
          if (errors < 10)
            $display("ERROR: %m cycle %0d read %h expected %h", cycle, rd_data, expected);
        end
      end
      wr_en   = (cycle < 400) || ($urandom_range(3) != 0);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      rd_en   = (cycle >= 200) && ($urandom_range(3) != 0);
      rd_addr = ADDR_W'($urandom_range(DEPTH - 1));
      if (wr_en && rd_en && rd_addr == wr_addr) rd_en = 1'b0;
      expect_known = rd_en && written[rd_addr];
      expected     = model[rd_addr];
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
    @(negedge clk);
    {wr_en, rd_en} = '0;
    done           = 1'b1;
  end

endmodule
