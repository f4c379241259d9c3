// ============================================================================
// omq_host_bfm.sv : AXI4-Lite host with ring and completion tasks
// ============================================================================

`timescale 1ns / 1ps

module omq_host_bfm (
  input wire clk,
  input wire rst_n,
  input wire irq,

  output logic [11:0] s_axil_awaddr,
  output logic [ 2:0] s_axil_awprot,
  output logic        s_axil_awvalid,
  input  wire         s_axil_awready,
  output logic [31:0] s_axil_wdata,
  output logic [ 3:0] s_axil_wstrb,
  output logic        s_axil_wvalid,
  input  wire         s_axil_wready,
  input  wire  [ 1:0] s_axil_bresp,
  input  wire         s_axil_bvalid,
  output logic        s_axil_bready,
  output logic [11:0] s_axil_araddr,
  output logic [ 2:0] s_axil_arprot,
  output logic        s_axil_arvalid,
  input  wire         s_axil_arready,
  input  wire  [31:0] s_axil_rdata,
  input  wire  [ 1:0] s_axil_rresp,
  input  wire         s_axil_rvalid,
  output logic        s_axil_rready
);

  import omq_tb_pkg::*;

  `include "omq_regs.vh"
  `include "omq_job.vh"

  // Knobs
  int unsigned     max_delay = 3;
  int unsigned     timeout = 100000;

  // Fixed extra cycles before AWVALID, before WVALID, and with RREADY held
  // low once a read's address is taken
  int unsigned     aw_lag = 0;
  int unsigned     w_lag = 0;
  int unsigned     r_hold = 0;

  // Ring shadows
  longint unsigned ring_base        [4];
  longint unsigned ring_cmpl        [4];
  int unsigned     ring_log2        [4];
  int unsigned     ring_tail        [4];

  longint unsigned writes;
  longint unsigned reads;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic delay();
    repeat ($urandom_range(max_delay)) @(posedge clk);
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Transfers are driven by one server process per direction. The caller
  // tasks only queue a request, which keeps them small where Verilator
  // inlines them at every call site.
  typedef struct {
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } lite_req_t;

  lite_req_t              wr_q      [$];
  lite_req_t              rd_q      [$];
  bit              [31:0] rd_data   [$];
  longint unsigned        wr_posted;
  longint unsigned        rd_posted;
  event                   wr_kick;
  event                   rd_kick;

  task automatic write32(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hf);
    longint unsigned ticket;
    ticket = wr_posted++;
    wr_q.push_back('{addr, data, strb});
    ->wr_kick;
    while (writes <= ticket) @(posedge clk);
  endtask

  task automatic read32(input bit [11:0] addr, output bit [31:0] data);
    longint unsigned ticket;
    ticket = rd_posted++;
    rd_q.push_back('{addr, 32'h0, 4'h0});
    ->rd_kick;
    while (reads <= ticket) @(posedge clk);
    data = rd_data[ticket];
  endtask

  // Write server
  initial begin
    lite_req_t   req;
    int unsigned waited;
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    forever begin
      if (wr_q.size() == 0) @(wr_kick);
      req    = wr_q.pop_front();
      waited = 0;
      fork
        begin
          delay();
          repeat (aw_lag) @(posedge clk);
          s_axil_awaddr  <= req.addr;
          s_axil_awprot  <= 3'($urandom);
          s_axil_awvalid <= 1'b1;
          do begin
            @(posedge clk);
            waited++;
          end while (!s_axil_awready && waited <= timeout);
          s_axil_awvalid <= 1'b0;
        end
        begin
          delay();
          repeat (w_lag) @(posedge clk);
          s_axil_wdata  <= req.data;
          s_axil_wstrb  <= req.strb;
          s_axil_wvalid <= 1'b1;
          do @(posedge clk); while (!s_axil_wready && waited <= timeout);
          s_axil_wvalid <= 1'b0;
        end
      join
      if (waited > timeout) tb_error($sformatf("AXI-Lite write to 0x%03h not accepted", req.addr));
      delay();
      s_axil_bready <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!s_axil_bvalid && waited <= timeout);
      if (!s_axil_bvalid) tb_error($sformatf("AXI-Lite B of write to 0x%03h missing", req.addr));
      else if (s_axil_bresp != 2'b00)
        tb_error($sformatf("AXI-Lite write to 0x%03h BRESP %0d", req.addr, s_axil_bresp));
      s_axil_bready <= 1'b0;
      writes++;
    end
  end

  // Read server
  initial begin
    lite_req_t   req;
    int unsigned waited;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    forever begin
      if (rd_q.size() == 0) @(rd_kick);
      req = rd_q.pop_front();
      delay();
      s_axil_araddr  <= req.addr;
      s_axil_arprot  <= 3'($urandom);
      s_axil_arvalid <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!s_axil_arready && waited <= timeout);
      if (!s_axil_arready) tb_error($sformatf("AXI-Lite AR to 0x%03h not accepted", req.addr));
      s_axil_arvalid <= 1'b0;
      delay();
      repeat (r_hold) @(posedge clk);
      s_axil_rready <= 1'b1;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!s_axil_rvalid && waited <= timeout);
      rd_data.push_back(s_axil_rdata);
      if (!s_axil_rvalid) tb_error($sformatf("AXI-Lite R of read from 0x%03h missing", req.addr));
      else if (s_axil_rresp != 2'b00)
        tb_error($sformatf("AXI-Lite read from 0x%03h RRESP %0d", req.addr, s_axil_rresp));
      s_axil_rready <= 1'b0;
      reads++;
    end
  end

  task automatic expect32(input bit [11:0] addr, input bit [31:0] exp,
                          input bit [31:0] mask = 32'hffff_ffff);
    bit [31:0] data;
    read32(addr, data);
    if ((data & mask) != (exp & mask))
      tb_error($sformatf(
               "register 0x%03h read 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, exp, mask
               ));
  endtask

  // Ring registers
  function automatic bit [11:0] ring_reg(input int ring, input bit [11:0] offset);
    return OMQ_REG_RING_BASE + OMQ_REG_RING_STRIDE * ring + offset;
  endfunction

  task automatic ring_setup(input int ring, input longint unsigned base, input int unsigned log2,
                            input longint unsigned cmpl, input int unsigned prio = 0,
                            input int unsigned head = 0, input bit enable = 1'b1);
    ring_base[ring] = base;
    ring_cmpl[ring] = cmpl;
    ring_log2[ring] = log2;
    ring_tail[ring] = head;
    write32(ring_reg(ring, OMQ_RING_BASE_LO), base[31:0]);
    write32(ring_reg(ring, OMQ_RING_BASE_HI), 32'(base[47:32]));
    write32(ring_reg(ring, OMQ_RING_SIZE), log2);
    write32(ring_reg(ring, OMQ_RING_HEAD), head);
    write32(ring_reg(ring, OMQ_RING_TAIL), head);
    write32(ring_reg(ring, OMQ_RING_CMPL_LO), cmpl[31:0]);
    write32(ring_reg(ring, OMQ_RING_CMPL_HI), 32'(cmpl[47:32]));
    write32(ring_reg(ring, OMQ_RING_CTRL), {28'd0, 1'b0, 2'(prio), enable});
  endtask

  task automatic ring_ctrl(input int ring, input int unsigned prio, input bit enable);
    write32(ring_reg(ring, OMQ_RING_CTRL), {28'd0, 1'b0, 2'(prio), enable});
  endtask

  task automatic ring_abort(input int ring);
    write32(ring_reg(ring, OMQ_RING_CTRL), 32'h8);
  endtask

  function automatic int unsigned ring_slot(input int ring, input int unsigned index);
    return index & ((1 << ring_log2[ring]) - 1);
  endfunction

  function automatic longint unsigned desc_addr(input int ring, input int unsigned index);
    return ring_base[ring] + 64 * ring_slot(ring, index);
  endfunction

  task automatic write_tail(input int ring);
    write32(ring_reg(ring, OMQ_RING_TAIL), ring_tail[ring]);
  endtask

  // Interrupts
  task automatic wait_irq(input longint unsigned max_cycles, output bit seen);
    longint unsigned n = 0;
    seen = 1'b0;
    while (!irq && n < max_cycles) begin
      @(posedge clk);
      n++;
    end
    seen = irq;
  endtask

endmodule
