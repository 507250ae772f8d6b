module tsh_ram_tb;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } shape_t;

  // product shapes first, then odd ones that exercise the tiling
  localparam int unsigned SHAPE_COUNT = 24;
  localparam shape_t SHAPES[SHAPE_COUNT] = '{
      '{120, 384},
      '{40, 384},
      '{256, 384},
      '{160, 384},
      '{120, 64},
      '{40, 64},
      '{256, 64},
      '{16, 192},
      '{32, 192},
      '{64, 192},
      '{128, 192},
      '{256, 192},
      '{8, 256},
      '{24, 256},
      '{32, 256},
      '{1024, 36},
      '{1024, 32},
      '{256, 48},
      '{1920, 10},
      '{4096, 10},
      '{100, 100},
      '{5000, 3},
      '{8192, 1},
      '{2, 7}
  };
  localparam int unsigned TIMEOUT_CYCLES = 100000;

  logic                   clk;
  logic [SHAPE_COUNT-1:0] sp_done;
  logic [SHAPE_COUNT-1:0] rf_done;

  initial clk = 1'b0;
  always #1 clk = !clk;

  for (genvar shape = 0; shape < SHAPE_COUNT; shape++) begin : g_shape
    tsh_ram_sp_test #(
        .DEPTH(SHAPES[shape].depth),
        .WIDTH(SHAPES[shape].width),
        .SEED (64'h5eed_0000_0000_0100 + shape)
    ) u_sp (
        .clk (clk),
        .done(sp_done[shape])
    );

    tsh_ram_1r1w_test #(
        .DEPTH(SHAPES[shape].depth),
        .WIDTH(SHAPES[shape].width),
        .SEED (64'h5eed_0000_0000_0200 + shape)
    ) u_1r1w (
        .clk (clk),
        .done(rf_done[shape])
    );
  end

  initial begin
    fork
      wait (&sp_done && &rf_done);
      repeat (TIMEOUT_CYCLES) @(posedge clk);
    join_any
    if (!(&sp_done && &rf_done)) begin
      $fatal(1, "FAIL ram: time-out after %0d clocks", TIMEOUT_CYCLES);
    end
    $finish;
  end

endmodule
