module tsh_ram_1r1w_test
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

  logic                  re;
  logic [ADDR_WIDTH-1:0] raddr;
  logic [     WIDTH-1:0] rdata;
  logic                  we;
  logic [ADDR_WIDTH-1:0] waddr;
  logic [     WIDTH-1:0] wdata;

  tsh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit passed;
  logic [63:0] state;
  int unsigned checked;
  int unsigned collisions;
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
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    state = SEED;
    checked = 0;
    collisions = 0;
    mismatches = 0;
    expected = '0;
    expected_known = 1'b0;
    hot_base = 0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end

    for (int unsigned cycle = 0; cycle <= CYCLES; cycle++) begin
      logic [63:0] choice;
      int unsigned read_address;
      int unsigned write_address;

      @(negedge clk);

      // compare
      if (expected_known) begin
        checked++;
        if (rdata !== expected) begin
          mismatches++;
          if (mismatches <= 4) begin
            $display("1r1w %0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                     expected);
          end
        end
      end

      // next access, with one read in four aimed at the word being written
      if (cycle % HOT_PERIOD == 0) begin
        hot_base = 32'(draw(state) % 64'(DEPTH));
      end
      choice = draw(state);
      write_address = pick_address(draw(state));
      read_address = choice[5:4] == 2'b00 ? write_address : pick_address(draw(state));
      we = cycle < CYCLES && (choice[0] || cycle < CYCLES / 4);
      re = cycle < CYCLES && choice[1];
      raddr = ADDR_WIDTH'(read_address);
      waddr = ADDR_WIDTH'(write_address);
      wdata = WIDTH'(draw_wide(state));

      // model, read before write
      if (re) begin
        expected = model[read_address];
        expected_known = written[read_address];
        if (we && read_address == write_address && written[read_address]) begin
          collisions++;
        end
      end
      if (we) begin
        model[write_address]   = wdata;
        written[write_address] = 1'b1;
      end
    end

    passed = mismatches == 0 && checked >= CYCLES / 8 && collisions >= CYCLES / 64;
    $display("%s 1r1w %0dx%0d: %s, %0d reads checked, %0d collisions, %0d mismatches",
             passed ? "PASS" : "FAIL", DEPTH, WIDTH, dut.MAPPED ? $sformatf
             ("%0d x %0d of %0dx%0d folded %0d", dut.ROWS, dut.COLUMNS, dut.MACRO_DEPTH,
              dut.MACRO_WIDTH, dut.FOLD) : "array", checked, collisions, mismatches);
    done = 1'b1;
  end

endmodule
