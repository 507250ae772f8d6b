module tsh_cache_error_table
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter int unsigned LUMA_CLASS_SET_BITS   = 3,
    parameter int unsigned CHROMA_CLASS_SET_BITS = 3
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             clear,
    input  logic                             luma_error,
    input  line_t                            luma_line,
    input  logic                             chroma_error,
    input  line_t                            chroma_line,
    output error_entry_t [ERROR_ENTRIES-1:0] entries,
    output logic                             pass_through
);

  logic [ERROR_COUNT_BITS-1:0] count;

  localparam logic [ERROR_COUNT_BITS-1:0] FULL = ERROR_COUNT_BITS'(ERROR_ENTRIES);

  error_entry_t                        luma_entry;
  error_entry_t                        chroma_entry;
  logic                                luma_fits;
  logic                                chroma_fits;
  logic         [ERROR_COUNT_BITS-1:0] chroma_slot;

  assign luma_entry = '{
          valid: 1'b1,
          chroma: 1'b0,
          line: luma_line,
          set: set_of(luma_line, 1'b0, LUMA_CLASS_SET_BITS)
      };
  assign chroma_entry = '{
          valid: 1'b1,
          chroma: 1'b1,
          line: chroma_line,
          set: set_of(chroma_line, 1'b1, CHROMA_CLASS_SET_BITS)
      };

  assign luma_fits = count != FULL;
  assign chroma_slot = count + ERROR_COUNT_BITS'(luma_error);
  assign chroma_fits = chroma_slot < FULL;

  // a full table turns the rest of the frame into pass-through
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count        <= '0;
      pass_through <= 1'b0;
      for (int entry = 0; entry < ERROR_ENTRIES; entry++) begin
        entries[entry].valid <= 1'b0;
      end
    end else begin
      if (luma_error && !luma_fits) begin
        pass_through <= 1'b1;
      end
      if (chroma_error && !chroma_fits) begin
        pass_through <= 1'b1;
      end
      count <= count + ERROR_COUNT_BITS'(luma_error && luma_fits) +
          ERROR_COUNT_BITS'(chroma_error && chroma_fits);
      for (int entry = 0; entry < ERROR_ENTRIES; entry++) begin
        if (luma_error && luma_fits && count == ERROR_COUNT_BITS'(entry)) begin
          entries[entry] <= luma_entry;
        end
        if (chroma_error && chroma_fits && chroma_slot == ERROR_COUNT_BITS'(entry)) begin
          entries[entry] <= chroma_entry;
        end
      end
    end
  end

endmodule
