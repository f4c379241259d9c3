// ============================================================================
// omq_srt_rec_chk.sv : record build banks and record FIFO checker
// ============================================================================

module omq_srt_rec_chk #(
  parameter int LANES = 8,
  parameter int DEPTH = 16,
  parameter int PTR_W = 4
) (
  input logic             clk,
  input logic             rst_n,
  input logic             rec_clear_i,
  input logic             rec_take,
  input logic             rec_batch_skip,
  input logic             rec_batch_close,
  input logic [      1:0] bank_full_q,
  input logic             bank_fill_q,
  input logic             bank_drain_q,
  input logic [LANES-1:0] pick_left,
  input logic             pick_advance,
  input logic             pick_two,
  input logic             pick_any_a,
  input logic             pick_release,
  input logic             pick_last,
  input logic             out_one,
  input logic [  PTR_W:0] fifo_count_q,
  input logic             rec_valid_o,
  input logic             rec_ready_i,
  input logic             rec_last_o
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  typedef struct packed {
    logic one;
    logic last;
  } slot_t;

  int    fail_count;
  slot_t expected   [$];
  slot_t head;
  int    held;
  logic  pop;

  task automatic report(input string rule);
    fail_count++;
    $error("%m: %s", rule);
  endtask

  assign pop = rec_valid_o && rec_ready_i && !rec_clear_i;

  // ==========================================================================
  // Banks
  // ==========================================================================

  // A batch with selected rows needs a free bank, or the one released now
  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    rec_take && !rec_batch_skip |->
      !bank_full_q[bank_fill_q] || (pick_release && (bank_fill_q == bank_drain_q)))
  else report("fill_free");

  a_close_skip :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rec_batch_close |-> !rec_batch_skip)
  else report("close_skip");

  // Two records move only when the bank holds two
  a_two_left :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) pick_advance && pick_two |-> $countones(
      pick_left
  ) >= 2)
  else report("two_left");

  a_release_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    pick_advance && !pick_any_a |-> pick_release && !pick_two)
  else report("release_empty");

  a_last_released :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) pick_last |-> pick_release)
  else report("last_released");

  // ==========================================================================
  // Record FIFO
  // ==========================================================================

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) int'(fifo_count_q) <= DEPTH)
  else report("count_bound");

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) rec_valid_o == (fifo_count_q != '0))
  else report("valid_count");

  // Reference contents, in push order. The head is copied to static
  // variables because assertions cannot read queue elements.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      head <= '0;
      held <= 0;
    end else if (rec_clear_i) begin
      expected.delete();
      head <= '0;
      held <= 0;
    end else begin
      if (pop && expected.size() > 0) void'(expected.pop_front());
      if (pick_advance) begin
        expected.push_back('{one: pick_any_a, last: pick_last && !pick_two});
        if (pick_two) expected.push_back('{one: 1'b1, last: pick_last});
      end
      head <= (expected.size() > 0) ? expected[0] : '0;
      held <= expected.size();
    end
  end

  a_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n || rec_clear_i) int'(fifo_count_q) == held)
  else report("count_tracks");

  a_head_flags :
  assert property (@(posedge clk) disable iff (!rst_n || rec_clear_i)
    rec_valid_o |-> out_one == head.one && rec_last_o == head.last)
  else report("head_flags");

endmodule
