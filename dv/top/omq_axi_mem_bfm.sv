// ============================================================================
// omq_axi_mem_bfm.sv : AXI4 slave memory with latency and faults
// ============================================================================

`timescale 1ns / 1ps

module omq_axi_mem_bfm (
  input wire clk,
  input wire rst_n,

  input  wire  [  5:0] m_axi_awid,
  input  wire  [ 47:0] m_axi_awaddr,
  input  wire  [  7:0] m_axi_awlen,
  input  wire  [  2:0] m_axi_awsize,
  input  wire  [  1:0] m_axi_awburst,
  input  wire  [  3:0] m_axi_awcache,
  input  wire  [  2:0] m_axi_awprot,
  input  wire          m_axi_awvalid,
  output logic         m_axi_awready,
  input  wire  [255:0] m_axi_wdata,
  input  wire  [ 31:0] m_axi_wstrb,
  input  wire          m_axi_wlast,
  input  wire          m_axi_wvalid,
  output logic         m_axi_wready,
  output logic [  5:0] m_axi_bid,
  output logic [  1:0] m_axi_bresp,
  output logic         m_axi_bvalid,
  input  wire          m_axi_bready,
  input  wire  [  5:0] m_axi_arid,
  input  wire  [ 47:0] m_axi_araddr,
  input  wire  [  7:0] m_axi_arlen,
  input  wire  [  2:0] m_axi_arsize,
  input  wire  [  1:0] m_axi_arburst,
  input  wire  [  3:0] m_axi_arcache,
  input  wire  [  2:0] m_axi_arprot,
  input  wire          m_axi_arvalid,
  output logic         m_axi_arready,
  output logic [  5:0] m_axi_rid,
  output logic [255:0] m_axi_rdata,
  output logic [  1:0] m_axi_rresp,
  output logic         m_axi_rlast,
  output logic         m_axi_rvalid,
  input  wire          m_axi_rready
);

  import omq_tb_pkg::*;

  // Knobs, percentages are the chance per cycle
  int unsigned     rd_latency = 200;
  int unsigned     wr_latency = 20;
  int unsigned     ar_stall_pct = 0;
  int unsigned     aw_stall_pct = 0;
  int unsigned     w_stall_pct = 0;
  int unsigned     r_gap_pct = 0;
  int unsigned     b_gap_pct = 0;
  bit              reorder = 1'b0;
  bit              interleave = 1'b0;

  // Bandwidth counters, reads that start in bw_regions count as data reads
  longint unsigned bw_first_ar = 0;
  longint unsigned bw_last_r = 0;
  longint unsigned bw_beats = 0;
  bit              bw_started = 1'b0;

  // Statistics
  longint unsigned cycle = 0;
  longint unsigned rd_beats = 0;
  longint unsigned rd_bursts = 0;
  longint unsigned wr_bursts = 0;
  int unsigned     rd_outstanding = 0;
  longint unsigned w_ahead = 0;
  longint unsigned w_ahead_no_aw = 0;
  int unsigned     wr_outstanding = 0;

  typedef struct {
    longint unsigned seq;
    bit [5:0]        id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    bit [1:0]        resp;
    longint unsigned due;
    bit              data;
  } rd_burst_t;

  typedef struct {
    bit [5:0]        id;
    longint unsigned addr;
    int unsigned     len;
    bit              forced;
  } aw_burst_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0]  strb;
    bit         last;
  } w_beat_t;

  typedef struct {
    longint unsigned seq;
    bit [5:0]        id;
    bit [1:0]        resp;
    longint unsigned due;
  } b_resp_t;

  rd_burst_t                      rd_q              [$];
  aw_burst_t                      aw_q              [$];
  w_beat_t                        w_q               [$];
  b_resp_t                        b_q               [$];
  longint unsigned                rd_seq;
  longint unsigned                b_seq;
  longint unsigned                r_cur;
  bit                             r_busy;
  longint unsigned                b_cur;
  int unsigned                    w_beat;
  bit                       [1:0] w_resp;

  // Write fault by order. The fail_nth AW (from 1) whose address lies in
  // fail_regions answers fail_resp. fail_count counts those AWs whether or
  // not a fault is armed.
  omq_ref_pkg::omq_region_t       fail_regions      [$];
  int unsigned                    fail_nth = 0;
  bit                       [1:0] fail_resp = 2'b10;
  int unsigned                    fail_count = 0;

  function automatic void fail_arm(input int unsigned nth, input bit [1:0] resp);
    fail_nth   = nth;
    fail_resp  = resp;
    fail_count = 0;
  endfunction

  function automatic bit chance(input int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // Static burst attributes
  function automatic void check_burst(
      input string ch, input longint unsigned addr, input int unsigned len, input bit [2:0] size,
      input bit [1:0] burst, input bit [3:0] cache, input bit [2:0] prot);
    if (size != 3'd5) tb_error($sformatf("AXI %s size %0d, expected 5", ch, size));
    if (burst != 2'b01) tb_error($sformatf("AXI %s burst type %0d, expected INCR", ch, burst));
    if (cache != 4'b0011) tb_error($sformatf("AXI %s cache %b, expected 0011", ch, cache));
    if (prot != 3'b000) tb_error($sformatf("AXI %s prot %b, expected 000", ch, prot));
    if (len > 3) tb_error($sformatf("AXI %s len %0d above 3", ch, len));
    if (addr[4:0] != 0) tb_error($sformatf("AXI %s address 0x%0h not 32-byte aligned", ch, addr));
    if ((addr >> 7) != ((addr + (len + 1) * 32 - 1) >> 7))
      tb_error($sformatf("AXI %s burst at 0x%0h len %0d crosses a 128-byte block", ch, addr, len));
  endfunction

  // Read side
  function automatic int rd_find(input longint unsigned seq);
    foreach (rd_q[i]) if (rd_q[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic bit rd_eligible(input int idx);
    if (rd_q[idx].due > cycle) return 1'b0;
    for (int i = 0; i < idx; i++) if (rd_q[i].id == rd_q[idx].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int rd_pick();
    int candidates[$];
    foreach (rd_q[i]) if (rd_eligible(i)) candidates.push_back(i);
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int                      idx;
    bit              [255:0] word;
    longint unsigned         beat_addr;
    if (!rst_n) begin
      rd_q.delete();
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
      m_axi_rid     <= '0;
      m_axi_rdata   <= '0;
      m_axi_rresp   <= '0;
      m_axi_rlast   <= 1'b0;
      rd_outstanding = 0;
      r_busy         = 1'b0;
    end else begin
      cycle++;

      // Beat accepted
      if (m_axi_rvalid && m_axi_rready) begin
        idx = rd_find(r_cur);
        rd_beats++;
        if (rd_q[idx].data) begin
          bw_beats++;
          bw_last_r = cycle;
        end
        rd_q[idx].beat++;
        if (rd_q[idx].beat > rd_q[idx].len) begin
          rd_q.delete(idx);
          rd_outstanding--;
          r_busy = 1'b0;
        end else if (interleave) begin
          r_busy = 1'b0;
        end
      end

      // Address accepted
      if (m_axi_arvalid && m_axi_arready) begin
        rd_burst_t burst;
        check_burst("AR", m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
                    m_axi_arprot);
        foreach (rd_q[i])
        if (rd_q[i].id == m_axi_arid)
          tb_error($sformatf("AXI AR id %0d reused while a read with it is outstanding", m_axi_arid
                   ));
        burst.seq  = rd_seq++;
        burst.id   = m_axi_arid;
        burst.addr = m_axi_araddr;
        burst.len  = m_axi_arlen;
        burst.beat = 0;
        burst.resp = err_lookup(m_axi_araddr, (m_axi_arlen + 1) * 32, 1'b0);
        burst.due  = cycle + (rd_latency > 0 ? rd_latency - 1 : 0);
        burst.data = in_regions(m_axi_araddr, bw_regions);
        if (burst.data && !bw_started) begin
          bw_started  = 1'b1;
          bw_first_ar = cycle;
        end
        rd_q.push_back(burst);
        rd_bursts++;
        rd_outstanding++;
      end

      // Next beat
      if (!m_axi_rvalid || m_axi_rready) begin
        idx = -1;
        if (r_busy) idx = rd_find(r_cur);
        else begin
          idx = rd_pick();
          if (idx >= 0) begin
            r_cur  = rd_q[idx].seq;
            r_busy = 1'b1;
          end
        end
        if (idx >= 0 && !chance(r_gap_pct)) begin
          beat_addr = (rd_q[idx].addr & ~64'h1f) + rd_q[idx].beat * 32;
          word      = tb_mem.exists(beat_addr >> 5) ? tb_mem[beat_addr>>5] : '0;
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= rd_q[idx].id;
          m_axi_rdata  <= word;
          m_axi_rresp  <= rd_q[idx].resp;
          m_axi_rlast  <= rd_q[idx].beat == rd_q[idx].len;
        end else begin
          m_axi_rvalid <= 1'b0;
          if (interleave) r_busy = 1'b0;
        end
      end

      m_axi_arready <= !chance(ar_stall_pct);
    end
  end

  // Write side
  function automatic int b_pick();
    int candidates[$];
    foreach (b_q[i]) begin
      bit older = 1'b0;
      if (b_q[i].due > cycle) continue;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1'b1;
      if (!older) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    if (!reorder) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int                      idx;
    longint unsigned         beat_addr;
    bit              [255:0] word;
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      w_beat         = 0;
      wr_outstanding = 0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
      m_axi_bid     <= '0;
      m_axi_bresp   <= '0;
    end else begin

      // Response accepted
      if (m_axi_bvalid && m_axi_bready) begin
        foreach (b_q[i])
        if (b_q[i].seq == b_cur) begin
          b_q.delete(i);
          break;
        end
        wr_outstanding--;
      end

      // Address and data accepted
      if (m_axi_awvalid && m_axi_awready) begin
        aw_burst_t burst;
        check_burst("AW", m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
                    m_axi_awprot);
        burst.id     = m_axi_awid;
        burst.addr   = m_axi_awaddr;
        burst.len    = m_axi_awlen;
        burst.forced = 1'b0;
        if (in_regions(m_axi_awaddr, fail_regions)) begin
          fail_count++;
          burst.forced = fail_count == fail_nth;
        end
        aw_q.push_back(burst);
        wr_bursts++;
        wr_outstanding++;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat_t beat;
        if (aw_q.size() == 0) begin
          w_ahead++;
          if (!m_axi_awvalid) w_ahead_no_aw++;
        end
        beat.data = m_axi_wdata;
        beat.strb = m_axi_wstrb;
        beat.last = m_axi_wlast;
        w_q.push_back(beat);
      end

      // Apply beats to their bursts in AW order
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        w_beat_t beat;
        beat      = w_q.pop_front();
        beat_addr = (aw_q[0].addr & ~64'h1f) + w_beat * 32;
        if (w_beat == 0)
          w_resp = aw_q[0].forced ? fail_resp : err_lookup(
            aw_q[0].addr, (aw_q[0].len + 1) * 32, 1'b1
          );
        if (beat.last != (w_beat == aw_q[0].len))
          tb_error($sformatf(
                   "AXI W beat %0d of burst 0x%0h len %0d has WLAST %0d",
                   w_beat,
                   aw_q[0].addr,
                   aw_q[0].len,
                   beat.last
                   ));
        word = tb_mem.exists(beat_addr >> 5) ? tb_mem[beat_addr>>5] : '0;
        for (int b = 0; b < 32; b++)
        if (beat.strb[b] && w_resp == 2'b00) word[b*8+:8] = beat.data[b*8+:8];
        if (w_resp == 2'b00) tb_mem[beat_addr>>5] = word;
        if (beat.strb != 0) begin
          tb_wr_log[beat_addr>>5] = (tb_wr_log.exists(beat_addr >> 5) ? tb_wr_log[beat_addr>>5] :
                                     32'h0) | beat.strb;
          tb_wr_bytes += $countones(beat.strb);
        end
        if (w_beat == aw_q[0].len) begin
          b_resp_t resp;
          resp.seq  = b_seq++;
          resp.id   = aw_q[0].id;
          resp.resp = w_resp;
          resp.due  = cycle + wr_latency;
          b_q.push_back(resp);
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (w_q.size() > 4 * 32) tb_error("AXI W beats run more than 32 bursts ahead of AW");

      // Next response
      if (!m_axi_bvalid || m_axi_bready) begin
        idx = b_pick();
        if (idx >= 0 && !chance(b_gap_pct)) begin
          b_cur = b_q[idx].seq;
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= b_q[idx].id;
          m_axi_bresp  <= b_q[idx].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      m_axi_awready <= !chance(aw_stall_pct);
      m_axi_wready  <= !chance(w_stall_pct);
    end
  end

  // Handshake stability
  logic [ 73:0] ar_hold;
  logic [ 73:0] aw_hold;
  logic [288:0] w_hold;
  logic         ar_wait;
  logic         aw_wait;
  logic         w_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_wait <= 1'b0;
      aw_wait <= 1'b0;
      w_wait  <= 1'b0;
    end else begin
      if (ar_wait && (!m_axi_arvalid ||
                      ar_hold != {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize,
                                  m_axi_arburst, m_axi_arcache, m_axi_arprot}))
        tb_error("AXI AR dropped or changed before ARREADY");
      if (aw_wait && (!m_axi_awvalid ||
                      aw_hold != {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                  m_axi_awburst, m_axi_awcache, m_axi_awprot}))
        tb_error("AXI AW dropped or changed before AWREADY");
      if (w_wait && (!m_axi_wvalid || w_hold != {m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
        tb_error("AXI W dropped or changed before WREADY");
      ar_wait <= m_axi_arvalid && !m_axi_arready;
      aw_wait <= m_axi_awvalid && !m_axi_awready;
      w_wait <= m_axi_wvalid && !m_axi_wready;
      ar_hold <= {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arcache,
        m_axi_arprot
      };
      aw_hold <= {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot
      };
      w_hold <= {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
    end
  end

  // Bandwidth window
  function automatic void bw_start();
    bw_started  = 1'b0;
    bw_beats    = 0;
    bw_first_ar = 0;
    bw_last_r   = 0;
  endfunction

  function automatic real bw_percent();
    if (!bw_started || bw_last_r < bw_first_ar) return 0.0;
    return 100.0 * bw_beats / (bw_last_r - bw_first_ar + 1);
  endfunction

  function automatic bit idle();
    return rd_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 &&
           !m_axi_rvalid && !m_axi_bvalid;
  endfunction

endmodule
