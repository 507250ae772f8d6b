module tsh_matcher_vec_chk #(
    parameter int unsigned WORD_BITS  = 4,
    parameter int unsigned COUNT_BITS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 beat_valid,
    input logic                 beat_last,
    input logic                 beat_slot,
    input logic                 beat_second,
    input logic [WORD_BITS-1:0] beat_word
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // beats of the open burst of each slot and half
  logic [COUNT_BITS-1:0] expected[2][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        expected[slot][0] <= '0;
        expected[slot][1] <= '0;
      end
    end else if (beat_valid) begin
      expected[beat_slot][beat_second] <= beat_last ? '0 : expected[beat_slot][beat_second] + 1'b1;
    end
  end

  // every burst fills its half of the row from the first word
  beat_word_in_order :
  assert property (beat_valid |-> beat_word == WORD_BITS'({beat_second, expected[beat_slot][beat_second]}))
  else
    $error(
        "record beat of slot %0d half %0d stored at word %0d, expected %0d",
        beat_slot,
        beat_second,
        beat_word,
        WORD_BITS'({beat_second, expected[beat_slot][beat_second]})
    );

endmodule
