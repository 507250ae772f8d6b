module tsh_corr_table
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic                  clk,
    input logic                  rst_n,
          tsh_peak_if.table_side peaks,
    input logic                  claim,
    input logic                  claim_bank,
    input ctx_tag_t              claim_tag,
    input logic                  write,
    input logic                  write_bank,
    input ctx_tag_t              write_tag,
    input window_row_t           write_row,
    input window_col_t           write_col,
    input corr_entry_t           write_entry
);

  localparam int unsigned MAX_COLUMNS = MAX_LINE_WIDTH / WINDOW_PIXELS;
  localparam int unsigned ROWS = 2 ** WINDOW_ROW_BITS;
  localparam int unsigned BANKS = 2;
  localparam int unsigned DEPTH = BANKS * ROWS * MAX_COLUMNS;
  localparam int unsigned ADDR_BITS = $clog2(DEPTH);
  localparam int unsigned COUNT_BITS = $clog2(PEAKS_PER_WINDOW + 1);
  localparam int unsigned STORED_Y_BITS = MV_BITS - 1;

  typedef struct packed {
    logic [PEAK_HEIGHT_BITS-1:0] height;
    logic signed [MV_BITS-1:0] x;
    logic signed [STORED_Y_BITS-1:0] y;
  } stored_peak_t;

  typedef struct packed {
    logic admit;
    logic [COUNT_BITS-1:0] count;
    stored_peak_t [PEAKS_PER_WINDOW-1:0] peaks;
  } stored_entry_t;

  function automatic logic [ADDR_BITS-1:0] address(logic bank, window_row_t window_row,
                                                   window_col_t window_col);
    return ADDR_BITS'(({bank, window_row} * MAX_COLUMNS) + window_col);
  endfunction

  logic          [     BANKS-1:0] bank_live;
  ctx_tag_t                       bank_tag    [BANKS];
  logic          [     BANKS-1:0] bank_any;
  logic          [POINT_BITS-1:0] bank_last   [BANKS];
  logic                           write_owned;
  stored_entry_t                  write_word;
  stored_entry_t                  read_word;
  ctx_tag_t                       wanted;
  logic          [     BANKS-1:0] match;
  logic                           read_bank;
  logic                           ready_now;
  window_row_t                    req_row;
  window_col_t                    req_col;

  // entries to the claimed bank
  assign write_owned = bank_live[write_bank] && bank_tag[write_bank] == write_tag;

  always_comb begin
    write_word.admit = write_entry.admit;
    write_word.count = '0;
    for (int i = 0; i < PEAKS_PER_WINDOW; i++) begin
      if (write_entry.peaks[i].valid) begin
        write_word.count = COUNT_BITS'(i + 1);
      end
      write_word.peaks[i].height = write_entry.peaks[i].height;
      write_word.peaks[i].x = write_entry.peaks[i].mv.x;
      write_word.peaks[i].y = STORED_Y_BITS'(write_entry.peaks[i].mv.y);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_live <= '0;
      bank_any  <= '0;
      for (int b = 0; b < BANKS; b++) begin
        bank_tag[b]  <= '0;
        bank_last[b] <= '0;
      end
    end else begin
      if (write && write_owned) begin
        bank_any[write_bank]  <= 1'b1;
        bank_last[write_bank] <= {write_row, write_col};
      end
      if (claim) begin
        bank_live[claim_bank] <= 1'b1;
        bank_tag[claim_bank]  <= claim_tag;
        bank_any[claim_bank]  <= 1'b0;
      end
    end
  end

  // the frame before the requesting one filled the bank that answers
  assign wanted  = peaks.req_tag - 1'b1;
  assign req_row = peaks.req_window[WINDOW_INDEX_BITS-1:WINDOW_COL_BITS];
  assign req_col = peaks.req_window[WINDOW_COL_BITS-1:0];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      match[b] = bank_live[b] && bank_tag[b] == wanted;
    end
  end

  assign read_bank = match[1];
  assign ready_now = match[read_bank] && bank_any[read_bank] &&
      peaks.req_window <= bank_last[read_bank];

  tsh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(stored_entry_t))
  ) u_entries (
      .clk  (clk),
      .re   (peaks.req_valid),
      .raddr(address(read_bank, req_row, req_col)),
      .rdata(read_word),
      .we   (write && write_owned),
      .waddr(address(write_bank, write_row, write_col)),
      .wdata(write_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peaks.rsp_valid <= 1'b0;
      peaks.rsp_ready <= 1'b0;
    end else begin
      peaks.rsp_valid <= peaks.req_valid;
      if (peaks.req_valid) begin
        peaks.rsp_ready <= ready_now;
      end
    end
  end

  always_comb begin
    peaks.rsp_zero_admit = !peaks.rsp_ready || read_word.admit;
    for (int i = 0; i < PEAKS_PER_WINDOW; i++) begin
      peaks.rsp_peaks[i].valid  = peaks.rsp_ready && COUNT_BITS'(i) < read_word.count;
      peaks.rsp_peaks[i].height = read_word.peaks[i].height;
      peaks.rsp_peaks[i].mv.x   = read_word.peaks[i].x;
      peaks.rsp_peaks[i].mv.y   = MV_BITS'(read_word.peaks[i].y);
    end
  end

endmodule
