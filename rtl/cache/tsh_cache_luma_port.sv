module tsh_cache_luma_port
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  int unsigned SETS           = 32,
    parameter  int unsigned WAYS           = 16,
    localparam int unsigned PROBES         = 8,
    localparam int unsigned ROW_PAIRS      = 4,
    localparam int unsigned BANKS          = ROW_PAIRS * COLUMN_BANKS,
    localparam int unsigned CLASS_SET_BITS = $clog2(SETS) - 2,
    localparam int unsigned ADDR_BITS      = CLASS_SET_BITS + $clog2(WAYS)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
           tsh_cache_read_if.cache                                    read_mc,
           tsh_cache_read_if.cache                                    read_match,
    input  dim_t                                                      width,
    input  dim_t                                                      height,
    input  count_t                                                    oldest_count,
    input  block_seq_t                                                oldest_seq,
    input  logic                                                      skip_all,
    input  logic                                                      forced_valid,
    input  pin_t                                                      forced_block,
    input  error_entry_t           [ERROR_ENTRIES-1:0]                error_entries,
    // tag probes, two per class bank
    output line_t                  [       PROBES-1:0]                probe_line,
    input  logic                   [       PROBES-1:0]                probe_hit,
    input  way_index_t             [       PROBES-1:0]                probe_way,
    input  logic                   [       PROBES-1:0]                probe_pending,
    input  logic                   [       PROBES-1:0]                probe_errored,
    input  completion_t                                               complete,
    input  logic                                                      fill_full,
    // data banks
    output logic                   [        BANKS-1:0]                bank_read,
    output logic                   [        BANKS-1:0][ADDR_BITS-1:0] bank_addr,
    input  logic                   [        BANKS-1:0][BANK_BITS-1:0] bank_data,
    output logic                                                      idle
);

  localparam int unsigned LINES = 6;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;

  // request stage
  logic       tag_valid;
  logic       tag_mc;
  block_seq_t tag_seq;
  coord_t     tag_x;
  coord_t     tag_y;
  logic       tag_load;
  logic       accept;
  logic       bank_load;

  assign read_mc.req_ready    = tag_load;
  assign read_match.req_ready = tag_load && !read_mc.req_valid;
  assign accept               = tag_load && (read_mc.req_valid || read_match.req_valid);
  assign tag_load             = !tag_valid || bank_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
    end else if (tag_load) begin
      tag_valid <= read_mc.req_valid || read_match.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      tag_mc  <= read_mc.req_valid;
      tag_seq <= read_mc.req_valid ? read_mc.req_seq : read_match.req_seq;
      tag_x   <= read_mc.req_valid ? read_mc.req_x : read_match.req_x;
      tag_y   <= read_mc.req_valid ? read_mc.req_y : read_match.req_y;
    end
  end

  // tag stage
  pin_t tag_block;
  dim_t column_first;
  dim_t column_last;
  dim_t row_first;
  dim_t row_last;
  box_t box;
  logic listed;
  logic skipped;

  assign tag_block    = pin_t'(oldest_count + count_t'(block_seq_t'(tag_seq - oldest_seq)));
  assign column_first = clamp(edge_t'(tag_x), width);
  assign column_last  = clamp(edge_t'(tag_x) + edge_t'(REGION_WIDTH - 1), width);
  assign row_first    = clamp(edge_t'(tag_y), height);
  assign row_last     = clamp(edge_t'(tag_y) + edge_t'(REGION_HEIGHT - 1), height);

  assign box.tc_lo    = tc_t'(column_first >> 4);
  assign box.tc_hi    = tc_t'(column_last >> 4);
  assign box.hr_lo    = hr_t'(row_first >> 2);
  assign box.hr_hi    = hr_t'(row_last >> 2);

  always_comb begin
    listed = 1'b0;
    for (int entry = 0; entry < ERROR_ENTRIES; entry++) begin
      if (error_entries[entry].valid && !error_entries[entry].chroma && in_box(
              widen(error_entries[entry].line), box
          )) begin
        listed = 1'b1;
      end
    end
  end

  assign skipped = skip_all || (forced_valid && forced_block == tag_block);

  // region lines
  logic  [LINES-1:0] line_present;
  set_t  [LINES-1:0] line_set;
  way_t  [LINES-1:0] line_way;
  logic  [LINES-1:0] line_found;
  logic  [LINES-1:0] line_pending;
  logic  [LINES-1:0] line_errored;
  line_t [LINES-1:0] line_at;

  // lines are formed one bit wider to avoid a line past the largest frame wrapping to
  // column or row 0 and reading as present
  for (genvar k = 0; k < LINES; k++) begin : g_line
    wide_line_t wide;
    logic [1:0] class_bits;
    int unsigned probe;

    assign wide.hr = {1'b0, box.hr_lo} + (HR_BITS + 1)'(k / 3);
    assign wide.tc = {1'b0, box.tc_lo} + (TC_BITS + 1)'(k % 3);
    assign line_at[k] = narrow(wide);
    assign line_present[k] = in_box(wide, box);
    assign line_set[k] = set_t'(set_of(line_at[k], 1'b0, CLASS_SET_BITS));

    // the first and third column share a class bank and take its two probes
    assign class_bits = {wide.hr[0], wide.tc[0]};
    assign probe = 2 * 32'(class_bits) + 32'(k % 3 == 2);

    assign line_found[k] = probe_hit[probe];
    assign line_way[k] = way_t'(probe_way[probe]);
    assign line_pending[k] = probe_pending[probe];
    assign line_errored[k] = probe_errored[probe];
  end

  // probe line select
  for (genvar probe = 0; probe < PROBES; probe++) begin : g_probe
    localparam int unsigned CLASS = probe / 2;
    logic       row;
    logic [1:0] column;

    assign row = 1'(CLASS / 2) ^ box.hr_lo[0];
    assign column = 2'(1'(CLASS % 2) ^ box.tc_lo[0]) + 2'(2 * (probe % 2));
    assign probe_line[probe] = (column <= 2'd2) ? line_at[3*row+column] : line_at[0];
  end

  // bank words
  logic [BANKS-1:0]                tag_bank;
  logic [BANKS-1:0][ADDR_BITS-1:0] tag_addr;
  logic [HR_BITS:0]                pair_first;
  logic [HR_BITS:0]                pair_last;
  logic [      8:0]                group_first;
  logic [      8:0]                group_last;

  assign pair_first  = (HR_BITS + 1)'(row_first >> 1);
  assign pair_last   = (HR_BITS + 1)'(row_last >> 1);
  assign group_first = 9'(column_first >> 3);
  assign group_last  = 9'(column_last >> 3);

  for (genvar pair = 0; pair < ROW_PAIRS; pair++) begin : g_pair
    logic [      1:0] pair_step;
    logic [HR_BITS:0] row_pair;
    logic             pair_used;
    logic             pair_line;

    assign pair_step = 2'(pair) - pair_first[1:0];
    assign row_pair  = pair_first + (HR_BITS + 1)'(pair_step);
    assign pair_used = row_pair <= pair_last;
    assign pair_line = row_pair[HR_BITS:1] != box.hr_lo;

    for (genvar column = 0; column < COLUMN_BANKS; column++) begin : g_column
      localparam int unsigned BANK = pair * COLUMN_BANKS + column;
      logic        [1:0] group_step;
      logic        [8:0] group;
      logic              group_used;
      logic        [1:0] group_tile;
      int unsigned       k;

      assign group_step = 2'(column) - group_first[1:0];
      assign group      = group_first + 9'(group_step);
      assign group_used = group <= group_last;
      assign group_tile = 2'(group[8:1] - box.tc_lo);

      always_comb begin
        k = 3 * 32'(pair_line) + 32'(group_tile);
        if (k >= LINES) k = 0;
      end

      assign tag_bank[BANK] = pair_used && group_used;
      assign tag_addr[BANK] = ADDR_BITS'(word_of_line(
          set_index_t'(line_set[k]), way_index_t'(line_way[k]), CLASS_SET_BITS, WAY_BITS
      ));
    end
  end

  // bank stage
  logic                              bank_valid;
  logic                              bank_mc;
  logic                              bank_short;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  pin_t                              bank_block;
  // verilator lint_on UNUSEDSIGNAL
  coord_t                            bank_x;
  coord_t                            bank_y;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  logic   [LINES-1:0]                bank_present;
  set_t   [LINES-1:0]                bank_set;
  way_t   [LINES-1:0]                bank_way;
  // verilator lint_on UNUSEDSIGNAL
  logic   [LINES-1:0]                bank_wait;
  logic   [BANKS-1:0]                bank_used;
  logic   [BANKS-1:0][ADDR_BITS-1:0] bank_word;
  logic                              pending;
  logic                              errored;
  logic                              fire;

  assign pending   = |bank_wait;
  assign fire      = bank_valid && !fill_full && (bank_short || !pending);
  assign bank_load = !bank_valid || fire;
  assign bank_read = fire ? bank_used : '0;
  assign bank_addr = bank_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else if (bank_load) begin
      bank_valid <= tag_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_load) begin
      bank_mc      <= tag_mc;
      bank_block   <= tag_block;
      bank_x       <= tag_x;
      bank_y       <= tag_y;
      bank_short   <= listed || skipped || |(line_present & ~line_found);
      bank_present <= line_present & line_found;
      bank_used    <= tag_bank;
      bank_word    <= tag_addr;
    end
  end

  tsh_cache_wait #(
      .LINES   (LINES),
      .SET_BITS(SET_BITS),
      .WAY_BITS(WAY_BITS)
  ) u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (bank_load),
      .line_used   (line_present & line_found),
      .line_set    (line_set),
      .line_way    (line_way),
      .line_pending(line_pending),
      .line_errored(line_errored),
      .complete    (complete),
      .bank_set    (bank_set),
      .bank_way    (bank_way),
      .waiting     (bank_wait),
      .errored     (errored)
  );

  // data stage
  logic                                        data_valid;
  logic                                        data_mc;
  logic                                        data_error;
  coord_t                                      data_x;
  coord_t                                      data_y;
  logic   [  READ_ROWS-1:0][READ_ROW_BITS-1:0] window;
  logic   [REGION_BITS-1:0]                    region;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      data_mc    <= bank_mc;
      data_error <= bank_short || errored;
      data_x     <= bank_x;
      data_y     <= bank_y;
    end
  end

  for (genvar row = 0; row < READ_ROWS; row++) begin : g_window
    for (genvar column = 0; column < COLUMN_BANKS; column++) begin : g_column
      assign window[row][column*SEGMENT_BITS+:SEGMENT_BITS] =
          bank_data[(row/2)*COLUMN_BANKS+column][(row%2)*SEGMENT_BITS+:SEGMENT_BITS];
    end
  end

  tsh_cache_assemble #(
      .CHROMA(1'b0)
  ) u_assemble (
      .rows  (window),
      .x     (data_x),
      .y     (data_y),
      .width (width),
      .height(height),
      .data  (region)
  );

  // response
  logic                   response_valid;
  logic                   response_mc;
  logic                   response_error;
  logic [REGION_BITS-1:0] response_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      response_mc    <= data_mc;
      response_error <= data_error;
      response_data  <= region;
    end
  end

  assign read_mc.rsp_valid    = response_valid && response_mc;
  assign read_mc.rsp_data     = response_data;
  assign read_mc.rsp_error    = response_error;
  assign read_match.rsp_valid = response_valid && !response_mc;
  assign read_match.rsp_data  = response_data;
  assign read_match.rsp_error = response_error;

  assign idle                 = !tag_valid && !bank_valid && !data_valid && !response_valid;


endmodule
