module tsh_fifo_tb;

  localparam int unsigned FIFO_COUNT = 6;
  localparam int unsigned FIFO_DEPTHS[FIFO_COUNT] = '{2, 3, 5, 8, 17, 64};
  localparam int unsigned SKID_COUNT = 2;
  localparam int unsigned SKID_WIDTHS[SKID_COUNT] = '{1, 77};
  localparam int unsigned TIMEOUT_CYCLES = 100000;

  logic                  clk;
  logic [FIFO_COUNT-1:0] fifo_done;
  logic [SKID_COUNT-1:0] skid_done;

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar index = 0; index < FIFO_COUNT; index++) begin : g_fifo
    tsh_fifo_test #(
        .DEPTH(FIFO_DEPTHS[index]),
        .WIDTH(index * 13 + 1),
        .SEED (64'h5eed_0000_0000_0300 + index)
    ) u_test (
        .clk (clk),
        .done(fifo_done[index])
    );
  end

  for (genvar index = 0; index < SKID_COUNT; index++) begin : g_skid
    tsh_skid_test #(
        .WIDTH(SKID_WIDTHS[index]),
        .SEED (64'h5eed_0000_0000_0400 + index)
    ) u_test (
        .clk (clk),
        .done(skid_done[index])
    );
  end

  initial begin
    fork
      wait (&fifo_done && &skid_done);
      repeat (TIMEOUT_CYCLES) @(posedge clk);
    join_any
    if (!(&fifo_done && &skid_done)) begin
      $fatal(1, "FAIL fifo: time-out after %0d clocks", TIMEOUT_CYCLES);
    end
    $finish;
  end

endmodule
