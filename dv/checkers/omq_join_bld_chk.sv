// ============================================================================
// omq_join_bld_chk.sv : build entry file and write port assertions
// ============================================================================

module omq_join_bld_chk (
  input logic          clk,
  input logic          rst_n,
  input logic          bld_mode_b_q,
  input logic [  15:0] ctx_assign_row,
  input logic [  15:0] ctx_assign_park,
  input logic [  15:0] ctx_alloc_req,
  input logic [  15:0] ctx_alloc_grant,
  input logic [   1:0] bld_alloc_take_o,
  input logic [   1:0] rq_valid_q,
  input logic [   1:0] rq_lock_q,
  input logic [   1:0] ent_wr_en,
  input logic [   7:0] ent_wr_ctx,
  input logic [ 511:0] rsp_data,
  input logic [   1:0] wq_load,
  input logic          wq_any,
  input logic [   1:0] wq_valid_q,
  input logic [   1:0] wq_grant,
  input logic [   7:0] wq_ctx_q,
  input logic [   3:0] wq_pick0,
  input logic [   3:0] wq_pick1,
  input logic [  11:0] wq_take_q,
  input logic [   1:0] wq_file_q,
  input logic [ 511:0] wq_data_q,
  input logic [   3:0] bld_req_valid_o,
  input logic [   3:0] bld_req_write_o,
  input logic [   3:0] bld_req_lock_o,
  input logic [   3:0] bld_req_unlock_o,
  input logic [  55:0] bld_req_entry_o,
  input logic [  23:0] bld_req_tag_o,
  input logic [2047:0] bld_req_wdata_o
);

  `include "omq_tbl.vh"

  localparam int CTXS = 16;
  localparam int ENT_W = 256;
  localparam int SLOT_W = 512;
  localparam int TAKE_W = OMQ_JOIN_TAKE_W;

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  // ==========================================================================
  // Shadow files
  // ==========================================================================

  // A shadow entry is fresh from its write until its context takes a new
  // row or parked entry, so a write never rebuilds an entry of an earlier row
  logic [ENT_W-1:0] shadow_q[2] [CTXS];
  logic [ CTXS-1:0] fresh_q [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q[0] <= '0;
      fresh_q[1] <= '0;
    end else begin
      for (int file = 0; file < 2; file++) begin
        fresh_q[file] <= fresh_q[file] & ~(ctx_assign_row | ctx_assign_park);
        if (ent_wr_en[file]) begin
          shadow_q[file][ent_wr_ctx[file*4+:4]] <= rsp_data[file*ENT_W+:ENT_W];
          fresh_q[file][ent_wr_ctx[file*4+:4]]  <= 1'b1;
        end
      end
    end
  end

  function automatic int take_group(input int ent_bit);
    if (ent_bit > OMQ_ENT_DIR1_MORE) return OMQ_JOIN_TAKE_REC;
    if (ent_bit == OMQ_ENT_DIR1_MORE) return OMQ_JOIN_TAKE_MORE;
    if (ent_bit >= OMQ_ENT_DIR1_VALID) return OMQ_JOIN_TAKE_DIR1;
    if (ent_bit >= OMQ_ENT_DIR0_VALID) return OMQ_JOIN_TAKE_DIR0;
    if (ent_bit >= OMQ_ENT_NEXT_VALID) return OMQ_JOIN_TAKE_NEXT;
    if (ent_bit >= OMQ_ENT_DUP_VALID) return OMQ_JOIN_TAKE_DUP;
    return OMQ_JOIN_TAKE_REC;
  endfunction

  // ==========================================================================
  // Write ports
  // ==========================================================================

  for (genvar port = 0; port < 2; port++) begin : g_port
    logic [ ENT_W-1:0] expect_wdata;
    logic [       3:0] held_ctx;
    logic [       3:0] rd_ctx;
    logic [TAKE_W-1:0] take;

    assign held_ctx = wq_ctx_q[port*4+:4];
    assign take = wq_take_q[port*TAKE_W+:TAKE_W];
    assign rd_ctx   = (wq_valid_q[port] && !wq_grant[port]) ? held_ctx : (port == 0) ? wq_pick0 : wq_pick1;

    always_comb begin
      for (int ent_bit = 0; ent_bit < ENT_W; ent_bit++) begin
        expect_wdata[ent_bit] = take[take_group(ent_bit)] ?
            shadow_q[wq_file_q[port]][held_ctx][ent_bit] : wq_data_q[port*ENT_W+ent_bit];
      end
    end

    a_wdata :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      wq_valid_q[port] |-> bld_req_wdata_o[(2+port)*SLOT_W+:ENT_W] == expect_wdata)
    else $error("omq_join_bld_chk: write data of port %0d differs from its stored entry", 2 + port);

    a_fresh :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      (wq_valid_q[port] && take != '0) |-> fresh_q[wq_file_q[port]][held_ctx])
    else $error("omq_join_bld_chk: port %0d rebuilds an entry of an earlier row", 2 + port);

    for (genvar file = 0; file < 2; file++) begin : g_file
      a_same_ctx :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
        (ent_wr_en[file] && (wq_any || (wq_valid_q[port] && !wq_grant[port]))) |->
          ent_wr_ctx[file*4+:4] != rd_ctx)
      else $error("omq_join_bld_chk: file %0d written and read at one context in a cycle", file);
    end
  end

  // omq_top ORs the request fields of the clients, so every field of a port
  // without a request must be zero
  for (genvar port = 0; port < 4; port++) begin : g_idle
    a_idle_zero :
    assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
      !bld_req_valid_o[port] |-> (!bld_req_write_o[port] && !bld_req_lock_o[port] &&
        !bld_req_unlock_o[port] && bld_req_entry_o[port*14+:14] == '0 &&
        bld_req_tag_o[port*6+:6] == '0 && bld_req_wdata_o[port*SLOT_W+:SLOT_W] == '0))
    else $error("omq_join_bld_chk: request fields on port %0d without a request", port);
  end

  // ==========================================================================
  // Allocator
  // ==========================================================================

  // The port take is gated from each context's copy of its ALLOC state, apart
  // from the grants, so the two must agree on the entries taken
  int alloc_grants;
  int alloc_takes;

  assign alloc_grants = $countones(ctx_alloc_grant);
  assign alloc_takes  = int'(bld_alloc_take_o[0]) + int'(bld_alloc_take_o[1]);

  a_alloc_take :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    bld_alloc_take_o != 2'b10 && (ctx_alloc_grant & ~ctx_alloc_req) == '0 &&
      alloc_grants == alloc_takes)
  else
    $error("omq_join_bld_chk: allocator take %b with grants %h", bld_alloc_take_o, ctx_alloc_grant);

  // ==========================================================================
  // Read ports
  // ==========================================================================

  // The home of BUILD_B must return in file 0 and every other entry in file 1
  a_b_port0_lock :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (bld_mode_b_q && rq_valid_q[0]) |-> rq_lock_q[0])
  else $error("omq_join_bld_chk: unlocked read on port 0 in BUILD_B");

  a_b_port1_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    (bld_mode_b_q && rq_valid_q[1]) |-> !rq_lock_q[1])
  else $error("omq_join_bld_chk: locking read on port 1 in BUILD_B");

endmodule
