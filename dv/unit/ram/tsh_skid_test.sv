module tsh_skid_test
  import tsh_unit_rand_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CYCLES = 20000,
    parameter logic [63:0] SEED = 64'd1
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned PHASE_CYCLES = 256;

  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  tsh_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic [WIDTH-1:0] model[$];
  logic [63:0] state;
  int unsigned mismatches;
  int unsigned transfers;
  int unsigned streaming_cycles;
  int unsigned streaming_transfers;
  int unsigned resets;
  bit passed;

  task automatic report(input string what);
    mismatches++;
    if (mismatches <= 4) begin
      $display("skid %0d: %s (model %0d)", WIDTH, what, model.size());
    end
  endtask

  initial begin
    logic [3:0] valid_rate;
    logic [3:0] ready_rate;
    bit streaming;
    bit taken;

    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    state = SEED;
    mismatches = 0;
    transfers = 0;
    streaming_cycles = 0;
    streaming_transfers = 0;
    resets = 0;
    valid_rate = 4'd8;
    ready_rate = 4'd8;
    streaming = 1'b0;
    taken = 1'b0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      logic [63:0] choice;

      @(negedge clk);

      // traffic: random phases and every fourth phase streaming at full rate
      choice = draw(state);
      if (cycle % PHASE_CYCLES == 0) begin
        valid_rate = choice[11:8];
        ready_rate = choice[15:12];
        streaming  = choice[17:16] == 2'b00;
      end
      rst_n = !(cycle < 2 || (!streaming && choice[39:30] == 10'd0));
      if (!in_valid || taken) begin
        in_valid = streaming || choice[3:0] < valid_rate;
        in_data  = WIDTH'(draw_wide(state));
      end
      out_ready = streaming || choice[7:4] < ready_rate;

      // The flags are compared after the new inputs have settled, because
      // they must come from registers and not follow out_ready.
      #0.5;
      if (rst_n) begin
        if (model.size() > 2) report("more than two entries accepted");
        if (out_valid != (model.size() != 0)) report("out_valid differs");
        if (in_ready != (model.size() < 2)) report("in_ready differs");
      end

      // model, output side first
      taken = rst_n && in_valid && in_ready;
      if (!rst_n) begin
        model.delete();
        resets++;
      end else begin
        if (out_valid && out_ready) begin
          if (model.size() == 0) begin
            report("output without input");
          end else if (out_data != model.pop_front()) begin
            report("data differs");
          end
          transfers++;
        end
        if (taken) begin
          model.push_back(in_data);
        end
        if (streaming && cycle % PHASE_CYCLES > 4) begin
          streaming_cycles++;
          streaming_transfers += 32'(in_valid && in_ready);
        end
      end
    end

    passed = mismatches == 0 && transfers >= CYCLES / 8 && resets > 2 && streaming_cycles > 0 &&
        streaming_transfers == streaming_cycles;
    $display("%s skid %0d: %0d transfers, %0d of %0d streaming clocks accepted, %0d resets",
             passed ? "PASS" : "FAIL", WIDTH, transfers, streaming_transfers, streaming_cycles,
             resets);
    done = 1'b1;
  end

endmodule
