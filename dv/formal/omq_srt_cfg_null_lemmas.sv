// ============================================================================
// omq_srt_cfg_null_lemmas.sv : induction lemmas of the m44 miter
// ============================================================================

// Bound into omq_srt_cfg_miter for the m44 proof only. The lemmas are
// asserted, not assumed, so the same run proves them, and with them the
// miter's assertion closes by induction at depth 2.

module omq_srt_cfg_null_lemmas (
  input logic [293:0] gold_out,
  input logic [293:0] gate_out
);

  localparam logic [6:0] LAST_SECTION = 7'd31;
  localparam logic [6:0] DESC_LO = 7'd64;
  localparam logic [6:0] DESC_HI = 7'd65;

  logic       configured;
  logic [6:0] next_index;
  logic       nullable_loaded;
  logic       stage_loaded;
  logic       out_loaded;

  // Configuration progress since reset
  assign configured      = u_protocol.configured_q;
  assign next_index      = u_protocol.next_index_q;
  assign nullable_loaded = configured || (next_index != 7'd0);
  assign stage_loaded    = configured || (next_index > 7'd1);
  assign out_loaded      = configured || (next_index > 7'd2);

  // Protocol state
  always @(*) begin
    assert ((next_index <= LAST_SECTION) || (next_index == DESC_LO) || (next_index == DESC_HI));
    assert (!u_protocol.started_q || configured);
  end

  // Registers the mutated one never reaches
  always @(*) begin
    assert ({u_gold.cfg_ncols_q,
             u_gold.cfg_types_q,
             u_gold.cfg_keys_q,
             u_gold.cfg_key_col_q,
             u_gold.cfg_key_desc_q,
             u_gold.cfg_key_nfirst_q,
             u_gold.cfg_topn_q,
             u_gold.cfg_rows_a_q,
             u_gold.cfg_scratch_addr_q,
             u_gold.cfg_key_type_s1,
             u_gold.cfg_key_bytes_s1,
             u_gold.cfg_key_used_s1,
             u_gold.cfg_key_beat_s1,
             u_gold.cfg_key_slot_s1,
             u_gold.cfg_rows_quads_s1,
             u_gold.cfg_topn_quads_s1,
             u_gold.cfg_topn_zero_s1} ==
            {u_gate.cfg_ncols_q,
             u_gate.cfg_types_q,
             u_gate.cfg_keys_q,
             u_gate.cfg_key_col_q,
             u_gate.cfg_key_desc_q,
             u_gate.cfg_key_nfirst_q,
             u_gate.cfg_topn_q,
             u_gate.cfg_rows_a_q,
             u_gate.cfg_scratch_addr_q,
             u_gate.cfg_key_type_s1,
             u_gate.cfg_key_bytes_s1,
             u_gate.cfg_key_used_s1,
             u_gate.cfg_key_beat_s1,
             u_gate.cfg_key_slot_s1,
             u_gate.cfg_rows_quads_s1,
             u_gate.cfg_topn_quads_s1,
             u_gate.cfg_topn_zero_s1});
  end

  // Nullable flags and their stages, once loaded
  always @(*) begin
    if (nullable_loaded) begin
      assert (u_gold.cfg_nullable_q == u_gate.cfg_nullable_q);
    end
    if (stage_loaded) begin
      assert (u_gold.cfg_key_nullable_s1 == u_gate.cfg_key_nullable_s1);
    end
    if (out_loaded) begin
      assert (gold_out == gate_out);
    end
  end

endmodule

bind omq_srt_cfg_miter omq_srt_cfg_null_lemmas u_lemmas (
  .gold_out(gold_out),
  .gate_out(gate_out)
);
