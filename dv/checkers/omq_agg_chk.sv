// ============================================================================
// omq_agg_chk.sv : group updates follow row arrival order
// ============================================================================

// Rule counts and activity of every bound instance, so that a bench can
// score a planted violation and see that the checker ran.
package omq_agg_chk_pkg;
  bit quiet = 1'b0;
  int caught[string];
  longint rows = 0;
  longint writes = 0;
  longint groups_closed = 0;
endpackage

module omq_agg_chk #(
  parameter bit SELFTEST = 1'b0
) (
  input logic          clk,
  input logic          rst_n,
  input logic          cmd_cfg_valid_i,
  input logic [   6:0] cmd_cfg_index_i,
  input logic [ 255:0] cmd_cfg_data_i,
  input logic          cmd_phase_start_i,
  input logic [   3:0] cmd_phase_mode_i,
  input logic          cmd_phase_flush_i,
  input logic          agg_done_o,
  input logic          hsh_key_valid_i,
  input logic [   1:0] hsh_key_lanes_i,
  input logic [ 255:0] hsh_key_data_i,
  input logic [   7:0] hsh_key_null_i,
  input logic [ 383:0] hsh_key_agg_i,
  input logic [   5:0] hsh_key_agg_null_i,
  input logic          agg_key_ready_o,
  input logic [   3:0] agg_req_valid_o,
  input logic [   3:0] agg_req_write_o,
  input logic [   3:0] agg_req_pair_o,
  input logic [  55:0] agg_req_entry_o,
  input logic [2047:0] agg_req_wdata_o,
  input logic [   3:0] tbl_req_ready_i
);

  `include "omq_cfg.vh"
  `include "omq_job.vh"
  `include "omq_stream.vh"
  `include "omq_tbl.vh"

  localparam int GROUP_W = OMQ_KEY_NULL_W + OMQ_KEY_W;
  localparam int ACC_W = OMQ_AGG_ACC_W;

  typedef struct packed {
    logic [OMQ_MAX_AGGS-1:0]           nulls;
    logic [OMQ_MAX_AGGS*OMQ_AGG_W-1:0] values;
  } row_t;

  typedef struct packed {
    logic [OMQ_MAX_AGGS-1:0]       seen;
    logic [OMQ_MAX_AGGS*ACC_W-1:0] acc;
  } state_t;

  int fail_count = 0;
  int caught           [string];

  // A bench may run the design from its random initial state before the
  // first reset, so nothing is tracked until a reset has been seen.
  bit chk_armed = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_armed <= 1'b1;
  end

  // With SELFTEST set, or the package's quiet flag, a violation is counted
  // and printed without $error so that a negative test can pass.
  task automatic report(input string rule, input string detail);
    if (!chk_armed && !SELFTEST) return;
    fail_count++;
    caught[rule]++;
    if (!SELFTEST) omq_agg_chk_pkg::caught[rule]++;
    if (SELFTEST || omq_agg_chk_pkg::quiet) $display("[%0t] %m caught %s: %s", $time, rule, detail);
    else $error("%m: %s: %s", rule, detail);
  endtask

  // ==========================================================================
  // Configuration and phase
  // ==========================================================================

  int                   chk_naggs = 0;
  logic   [        2:0] chk_func             [OMQ_MAX_AGGS];
  bit                   chk_aggregate = 1'b0;

  // ==========================================================================
  // Group scoreboard
  // ==========================================================================

  int                   group_of             [logic          [GROUP_W-1:0]];
  logic   [GROUP_W-1:0] group_key            [           $];
  row_t                 group_rows           [           $]                 [$];
  int                   base_len             [           $];
  state_t               base_state           [           $];
  bit                   written              [           $];
  state_t               last_state           [           $];
  int                   slot_of              [           $];
  int                   slot_owner           [int];

  task automatic clear_groups();
    group_of.delete();
    group_key.delete();
    group_rows.delete();
    base_len.delete();
    base_state.delete();
    written.delete();
    last_state.delete();
    slot_of.delete();
    slot_owner.delete();
  endtask

  function automatic logic [ACC_W-1:0] acc_of(input state_t state, input int agg);
    return state.acc[agg*ACC_W+:ACC_W];
  endfunction

  function automatic state_t fold(input state_t state, input row_t row);
    state_t             next;
    logic   [ACC_W-1:0] acc;
    logic   [ACC_W-1:0] value;
    bit                 is_null;
    next = state;
    for (int agg = 0; agg < chk_naggs; agg++) begin
      acc = acc_of(state, agg);
      value = {
        {(ACC_W - OMQ_AGG_W) {row.values[agg*OMQ_AGG_W+OMQ_AGG_W-1]}},
        row.values[agg*OMQ_AGG_W+:OMQ_AGG_W]
      };
      is_null = row.nulls[agg];
      case (chk_func[agg])
        OMQ_AGG_COUNT_STAR: acc = acc + 1;
        OMQ_AGG_COUNT: if (!is_null) acc = acc + 1;
        OMQ_AGG_SUM: if (!is_null) acc = acc + value;
        OMQ_AGG_MIN:
        if (!is_null && (!state.seen[agg] || $signed(value) < $signed(acc))) acc = value;
        OMQ_AGG_MAX:
        if (!is_null && (!state.seen[agg] || $signed(value) > $signed(acc))) acc = value;
        default: ;
      endcase
      if (!is_null) next.seen[agg] = 1'b1;
      next.acc[agg*ACC_W+:ACC_W] = acc;
    end
    return next;
  endfunction

  // A count holds no seen bit of interest, and a MIN or MAX that has seen
  // nothing holds no value of interest.
  function automatic bit same_state(input state_t a, input state_t b);
    for (int agg = 0; agg < chk_naggs; agg++) begin
      case (chk_func[agg])
        OMQ_AGG_COUNT_STAR, OMQ_AGG_COUNT: begin
          if (acc_of(a, agg) != acc_of(b, agg)) return 1'b0;
        end
        OMQ_AGG_SUM: begin
          if (a.seen[agg] != b.seen[agg] || acc_of(a, agg) != acc_of(b, agg)) return 1'b0;
        end
        default: begin
          if (a.seen[agg] != b.seen[agg]) return 1'b0;
          if (a.seen[agg] && acc_of(a, agg) != acc_of(b, agg)) return 1'b0;
        end
      endcase
    end
    return 1'b1;
  endfunction

  function automatic string state_text(input state_t state);
    string text;
    text = "";
    for (int agg = 0; agg < chk_naggs; agg++)
    text = {text, $sformatf(" a%0d=%0h/%0d", agg, acc_of(state, agg), state.seen[agg])};
    return text;
  endfunction

  task automatic take_row(input logic [GROUP_W-1:0] group, input row_t row);
    int id;
    if (!group_of.exists(group)) begin
      id              = group_key.size();
      group_of[group] = id;
      group_key.push_back(group);
      group_rows.push_back('{});
      base_len.push_back(0);
      base_state.push_back('0);
      written.push_back(1'b0);
      last_state.push_back('0);
      slot_of.push_back(-1);
    end
    id = group_of[group];
    group_rows[id].push_back(row);
    if (!SELFTEST) omq_agg_chk_pkg::rows++;
  endtask

  // Shortest prefix, not shorter than the last one matched, whose state the
  // write carries. MIN and MAX alone can match several prefixes.
  task automatic take_write(input int entry, input logic [OMQ_TBL_PAIR_W-1:0] slot);
    logic   [GROUP_W-1:0] group;
    state_t               state;
    state_t               walk;
    int                   id;
    int                   length;
    int                   found;
    group = {slot[OMQ_GRP_NULL_LO+:OMQ_KEY_NULL_W], slot[OMQ_GRP_KEY_LO+:OMQ_KEY_W]};
    state.seen = slot[OMQ_GRP_SEEN_LO+:OMQ_MAX_AGGS];
    state.acc = {
      slot[OMQ_GRP_GUARD2_LO+:OMQ_AGG_GUARD_W],
      slot[OMQ_GRP_AGG2_LO+:OMQ_AGG_W],
      slot[OMQ_GRP_GUARD1_LO+:OMQ_AGG_GUARD_W],
      slot[OMQ_GRP_AGG1_LO+:OMQ_AGG_W],
      slot[OMQ_GRP_GUARD0_LO+:OMQ_AGG_GUARD_W],
      slot[OMQ_GRP_AGG0_LO+:OMQ_AGG_W]
    };
    if (!SELFTEST) omq_agg_chk_pkg::writes++;

    if (!group_of.exists(group)) begin
      report("no_rows", $sformatf(
             "slot %04h written with key %h null %h, never on the key stream",
             entry,
             group[OMQ_KEY_W-1:0],
             group[GROUP_W-1:OMQ_KEY_W]
             ));
      return;
    end
    id = group_of[group];

    // Slot of the group
    if (slot_of[id] >= 0 && slot_of[id] != entry)
      report("two_slots", $sformatf(
             "key %h null %h written at slots %04h and %04h",
             group[OMQ_KEY_W-1:0],
             group[GROUP_W-1:OMQ_KEY_W],
             slot_of[id],
             entry
             ));
    if (slot_owner.exists(entry) && slot_owner[entry] != id)
      report("slot_reused", $sformatf("slot %04h rewritten with another key", entry));
    slot_of[id]       = entry;
    slot_owner[entry] = id;

    // Prefix search
    walk              = base_state[id];
    length            = base_len[id];
    found             = -1;
    forever begin
      if (same_state(walk, state)) begin
        found = length;
        break;
      end
      if (length == group_rows[id].size()) break;
      walk = fold(walk, group_rows[id][length]);
      length++;
    end

    if (found >= 0) begin
      base_len[id]   = found;
      base_state[id] = walk;
    end else begin
      // Shorter prefix or none at all
      walk = '0;
      for (length = 0; length < base_len[id]; length++) begin
        if (same_state(walk, state)) begin
          found = length;
          break;
        end
        walk = fold(walk, group_rows[id][length]);
      end
      if (found >= 0)
        report("prefix_back", $sformatf(
               "slot %04h key %h: write of %0d rows after one of %0d",
               entry,
               group[OMQ_KEY_W-1:0],
               found,
               base_len[id]
               ));
      else
        report("not_prefix", $sformatf(
               "slot %04h key %h: state%s is no prefix of its %0d rows",
               entry,
               group[OMQ_KEY_W-1:0],
               state_text(
                   state
               ),
               group_rows[id].size()
               ));
    end
    written[id]    = 1'b1;
    last_state[id] = state;
  endtask

  // Every group must end on a write that holds all of its rows
  task automatic close_groups();
    int lost;
    lost = 0;
    foreach (group_key[id]) begin
      state_t full;
      full = base_state[id];
      for (int length = base_len[id]; length < group_rows[id].size(); length++)
      full = fold(full, group_rows[id][length]);
      if (!written[id]) begin
        if (lost++ < 8)
          report("never_written", $sformatf(
                 "key %h null %h: %0d rows, no write",
                 group_key[id][OMQ_KEY_W-1:0],
                 group_key[id][GROUP_W-1:OMQ_KEY_W],
                 group_rows[id].size()
                 ));
      end else if (!same_state(full, last_state[id])) begin
        if (lost++ < 8)
          report("row_lost", $sformatf(
                 "key %h: last write%s, all %0d rows give%s",
                 group_key[id][OMQ_KEY_W-1:0],
                 state_text(
                     last_state[id]
                 ),
                 group_rows[id].size(),
                 state_text(
                     full
                 )
                 ));
      end
      if (!SELFTEST) omq_agg_chk_pkg::groups_closed++;
    end
  endtask

  // ==========================================================================
  // Tracking
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_groups();
      chk_aggregate = 1'b0;
    end else if (chk_armed) begin
      if (cmd_phase_flush_i) begin
        clear_groups();
        chk_aggregate = 1'b0;
      end else begin
        // Section 30
        if (cmd_cfg_valid_i && cmd_cfg_index_i == 7'(OMQ_SEC_OPER)) begin
          chk_naggs = int'(cmd_cfg_data_i[OMQ_OPER_NAGGS*8+:8]);
          if (chk_naggs > OMQ_MAX_AGGS) chk_naggs = OMQ_MAX_AGGS;
          for (int agg = 0; agg < OMQ_MAX_AGGS; agg++)
          chk_func[agg] = cmd_cfg_data_i[(OMQ_OPER_AGG0+agg)*8+:3];
        end

        if (cmd_phase_start_i) begin
          chk_aggregate = cmd_phase_mode_i == OMQ_MODE_AGGREGATE;
          if (chk_aggregate) clear_groups();
        end

        // Rows, lane 0 first
        if (hsh_key_valid_i && agg_key_ready_o) begin
          for (int lane = 0; lane < OMQ_KEY_LANES; lane++) begin
            row_t row;
            if (!hsh_key_lanes_i[lane]) continue;
            row.values = hsh_key_agg_i[lane*OMQ_MAX_AGGS*OMQ_AGG_W+:OMQ_MAX_AGGS*OMQ_AGG_W];
            row.nulls  = hsh_key_agg_null_i[lane*OMQ_MAX_AGGS+:OMQ_MAX_AGGS];
            take_row({
                     hsh_key_null_i[lane*OMQ_KEY_NULL_W+:OMQ_KEY_NULL_W],
                     hsh_key_data_i[lane*OMQ_KEY_W+:OMQ_KEY_W]
                     }, row);
          end
        end

        // Granted group writes
        if (chk_aggregate) begin
          for (int port = 0; port < OMQ_TBL_PORTS; port++) begin
            logic [OMQ_TBL_PAIR_W-1:0] slot;
            if (!(agg_req_valid_o[port] && tbl_req_ready_i[port] && agg_req_write_o[port] &&
                  agg_req_pair_o[port]))
              continue;
            slot = agg_req_wdata_o[port*OMQ_TBL_PAIR_W+:OMQ_TBL_PAIR_W];
            if (slot[OMQ_GRP_REC])
              take_write(int'(agg_req_entry_o[port*OMQ_TBL_IDX_W+:OMQ_TBL_IDX_W]), slot);
          end
        end

        // A write still in a port register at done would be missed by
        // GROUP_OUT
        if (agg_done_o && chk_aggregate && agg_req_valid_o != '0)
          report("done_pending", $sformatf("AGGREGATE done with requests %04b", agg_req_valid_o));

        if (agg_done_o && chk_aggregate) begin
          close_groups();
          chk_aggregate = 1'b0;
        end
      end
    end
  end

endmodule
