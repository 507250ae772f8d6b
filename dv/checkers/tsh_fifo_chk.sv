module tsh_fifo_chk #(
    parameter  int unsigned DEPTH       = 4,
    parameter  int unsigned WIDTH       = 32,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [      WIDTH-1:0] push_data,
    input logic                   full,
    input logic                   pop,
    input logic [      WIDTH-1:0] pop_data,
    input logic                   empty,
    input logic [COUNT_WIDTH-1:0] count
);

  logic [COUNT_WIDTH-1:0] expected_count;

  assign expected_count = count + COUNT_WIDTH'(push) - COUNT_WIDTH'(pop);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshake
  no_push_when_full :
  assert property (push |-> !full)
  else $error("push while full");

  no_pop_when_empty :
  assert property (pop |-> !empty)
  else $error("pop while empty");

  // occupancy
  count_in_range :
  assert property (32'(count) <= DEPTH)
  else $error("count %0d above depth %0d", count, DEPTH);

  flags_match_count :
  assert property (empty == (count == '0) && full == (count == COUNT_WIDTH'(DEPTH)))
  else $error("flags disagree with count %0d", count);

  count_follows_handshakes :
  assert property (##1 count == $past(expected_count))
  else $error("count %0d does not follow push and pop", count);

  // head of queue
  head_held_until_pop :
  assert property (!empty && !pop |=> !empty && $stable(pop_data))
  else $error("head changed without a pop");

  // reference queue, so that every entry leaves once and in order
  logic [COUNT_WIDTH-1:0] model_count;
  logic [WIDTH-1:0] model_head;

  tsh_ref_queue #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .count    (model_count),
      .head     (model_head)
  );

  count_matches_model :
  assert property (count == model_count)
  else $error("count %0d, %0d entries pushed and not popped", count, model_count);

  head_is_oldest :
  assert property (!empty |-> pop_data == model_head)
  else $error("head differs from the oldest entry pushed");

endmodule
