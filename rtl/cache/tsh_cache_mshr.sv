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
    // lookup allocations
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
    // fill buffer rows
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

  localparam int unsigned LINES = (3 * MSHRS < 64) ? 3 * MSHRS : 64;
  localparam int unsigned LINE_INDEX_BITS = $clog2(LINES);
  localparam int unsigned READ_INDEX_BITS = $clog2(MSHRS);
  localparam int unsigned COUNT_WIDTH = $clog2(MSHRS + 1);
  localparam int unsigned PARTIAL_BITS = AXI_DATA_BITS;
  localparam int unsigned HALF_BEAT = AXI_DATA_BITS / 2;
  localparam int unsigned GROUPS = 2;
  localparam int unsigned RUN_BITS = $clog2(REF_READ_LINES + 1);
  localparam int unsigned PAGE_COLUMN_BITS = $clog2(TILE_PAGE_TILES);
  localparam int unsigned POSITION_BITS = PAGE_COLUMN_BITS + 1;
  localparam int unsigned PAGE_SHIFT = $clog2(TILE_PAGE_BYTES);
  localparam int unsigned CHROMA_SHIFT = $clog2(TILE_CHROMA_OFFSET);
  localparam int unsigned LINE_BYTES = TILE_PLANE_BYTES / 2;
  localparam int unsigned WAIT_BITS = 6;
  localparam int unsigned ROW_SHIFT = $clog2(TILE_BYTES);
  localparam int unsigned LUMA = 0;

  // read close limits, in clocks
  localparam logic [WAIT_BITS-1:0] LUMA_OPEN_LIMIT = WAIT_BITS'(32);
  localparam logic [WAIT_BITS-1:0] LUMA_IDLE_LIMIT = WAIT_BITS'(8);
  localparam logic [WAIT_BITS-1:0] CHROMA_OPEN_LIMIT = WAIT_BITS'(8);
  localparam logic [WAIT_BITS-1:0] CHROMA_IDLE_LIMIT = WAIT_BITS'(4);

  typedef logic [LINE_INDEX_BITS-1:0] line_index_t;
  typedef logic [READ_INDEX_BITS-1:0] read_index_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [RUN_BITS-1:0] run_t;
  typedef logic [POSITION_BITS-1:0] position_t;
  typedef logic [WAIT_BITS-1:0] wait_t;
  typedef logic [HR_BITS-2:0] tile_row_t;
  typedef logic [TC_BITS-PAGE_COLUMN_BITS-1:0] page_t;

  // both pools share the priority encoders
  if (MSHRS > LINES || LINES > PICK_WIDTH) begin : g_bad_pools
    $error("MSHRS must not exceed the fill lines, nor the fill lines PICK_WIDTH");
  end

  // fill lines
  logic        [LINES-1:0]      line_busy;
  logic        [LINES-1:0]      line_chroma;
  set_index_t  [LINES-1:0]      line_set;
  way_index_t  [LINES-1:0]      line_way;
  line_t       [LINES-1:0]      line_address;
  logic        [LINES-1:0]      line_errored;
  logic        [LINES-1:0][1:0] line_written;
  line_index_t [LINES-1:0]      line_next;

  // MSHRs by read tag
  logic        [MSHRS-1:0]      read_busy;
  logic        [MSHRS-1:0]      read_issued;
  line_index_t [MSHRS-1:0]      read_current;
  logic        [MSHRS-1:0][1:0] read_phase;
  count_t                       in_flight;

  // free entries
  logic        [LINES-1:0]      line_free;
  line_index_t                  line_low;
  line_index_t                  line_high;
  logic        [MSHRS-1:0]      read_free;
  read_index_t                  read_low;
  read_index_t                  read_high;
  logic                         read_spare;
  logic                         issue_valid;

  assign line_free  = ~line_busy;
  assign line_low   = line_index_t'(lowest_set(PICK_WIDTH'(line_free)));
  assign line_high  = line_index_t'(highest_set(PICK_WIDTH'(line_free)));
  assign read_free  = ~read_busy;
  assign read_low   = read_index_t'(lowest_set(PICK_WIDTH'(read_free)));
  assign read_high  = read_index_t'(highest_set(PICK_WIDTH'(read_free)));

  // keep a second MSHR free while the issue stage holds an allocation, because that
  // allocation may still take one
  assign read_spare = issue_valid ? (|read_free && read_low != read_high) : |read_free;
  assign mshr_one   = |line_free && read_spare;
  assign mshr_two   = |line_free && line_low != line_high && read_spare;

  // luma and chroma grant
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

  // allocation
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
  line_t      first_line;
  set_index_t first_set;
  way_index_t first_way;
  line_t      second_line;
  set_index_t second_set;
  way_index_t second_way;

  assign take              = luma_alloc || chroma_alloc;
  assign take_chroma       = chroma_alloc;
  assign take_pair         = chroma_alloc ? chroma_alloc_pair : luma_alloc_pair;
  assign take_line         = chroma_alloc ? chroma_alloc_line : luma_alloc_line;
  assign take_set          = chroma_alloc ? chroma_alloc_set : luma_alloc_set;
  assign take_way          = chroma_alloc ? chroma_alloc_way : luma_alloc_way;
  assign take_partner_set  = chroma_alloc ? chroma_partner_set : luma_partner_set;
  assign take_partner_way  = chroma_alloc ? chroma_partner_way : luma_partner_way;
  assign take_partner_line = '{hr: take_line.hr ^ hr_t'(1), tc: take_line.tc};

  // upper half first
  assign take_swap         = take_pair && take_line.hr[0];
  assign first_line        = take_swap ? take_partner_line : take_line;
  assign first_set         = take_swap ? take_partner_set : take_set;
  assign first_way         = take_swap ? take_partner_way : take_way;
  assign second_line       = take_swap ? take_line : take_partner_line;
  assign second_set        = take_swap ? take_set : take_partner_set;
  assign second_way        = take_swap ? take_way : take_partner_way;

  // issue stage
  logic        issue_chroma;
  logic        issue_pair;
  line_t       issue_line;
  line_index_t issue_first;
  line_index_t issue_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      issue_chroma <= take_chroma;
      issue_pair   <= take_pair;
      issue_line   <= first_line;
      issue_first  <= line_low;
      issue_last   <= take_pair ? line_high : line_low;
    end
  end

  // page position
  tile_row_t issue_row;
  page_t     issue_page;
  position_t issue_position;
  position_t issue_end;
  run_t      issue_lines;
  addr_t     issue_offset;
  addr_t     issue_addr;

  assign issue_row = issue_line.hr[HR_BITS-1:1];
  assign issue_page = issue_line.tc[TC_BITS-1:PAGE_COLUMN_BITS];
  assign issue_position = {issue_line.tc[PAGE_COLUMN_BITS-1:0], issue_line.hr[0]};
  assign issue_end = issue_position + position_t'(issue_pair);
  assign issue_lines = issue_pair ? run_t'(2) : run_t'(1);

  // the fields are ORed, because a page holds a plane's run and the pitch holds the pages
  assign issue_offset = (AXI_ADDR_BITS'(issue_row) << (ROW_SHIFT + 32'(pitch_log2))) |
      (AXI_ADDR_BITS'(issue_page) << PAGE_SHIFT) | (AXI_ADDR_BITS'(issue_chroma) << CHROMA_SHIFT) |
      AXI_ADDR_BITS'(32'(issue_position) * LINE_BYTES);
  assign issue_addr = base + issue_offset;

  // open reads per group
  logic        [GROUPS-1:0] open_valid;
  read_index_t [GROUPS-1:0] open_read;
  line_index_t [GROUPS-1:0] open_last;
  tile_row_t   [GROUPS-1:0] open_row;
  page_t       [GROUPS-1:0] open_page;
  position_t   [GROUPS-1:0] open_end;
  run_t        [GROUPS-1:0] open_lines;
  wait_t       [GROUPS-1:0] open_age;
  wait_t       [GROUPS-1:0] open_idle;
  addr_t       [GROUPS-1:0] open_addr;

  logic                     issue_group;
  logic                     extend;
  logic                     forced;
  logic        [GROUPS-1:0] ready;
  logic                     push_valid;
  logic                     push_group;
  logic                     open_new;

  assign issue_group = issue_chroma;

  assign extend = issue_valid && open_valid[issue_group] &&
      open_row[issue_group] == issue_row && open_page[issue_group] == issue_page &&
      {1'b0, issue_position} == {1'b0, open_end[issue_group]} + 1'b1 &&
      {1'b0, open_lines[issue_group]} + {1'b0, issue_lines} <= (RUN_BITS + 1)'(REF_READ_LINES);

  assign open_new = issue_valid && !extend;
  assign forced = open_new && open_valid[issue_group];

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      logic full;
      logic waited;
      full = open_lines[group] == run_t'(REF_READ_LINES) || &open_end[group];
      if (group == LUMA) begin
        waited = open_age[group] >= LUMA_OPEN_LIMIT || open_idle[group] >= LUMA_IDLE_LIMIT;
      end else begin
        waited = open_age[group] >= CHROMA_OPEN_LIMIT || open_idle[group] >= CHROMA_IDLE_LIMIT;
      end
      ready[group] = open_valid[group] && !(issue_valid && issue_group == 1'(group)) &&
          (full || waited);
    end
  end

  // read queue push
  assign push_valid = forced || |ready;
  assign push_group = forced ? issue_group : !ready[LUMA];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= '0;
    end else begin
      if (push_valid) begin
        open_valid[push_group] <= 1'b0;
      end
      if (open_new) begin
        open_valid[issue_group] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      if (open_age[group] != '1) open_age[group] <= open_age[group] + 1'b1;
      if (open_idle[group] != '1) open_idle[group] <= open_idle[group] + 1'b1;
    end
    if (extend) begin
      open_last[issue_group]  <= issue_last;
      open_end[issue_group]   <= issue_end;
      open_lines[issue_group] <= open_lines[issue_group] + issue_lines;
      open_idle[issue_group]  <= '0;
    end
    if (open_new) begin
      open_read[issue_group]  <= read_low;
      open_last[issue_group]  <= issue_last;
      open_row[issue_group]   <= issue_row;
      open_page[issue_group]  <= issue_page;
      open_end[issue_group]   <= issue_end;
      open_lines[issue_group] <= issue_lines;
      open_age[issue_group]   <= '0;
      open_idle[issue_group]  <= '0;
      open_addr[issue_group]  <= issue_addr;
    end
  end

  // read requests
  typedef struct packed {
    addr_t    addr;
    axi_len_t len;
    rd_tag_t  tag;
  } request_t;

  request_t push_request;
  request_t head;
  logic     fifo_empty;

  assign push_request = '{
          addr: open_addr[push_group],
          len: axi_len_t'(3 * 32'(open_lines[push_group]) - 1),
          tag: rd_tag_t'(open_read[push_group])
      };

  tsh_fifo #(
      .DEPTH(MSHRS),
      .WIDTH($bits(request_t))
  ) u_requests (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_valid),
      .push_data(push_request),
      // verilator lint_off PINCONNECTEMPTY
      // every queued read holds its own MSHR, so the queue never fills
      .full     (),
      .pop      (fill.ar_valid && fill.ar_ready),
      .pop_data (head),
      .empty    (fifo_empty),
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // reads in flight are held to the pixel share of the arbiter's IDs. This never drops
  // ar_valid, because the count only falls while a request waits
  assign fill.ar_valid = !fifo_empty && in_flight < COUNT_WIDTH'(READ_LIMIT);
  assign fill.ar_addr  = head.addr;
  assign fill.ar_len   = head.len;
  assign fill.ar_tag   = head.tag;

  // beat arrival
  read_index_t       beat_tag;
  logic              beat_known;
  logic              beat_error;
  line_index_t       beat_line;
  logic        [1:0] beat_phase;

  assign beat_tag   = read_index_t'(fill.r_tag);
  assign beat_known = fill.r_valid && read_busy[beat_tag] && read_issued[beat_tag];
  assign beat_line  = read_current[beat_tag];
  assign beat_phase = read_phase[beat_tag];
  assign beat_error = fill.r_resp != AXI_RESP_OKAY;

  // partial rows between beats
  logic                           stage_valid;
  read_index_t                    stage_tag;
  line_index_t                    stage_line;
  logic        [             1:0] stage_phase;
  axi_data_t                      stage_data;
  logic        [PARTIAL_BITS-1:0] partial_read;
  logic        [PARTIAL_BITS-1:0] partial;
  logic        [PARTIAL_BITS-1:0] partial_write;
  logic                           partial_we;
  logic                           bypass_valid;
  read_index_t                    bypass_tag;
  logic        [PARTIAL_BITS-1:0] bypass_data;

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

  // a written row returns a clock later, and the line turns valid and frees its fill
  // line in the clock after its last row
  logic        luma_written;
  line_index_t luma_written_line;
  logic        luma_written_pair;
  logic        chroma_written;
  line_index_t chroma_written_line;
  logic        chroma_written_pair;
  logic        luma_done;
  logic        chroma_done;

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
    luma_written_line   <= line_index_t'(luma_drain_mshr);
    luma_written_pair   <= luma_drain_pair;
    chroma_written_line <= line_index_t'(chroma_drain_mshr);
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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_busy   <= '0;
      read_busy   <= '0;
      read_issued <= '0;
      in_flight   <= '0;
    end else begin
      if (take) begin
        line_busy[line_low] <= 1'b1;
        if (take_pair) begin
          line_busy[line_high] <= 1'b1;
        end
      end
      if (luma_done) begin
        line_busy[luma_written_line] <= 1'b0;
      end
      if (chroma_done) begin
        line_busy[chroma_written_line] <= 1'b0;
      end
      if (open_new) begin
        read_busy[read_low] <= 1'b1;
      end
      if (fill.ar_valid && fill.ar_ready) begin
        read_issued[read_index_t'(head.tag)] <= 1'b1;
      end
      if (beat_known && fill.r_last) begin
        read_busy[beat_tag]   <= 1'b0;
        read_issued[beat_tag] <= 1'b0;
      end
      in_flight <= in_flight + COUNT_WIDTH'(fill.ar_valid && fill.ar_ready) -
          COUNT_WIDTH'(beat_known && fill.r_last);
    end
  end

  // beat steering along the line links
  always_ff @(posedge clk) begin
    if (open_new) begin
      read_current[read_low] <= issue_first;
      read_phase[read_low]   <= 2'd0;
    end
    if (beat_known) begin
      if (beat_phase == 2'd2) begin
        read_phase[beat_tag]   <= 2'd0;
        read_current[beat_tag] <= line_next[beat_line];
      end else begin
        read_phase[beat_tag] <= beat_phase + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      line_chroma[line_low]  <= take_chroma;
      line_set[line_low]     <= first_set;
      line_way[line_low]     <= first_way;
      line_address[line_low] <= first_line;
      line_errored[line_low] <= 1'b0;
      line_written[line_low] <= '0;
      if (take_pair) begin
        line_next[line_low]     <= line_high;
        line_chroma[line_high]  <= take_chroma;
        line_set[line_high]     <= second_set;
        line_way[line_high]     <= second_way;
        line_address[line_high] <= second_line;
        line_errored[line_high] <= 1'b0;
        line_written[line_high] <= '0;
      end
    end
    if (extend) begin
      line_next[open_last[issue_group]] <= issue_first;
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

  assign idle = !(|line_busy) && !(|read_busy) && in_flight == '0 && fifo_empty &&
      !issue_valid && !stage_valid && !(|open_valid);

endmodule
