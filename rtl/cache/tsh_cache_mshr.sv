module tsh_cache_mshr
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter int unsigned MSHRS      = 24,
    parameter int unsigned READ_LIMIT = 22
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  addr_t                                     base,
    input  logic                [TILE_PITCH_BITS-1:0] pitch_log2,
    // allocation requests of the luma and chroma lookups
    input  logic                                      luma_want,
    input  logic                                      chroma_want,
    output logic                                      luma_grant,
    output logic                                      chroma_grant,
    output logic                                      mshr_one,
    output logic                                      mshr_two,
    input  logic                                      luma_alloc,
    input  logic                                      luma_alloc_pair,
    input  line_t                                     luma_alloc_line,
    input  set_index_t                                luma_alloc_set,
    input  way_index_t                                luma_alloc_way,
    input  set_index_t                                luma_partner_set,
    input  way_index_t                                luma_partner_way,
    input  logic                                      chroma_alloc,
    input  logic                                      chroma_alloc_pair,
    input  line_t                                     chroma_alloc_line,
    input  set_index_t                                chroma_alloc_set,
    input  way_index_t                                chroma_alloc_way,
    input  set_index_t                                chroma_partner_set,
    input  way_index_t                                chroma_partner_way,
           tsh_axi_rd_if.client                       fill,
    // row pairs to the fill buffers and back once written
    output logic                                      luma_push,
    output logic                                      chroma_push,
    output fill_row_t                                 push_row,
    // verilator lint_off UNUSEDSIGNAL
    // entry indices are carried at the width of the largest pool
    input  logic                                      luma_drain,
    input  mshr_index_t                               luma_drain_mshr,
    input  logic                                      luma_drain_pair,
    input  logic                                      chroma_drain,
    input  mshr_index_t                               chroma_drain_mshr,
    input  logic                                      chroma_drain_pair,
    // verilator lint_on UNUSEDSIGNAL
    output completion_t                               luma_complete,
    output completion_t                               chroma_complete,
    output logic                                      idle
);

  localparam int unsigned MB = $clog2(MSHRS);
  localparam int unsigned COUNT_WIDTH = $clog2(MSHRS + 1);
  localparam int unsigned PARTIAL_BITS = AXI_DATA_BITS;
  localparam int unsigned HALF_BEAT = AXI_DATA_BITS / 2;
  localparam logic [8:0] HALF_TILE_OFFSET = 9'd96;

  typedef logic [MB-1:0] index_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // entries and reads
  logic   [MSHRS-1:0]      busy;
  logic   [MSHRS-1:0]      issued;
  logic   [MSHRS-1:0]      six_beat;
  logic   [MSHRS-1:0][2:0] beat_count;
  count_t                  in_flight;

  function automatic index_t lowest(logic [MSHRS-1:0] mask);
    index_t index;
    index = '0;
    for (int entry = MSHRS - 1; entry >= 0; entry--) begin
      if (mask[entry]) index = index_t'(entry);
    end
    return index;
  endfunction

  function automatic index_t highest(logic [MSHRS-1:0] mask);
    index_t index;
    index = '0;
    for (int entry = 0; entry < MSHRS; entry++) begin
      if (mask[entry]) index = index_t'(entry);
    end
    return index;
  endfunction

  // line records
  logic       [MSHRS-1:0]      line_chroma;
  set_index_t [MSHRS-1:0]      line_set;
  way_index_t [MSHRS-1:0]      line_way;
  line_t      [MSHRS-1:0]      line_address;
  logic       [MSHRS-1:0]      line_errored;
  logic       [MSHRS-1:0][1:0] line_written;

  // read records are kept under the index of the line that takes the last
  // beat, which is also the tag, so no entry frees while its read is out.
  index_t     [MSHRS-1:0]      second;

  // two free entries, lowest and highest, so a tile takes both in a clock
  logic       [MSHRS-1:0]      free;
  index_t                      free_low;
  index_t                      free_high;

  assign free      = ~busy;
  assign free_low  = lowest(free);
  assign free_high = highest(free);
  assign mshr_one  = |free;
  assign mshr_two  = |free && free_low != free_high;

  // one group allocates in a clock, alternating when both ask
  logic prefer_luma;

  assign luma_grant   = luma_want && (!chroma_want || prefer_luma);
  assign chroma_grant = chroma_want && !luma_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_luma <= 1'b1;
    end else if (luma_want && chroma_want) begin
      prefer_luma <= !prefer_luma;
    end
  end

  logic       take;
  logic       take_pair;
  logic       take_chroma;
  line_t      take_line;
  set_index_t take_set;
  way_index_t take_way;
  set_index_t take_partner_set;
  way_index_t take_partner_way;
  line_t      take_partner_line;
  logic       take_swap;
  line_t      tag_line;
  set_index_t tag_set;
  way_index_t tag_way;
  line_t      upper_line;
  set_index_t upper_set;
  way_index_t upper_way;

  assign take              = luma_alloc || chroma_alloc;
  assign take_chroma       = chroma_alloc;
  assign take_pair         = chroma_alloc ? chroma_alloc_pair : luma_alloc_pair;
  assign take_line         = chroma_alloc ? chroma_alloc_line : luma_alloc_line;
  assign take_set          = chroma_alloc ? chroma_alloc_set : luma_alloc_set;
  assign take_way          = chroma_alloc ? chroma_alloc_way : luma_alloc_way;
  assign take_partner_set  = chroma_alloc ? chroma_partner_set : luma_partner_set;
  assign take_partner_way  = chroma_alloc ? chroma_partner_way : luma_partner_way;
  assign take_partner_line = '{hr: take_line.hr ^ hr_t'(1), tc: take_line.tc};

  // a tile puts its lower half under the tag and its upper half in the
  // second entry
  assign take_swap         = take_pair && !take_line.hr[0];
  assign tag_line          = take_swap ? take_partner_line : take_line;
  assign tag_set           = take_swap ? take_partner_set : take_set;
  assign tag_way           = take_swap ? take_partner_way : take_way;
  assign upper_line        = take_swap ? take_line : take_partner_line;
  assign upper_set         = take_swap ? take_set : take_partner_set;
  assign upper_way         = take_swap ? take_way : take_partner_way;

  // read issue, a clock after allocation
  logic   issue_valid;
  index_t issue_tag;
  logic   issue_chroma;
  logic   issue_pair;
  line_t  issue_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      issue_tag    <= free_low;
      issue_chroma <= take_chroma;
      issue_pair   <= take_pair;
      issue_line   <= take_line;
    end
  end

  typedef struct packed {
    addr_t    addr;
    axi_len_t len;
    rd_tag_t  tag;
  } request_t;

  request_t                     issue_request;
  request_t                     head;
  logic                         fifo_empty;
  logic     [AXI_ADDR_BITS-1:0] tile_row;
  logic     [AXI_ADDR_BITS-1:0] offset;

  assign tile_row = AXI_ADDR_BITS'(issue_line.hr >> 1) << (9 + 32'(pitch_log2));
  // the fields of a tile offset never overlap, because the pitch holds a row
  assign offset = tile_row | (AXI_ADDR_BITS'(issue_line.tc) << 9) |
      (AXI_ADDR_BITS'(issue_chroma) << 8) |
      ((issue_line.hr[0] && !issue_pair) ? AXI_ADDR_BITS'(HALF_TILE_OFFSET) : '0);

  assign issue_request = '{
          addr: base + offset,
          len: issue_pair ? axi_len_t'(TILE_BEATS - 1) : axi_len_t'(HALF_TILE_BEATS - 1),
          tag: rd_tag_t'(issue_tag)
      };

  tsh_fifo #(
      .DEPTH(MSHRS),
      .WIDTH($bits(request_t))
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (issue_valid),
      .push_data(issue_request),
      // verilator lint_off PINCONNECTEMPTY
      // an entry holds at most one read, so the queue never fills
      .full     (),
      .pop      (fill.ar_valid && fill.ar_ready),
      .pop_data (head),
      .empty    (fifo_empty),
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // reads in flight stay within the pixel class share of the arbiter's IDs.
  // The count only falls while a request waits, so ar_valid holds.
  assign fill.ar_valid = !fifo_empty && in_flight < COUNT_WIDTH'(READ_LIMIT);
  assign fill.ar_addr  = head.addr;
  assign fill.ar_len   = head.len;
  assign fill.ar_tag   = head.tag;

  // beat arrival
  index_t beat_tag;
  logic beat_known;
  logic [2:0] beat_index;
  logic [1:0] beat_phase;
  logic beat_upper;
  index_t beat_line;
  logic beat_error;


  assign beat_tag   = index_t'(fill.r_tag);
  assign beat_known = fill.r_valid && busy[beat_tag] && issued[beat_tag];
  assign beat_index = beat_count[beat_tag];
  assign beat_upper = beat_index < 3'd3;
  assign beat_phase = beat_upper ? beat_index[1:0] : 2'(beat_index - 3'd3);
  assign beat_error = fill.r_resp != AXI_RESP_OKAY;

  assign beat_line  = (six_beat[beat_tag] && beat_upper) ? second[beat_tag] : beat_tag;

  // partial rows between beats
  logic                         stage_valid;
  index_t                       stage_tag;
  index_t                       stage_line;
  logic      [             1:0] stage_phase;
  axi_data_t                    stage_data;
  logic      [PARTIAL_BITS-1:0] partial_read;
  logic      [PARTIAL_BITS-1:0] partial;
  logic      [PARTIAL_BITS-1:0] partial_write;
  logic                         partial_we;
  logic                         bypass_valid;
  index_t                       bypass_tag;
  logic      [PARTIAL_BITS-1:0] bypass_data;

  tsh_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(PARTIAL_BITS)
  ) u_partial (
      .clk  (clk),
      .re   (beat_known && beat_phase != 2'd0),
      .raddr(beat_tag),
      .rdata(partial_read),
      .we   (partial_we),
      .waddr(stage_tag),
      .wdata(partial_write)
  );

  assign partial = (bypass_valid && bypass_tag == stage_tag) ? bypass_data : partial_read;
  assign partial_we = stage_valid && stage_phase != 2'd2;
  assign partial_write = (stage_phase == 2'd0) ? stage_data :
      PARTIAL_BITS'(stage_data[AXI_DATA_BITS-1:HALF_BEAT]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      bypass_valid <= 1'b0;
    end else begin
      stage_valid  <= beat_known;
      bypass_valid <= partial_we;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_known) begin
      stage_tag   <= beat_tag;
      stage_line  <= beat_line;
      stage_phase <= beat_phase;
      stage_data  <= fill.r_data;
    end
    if (partial_we) begin
      bypass_tag  <= stage_tag;
      bypass_data <= partial_write;
    end
  end

  // completed row pairs
  logic row_ready;

  assign row_ready   = stage_valid && stage_phase != 2'd0;
  assign luma_push   = row_ready && !line_chroma[stage_line];
  assign chroma_push = row_ready && line_chroma[stage_line];

  always_comb begin
    push_row.mshr   = mshr_index_t'(stage_line);
    push_row.set    = line_set[stage_line];
    push_row.way    = line_way[stage_line];
    push_row.hr_odd = line_address[stage_line].hr[0];
    push_row.tc_odd = line_address[stage_line].tc[0];
    push_row.pair   = stage_phase == 2'd2;
    if (stage_phase == 2'd1) begin
      push_row.data = {stage_data[HALF_BEAT-1:0], partial};
    end else begin
      push_row.data = {stage_data, partial[HALF_BEAT-1:0]};
    end
  end

  // rows written to the banks come back a clock later. The line turns valid
  // and its entry frees in the clock after its last row was written.
  logic   luma_written;
  index_t luma_written_line;
  logic   luma_written_pair;
  logic   chroma_written;
  index_t chroma_written_line;
  logic   chroma_written_pair;
  logic   luma_done;
  logic   chroma_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_written   <= 1'b0;
      chroma_written <= 1'b0;
    end else begin
      luma_written   <= luma_drain;
      chroma_written <= chroma_drain;
    end
  end

  always_ff @(posedge clk) begin
    luma_written_line   <= index_t'(luma_drain_mshr);
    luma_written_pair   <= luma_drain_pair;
    chroma_written_line <= index_t'(chroma_drain_mshr);
    chroma_written_pair <= chroma_drain_pair;
  end

  assign luma_done = luma_written && line_written[luma_written_line][!luma_written_pair];
  assign chroma_done = chroma_written && line_written[chroma_written_line][!chroma_written_pair];

  assign luma_complete = '{
          valid: luma_done,
          set: line_set[luma_written_line],
          way: line_way[luma_written_line],
          errored: line_errored[luma_written_line],
          line: line_address[luma_written_line]
      };
  assign chroma_complete = '{
          valid: chroma_done,
          set: line_set[chroma_written_line],
          way: line_way[chroma_written_line],
          errored: line_errored[chroma_written_line],
          line: line_address[chroma_written_line]
      };

  // entry control
  index_t take_second;

  assign take_second = free_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= '0;
      issued     <= '0;
      beat_count <= '0;
      in_flight  <= '0;
    end else begin
      if (take) begin
        busy[free_low] <= 1'b1;
        if (take_pair) begin
          busy[take_second] <= 1'b1;
        end
      end
      if (luma_done) begin
        busy[luma_written_line] <= 1'b0;
      end
      if (chroma_done) begin
        busy[chroma_written_line] <= 1'b0;
      end
      if (fill.ar_valid && fill.ar_ready) begin
        issued[index_t'(head.tag)] <= 1'b1;
      end
      if (beat_known) begin
        beat_count[beat_tag] <= fill.r_last ? 3'd0 : beat_index + 3'd1;
        if (fill.r_last) begin
          issued[beat_tag] <= 1'b0;
        end
      end
      in_flight <= in_flight + COUNT_WIDTH'(fill.ar_valid && fill.ar_ready) -
          COUNT_WIDTH'(beat_known && fill.r_last);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      line_chroma[free_low]  <= take_chroma;
      line_set[free_low]     <= tag_set;
      line_way[free_low]     <= tag_way;
      line_address[free_low] <= tag_line;
      line_errored[free_low] <= 1'b0;
      line_written[free_low] <= '0;
      six_beat[free_low]     <= take_pair;
      second[free_low]       <= take_second;
      if (take_pair) begin
        line_chroma[take_second]  <= take_chroma;
        line_set[take_second]     <= upper_set;
        line_way[take_second]     <= upper_way;
        line_address[take_second] <= upper_line;
        line_errored[take_second] <= 1'b0;
        line_written[take_second] <= '0;
      end
    end
    if (beat_known && beat_error) begin
      line_errored[beat_line] <= 1'b1;
    end
    if (luma_written) begin
      line_written[luma_written_line][luma_written_pair] <= 1'b1;
    end
    if (chroma_written) begin
      line_written[chroma_written_line][chroma_written_pair] <= 1'b1;
    end
  end

  assign idle = !(|busy) && in_flight == '0 && fifo_empty && !issue_valid && !stage_valid;

endmodule
