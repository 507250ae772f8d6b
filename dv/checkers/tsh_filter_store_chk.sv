module tsh_filter_store_chk #(
    parameter int unsigned BUFFERS = 3,
    parameter int unsigned ROWS    = 9,
    parameter int unsigned WIDTH   = 192,
    parameter int unsigned BUFFER_BITS = 2,
    parameter int unsigned ROW_BITS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fill,
    input logic [BUFFER_BITS-1:0] fill_buffer,
    input logic [   ROW_BITS-1:0] fill_row,
    input logic [      WIDTH-1:0] fill_data,
    input logic [BUFFER_BITS-1:0] head,
    input logic [   ROW_BITS-1:0] row,
    input logic [   ROW_BITS-1:0] filled_rows,
    input logic [      WIDTH-1:0] main
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the words as a store of flops would hold them
  logic [WIDTH-1:0] words[BUFFERS][ROWS];

  always_ff @(posedge clk) begin
    if (fill) begin
      words[fill_buffer][fill_row] <= fill_data;
    end
  end

  store_fill_in_range :
  assert property (fill |-> 32'(fill_buffer) < BUFFERS && 32'(fill_row) < ROWS)
  else $error("luma store fill at buffer %0d row %0d", fill_buffer, fill_row);

  store_main_matches_model :
  assert property (filled_rows > row && 32'(head) < BUFFERS && 32'(row) < ROWS
      |-> main == words[head][row])
  else $error("luma store row %0d of buffer %0d differs from the word filled", row, head);

endmodule
