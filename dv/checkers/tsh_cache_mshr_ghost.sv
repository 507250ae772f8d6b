module tsh_cache_mshr_ghost
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  int unsigned MSHRS           = 24,
    localparam int unsigned LINES           = (3 * MSHRS < 64) ? 3 * MSHRS : 64,
    localparam int unsigned LINE_INDEX_BITS = $clog2(LINES),
    localparam int unsigned READ_INDEX_BITS = $clog2(MSHRS),
    localparam int unsigned RUN_BITS        = $clog2(REF_READ_LINES + 1),
    localparam int unsigned BEAT_BITS       = $clog2(AXI_MAX_READ_BURST + 1),
    localparam int unsigned SLOT_BITS       = $clog2(REF_READ_LINES)
) (
    input logic clk,
    input logic rst_n,

    // allocations of the lookups
    input logic       luma_alloc,
    input logic       luma_alloc_pair,
    input line_t      luma_alloc_line,
    input set_index_t luma_alloc_set,
    input way_index_t luma_alloc_way,
    input set_index_t luma_partner_set,
    input way_index_t luma_partner_way,
    input logic       chroma_alloc,
    input logic       chroma_alloc_pair,
    input line_t      chroma_alloc_line,
    input set_index_t chroma_alloc_set,
    input way_index_t chroma_alloc_way,
    input set_index_t chroma_partner_set,
    input way_index_t chroma_partner_way,

    // read issue stage registers
    input logic                                            issue_valid,
    input logic                                            issue_chroma,
    input logic                                            issue_pair,
    input logic [LINE_INDEX_BITS-1:0]                      issue_first,
    input logic [LINE_INDEX_BITS-1:0]                      issue_last,
    input logic [                1:0][READ_INDEX_BITS-1:0] open_read,

    // read channel
    input logic           ar_fire,
    input axi_len_t       ar_len,
    input rd_tag_t        ar_tag,
    input logic           r_valid,
    input rd_tag_t        r_tag,
    input logic           r_last,
    input logic     [1:0] r_resp,

    // fill buffers
    input logic        row_push,
    input mshr_index_t row_push_mshr,
    input logic        row_push_pair,
    input logic        luma_drain,
    input mshr_index_t luma_drain_mshr,
    input logic        luma_drain_pair,
    input logic        chroma_drain,
    input mshr_index_t chroma_drain_mshr,
    input logic        chroma_drain_pair,

    // fill lines as allocated
    output logic       [LINES-1:0]                      held,
    output logic       [LINES-1:0]                      issuing,
    output logic       [LINES-1:0]                      owned,
    output logic       [LINES-1:0][READ_INDEX_BITS-1:0] owner,
    output logic       [LINES-1:0]                      received,
    output logic       [LINES-1:0]                      line_chroma,
    output set_index_t [LINES-1:0]                      line_set,
    output way_index_t [LINES-1:0]                      line_way,
    output line_t      [LINES-1:0]                      line_address,
    output logic       [LINES-1:0]                      line_errored,
    output logic       [LINES-1:0][                1:0] pushed,
    output logic       [LINES-1:0][                1:0] drained,
    output logic       [LINES-1:0][      SLOT_BITS-1:0] position,
    output logic       [LINES-1:0]                      next_found,
    output logic       [LINES-1:0][LINE_INDEX_BITS-1:0] next_line,

    // reads
    output logic [MSHRS-1:0]                      read_open,
    output logic [MSHRS-1:0]                      read_sent,
    output logic [MSHRS-1:0]                      read_chroma,
    output logic [MSHRS-1:0][       RUN_BITS-1:0] read_lines,
    output logic [MSHRS-1:0][       RUN_BITS-1:0] read_done,
    output logic [MSHRS-1:0][                1:0] read_phase,
    output logic [MSHRS-1:0][      BEAT_BITS-1:0] beats_left,
    output logic [MSHRS-1:0]                      head_found,
    output logic [MSHRS-1:0][LINE_INDEX_BITS-1:0] head_line,
    output logic [MSHRS-1:0]                      tail_found,
    output logic [MSHRS-1:0][LINE_INDEX_BITS-1:0] tail_line,

    // an allocation joining its read, a clock after the issue stage
    output logic                       join_valid,
    output logic                       join_group,
    output logic [READ_INDEX_BITS-1:0] join_read,
    output logic                       join_new,
    output logic [       RUN_BITS-1:0] join_lines,

    // the beat of this clock and the row it completes next clock
    output logic                       beat_tag_known,
    output logic [READ_INDEX_BITS-1:0] beat_read,
    output logic                       row_valid,
    output logic [LINE_INDEX_BITS-1:0] row_line,
    output logic                       row_pair,

    // completions due this clock
    output logic                       luma_due,
    output logic [LINE_INDEX_BITS-1:0] luma_due_line,
    output logic                       chroma_due,
    output logic [LINE_INDEX_BITS-1:0] chroma_due_line
);

  typedef logic [LINE_INDEX_BITS-1:0] line_index_t;
  typedef logic [READ_INDEX_BITS-1:0] read_index_t;
  typedef logic [RUN_BITS-1:0] run_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  // allocation inputs, kept for the issue stage in read order
  logic       take;
  logic       take_pair;
  logic       take_chroma;
  line_t      take_line;
  set_index_t take_set;
  way_index_t take_way;
  set_index_t take_partner_set;
  way_index_t take_partner_way;
  logic       take_swap;

  assign take = luma_alloc || chroma_alloc;
  assign take_pair = chroma_alloc ? chroma_alloc_pair : luma_alloc_pair;
  assign take_chroma = chroma_alloc;
  assign take_line = chroma_alloc ? chroma_alloc_line : luma_alloc_line;
  assign take_set = chroma_alloc ? chroma_alloc_set : luma_alloc_set;
  assign take_way = chroma_alloc ? chroma_alloc_way : luma_alloc_way;
  assign take_partner_set = chroma_alloc ? chroma_partner_set : luma_partner_set;
  assign take_partner_way = chroma_alloc ? chroma_partner_way : luma_partner_way;

  // a tile is read upper half first
  assign take_swap = take_pair && take_line.hr[0];

  line_t      first_line;
  set_index_t first_set;
  way_index_t first_way;
  line_t      second_line;
  set_index_t second_set;
  way_index_t second_way;

  always_ff @(posedge clk) begin
    if (take) begin
      first_line.hr  <= take_line.hr ^ hr_t'(take_swap);
      first_line.tc  <= take_line.tc;
      first_set      <= take_swap ? take_partner_set : take_set;
      first_way      <= take_swap ? take_partner_way : take_way;
      second_line.hr <= take_line.hr ^ hr_t'(!take_swap);
      second_line.tc <= take_line.tc;
      second_set     <= take_swap ? take_set : take_partner_set;
      second_way     <= take_swap ? take_way : take_partner_way;
    end
  end

  // The issue stage names the fill lines. Their read is known a clock later,
  // from the open read of their group.
  logic        pending_valid;
  logic        pending_group;
  logic        pending_pair;
  line_index_t pending_first;
  line_index_t pending_last;
  run_t        join_base;

  always_comb begin
    issuing = '0;
    if (issue_valid) begin
      issuing[issue_first] = 1'b1;
      if (issue_pair) issuing[issue_last] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else begin
      pending_valid <= issue_valid;
    end
    pending_group <= issue_chroma;
    pending_pair  <= issue_pair;
    pending_first <= issue_first;
    pending_last  <= issue_last;
  end

  assign join_valid = pending_valid;
  assign join_group = pending_group;
  assign join_read  = open_read[pending_group];
  assign join_new   = !read_open[join_read];
  assign join_lines = pending_pair ? run_t'(2) : run_t'(1);
  assign join_base  = join_new ? '0 : read_lines[join_read];

  // the line a beat of each read belongs to, and each line's successor
  always_comb begin
    head_found = '0;
    head_line  = '0;
    tail_found = '0;
    tail_line  = '0;
    next_found = '0;
    next_line  = '0;

    // The inner loops run only for an owned line, because they are evaluated in every clock and
    // few lines are owned at a time. Each read still meets its lines in increasing order, so the
    // highest matching line is kept. Verilator keeps the inner loops as loops, because unrolled
    // they double the C++ of every testbench that carries the ghost.
    for (int line = 0; line < LINES; line++) begin
      if (owned[line]) begin
        /* verilator unroll_disable */
        for (int read = 0; read < MSHRS; read++) begin
          if (owner[line] == read_index_t'(read) && run_t'(position[line]) == read_done[read]) begin
            head_found[read] = 1'b1;
            head_line[read]  = line_index_t'(line);
          end
          if (owner[line] == read_index_t'(read) &&
              run_t'(position[line]) + 1'b1 == read_lines[read]) begin
            tail_found[read] = 1'b1;
            tail_line[read]  = line_index_t'(line);
          end
        end
      end
    end
    for (int line = 0; line < LINES; line++) begin
      if (owned[line] && position[line] != '1) begin
        /* verilator unroll_disable */
        for (int later = 0; later < LINES; later++) begin
          if (owned[later] && owner[later] == owner[line] &&
              position[later] == position[line] + 1'b1) begin
            next_found[line] = 1'b1;
            next_line[line]  = line_index_t'(later);
          end
        end
      end
    end
  end

  assign beat_tag_known = 32'(r_tag) < MSHRS;
  assign beat_read = read_index_t'(r_tag);

  logic beat_line_done;
  logic beat_bad;

  assign beat_line_done = r_valid && read_phase[beat_read] == 2'd2;
  assign beat_bad = r_resp != AXI_RESP_OKAY;

  // rows written to the banks, reported a clock later
  logic        luma_written;
  line_index_t luma_written_line;
  logic        luma_written_pair;
  logic        chroma_written;
  line_index_t chroma_written_line;
  logic        chroma_written_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      luma_written   <= 1'b0;
      chroma_written <= 1'b0;
    end else begin
      luma_written   <= luma_drain;
      chroma_written <= chroma_drain;
    end
    luma_written_line   <= line_index_t'(luma_drain_mshr);
    luma_written_pair   <= luma_drain_pair;
    chroma_written_line <= line_index_t'(chroma_drain_mshr);
    chroma_written_pair <= chroma_drain_pair;
  end

  assign luma_due = luma_written && drained[luma_written_line][!luma_written_pair];
  assign luma_due_line = luma_written_line;
  assign chroma_due = chroma_written && drained[chroma_written_line][!chroma_written_pair];
  assign chroma_due_line = chroma_written_line;

  // the row a beat completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= r_valid && beat_tag_known && read_phase[beat_read] != 2'd0;
    end
    row_line <= head_line[beat_read];
    row_pair <= read_phase[beat_read] == 2'd2;
  end

  // fill lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      owned    <= '0;
      received <= '0;
      pushed   <= '0;
      drained  <= '0;
    end else begin
      if (issue_valid) begin
        held[issue_first] <= 1'b1;
        if (issue_pair) held[issue_last] <= 1'b1;
      end

      if (join_valid) begin
        owned[pending_first] <= 1'b1;
        if (pending_pair) owned[pending_last] <= 1'b1;
      end

      if (beat_line_done && beat_tag_known) begin
        owned[head_line[beat_read]]    <= 1'b0;
        received[head_line[beat_read]] <= 1'b1;
      end

      if (row_push) pushed[line_index_t'(row_push_mshr)][row_push_pair] <= 1'b1;
      if (luma_drain) drained[line_index_t'(luma_drain_mshr)][luma_drain_pair] <= 1'b1;
      if (chroma_drain) drained[line_index_t'(chroma_drain_mshr)][chroma_drain_pair] <= 1'b1;

      if (luma_due) begin
        held[luma_due_line]     <= 1'b0;
        received[luma_due_line] <= 1'b0;
        pushed[luma_due_line]   <= '0;
        drained[luma_due_line]  <= '0;
      end
      if (chroma_due) begin
        held[chroma_due_line]     <= 1'b0;
        received[chroma_due_line] <= 1'b0;
        pushed[chroma_due_line]   <= '0;
        drained[chroma_due_line]  <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      line_chroma[issue_first]  <= issue_chroma;
      line_set[issue_first]     <= first_set;
      line_way[issue_first]     <= first_way;
      line_address[issue_first] <= first_line;
      line_errored[issue_first] <= 1'b0;
      if (issue_pair) begin
        line_chroma[issue_last]  <= issue_chroma;
        line_set[issue_last]     <= second_set;
        line_way[issue_last]     <= second_way;
        line_address[issue_last] <= second_line;
        line_errored[issue_last] <= 1'b0;
      end
    end
    if (join_valid) begin
      owner[pending_first]    <= join_read;
      position[pending_first] <= slot_t'(join_base);
      if (pending_pair) begin
        owner[pending_last]    <= join_read;
        position[pending_last] <= slot_t'(join_base + 1'b1);
      end
    end
    if (r_valid && beat_tag_known && beat_bad) begin
      line_errored[head_line[beat_read]] <= 1'b1;
    end
  end

  // reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= '0;
      read_sent  <= '0;
      read_lines <= '0;
      read_done  <= '0;
      read_phase <= '0;
      beats_left <= '0;
    end else begin
      if (join_valid) begin
        read_open[join_read]   <= 1'b1;
        read_chroma[join_read] <= join_group;
        read_lines[join_read]  <= join_base + join_lines;
        if (join_new) begin
          read_sent[join_read]  <= 1'b0;
          read_done[join_read]  <= '0;
          read_phase[join_read] <= '0;
        end
      end

      if (ar_fire && 32'(ar_tag) < MSHRS) begin
        read_sent[read_index_t'(ar_tag)]  <= 1'b1;
        beats_left[read_index_t'(ar_tag)] <= BEAT_BITS'(ar_len) + 1'b1;
      end

      if (r_valid && beat_tag_known) begin
        beats_left[beat_read] <= beats_left[beat_read] - 1'b1;
        if (read_phase[beat_read] == 2'd2) begin
          read_phase[beat_read] <= 2'd0;
          read_done[beat_read]  <= read_done[beat_read] + 1'b1;
        end else begin
          read_phase[beat_read] <= read_phase[beat_read] + 2'd1;
        end
        if (r_last) begin
          read_open[beat_read]  <= 1'b0;
          read_sent[beat_read]  <= 1'b0;
          read_lines[beat_read] <= '0;
          read_done[beat_read]  <= '0;
          read_phase[beat_read] <= '0;
        end
      end
    end
  end

endmodule
