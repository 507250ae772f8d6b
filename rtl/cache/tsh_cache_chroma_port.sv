module tsh_cache_chroma_port
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  int unsigned SETS           = 16,
    parameter  int unsigned WAYS           = 8,
    localparam int unsigned PROBES         = 4,
    localparam int unsigned ROW_PAIRS      = 2,
    localparam int unsigned BANKS          = ROW_PAIRS * COLUMN_BANKS,
    localparam int unsigned CLASS_SET_BITS = $clog2(SETS) - 1,
    localparam int unsigned ADDR_BITS      = CLASS_SET_BITS + $clog2(WAYS)
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
           tsh_cache_read_if.cache                                    read_chroma,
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

  localparam int unsigned LINES = 3;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);

  // split a half-tile row into two accesses when there is one set per class, because two
  // of its columns then share a set
  localparam bit SPLIT = CLASS_SET_BITS == 0;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;

  // one access per half-tile row
  logic       tag_valid;
  block_seq_t tag_seq;
  coord_t     tag_x;
  coord_t     tag_y;
  hr_t        tag_hr;
  logic       tag_second;
  logic       tag_last;
  logic       tag_load;
  logic       bank_load;
  logic       accept;
  pin_t       tag_block;
  dim_t       column_first;
  dim_t       column_last;
  dim_t       row_first;
  dim_t       row_last;
  box_t       request_box;
  box_t       box;
  logic       more_columns;
  hr_t        first_hr;

  assign tag_block         = pin_t'(oldest_count + count_t'(block_seq_t'(tag_seq - oldest_seq)));
  assign column_first      = clamp(edge_t'(tag_x), width);
  assign column_last       = clamp(edge_t'(tag_x) + edge_t'(REGION_WIDTH - 1), width);
  assign row_first         = clamp(edge_t'(tag_y), height);
  assign row_last          = clamp(edge_t'(tag_y) + edge_t'(REGION_HEIGHT - 1), height);

  assign request_box.tc_lo = tc_t'(column_first >> 4);
  assign request_box.tc_hi = tc_t'(column_last >> 4);
  assign request_box.hr_lo = hr_t'(row_first >> 2);
  assign request_box.hr_hi = hr_t'(row_last >> 2);

  always_comb begin
    box          = request_box;
    box.hr_lo    = tag_hr;
    box.hr_hi    = tag_hr;
    more_columns = 1'b0;
    if (SPLIT) begin
      if (tag_second) begin
        box.tc_lo = request_box.tc_lo + tc_t'(2);
      end else if ({1'b0, request_box.tc_hi} > {1'b0, request_box.tc_lo} + (TC_BITS + 1)'(1)) begin
        box.tc_hi    = request_box.tc_lo + tc_t'(1);
        more_columns = 1'b1;
      end
    end
  end

  assign tag_last = !more_columns && tag_hr == request_box.hr_hi;

  assign read_chroma.req_ready = !tag_valid || (bank_load && tag_last);
  assign accept = read_chroma.req_valid && read_chroma.req_ready;
  assign tag_load = bank_load && tag_valid;

  // first half-tile row
  always_comb begin
    first_hr = hr_t'(clamp(edge_t'(read_chroma.req_y), height) >> 2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
    end else if (accept) begin
      tag_valid <= 1'b1;
    end else if (tag_load && tag_last) begin
      tag_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      tag_seq    <= read_chroma.req_seq;
      tag_x      <= read_chroma.req_x;
      tag_y      <= read_chroma.req_y;
      tag_hr     <= first_hr;
      tag_second <= 1'b0;
    end else if (tag_load && !tag_last) begin
      if (more_columns) begin
        tag_second <= 1'b1;
      end else begin
        tag_second <= 1'b0;
        tag_hr     <= tag_hr + 1'b1;
      end
    end
  end

  // access lines
  logic listed;
  logic skipped;

  always_comb begin
    listed = 1'b0;
    for (int entry = 0; entry < ERROR_ENTRIES; entry++) begin
      if (error_entries[entry].valid && error_entries[entry].chroma && in_box(
              widen(error_entries[entry].line), box
          )) begin
        listed = 1'b1;
      end
    end
  end

  assign skipped = skip_all || (forced_valid && forced_block == tag_block);

  logic  [LINES-1:0] line_present;
  set_t  [LINES-1:0] line_set;
  way_t  [LINES-1:0] line_way;
  logic  [LINES-1:0] line_found;
  logic  [LINES-1:0] line_pending;
  logic  [LINES-1:0] line_errored;
  line_t [LINES-1:0] line_at;

  // columns are formed one bit wider to avoid wrapping past the last one
  for (genvar k = 0; k < LINES; k++) begin : g_line
    wide_line_t  wide;
    int unsigned probe;

    assign wide.hr = {1'b0, box.hr_lo};
    assign wide.tc = {1'b0, box.tc_lo} + (TC_BITS + 1)'(k);
    assign line_at[k] = narrow(wide);
    assign line_present[k] = wide.tc <= {1'b0, box.tc_hi};
    assign line_set[k] = set_t'(set_of(line_at[k], 1'b1, CLASS_SET_BITS));

    // the first and third column share a class bank and take its two probes
    assign probe = 2 * 32'(wide.tc[0]) + 32'(k == 2);

    assign line_found[k] = probe_hit[probe];
    assign line_way[k] = way_t'(probe_way[probe]);
    assign line_pending[k] = probe_pending[probe];
    assign line_errored[k] = probe_errored[probe];
  end

  // probe line select
  for (genvar probe = 0; probe < PROBES; probe++) begin : g_probe
    logic [1:0] column;

    assign column = 2'(1'(probe / 2) ^ box.tc_lo[0]) + 2'(2 * (probe % 2));
    assign probe_line[probe] = (column <= 2'd2) ? line_at[column] : line_at[0];
  end

  // bank words
  logic [BANKS-1:0]                tag_bank;
  logic [BANKS-1:0][ADDR_BITS-1:0] tag_addr;
  logic [      8:0]                group_first;
  logic [      8:0]                group_last;
  dim_t                            line_top;

  assign group_first = 9'(column_first >> 3);
  assign group_last  = 9'(column_last >> 3);
  assign line_top    = dim_t'({box.hr_lo, 2'b00});

  for (genvar pair = 0; pair < ROW_PAIRS; pair++) begin : g_pair
    logic pair_used;
    dim_t pair_top;

    assign pair_top  = line_top + dim_t'(2 * pair);
    assign pair_used = pair_top + dim_t'(1) >= row_first && pair_top <= row_last;

    for (genvar column = 0; column < COLUMN_BANKS; column++) begin : g_column
      localparam int unsigned BANK = pair * COLUMN_BANKS + column;
      logic [1:0] group_step;
      logic [8:0] group;
      logic       group_used;
      logic [1:0] group_tile;

      assign group_step = 2'(column) - group_first[1:0];
      assign group = group_first + 9'(group_step);
      assign group_used = group <= group_last && group[8:1] >= box.tc_lo && group[8:1] <= box.tc_hi;
      assign group_tile = 2'(group[8:1] - box.tc_lo);

      assign tag_bank[BANK] = pair_used && group_used;
      assign tag_addr[BANK] = (group_tile < 2'(LINES)) ? ADDR_BITS'(word_of_line(
          set_index_t'(line_set[group_tile]),
          way_index_t'(line_way[group_tile]),
          CLASS_SET_BITS,
          WAY_BITS
      )) : '0;
    end
  end

  // bank stage
  logic                              bank_valid;
  logic                              bank_first;
  logic                              bank_final;
  logic                              bank_short;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  pin_t                              bank_block;
  // verilator lint_on UNUSEDSIGNAL
  coord_t                            bank_x;
  coord_t                            bank_y;
  hr_t                               bank_hr;
  tc_t                               bank_left;
  tc_t                               bank_right;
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
  logic                              tag_first;

  assign pending   = |bank_wait;
  assign fire      = bank_valid && !fill_full && (bank_short || !pending);
  assign bank_load = !bank_valid || fire;
  assign bank_read = fire ? bank_used : '0;
  assign bank_addr = bank_word;
  assign tag_first = tag_hr == request_box.hr_lo && !tag_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid <= 1'b0;
    end else if (bank_load) begin
      bank_valid <= tag_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_load) begin
      bank_first   <= tag_first;
      bank_final   <= tag_last;
      bank_block   <= tag_block;
      bank_x       <= tag_x;
      bank_y       <= tag_y;
      bank_hr      <= box.hr_lo;
      bank_left    <= box.tc_lo;
      bank_right   <= box.tc_hi;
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

  // each access fills the samples whose source lies in its lines
  logic                                        data_valid;
  logic                                        data_first;
  logic                                        data_final;
  logic                                        data_error;
  coord_t                                      data_x;
  coord_t                                      data_y;
  hr_t                                         data_hr;
  // verilator lint_off UNUSEDSIGNAL
  // the columns of an access matter only where a half-tile row is split
  tc_t                                         data_left;
  tc_t                                         data_right;
  // verilator lint_on UNUSEDSIGNAL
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
      data_first <= bank_first;
      data_final <= bank_final;
      data_error <= bank_short || errored;
      data_x     <= bank_x;
      data_y     <= bank_y;
      data_hr    <= bank_hr;
      data_left  <= bank_left;
      data_right <= bank_right;
    end
  end

  for (genvar row = 0; row < READ_ROWS; row++) begin : g_window
    for (genvar column = 0; column < COLUMN_BANKS; column++) begin : g_column
      assign window[row][column*SEGMENT_BITS+:SEGMENT_BITS] =
          bank_data[((row%LINE_ROWS)/2)*COLUMN_BANKS+column][(row%2)*SEGMENT_BITS+:SEGMENT_BITS];
    end
  end

  tsh_cache_assemble #(
      .CHROMA(1'b1)
  ) u_assemble (
      .rows  (window),
      .x     (data_x),
      .y     (data_y),
      .width (width),
      .height(height),
      .data  (region)
  );

  logic [REGION_HEIGHT-1:0] row_mine;
  logic [ REGION_WIDTH-1:0] column_mine;

  for (genvar row = 0; row < REGION_HEIGHT; row++) begin : g_row_mine
    assign row_mine[row] = hr_t'(clamp(edge_t'(data_y) + edge_t'(row), height) >> 2) == data_hr;
  end

  for (genvar column = 0; column < REGION_WIDTH; column++) begin : g_column_mine
    if (SPLIT) begin : g_split
      tc_t tile;
      assign tile = tc_t'(clamp(edge_t'(data_x) + edge_t'(column), width) >> 4);
      assign column_mine[column] = tile >= data_left && tile <= data_right;
    end else begin : g_whole
      assign column_mine[column] = 1'b1;
    end
  end

  // response
  logic                   response_valid;
  logic                   response_error;
  logic [REGION_BITS-1:0] response_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= data_valid && data_final;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      response_error <= data_error || (!data_first && response_error);
      for (int row = 0; row < REGION_HEIGHT; row++) begin
        for (int column = 0; column < REGION_WIDTH; column++) begin
          if (row_mine[row] && column_mine[column]) begin
            response_data[SAMPLE_BITS*(REGION_WIDTH*row+column)+:SAMPLE_BITS] <=
                region[SAMPLE_BITS*(REGION_WIDTH*row+column)+:SAMPLE_BITS];
          end
        end
      end
    end
  end

  assign read_chroma.rsp_valid = response_valid;
  assign read_chroma.rsp_data = response_data;
  assign read_chroma.rsp_error = response_error;

  assign idle = !tag_valid && !bank_valid && !data_valid && !response_valid;


endmodule
