module tsh_fifo #(
    parameter  int unsigned DEPTH         = 4,
    parameter  int unsigned WIDTH         = 32,
    localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH   = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    output logic                   full,
    input  logic                   pop,
    output logic [      WIDTH-1:0] pop_data,
    output logic                   empty,
    output logic [COUNT_WIDTH-1:0] count
);

  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  // storage is packed so that it stays in flops, because the flow refuses inferred memories
  // past 4,096 bits
  logic [        DEPTH-1:0][WIDTH-1:0] storage;
  logic [POINTER_WIDTH-1:0]            write_pointer;
  logic [POINTER_WIDTH-1:0]            read_pointer;
  logic [  COUNT_WIDTH-1:0]            next_count;

  assign pop_data = storage[read_pointer];

  always_comb begin
    next_count = count;
    if (push && !pop) begin
      next_count = count + 1'b1;
    end else if (pop && !push) begin
      next_count = count - 1'b1;
    end
  end

  // pointers and flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
      full          <= 1'b0;
      empty         <= 1'b1;
    end else begin
      if (push) begin
        write_pointer <= (write_pointer == LAST_ENTRY) ? '0 : write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= (read_pointer == LAST_ENTRY) ? '0 : read_pointer + 1'b1;
      end
      count <= next_count;
      full  <= next_count == FULL_COUNT;
      empty <= next_count == '0;
    end
  end

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage[write_pointer] <= push_data;
    end
  end

endmodule
