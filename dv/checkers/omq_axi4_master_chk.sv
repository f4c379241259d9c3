// ============================================================================
// omq_axi4_master_chk.sv : AXI4 memory master checker
// ============================================================================

module omq_axi4_master_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic         clk,
  input logic         rst_n,
  input logic [  5:0] m_axi_awid,
  input logic [ 47:0] m_axi_awaddr,
  input logic [  7:0] m_axi_awlen,
  input logic [  2:0] m_axi_awsize,
  input logic [  1:0] m_axi_awburst,
  input logic [  3:0] m_axi_awcache,
  input logic [  2:0] m_axi_awprot,
  input logic         m_axi_awvalid,
  input logic         m_axi_awready,
  input logic [255:0] m_axi_wdata,
  input logic [ 31:0] m_axi_wstrb,
  input logic         m_axi_wlast,
  input logic         m_axi_wvalid,
  input logic         m_axi_wready,
  input logic [  5:0] m_axi_bid,
  input logic [  1:0] m_axi_bresp,
  input logic         m_axi_bvalid,
  input logic         m_axi_bready,
  input logic [  5:0] m_axi_arid,
  input logic [ 47:0] m_axi_araddr,
  input logic [  7:0] m_axi_arlen,
  input logic [  2:0] m_axi_arsize,
  input logic [  1:0] m_axi_arburst,
  input logic [  3:0] m_axi_arcache,
  input logic [  2:0] m_axi_arprot,
  input logic         m_axi_arvalid,
  input logic         m_axi_arready,
  input logic [  5:0] m_axi_rid,
  input logic [255:0] m_axi_rdata,
  input logic [  1:0] m_axi_rresp,
  input logic         m_axi_rlast,
  input logic         m_axi_rvalid,
  input logic         m_axi_rready
);

  // Port rules
  localparam logic [2:0] SIZE_32B = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] AXCACHE = 4'b0011;
  localparam logic [2:0] AXPROT = 3'b000;
  localparam int MAX_LEN = 3;
  localparam int MAX_WRITES = 32;

  int          fail_count;
  int          caught        [string];
  logic        aw_hs;
  logic        w_hs;
  logic        b_hs;
  logic        ar_hs;
  logic        r_hs;
  logic        any_valid;
  logic [63:0] read_busy_q;
  int          writes_open_q;
  int          aw_lens       [$];
  int          w_beat_q;
  int          aw_open_q;
  int          aw_head_len_q;
  logic        w_has_burst;
  int          w_burst_len;
  int          w_ahead_q;
  logic        w_done_ahead;

  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  // A burst of 32-byte beats whose last beat stays in the start's 128-byte block
  function automatic bit burst_ok(input logic [47:0] addr, input logic [7:0] len,
                                  input logic [2:0] size, input logic [1:0] burst,
                                  input logic [3:0] cache, input logic [2:0] prot);
    return (size == SIZE_32B) && (burst == BURST_INCR) && (cache == AXCACHE) &&
           (prot == AXPROT) && (int'(len) <= MAX_LEN) && (int'(addr[6:5]) + int'(len) <= MAX_LEN);
  endfunction

  assign aw_hs       = m_axi_awvalid && m_axi_awready;
  assign w_hs        = m_axi_wvalid && m_axi_wready;
  assign b_hs        = m_axi_bvalid && m_axi_bready;
  assign ar_hs       = m_axi_arvalid && m_axi_arready;
  assign r_hs        = m_axi_rvalid && m_axi_rready;
  assign any_valid   = m_axi_awvalid || m_axi_wvalid || m_axi_arvalid;

  // W beats belong to the oldest open AW. The engine may send the beats of a
  // burst once its AW is valid, so with no open AW they belong to the AW on
  // the bus, unless a burst already written ahead of its handshake claims it.
  // The queue head is copied to static variables for the assertions.
  assign w_has_burst = (aw_open_q > 0) || (m_axi_awvalid && (w_ahead_q == 0));
  assign w_burst_len = (aw_open_q > 0) ? aw_head_len_q : int'(m_axi_awlen);
  assign w_done_ahead = w_hs && w_has_burst && (aw_open_q == 0) && (w_beat_q >= w_burst_len);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q   <= '0;
      writes_open_q <= 0;
      w_beat_q      <= 0;
      aw_open_q     <= 0;
      aw_head_len_q <= 0;
      w_ahead_q     <= 0;
      aw_lens.delete();
    end else begin
      if (r_hs && m_axi_rlast) read_busy_q[m_axi_rid] <= 1'b0;
      if (ar_hs) read_busy_q[m_axi_arid] <= 1'b1;
      writes_open_q <= writes_open_q + int'(aw_hs) - int'(b_hs);
      if (w_hs && w_has_burst) begin
        if (w_beat_q >= w_burst_len) begin
          w_beat_q <= 0;
          if (aw_lens.size() > 0) void'(aw_lens.pop_front());
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end

      // An AW whose beats were all sent ahead of it opens nothing
      if (aw_hs && ((w_ahead_q > 0) || w_done_ahead)) begin
        w_ahead_q <= w_ahead_q + int'(w_done_ahead) - 1;
      end else begin
        if (aw_hs) aw_lens.push_back(int'(m_axi_awlen));
        w_ahead_q <= w_ahead_q + int'(w_done_ahead);
      end
      aw_open_q     <= aw_lens.size();
      aw_head_len_q <= (aw_lens.size() > 0) ? aw_lens[0] : 0;
    end
  end

  // Valid held and payload stable until ready
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                            m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else report("aw_held");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
                   $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else report("w_held");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                            m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else report("ar_held");

  // Burst shape
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> burst_ok(
      m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  ))
  else report("aw_burst");

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> burst_ok(
      m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  ))
  else report("ar_burst");

  // W beats follow AW order
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs |-> w_has_burst)
  else report("w_after_aw");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_hs && w_has_burst |-> m_axi_wlast == (w_beat_q == w_burst_len))
  else report("wlast");

  // A read tag is free from its RLAST beat onwards, so one that ends in the
  // same cycle as a new AR counts as held. At most 64 reads then follow from
  // the 6-bit tag.
  a_read_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> !read_busy_q[m_axi_arid])
  else report("read_tag_free");

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_hs |-> writes_open_q - int'(b_hs) < MAX_WRITES)
  else report("write_limit");

  // Responses, only taken for open requests and B never stalled
  a_b_open :
  assert property (@(posedge clk) disable iff (!rst_n) b_hs |-> writes_open_q > 0)
  else report("b_open");

  a_r_open :
  assert property (@(posedge clk) disable iff (!rst_n) r_hs |-> read_busy_q[m_axi_rid])
  else report("r_open");

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bready)
  else report("bready");

  // Reset and the two cycles after its release
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !any_valid)
  else report("reset_quiet");

  a_release_quiet :
  assert property (@(posedge clk) $rose(rst_n) |-> !any_valid [* 3])
  else report("release_quiet");

endmodule
