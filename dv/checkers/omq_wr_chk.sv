// ============================================================================
// omq_wr_chk.sv : write engine protocol and capacity checker
// ============================================================================

module omq_wr_chk (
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
  input logic         cmd_cfg_valid_i,
  input logic [  6:0] cmd_cfg_index_i,
  input logic [255:0] cmd_cfg_data_i,
  input logic         cmd_phase_start_i,
  input logic [  3:0] cmd_phase_mode_i,
  input logic         cmd_phase_keep_i,
  input logic         cmd_phase_drain_i,
  input logic         cmd_wr_flush_i,
  input logic         wr_done_o,
  input logic         wr_ack_o,
  input logic         wr_err_o,
  input logic [  7:0] wr_err_code_o,
  input logic         flt_sel_valid_i,
  input logic         flt_sel_ready_o,
  input logic [511:0] flt_sel_data_i,
  input logic [ 63:0] flt_sel_null_i,
  input logic [  7:0] flt_sel_lanes_i,
  input logic [  7:0] flt_sel_mask_i,
  input logic [ 31:0] flt_sel_row_i,
  input logic [  2:0] flt_sel_beat_i,
  input logic         flt_sel_last_beat_i,
  input logic         flt_sel_last_batch_i,
  input logic         scr_rec_valid_i,
  input logic         scr_rec_ready_o,
  input logic [255:0] scr_rec_data_i,
  input logic [ 47:0] scr_rec_base_i,
  input logic         prt_wr_valid_i,
  input logic         prt_wr_ready_o,
  input logic [  5:0] prt_wr_stream_i,
  input logic [ 40:0] prt_wr_block_i,
  input logic [  1:0] prt_wr_beat_i,
  input logic [255:0] prt_wr_data_i,
  input logic         cmd_cmpl_valid_i,
  input logic         cmd_cmpl_ready_o,
  input logic [ 47:0] cmd_cmpl_addr_i,
  input logic [255:0] cmd_cmpl_data_i,
  input logic         wr_cmpl_done_o,
  input logic [  1:0] wr_cmpl_resp_o,
  input logic [ 47:0] wr_rows_out_o
);

  // The unit is not clocked during reset, so the first edge after it has no
  // history for $past and $stable
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  localparam int MAX_BURSTS = 32;
  localparam int MAX_LEN = 3;
  localparam int STREAMS = 17;
  localparam logic [7:0] OP_FILTER = 8'h01;
  localparam logic [7:0] OP_SORT = 8'h04;
  localparam logic [3:0] MODE_RUN_GEN = 4'd8;
  localparam logic [3:0] MODE_MERGE = 4'd9;
  localparam logic [3:0] MODE_SCATTER = 4'd5;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic rec_hs;
  logic scr_hs;
  logic prt_hs;

  assign aw_hs  = m_axi_awvalid && m_axi_awready;
  assign w_hs   = m_axi_wvalid && m_axi_wready;
  assign b_hs   = m_axi_bvalid && m_axi_bready;
  assign rec_hs = cmd_cmpl_valid_i && cmd_cmpl_ready_o;
  assign scr_hs = scr_rec_valid_i && scr_rec_ready_o;
  assign prt_hs = prt_wr_valid_i && prt_wr_ready_o;

  // ==========================================================================
  // Channel rules
  // ==========================================================================

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("omq_wr_chk: AW changed or dropped before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("omq_wr_chk: W changed or dropped before WREADY");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    m_axi_awvalid |-> (m_axi_awlen <= MAX_LEN) && (m_axi_awsize == 3'd5) &&
      (m_axi_awburst == 2'b01) && (m_axi_awcache == 4'b0011) && (m_axi_awprot == 3'b000) &&
      (m_axi_awaddr[4:0] == 5'd0) && ({1'b0, m_axi_awaddr[6:5]} + m_axi_awlen[2:0] <= 3'd3))
  else $error("omq_wr_chk: AW burst fields out of range or crossing a 128-byte block");

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) m_axi_bready)
  else $error("omq_wr_chk: BREADY low");

  // The hold rule of flt_sel is checked in omq_flt_chk, which sees the flush
  // that may end the stream without a transfer

  a_sel_mask :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    flt_sel_valid_i |-> ((flt_sel_mask_i & ~flt_sel_lanes_i) == 8'd0))
  else $error("omq_wr_chk: flt_sel_mask selects a lane without a row");

  // The record data may change before the handshake, the address may not
  a_cmpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    cmd_cmpl_valid_i && !cmd_cmpl_ready_o |=> cmd_cmpl_valid_i && $stable(
      cmd_cmpl_addr_i
  ))
  else $error("omq_wr_chk: completion record address changed or valid dropped before ready");

  a_cmpl_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) cmd_cmpl_ready_o |-> cmd_cmpl_valid_i)
  else $error("omq_wr_chk: cmd_cmpl_ready without a record");

  // ==========================================================================
  // Outstanding bursts and IDs
  // ==========================================================================

  int         outstanding;
  int         id_count        [64];
  logic       b_known;
  logic       rec_next_aw;
  int         rec_outstanding;
  logic [5:0] rec_id;
  logic       rec_id_valid;

  assign b_known = (id_count[m_axi_bid] != 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding     <= 0;
      rec_next_aw     <= 1'b0;
      rec_outstanding <= 0;
      rec_id_valid    <= 1'b0;
      for (int id = 0; id < 64; id++) id_count[id] <= 0;
    end else begin
      outstanding <= outstanding + int'(aw_hs) - int'(b_hs);
      if (aw_hs && !b_hs) id_count[m_axi_awid] <= id_count[m_axi_awid] + 1;
      if (b_hs && !aw_hs) id_count[m_axi_bid] <= id_count[m_axi_bid] - 1;
      if (aw_hs && b_hs) begin
        if (m_axi_awid != m_axi_bid) begin
          id_count[m_axi_awid] <= id_count[m_axi_awid] + 1;
          id_count[m_axi_bid]  <= id_count[m_axi_bid] - 1;
        end
      end
      if (rec_hs) rec_next_aw <= 1'b1;
      if (aw_hs && rec_next_aw) begin
        rec_next_aw <= 1'b0;
        rec_id <= m_axi_awid;
        rec_id_valid <= 1'b1;
        rec_outstanding <= rec_outstanding + 1 - int'(b_hs && rec_id_valid && (m_axi_bid == rec_id));
      end else if (b_hs && rec_id_valid && (m_axi_bid == rec_id) && (rec_outstanding > 0)) begin
        rec_outstanding <= rec_outstanding - 1;
      end
    end
  end

  a_max_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) outstanding <= MAX_BURSTS)
  else $error("omq_wr_chk: more than %0d write bursts outstanding", MAX_BURSTS);

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) m_axi_bvalid |-> b_known)
  else $error("omq_wr_chk: B response for ID %0d with no burst outstanding", m_axi_bid);

  // The record AW is the first AW at or after the record handshake
  a_rec_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rec_hs |-> !m_axi_awvalid || m_axi_awready)
  else $error("omq_wr_chk: record accepted while another AW waits");

  // ==========================================================================
  // W beats of each AW and capacity
  // ==========================================================================

  typedef struct {
    logic [47:0] addr;
    int          len;
  } aw_entry_t;

  typedef struct {
    int           beats;
    logic [31:0]  strb[4];
    logic [255:0] data[4];
  } w_entry_t;

  aw_entry_t        aw_queue [      $];
  w_entry_t         w_queue  [      $];
  w_entry_t         w_cur;

  // Capacity limits of the FILTER streams, taken from the configuration
  logic      [47:0] lim_base [STREAMS];
  logic      [47:0] lim_end  [STREAMS];
  logic             lim_used [STREAMS];
  logic      [31:0] capacity;
  logic      [63:0] col_type;
  logic      [ 7:0] ncols;
  logic      [ 7:0] opcode;

  function automatic int type_width(logic [3:0] code);
    case (code)
      4'd0:             return 1;
      4'd1:             return 2;
      4'd2, 4'd4, 4'd7: return 4;
      default:          return 8;
    endcase
  endfunction

  always @(posedge clk) begin
    if (cmd_cfg_valid_i && (cmd_cfg_index_i == 7'd0)) begin
      ncols       <= cmd_cfg_data_i[7:0];
      capacity    <= cmd_cfg_data_i[63:32];
      col_type    <= cmd_cfg_data_i[191:128];
      lim_base[0] <= cmd_cfg_data_i[111:64];
    end
    if (cmd_cfg_valid_i && (cmd_cfg_index_i >= 7'd1) && (cmd_cfg_index_i <= 7'd8)) begin
      lim_base[cmd_cfg_index_i]   <= cmd_cfg_data_i[175:128];
      lim_base[cmd_cfg_index_i+8] <= cmd_cfg_data_i[239:192];
    end
    if (cmd_cfg_valid_i && (cmd_cfg_index_i == 7'd64)) begin
      opcode <= cmd_cfg_data_i[7:0];
    end
    if (cmd_cfg_valid_i && (cmd_cfg_index_i == 7'd65)) begin
      lim_used[0] <= (opcode == OP_FILTER) || (opcode == OP_SORT);
      lim_end[0]  <= lim_base[0] + 48'(capacity) * 4;
      for (int col = 0; col < 8; col++) begin
        logic in_job;
        in_job = (col < ncols) && (opcode == OP_FILTER) && col_type[col*8+5];
        lim_used[1+col] <= in_job;
        lim_end[1+col]  <= lim_base[1+col] + 48'(capacity) * type_width(col_type[col*8+:4]);
        lim_used[9+col] <= in_job && col_type[col*8+4];
        lim_end[9+col]  <= lim_base[9+col] + (48'(capacity) + 7) / 8;
      end
    end
  end

  // Bytes from the end of a stream's capacity to the end of its 128-byte
  // block belong to no other region, so no write may enable them.
  function automatic logic past_capacity(logic [47:0] addr);
    for (int s = 0; s < STREAMS; s++) begin
      if (lim_used[s] && (addr >= lim_end[s]) && (addr < ((lim_end[s] + 48'd127) & ~48'd127)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      w_cur.beats = 0;
    end else begin
      if (aw_hs) aw_queue.push_back('{addr: m_axi_awaddr, len: int'(m_axi_awlen)});
      if (w_hs) begin
        if (w_cur.beats < 4) begin
          w_cur.strb[w_cur.beats] = m_axi_wstrb;
          w_cur.data[w_cur.beats] = m_axi_wdata;
        end
        w_cur.beats++;
        a_w_burst_long :
        assert (w_cur.beats <= MAX_LEN + 1)
        else $error("omq_wr_chk: W burst longer than four beats");
        if (m_axi_wlast) begin
          w_queue.push_back(w_cur);
          w_cur.beats = 0;
        end
      end
      while ((aw_queue.size() > 0) && (w_queue.size() > 0)) begin
        aw_entry_t aw;
        w_entry_t  wb;
        aw = aw_queue.pop_front();
        wb = w_queue.pop_front();
        a_w_count :
        assert (wb.beats == aw.len + 1)
        else
          $error("omq_wr_chk: AW at %h has AWLEN %0d but %0d W beats", aw.addr, aw.len, wb.beats);
        prt_burst(aw.addr, wb);
        for (int beat = 0; beat < wb.beats && beat < 4; beat++) begin
          scr_beat(aw.addr + 48'(beat * 32), wb.strb[beat], wb.data[beat]);
          for (int lane = 0; lane < 32; lane++) begin
            if (wb.strb[beat][lane]) begin
              a_capacity :
              assert (!past_capacity(aw.addr + 48'(beat * 32 + lane)))
              else
                $error(
                    "omq_wr_chk: byte %h written past the stream capacity",
                    aw.addr + 48'(beat * 32 + lane)
                );
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Scratch records
  // ==========================================================================

  // Record k of a phase must reach base + 32 x k whole and exactly once.
  // Every other beat between the base and the end of the last slot of the
  // phase would be a write past the phase end.
  logic [255:0] scr_expect[logic [47:0]];
  logic [ 47:0] scr_base;
  logic [ 47:0] scr_next;
  logic         scr_seen;

  task automatic scr_beat(logic [47:0] addr, logic [31:0] strb, logic [255:0] data);
    if (!scr_seen || (addr < scr_base) || (addr >= ((scr_next + 48'd127) & ~48'd127))) return;
    if (!scr_expect.exists(addr)) begin
      a_scr_past_end :
      assert (strb == 32'd0)
      else $error("omq_wr_chk: scratch beat at %h has no record", addr);
      return;
    end
    a_scr_beat :
    assert ((strb == 32'hffff_ffff) && (data == scr_expect[addr]))
    else
      $error("omq_wr_chk: scratch record at %h written with strobes %h or wrong data", addr, strb);
    scr_expect.delete(addr);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_seen = 1'b0;
      scr_expect.delete();
    end else begin
      if (cmd_phase_start_i) begin
        scr_seen = 1'b0;
        scr_expect.delete();
      end
      if (scr_hs) begin
        if (!scr_seen) begin
          scr_base = scr_rec_base_i;
          scr_next = scr_rec_base_i;
          scr_seen = 1'b1;
        end
        scr_expect[scr_next] = scr_rec_data_i;
        scr_next             = scr_next + 48'd32;
      end
    end
  end

  // A flush, which omq_wr does not see, may drop valid, so only the fields
  // are checked here while valid stays high
  a_scr_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    scr_rec_valid_i && !scr_rec_ready_o |=> !scr_rec_valid_i || $stable(
      {scr_rec_data_i, scr_rec_base_i}
  ))
  else $error("omq_wr_chk: scratch record changed while waiting");

  a_scr_base :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    scr_hs |-> (scr_rec_base_i[6:0] == 7'd0) && (!scr_seen || (scr_rec_base_i == scr_base)))
  else $error("omq_wr_chk: scratch base %h unaligned or changed in the phase", scr_rec_base_i);

  a_scr_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    scr_rec_ready_o |-> (opcode == OP_SORT) && (cmd_phase_mode_i inside {MODE_RUN_GEN, MODE_MERGE}))
  else $error("omq_wr_chk: scratch port ready outside a sort phase");

  // ==========================================================================
  // Partition beats
  // ==========================================================================

  // Every beat taken on the partition port must leave in a burst that starts
  // at beat 0 of its block, with full strobes, its own data and exactly once.
  // Strobes on a beat of such a block that was never taken are a write of
  // stale buffer contents.
  typedef struct {
    logic [3:0]   mask;
    logic [255:0] data[4];
  } prt_block_t;

  prt_block_t        prt_blocks  [logic [40:0]];
  logic       [47:0] prt_next    [64];
  logic       [63:0] prt_started;

  task automatic prt_burst(logic [47:0] addr, w_entry_t wb);
    logic [40:0] block;
    block = addr[47:7];
    if (!prt_blocks.exists(block)) return;
    a_prt_burst_start :
    assert (addr[6:0] == 7'd0)
    else $error("omq_wr_chk: partition burst at %h does not start at beat 0 of its block", addr);
    for (int beat = 0; beat < wb.beats && beat < 4; beat++) begin
      int slot;
      slot = int'(addr[6:5]) + beat;
      if (wb.strb[beat] == 32'd0) continue;
      a_prt_burst_beat :
      assert ((slot < 4) && prt_blocks[block].mask[slot] && (wb.strb[beat] == 32'hffff_ffff) &&
              (wb.data[beat] == prt_blocks[block].data[slot]))
      else
        $error(
            "omq_wr_chk: partition burst beat at %h with strobes %h was not taken or has wrong data",
            addr + 48'(beat * 32),
            wb.strb[beat]
        );
      if (slot < 4) prt_blocks[block].mask[slot] = 1'b0;
    end
    if (prt_blocks[block].mask == 4'd0) prt_blocks.delete(block);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prt_blocks.delete();
      prt_started = 64'd0;
    end else begin
      if (cmd_phase_start_i || wr_ack_o) begin
        prt_blocks.delete();
        prt_started = 64'd0;
      end
      if (prt_hs) begin
        logic [47:0] addr;
        addr = {prt_wr_block_i, prt_wr_beat_i, 5'd0};
        a_prt_order :
        assert (prt_started[prt_wr_stream_i] ? (addr == prt_next[prt_wr_stream_i]) :
                                               (prt_wr_beat_i == 2'd0))
        else
          $error(
              "omq_wr_chk: partition stream %0d beat at %h does not follow its last beat",
              prt_wr_stream_i,
              addr
          );
        a_prt_once :
        assert (!(prt_blocks.exists(
            prt_wr_block_i
        ) && prt_blocks[prt_wr_block_i].mask[prt_wr_beat_i]))
        else $error("omq_wr_chk: partition beat at %h taken twice", addr);
        if (!prt_blocks.exists(prt_wr_block_i))
          prt_blocks[prt_wr_block_i] = '{mask: 4'd0, data: '{default: '0}};
        prt_blocks[prt_wr_block_i].mask[prt_wr_beat_i] = 1'b1;
        prt_blocks[prt_wr_block_i].data[prt_wr_beat_i] = prt_wr_data_i;
        prt_started[prt_wr_stream_i]                   = 1'b1;
        prt_next[prt_wr_stream_i]                      = addr + 48'd32;
      end
    end
  end

  // As on the scratch port, a flush may drop valid without a transfer
  a_prt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    prt_wr_valid_i && !prt_wr_ready_o |=> !prt_wr_valid_i || $stable(
      {prt_wr_stream_i, prt_wr_block_i, prt_wr_beat_i, prt_wr_data_i}
  ))
  else $error("omq_wr_chk: partition beat changed while waiting");

  a_prt_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    prt_wr_ready_o |-> (cmd_phase_mode_i == MODE_SCATTER))
  else $error("omq_wr_chk: partition port ready outside SCATTER");

  // ==========================================================================
  // Phase end
  // ==========================================================================

  logic drain_seen;
  logic in_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_seen <= 1'b0;
      in_phase   <= 1'b0;
    end else begin
      if (cmd_phase_start_i) begin
        drain_seen <= 1'b0;
        in_phase   <= 1'b1;
      end
      if (cmd_phase_drain_i) drain_seen <= 1'b1;
      if (wr_done_o || wr_ack_o) in_phase <= 1'b0;
    end
  end

  a_scr_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    scr_rec_ready_o |-> in_phase && !drain_seen && !cmd_phase_start_i)
  else $error("omq_wr_chk: scratch port ready after the drain or outside a phase");

  a_prt_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    prt_wr_ready_o |-> in_phase && !drain_seen && !cmd_phase_start_i)
  else $error("omq_wr_chk: partition port ready after the drain or outside a phase");

  a_prt_all_written :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) wr_done_o |-> prt_blocks.size() == 0)
  else
    $error(
        "omq_wr_chk: phase done with partition beats of %0d blocks not written", prt_blocks.size()
    );

  a_scr_before_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) scr_hs |-> !cmd_phase_drain_i)
  else $error("omq_wr_chk: scratch record taken with the drain");

  a_scr_all_written :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) wr_done_o |-> scr_expect.size() == 0)
  else $error("omq_wr_chk: phase done with %0d scratch records not written", scr_expect.size());

  a_done_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) wr_done_o |-> drain_seen && in_phase)
  else $error("omq_wr_chk: done without a drain in the phase");

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    wr_done_o |-> (outstanding == rec_outstanding) && !m_axi_awvalid)
  else $error("omq_wr_chk: done with data bursts outstanding");

  a_ack_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    wr_ack_o |-> (outstanding == rec_outstanding) && !m_axi_awvalid && !m_axi_wvalid)
  else $error("omq_wr_chk: flush ack with bursts outstanding");

  // An error of the phase, from omq_wr or from the B response of a data
  // burst, ends the phase through the flush, never with done
  logic phase_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_err <= 1'b0;
    else if (cmd_phase_start_i) phase_err <= 1'b0;
    else if (wr_err_o || (m_axi_bvalid && m_axi_bready && !m_axi_bid[5] && m_axi_bresp != 2'b00))
      phase_err <= 1'b1;
  end

  a_done_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    wr_done_o |-> !phase_err && !wr_err_o)
  else $error("omq_wr_chk: done after an error of the phase");

  a_err_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) wr_err_o |-> in_phase)
  else $error("omq_wr_chk: error outside a phase");

  a_done_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) !(wr_done_o && wr_ack_o))
  else $error("omq_wr_chk: done and ack together");

  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    wr_err_o |-> (wr_err_code_o inside {8'h0E, 8'h0F, 8'h10}))
  else $error("omq_wr_chk: unexpected error code %h", wr_err_code_o);

endmodule
