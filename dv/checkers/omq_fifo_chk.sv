// ============================================================================
// omq_fifo_chk.sv : omq_fifo occupancy, order and handshake checker
// ============================================================================

module omq_fifo_chk #(
  parameter int WIDTH    = 8,
  parameter int DEPTH    = 4,
  parameter int LEVEL_W  = 3,
  parameter int HEAD_LAT = 1,
  parameter bit SELFTEST = 1'b0
) (
  input logic               clk,
  input logic               rst_n,
  input logic               in_valid_i,
  input logic               in_ready_o,
  input logic [  WIDTH-1:0] in_data_i,
  input logic               out_valid_o,
  input logic               out_ready_i,
  input logic [  WIDTH-1:0] out_data_o,
  input logic [LEVEL_W-1:0] level_o
);

  // The unit is not clocked during reset, so an attempt started before it
  // ends at the first edge after it, where it is disabled
  logic chk_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end

  int                 fail_count;
  int                 caught      [string];
  logic               push;
  logic               pop;
  int                 level_model;
  logic   [WIDTH-1:0] entries     [$];
  logic   [WIDTH-1:0] head_data;
  int                 held;
  longint             cycle;
  longint             push_cycles [$];
  longint             head_cycle;

  task automatic report(input string rule);
    fail_count++;
    caught[rule]++;
    if (SELFTEST) $display("[%0t] %m caught %s", $time, rule);
    else $error("%m: %s", rule);
  endtask

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Reference occupancy and contents. The head, its push cycle and the
  // count are copied to static variables because assertions cannot read
  // queue elements.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_model <= 0;
      entries.delete();
      push_cycles.delete();
      head_data  <= '0;
      held       <= 0;
      cycle      <= 0;
      head_cycle <= 0;
    end else begin
      level_model <= level_model + int'(push) - int'(pop);
      if (pop && entries.size() > 0) begin
        void'(entries.pop_front());
        void'(push_cycles.pop_front());
      end
      if (push) begin
        entries.push_back(in_data_i);
        push_cycles.push_back(cycle);
      end
      head_data  <= (entries.size() > 0) ? entries[0] : '0;
      head_cycle <= (push_cycles.size() > 0) ? push_cycles[0] : cycle;
      held       <= entries.size();
      cycle      <= cycle + 1;
    end
  end


  // Occupancy
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) push |-> int'(level_o) < DEPTH)
  else report("no_push_full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) out_valid_o |-> level_o != '0)
  else report("no_pop_empty");

  // The head shows HEAD_LAT cycles after its push at the latest
  a_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q)
    level_o != '0 && held > 0 && (cycle - head_cycle >= HEAD_LAT) |-> out_valid_o)
  else report("head_shown");

  a_level_tracks :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) int'(level_o) == level_model)
  else report("level_tracks");

  // Output handshake and order
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) out_valid_o && !out_ready_i |=> out_valid_o)
  else report("out_held");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) out_valid_o && !out_ready_i |=> $stable(
      out_data_o
  ))
  else report("out_stable");

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_live_q) pop && held > 0 |-> out_data_o == head_data)
  else report("out_order");

endmodule
