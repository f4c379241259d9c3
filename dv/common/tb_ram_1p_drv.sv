// ============================================================================
// tb_ram_1p_drv.sv : random traffic and reference for omq_ram_1p
// ============================================================================

module tb_ram_1p_drv #(
  parameter int WIDTH  = 32,
  parameter int DEPTH  = 64,
  parameter int ADDR_W = 6,
  parameter int HOLD   = 1
) (
  input  logic clk,
  input  logic start,
  output int   errors,
  output int   reads_checked,
  output logic done
);

  logic              en = 1'b0;
  logic              we = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [ WIDTH-1:0] wdata = '0;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model               [DEPTH];
  bit                written             [DEPTH];
  logic [ WIDTH-1:0] expected;
  bit                expect_known = 1'b0;

  omq_ram_1p #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .HOLD  (HOLD)
  ) u_ram (
    .clk    (clk),
    .en_i   (en),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_idx = 0; bit_idx < WIDTH; bit_idx += 32) word[bit_idx+:32] = $urandom;
    return word;
  endfunction

  // The read word must appear the cycle after the read and, unless HOLD is
  // zero, hold through later writes and idle cycles.
  initial begin
    errors        = 0;
    reads_checked = 0;
    done          = 1'b0;
    wait (start);
    for (int cycle = 0; cycle < 6000; cycle++) begin
      @(negedge clk);
      if (expect_known) begin
        reads_checked++;
        if (rdata !== expected) begin
          errors++;
          if (errors < 10)
            $display("ERROR: %m cycle %0d read %h expected %h", cycle, rdata, expected);
        end
        if (HOLD == 0) expect_known = 1'b0;
      end
      en    = ($urandom_range(3) != 0);
      we    = (cycle < 400) ? 1'b1 : 1'($urandom_range(1));
      addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expect_known = written[addr];
        expected     = model[addr];
      end
    end
    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
