module tsh_fifo_test
  import tsh_unit_rand_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CYCLES = 20000,
    parameter logic [63:0] SEED = 64'd1
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned PHASE_CYCLES = 256;

  logic                   rst_n;
  logic                   push;
  logic [      WIDTH-1:0] push_data;
  logic                   full;
  logic                   pop;
  logic [      WIDTH-1:0] pop_data;
  logic                   empty;
  logic [COUNT_WIDTH-1:0] count;

  tsh_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  logic [WIDTH-1:0] model[$];
  logic [63:0] state;
  int unsigned mismatches;
  int unsigned pops;
  int unsigned full_cycles;
  int unsigned empty_cycles;
  int unsigned resets;
  bit passed;

  task automatic report(input string what);
    mismatches++;
    if (mismatches <= 4) begin
      $display("fifo %0dx%0d: %s (count %0d, model %0d)", DEPTH, WIDTH, what, count, model.size());
    end
  endtask

  initial begin
    logic [3:0] push_rate;
    logic [3:0] pop_rate;

    done = 1'b0;
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    state = SEED;
    mismatches = 0;
    pops = 0;
    full_cycles = 0;
    empty_cycles = 0;
    resets = 0;
    push_rate = 4'd8;
    pop_rate = 4'd8;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic [63:0] choice;

      @(negedge clk);

      // traffic, with rates that change by phase so that both ends are reached
      choice = draw(state);
      if (cycle % PHASE_CYCLES == 0) begin
        push_rate = choice[11:8];
        pop_rate  = choice[15:12];
      end
      rst_n = !(cycle < 2 || choice[39:30] == 10'd0);
      push = !full && choice[3:0] < push_rate;
      pop = !empty && choice[7:4] < pop_rate;
      push_data = WIDTH'(draw_wide(state));

      // The flags are compared after the new inputs have settled, because
      // they must come from registers and not follow push or pop.
      #0.5;
      if (rst_n) begin
        if (int'(count) != model.size()) report("count differs");
        if (empty != (model.size() == 0)) report("empty differs");
        if (full != (model.size() == int'(DEPTH))) report("full differs");
        if (!empty && model.size() != 0 && pop_data != model[0]) report("head data differs");
        full_cycles += 32'(full);
        empty_cycles += 32'(empty);
      end

      // model
      if (!rst_n) begin
        model.delete();
        resets++;
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(push_data);
        end
      end
    end

    passed = mismatches == 0 && pops >= CYCLES / 8 && full_cycles > 0 && empty_cycles > 0 &&
        resets > 2;
    $display("%s fifo %0dx%0d: %0d pops, %0d clocks full, %0d clocks empty, %0d resets",
             passed ? "PASS" : "FAIL", DEPTH, WIDTH, pops, full_cycles, empty_cycles, resets);
    done = 1'b1;
  end

endmodule
