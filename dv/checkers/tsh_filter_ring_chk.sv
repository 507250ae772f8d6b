module tsh_filter_ring_chk #(
    parameter int unsigned DEPTH = 12,
    parameter int unsigned WIDTH = 784
) (
    input logic             clk,
    input logic             rst_n,
    input logic             row_valid,
    input logic [WIDTH-1:0] row,
    input logic             push,
    input logic             pop,
    input logic             head_valid,
    input logic [WIDTH-1:0] head
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // stage 3 row as a flop ring would hold it
  logic [WIDTH-1:0] pushed_row;

  always_ff @(posedge clk) begin
    if (row_valid) begin
      pushed_row <= row;
    end
  end

  logic [COUNT_WIDTH-1:0] model_count;
  logic [WIDTH-1:0] model_head;

  tsh_ref_queue #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(pushed_row),
      .pop      (pop),
      .count    (model_count),
      .head     (model_head)
  );

  ring_push_room :
  assert property (push |-> 32'(model_count) < DEPTH)
  else $error("ring row pushed with %0d rows held", model_count);

  ring_pop_held :
  assert property (pop |-> head_valid)
  else $error("ring row popped while empty");

  ring_valid_matches_model :
  assert property (head_valid == (model_count != '0))
  else $error("ring valid %0d with %0d rows in the model", head_valid, model_count);

  ring_head_matches_model :
  assert property (head_valid |-> head == model_head)
  else $error("ring head differs from the oldest row pushed");

endmodule
