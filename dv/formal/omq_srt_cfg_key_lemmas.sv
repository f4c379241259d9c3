// ============================================================================
// omq_srt_cfg_key_lemmas.sv : induction lemmas of the m45 miter
// ============================================================================

// Bound into omq_srt_cfg_miter for the m45 proof only. The lemmas are
// asserted, not assumed, so the same run proves them, and with them the
// miter's assertion closes by induction at depth 2.

module omq_srt_cfg_key_lemmas (
  input logic [293:0] gold_out,
  input logic [293:0] gate_out
);

  localparam logic [6:0] AFTER_OPER = 7'd31;
  localparam logic [6:0] DESC_LO = 7'd64;
  localparam logic [6:0] DESC_HI = 7'd65;

  logic       configured;
  logic [6:0] next_index;
  logic       key_col_loaded;
  logic       stage_loaded;
  logic       out_loaded;

  // Configuration progress since reset
  assign configured = u_protocol.configured_q;
  assign next_index = u_protocol.next_index_q;
  assign key_col_loaded = configured || (next_index == AFTER_OPER) || (next_index == DESC_LO) ||
                          (next_index == DESC_HI);
  assign stage_loaded = configured || (next_index == DESC_LO) || (next_index == DESC_HI);
  assign out_loaded = configured || (next_index == DESC_HI);

  // Protocol state
  always @(*) begin
    assert ((next_index <= AFTER_OPER) || (next_index == DESC_LO) || (next_index == DESC_HI));
    assert (!u_protocol.started_q || configured);
  end

  // Registers the mutated one never reaches
  always @(*) begin
    assert ({u_gold.cfg_ncols_q,
             u_gold.cfg_types_q,
             u_gold.cfg_nullable_q,
             u_gold.cfg_keys_q,
             u_gold.cfg_key_desc_q,
             u_gold.cfg_key_nfirst_q,
             u_gold.cfg_topn_q,
             u_gold.cfg_rows_a_q,
             u_gold.cfg_scratch_addr_q,
             u_gold.cfg_key_used_s1,
             u_gold.cfg_rows_quads_s1,
             u_gold.cfg_topn_quads_s1,
             u_gold.cfg_topn_zero_s1} ==
            {u_gate.cfg_ncols_q,
             u_gate.cfg_types_q,
             u_gate.cfg_nullable_q,
             u_gate.cfg_keys_q,
             u_gate.cfg_key_desc_q,
             u_gate.cfg_key_nfirst_q,
             u_gate.cfg_topn_q,
             u_gate.cfg_rows_a_q,
             u_gate.cfg_scratch_addr_q,
             u_gate.cfg_key_used_s1,
             u_gate.cfg_rows_quads_s1,
             u_gate.cfg_topn_quads_s1,
             u_gate.cfg_topn_zero_s1});
  end

  // Key columns and their stages, once loaded
  always @(*) begin
    if (key_col_loaded) begin
      assert (u_gold.cfg_key_col_q == u_gate.cfg_key_col_q);
    end
    if (stage_loaded) begin
      assert ({u_gold.cfg_key_type_s1,
               u_gold.cfg_key_bytes_s1,
               u_gold.cfg_key_nullable_s1,
               u_gold.cfg_key_beat_s1,
               u_gold.cfg_key_slot_s1} ==
              {u_gate.cfg_key_type_s1,
               u_gate.cfg_key_bytes_s1,
               u_gate.cfg_key_nullable_s1,
               u_gate.cfg_key_beat_s1,
               u_gate.cfg_key_slot_s1});
    end
    if (out_loaded) begin
      assert (gold_out == gate_out);
    end
  end

endmodule

bind omq_srt_cfg_miter omq_srt_cfg_key_lemmas u_lemmas (
  .gold_out(gold_out),
  .gate_out(gate_out)
);
