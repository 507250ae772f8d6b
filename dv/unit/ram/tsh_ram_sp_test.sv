module tsh_ram_sp_test
  import tsh_unit_rand_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CYCLES = 20000,
    parameter logic [63:0] SEED = 64'd1
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT_SPAN = 16;
  localparam int unsigned HOT_PERIOD = 512;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  tsh_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit passed;
  logic [63:0] state;
  int unsigned checked;
  int unsigned mismatches;
  int unsigned hot_base;

  function automatic int unsigned pick_address(logic [63:0] value);
    if (value[0]) begin
      return (hot_base + 32'(value[8:1]) % HOT_SPAN) % DEPTH;
    end
    return value[63:32] % DEPTH;
  endfunction

  initial begin
    done = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    state = SEED;
    checked = 0;
    mismatches = 0;
    expected = '0;
    expected_known = 1'b0;
    hot_base = 0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end

    for (int unsigned cycle = 0; cycle <= CYCLES; cycle++) begin
      logic [63:0] choice;
      int unsigned address;

      @(negedge clk);

      // compare
      if (expected_known) begin
        checked++;
        if (rdata !== expected) begin
          mismatches++;
          if (mismatches <= 4) begin
            $display("sp %0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                     expected);
          end
        end
      end

      // next access
      if (cycle % HOT_PERIOD == 0) begin
        hot_base = 32'(draw(state) % 64'(DEPTH));
      end
      choice = draw(state);
      address = pick_address(draw(state));
      en = cycle < CYCLES && choice[1:0] != 2'b00;
      we = choice[2] ^ (cycle < CYCLES / 4 && choice[3]);
      addr = ADDR_WIDTH'(address);
      wdata = WIDTH'(draw_wide(state));

      // model
      if (en && we) begin
        model[address]   = wdata;
        written[address] = 1'b1;
      end
      if (en && !we) begin
        expected = model[address];
        expected_known = written[address];
      end
    end

    passed = mismatches == 0 && checked >= CYCLES / 8;
    $display("%s sp %0dx%0d: %s, %0d reads checked, %0d mismatches", passed ? "PASS" : "FAIL",
             DEPTH, WIDTH, dut.MAPPED ? $sformatf("%0d x %0d of %0dx%0d", dut.ROWS, dut.COLUMNS,
                                                  dut.MACRO_DEPTH, dut.MACRO_WIDTH) : "array",
             checked, mismatches);
    done = 1'b1;
  end

endmodule
