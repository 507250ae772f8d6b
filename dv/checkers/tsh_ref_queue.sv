module tsh_ref_queue #(
    parameter  int unsigned DEPTH       = 4,
    parameter  int unsigned WIDTH       = 32,
    localparam int unsigned INDEX_BITS  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   push,
    input  logic [      WIDTH-1:0] push_data,
    input  logic                   pop,
    output logic [COUNT_WIDTH-1:0] count,
    output logic [      WIDTH-1:0] head
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [INDEX_BITS-1:0] head_index;
  logic [INDEX_BITS-1:0] tail_index;

  assign head = entries[head_index];

  // a push into a full model or a pop of an empty one is dropped, so the
  // checker's own count assertion reports it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_index <= '0;
      tail_index <= '0;
      count      <= '0;
    end else begin
      if (push && 32'(count) < DEPTH) begin
        entries[tail_index] <= push_data;
        tail_index <= (32'(tail_index) == DEPTH - 1) ? '0 : tail_index + 1'b1;
      end
      if (pop && count != '0) begin
        head_index <= (32'(head_index) == DEPTH - 1) ? '0 : head_index + 1'b1;
      end
      count <= count + COUNT_WIDTH'(push && 32'(count) < DEPTH) - COUNT_WIDTH'(pop && count != '0);
    end
  end

endmodule
