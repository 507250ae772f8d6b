module tsh_linebuf_formal
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 64
) (
    input logic clk,
    input logic rst_n,

    input dim_t     width_in     [CTX_DEPTH],
    input lb_slot_t watch_slot_in,
    input lb_col_t  watch_col_in,

    input logic       wr_valid,
    input lb_word_t   wr_data,
    input line_meta_t wr_meta,
    input logic       wr_mark_eof,
    input logic       release_line,

    input logic     [3:0] port_valid,
    input logic           filter_write,
    input lb_slot_t       port_slot   [4],
    input lb_col_t        port_col    [4],
    input lb_word_t       filter_wdata
);

  localparam int unsigned BANK_WORDS = MAX_LINE_WIDTH / LB_WORD_PIXELS;
  localparam int unsigned PART_WORDS = BANK_WORDS / LB_BANK_LINES;
  localparam int unsigned WORD_ADDR_BITS = $clog2(BANK_WORDS);
  localparam int unsigned HELD_BITS = $clog2(LB_LINES + 1);
  localparam int unsigned FILTER = 3;
  localparam lb_slot_t LAST_SLOT = lb_slot_t'(LB_LINES - 1);

  typedef logic [WORD_ADDR_BITS-1:0] word_addr_t;
  typedef logic [HELD_BITS-1:0] held_t;

  function automatic lb_slot_t slot_after(input lb_slot_t slot, input held_t lines);
    logic [LB_SLOT_BITS:0] sum;
    sum = (LB_SLOT_BITS + 1)'(slot) + (LB_SLOT_BITS + 1)'(lines);
    return (sum >= (LB_SLOT_BITS + 1)'(LB_LINES)) ? lb_slot_t'(sum - (LB_SLOT_BITS + 1)'(LB_LINES))
        : lb_slot_t'(sum);
  endfunction

  function automatic held_t distance(input lb_slot_t from, input lb_slot_t to);
    return (to >= from) ? held_t'(to - from) : held_t'(32'(to) + LB_LINES - 32'(from));
  endfunction

  function automatic lb_col_t words_of(input dim_t width);
    return lb_col_t'(width >> $clog2(LB_WORD_PIXELS));
  endfunction

  `include "tsh_formal_frame.svh"

  // unit interfaces
  tsh_ctx_if ctx ();
  tsh_lb_wr_if wr ();
  tsh_lb_status_if status ();
  tsh_lb_port_if port[4] ();

  always_comb begin
    for (int unsigned tag = 0; tag < CTX_DEPTH; tag++) begin
      ctx.ctx[tag]       = '0;
      ctx.ctx[tag].width = width_in[tag];
    end
  end

  assign ctx.live = '0;
  assign ctx.start = 1'b0;
  assign ctx.input_error = 1'b0;
  assign ctx.full = 1'b0;
  assign ctx.start_tag = '0;
  assign ctx.next = '0;
  assign ctx.retire = 1'b0;
  assign ctx.retire_tag = '0;

  // ingress writes the words of a line in order, with one meta
  lb_col_t    in_col;
  logic       in_line;
  line_meta_t in_meta;
  lb_col_t    in_words;

  assign in_words = words_of(width_in[wr_meta.tag]);

  assign wr.valid = wr_valid;
  assign wr.data = wr_data;
  assign wr.col = in_col;
  assign wr.last = in_col == in_words - 1'b1;
  assign wr.meta = wr_meta;
  assign wr.mark_eof = wr_mark_eof;

  always_comb begin
    if (rst_n && in_line) assume (wr_meta == in_meta);
    if (rst_n) assume (!(wr_mark_eof && wr.valid && wr.ready && wr.last));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_col  <= '0;
      in_line <= 1'b0;
    end else if (wr.valid && wr.ready) begin
      in_col  <= wr.last ? '0 : in_col + 1'b1;
      in_line <= !wr.last;
    end
    if (wr.valid && wr.ready) in_meta <= wr_meta;
  end

  // lines held from their last word to their release, oldest first
  held_t    held;
  lb_slot_t oldest;
  lb_slot_t newest;
  logic     line_done;

  assign line_done = wr.valid && wr.ready && wr.last;
  assign newest = slot_after(oldest, held);
  assign status.release_line = release_line;

  always_comb begin
    if (rst_n) assume (!release_line || held != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      oldest <= '0;
    end else begin
      held <= held + held_t'(line_done) - held_t'(release_line);
      if (release_line) oldest <= (oldest == LAST_SLOT) ? '0 : oldest + 1'b1;
    end
  end

  function automatic logic is_held(input lb_slot_t slot);
    return slot < lb_slot_t'(LB_LINES) && distance(oldest, slot) < held;
  endfunction

  // readers touch only held lines, within the words their line was given
  for (genvar index = 0; index < 4; index++) begin : g_port
    assign port[index].req_valid = port_valid[index];
    assign port[index].req_write = index == FILTER && filter_write;
    assign port[index].req_slot  = port_slot[index];
    assign port[index].req_col   = port_col[index];
    assign port[index].req_wdata = filter_wdata;

    always_comb begin
      if (rst_n && port_valid[index]) begin
        assume (is_held(port_slot[index]) &&
                port_col[index] < words_of(width_in[status.meta[port_slot[index]].tag]));
      end
    end
  end

  tsh_linebuf #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_lb (
      .clk    (clk),
      .rst_n  (rst_n),
      .ctx    (ctx),
      .wr     (wr),
      .status (status),
      .raster (port[0]),
      .tile   (port[1]),
      .matcher(port[2]),
      .filter (port[3])
  );

  // one word of the ring, chosen freely, with the bank and RAM word where its
  // line wrote it
  lb_slot_t   watch_slot;
  lb_col_t    watch_col;
  logic       watch_valid;
  lb_bank_t   watch_bank;
  word_addr_t watch_addr;

  always_ff @(posedge clk) begin
    watch_slot <= watch_slot_in;
    watch_col  <= watch_col_in;
  end

  always_comb begin
    assume (watch_slot_in <= LAST_SLOT && 32'(watch_col_in) < BANK_WORDS);
    if (!first) assume (watch_slot_in == watch_slot && watch_col_in == watch_col);
  end

  // the RAM access of every bank
  logic       bank_en  [LB_BANKS];
  logic       bank_we  [LB_BANKS];
  word_addr_t bank_addr[LB_BANKS];

  for (genvar bank = 0; bank < LB_BANKS; bank++) begin : g_bank
    assign bank_en[bank]   = u_lb.g_bank[bank].ram_en;
    assign bank_we[bank]   = u_lb.g_bank[bank].ram_we;
    assign bank_addr[bank] = u_lb.g_bank[bank].ram_addr;
  end

  logic watch_written;
  logic watch_released;

  assign watch_written  = u_lb.write_fire && newest == watch_slot_in && in_col == watch_col_in;
  assign watch_released = release_line && oldest == watch_slot_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_valid <= 1'b0;
    end else if (watch_written) begin
      watch_valid <= 1'b1;
      watch_bank  <= u_lb.write_bank;
      watch_addr  <= bank_addr[u_lb.write_bank];
    end else if (watch_released) begin
      watch_valid <= 1'b0;
    end
  end

  // bank of every granted port
  logic     granted   [4];
  lb_bank_t grant_bank[4];

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      granted[index]    = 1'b0;
      grant_bank[index] = '0;
      for (int bank = 0; bank < LB_BANKS; bank++) begin
        if (u_lb.bank_grant[bank][index]) begin
          granted[index]    = 1'b1;
          grant_bank[index] = lb_bank_t'(bank);
        end
      end
    end
  end

  // properties
  logic watch_owned;
  logic write_on_watch;
  logic port_on_watch  [4];
  logic port_is_watch  [4];
  logic port_access_ok [4];

  assign watch_owned = watch_valid && is_held(watch_slot_in);
  assign write_on_watch = bank_en[watch_bank] && bank_we[watch_bank]
      && bank_addr[watch_bank] == watch_addr && !(port_is_watch[FILTER] && filter_write);

  always_comb begin
    for (int index = 0; index < 4; index++) begin
      port_on_watch[index] = granted[index] && grant_bank[index] == watch_bank
          && bank_addr[grant_bank[index]] == watch_addr;
      port_is_watch[index] = granted[index] && port_slot[index] == watch_slot_in
          && port_col[index] == watch_col_in;
      port_access_ok[index] = bank_en[grant_bank[index]]
          && bank_we[grant_bank[index]] == (index == FILTER && filter_write);
    end
  end

  always_comb begin
    if (rst_n) begin
      no_write_to_held_line : assert (!(watch_owned && write_on_watch));
      raster_reads_written :
      assert (!port_is_watch[0] || (watch_valid && port_on_watch[0] && port_access_ok[0]));
      tile_reads_written :
      assert (!port_is_watch[1] || (watch_valid && port_on_watch[1] && port_access_ok[1]));
      matcher_reads_written :
      assert (!port_is_watch[2] || (watch_valid && port_on_watch[2] && port_access_ok[2]));
      filter_reaches_written :
      assert (!port_is_watch[3] || (watch_valid && port_on_watch[3] && port_access_ok[3]));
      raster_reads_own_word : assert (!(watch_owned && port_on_watch[0] && !port_is_watch[0]));
      tile_reads_own_word : assert (!(watch_owned && port_on_watch[1] && !port_is_watch[1]));
      matcher_reads_own_word : assert (!(watch_owned && port_on_watch[2] && !port_is_watch[2]));
      filter_reaches_own_word : assert (!(watch_owned && port_on_watch[3] && !port_is_watch[3]));
    end
  end

  // the ingress and a held line on one bank
  always_comb begin
    if (rst_n) begin
      ingress_meets_held_bank : cover (u_lb.write_fire && held >= held_t'(LB_BANKS));
    end
  end

  // Invariants of the counts and of the watched word, checked as properties
  // in the bounded run. With them k-induction at depth 1 did not finish in
  // 10 minutes.
  function automatic lb_layout_e layout_of(input dim_t width);
    if (width <= dim_t'(MAX_LINE_WIDTH / 4)) return LB_LAYOUT_QUARTER;
    if (width <= dim_t'(MAX_LINE_WIDTH / 2)) return LB_LAYOUT_HALF;
    return LB_LAYOUT_FULL;
  endfunction

  function automatic held_t capacity_of(input lb_layout_e layout);
    return (layout == LB_LAYOUT_QUARTER) ? held_t'(LB_LINES) :
        (layout == LB_LAYOUT_HALF) ? held_t'(LB_LINES / 2) : held_t'(LB_BANKS);
  endfunction

  function automatic logic [1:0] part_of(input lb_slot_t slot);
    return (slot >= lb_slot_t'(3 * LB_BANKS)) ? 2'd3 : (slot >= lb_slot_t'(2 * LB_BANKS)) ? 2'd2 :
        (slot >= lb_slot_t'(LB_BANKS)) ? 2'd1 : 2'd0;
  endfunction

  function automatic lb_bank_t bank_of(input lb_slot_t slot);
    case (part_of(
        slot
    ))
      2'd3: return lb_bank_t'(slot - lb_slot_t'(3 * LB_BANKS));
      2'd2: return lb_bank_t'(slot - lb_slot_t'(2 * LB_BANKS));
      2'd1: return lb_bank_t'(slot - lb_slot_t'(LB_BANKS));
      default: return lb_bank_t'(slot);
    endcase
  endfunction

  function automatic word_addr_t word_of(input lb_slot_t slot, input lb_col_t col,
                                         input lb_layout_e layout);
    logic [1:0] part;
    part = part_of(slot);
    case (layout)
      LB_LAYOUT_QUARTER: return word_addr_t'(part) * word_addr_t'(PART_WORDS) + word_addr_t'(col);
      LB_LAYOUT_HALF: return (part[0] ? word_addr_t'(2 * PART_WORDS) : '0) + word_addr_t'(col);
      default: return word_addr_t'(col);
    endcase
  endfunction

  lb_layout_e layout;
  held_t      capacity;
  lb_layout_e line_layout;
  logic       watch_in_line;
  lb_col_t    watch_words;

  assign layout = u_lb.layout;
  assign capacity = capacity_of(layout);
  assign line_layout = layout_of(width_in[in_meta.tag]);
  assign watch_in_line = in_line && newest == watch_slot_in && watch_col_in < in_col;
  assign watch_words = words_of(width_in[status.meta[watch_slot_in].tag]);

  always_comb begin
    if (rst_n) begin
      held_counted : assert (u_lb.held == held && u_lb.empty == (held == '0));
      held_within_ring : assert (held <= capacity && oldest <= LAST_SLOT);
      write_slot_next : assert (u_lb.write_slot == newest);
      slot_free_counted : assert (u_lb.slot_free == (held < capacity));
      line_in_layout :
      assert (in_line ? (line_layout == layout && held < capacity && in_col < words_of(
          width_in[in_meta.tag]
      ) && in_col != '0) : in_col == '0);
      watch_live :
      assert (!watch_valid || (is_held(
          watch_slot_in
      ) && watch_col_in < watch_words) || watch_in_line);
      watch_complete :
      assert (!((is_held(
          watch_slot_in
      ) && watch_col_in < watch_words) || watch_in_line) || watch_valid);
      watch_placed :
      assert (!watch_valid || (watch_bank == bank_of(
          watch_slot_in
      ) && watch_addr == word_of(
          watch_slot_in, watch_col_in, layout
      )));
    end
  end

  for (genvar slot = 0; slot < LB_LINES; slot++) begin : g_slot_lemma
    always_comb begin
      if (rst_n && is_held(lb_slot_t'(slot))) begin
        held_in_layout : assert (layout_of(width_in[status.meta[slot].tag]) == layout);
      end
    end
  end

  for (genvar bank = 0; bank < LB_BANKS; bank++) begin : g_turn_lemma
    always_comb begin
      if (rst_n) begin
        turn_one_hot :
        assert (u_lb.g_bank[bank].turn != '0
            && (u_lb.g_bank[bank].turn & (u_lb.g_bank[bank].turn - 1'b1)) == '0);
      end
    end
  end

endmodule
