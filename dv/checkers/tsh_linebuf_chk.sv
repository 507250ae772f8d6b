module tsh_linebuf_chk
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic                    clk,
    input logic                    rst_n,
          tsh_ctx_if.unit          ctx,
          tsh_lb_wr_if.linebuf     wr,
          tsh_lb_status_if.linebuf status,
          tsh_lb_port_if.linebuf   raster,
          tsh_lb_port_if.linebuf   tile,
          tsh_lb_port_if.linebuf   matcher,
          tsh_lb_port_if.linebuf   filter
);

  localparam int unsigned BANK_WORDS = MAX_LINE_WIDTH / LB_WORD_PIXELS;
  localparam int unsigned PORTS = 4;
  localparam int unsigned RASTER = 0;
  localparam int unsigned TILE = 1;
  localparam int unsigned MATCHER = 2;
  localparam int unsigned FILTER = 3;
  localparam int unsigned GRANT_COUNT_BITS = $clog2(PORTS + 2);
  localparam lb_slot_t LAST_SLOT = lb_slot_t'(LB_LINES - 1);

  function automatic lb_layout_e layout_of(input dim_t width);
    if (32'(width) * 4 <= MAX_LINE_WIDTH) return LB_LAYOUT_QUARTER;
    if (32'(width) * 2 <= MAX_LINE_WIDTH) return LB_LAYOUT_HALF;
    return LB_LAYOUT_FULL;
  endfunction

  function automatic int unsigned lines_per_bank(input lb_layout_e layout);
    return (layout == LB_LAYOUT_QUARTER) ? 4 : (layout == LB_LAYOUT_HALF) ? 2 : 1;
  endfunction

  function automatic logic column_in_range(input lb_col_t col, input lb_layout_e layout);
    return 32'(col) < BANK_WORDS / lines_per_bank(layout);
  endfunction

  function automatic int unsigned bank_of(input lb_slot_t slot);
    return 32'(slot) % LB_BANKS;
  endfunction

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // layout kept from the first word of every line
  lb_layout_e layout;
  lb_layout_e frame_layout;
  line_seq_t  capacity;

  assign frame_layout = layout_of(ctx.ctx[wr.meta.tag].width);
  assign capacity = line_seq_t'(LB_BANKS * lines_per_bank(layout));

  // port fields by index
  logic     port_valid[PORTS];
  logic     port_ready[PORTS];
  logic     port_write[PORTS];
  lb_slot_t port_slot [PORTS];
  lb_col_t  port_col  [PORTS];
  logic     rsp_valid [PORTS];
  lb_word_t rsp_data  [PORTS];
  logic     port_grant[PORTS];
  logic     read_grant[PORTS];
  logic     in_range  [PORTS];
  int       port_bank [PORTS];

  assign port_valid = '{raster.req_valid, tile.req_valid, matcher.req_valid, filter.req_valid};
  assign port_ready = '{raster.req_ready, tile.req_ready, matcher.req_ready, filter.req_ready};
  assign port_write = '{raster.req_write, tile.req_write, matcher.req_write, filter.req_write};
  assign port_slot  = '{raster.req_slot, tile.req_slot, matcher.req_slot, filter.req_slot};
  assign port_col   = '{raster.req_col, tile.req_col, matcher.req_col, filter.req_col};
  assign rsp_valid  = '{raster.rsp_valid, tile.rsp_valid, matcher.rsp_valid, filter.rsp_valid};
  assign rsp_data   = '{raster.rsp_data, tile.rsp_data, matcher.rsp_data, filter.rsp_data};

  always_comb begin
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_grant[port] = port_valid[port] && port_ready[port];
      read_grant[port] = port_grant[port] && !port_write[port];
      port_bank[port] = int'(bank_of(port_slot[port]));
      in_range[port] = port_slot[port] < lb_slot_t'(LB_LINES) &&
          column_in_range(port_col[port], layout);
    end
  end

  // reference line counts
  line_seq_t  written;
  line_seq_t  released;
  line_seq_t  held;
  lb_slot_t   write_slot;
  lb_slot_t   done_slot;
  lb_slot_t   release_slot;
  logic       in_line;
  logic       in_use       [LB_LINES];
  logic       complete     [LB_LINES];
  line_meta_t meta         [LB_LINES];
  int         write_bank;
  logic       write_fire;
  logic       line_start;
  logic       line_done;

  assign held = written - released;
  assign write_fire = wr.valid && wr.ready;
  assign line_start = write_fire && !in_line;
  assign line_done = write_fire && wr.last;
  assign write_bank = int'(bank_of(write_slot));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written      <= '0;
      released     <= '0;
      write_slot   <= '0;
      done_slot    <= LAST_SLOT;
      release_slot <= '0;
      in_line      <= 1'b0;
      layout       <= LB_LAYOUT_FULL;
      for (int unsigned slot = 0; slot < LB_LINES; slot++) begin
        in_use[slot]   <= 1'b0;
        complete[slot] <= 1'b0;
        meta[slot]     <= '0;
      end
    end else begin
      if (write_fire) begin
        in_line <= !wr.last;
      end
      if (line_start) begin
        in_use[write_slot] <= 1'b1;
        layout             <= frame_layout;
      end
      if (line_done) begin
        written              <= written + 1'b1;
        write_slot           <= (write_slot == LAST_SLOT) ? '0 : write_slot + 1'b1;
        done_slot            <= write_slot;
        complete[write_slot] <= 1'b1;
        meta[write_slot]     <= wr.meta;
      end
      if (wr.mark_eof) begin
        meta[done_slot].eof <= 1'b1;
      end
      if (status.release_line) begin
        released               <= released + 1'b1;
        release_slot           <= (release_slot == LAST_SLOT) ? '0 : release_slot + 1'b1;
        in_use[release_slot]   <= 1'b0;
        complete[release_slot] <= 1'b0;
      end
    end
  end

  // counts
  counts_match :
  assert property (status.written == written && status.released == released)
  else
    $error("counts %0d/%0d, expected %0d/%0d", status.written, status.released, written, released);

  released_behind_written :
  assert property (status.release_line |-> held != '0)
  else $error("release_line with no line held");

  held_within_ring :
  assert property (held <= capacity)
  else $error("%0d lines held, %0d slots", held, capacity);

  // write port
  ready_while_slot_free :
  assert property (wr.ready == (held < capacity && (frame_layout == layout || held == '0)))
  else
    $error(
        "ready %0b with %0d of %0d lines held, layout %0d for %0d",
        wr.ready,
        held,
        capacity,
        frame_layout,
        layout
    );

  layout_changes_empty :
  assert property (line_start && frame_layout != layout |-> held == '0)
  else $error("layout %0d to %0d with %0d lines held", layout, frame_layout, held);

  no_slot_overrun :
  assert property (line_start |-> !in_use[write_slot])
  else $error("line %0d overruns slot %0d before its release", written, write_slot);

  write_column_in_range :
  assert property (wr.valid |-> column_in_range(wr.col, frame_layout))
  else $error("write column %0d beyond the slot", wr.col);

  mark_eof_not_with_last :
  assert property (!(wr.mark_eof && line_done))
  else $error("mark_eof in the clock of a last");

  for (genvar slot = 0; slot < LB_LINES; slot++) begin : g_meta
    meta_recorded :
    assert property (complete[slot] |-> status.meta[slot] == meta[slot])
    else $error("slot %0d meta %h, expected %h", slot, status.meta[slot], meta[slot]);
  end

  // read and filter ports
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic read_d1;
    logic read_d2;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_d1 <= 1'b0;
        read_d2 <= 1'b0;
      end else begin
        read_d1 <= read_grant[port];
        read_d2 <= read_d1;
      end
    end

    ready_only_with_valid :
    assert property (port_ready[port] |-> port_valid[port])
    else $error("port %0d ready without a request", port);

    request_in_range :
    assert property (port_valid[port] |-> in_range[port])
    else $error("port %0d request at slot %0d column %0d", port, port_slot[port], port_col[port]);

    access_held_line :
    assert property (port_grant[port] |-> in_use[port_slot[port]])
    else $error("port %0d touches slot %0d, which holds no line", port, port_slot[port]);

    response_after_latency :
    assert property (rsp_valid[port] == read_d2)
    else $error("port %0d response %0b against a read grant %0b", port, rsp_valid[port], read_d2);
  end

  for (genvar port = 0; port <= MATCHER; port++) begin : g_read_only
    read_only_port :
    assert property (port_valid[port] |-> !port_write[port])
    else $error("write on read-only port %0d", port);
  end

  // one access per bank
  logic [GRANT_COUNT_BITS-1:0] bank_grants[LB_BANKS];

  always_comb begin
    for (int unsigned bank = 0; bank < LB_BANKS; bank++) begin
      bank_grants[bank] = GRANT_COUNT_BITS'(write_fire && write_bank == bank);
      for (int unsigned port = 0; port < PORTS; port++) begin
        bank_grants[bank] += GRANT_COUNT_BITS'(port_grant[port] && port_bank[port] == bank);
      end
    end
  end

  // The raster port yields only to the ingress, and a shared port with no
  // other request on its bank is granted in the same clock.
  for (genvar port = 0; port < PORTS; port++) begin : g_progress
    logic ingress_on_slot;
    logic rival;

    always_comb begin
      ingress_on_slot = write_fire && write_bank == port_bank[port];
      rival = 1'b0;
      if (port != RASTER) begin
        for (int unsigned other = 0; other < PORTS; other++) begin
          if (other != port && port_valid[other] && port_bank[other] == port_bank[port]) begin
            rival = 1'b1;
          end
        end
      end
    end

    granted_when_unopposed :
    assert property (port_valid[port] && in_range[port] && !ingress_on_slot && !rival |->
        port_ready[port])
    else $error("port %0d refused at slot %0d with no rival", port, port_slot[port]);
  end

  for (genvar bank = 0; bank < LB_BANKS; bank++) begin : g_bank
    one_access_per_bank :
    assert property (bank_grants[bank] <= 1)
    else $error("%0d accesses to bank %0d in one clock", bank_grants[bank], bank);
  end

  // mirror every write and compare each read with the word last written at
  // its address, skipping words not written since reset
  lb_word_t shadow      [LB_LINES] [BANK_WORDS];
  logic     shadow_known[LB_LINES] [BANK_WORDS];
  lb_word_t expect_d1   [   PORTS];
  lb_col_t  write_word;
  lb_col_t  port_word   [   PORTS];
  lb_word_t expect_d2   [   PORTS];
  logic     known_d1    [   PORTS];
  logic     known_d2    [   PORTS];

  always_comb begin
    write_word = wr.col;
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_word[port] = port_col[port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < LB_LINES; slot++) begin
        for (int unsigned word = 0; word < BANK_WORDS; word++) begin
          shadow_known[slot][word] <= 1'b0;
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        known_d1[port] <= 1'b0;
        known_d2[port] <= 1'b0;
      end
    end else begin
      for (int unsigned port = 0; port < PORTS; port++) begin
        known_d1[port] <= 1'b0;
        if (read_grant[port] && in_range[port]) begin
          expect_d1[port] <= shadow[port_slot[port]][port_word[port]];
          known_d1[port]  <= shadow_known[port_slot[port]][port_word[port]];
        end
        expect_d2[port] <= expect_d1[port];
        known_d2[port]  <= known_d1[port];
      end
      if (write_fire && column_in_range(wr.col, frame_layout)) begin
        shadow[write_slot][write_word]       <= wr.data;
        shadow_known[write_slot][write_word] <= 1'b1;
      end
      if (port_grant[FILTER] && port_write[FILTER] && in_range[FILTER]) begin
        shadow[port_slot[FILTER]][port_word[FILTER]]       <= filter.req_wdata;
        shadow_known[port_slot[FILTER]][port_word[FILTER]] <= 1'b1;
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_data
    read_returns_last_write :
    assert property (rsp_valid[port] && known_d2[port] |-> rsp_data[port] == expect_d2[port])
    else $error("port %0d read data differs from the word last written", port);
  end

  // line and column that last wrote every RAM word, with slot s in part
  // s / 20 of bank s mod 20
  typedef struct packed {
    logic      valid;
    line_seq_t line;
    lb_col_t   col;
  } owner_t;

  function automatic int unsigned word_of(input lb_slot_t slot, input lb_col_t col,
                                          input lb_layout_e layout);
    int unsigned parts;
    parts = lines_per_bank(layout);
    return (32'(slot) / LB_BANKS) % parts * (BANK_WORDS / parts) + 32'(col);
  endfunction

  function automatic line_seq_t line_in(input lb_slot_t slot);
    return released + line_seq_t'((32'(slot) + LB_LINES - 32'(release_slot)) % LB_LINES);
  endfunction

  function automatic logic line_held(input line_seq_t line);
    return line_seq_t'(line - released) < held;
  endfunction

  function automatic int unsigned words_in(input lb_slot_t slot);
    return 32'(ctx.ctx[status.meta[slot].tag].width) / LB_WORD_PIXELS;
  endfunction

  owner_t owner          [LB_BANKS] [BANK_WORDS];
  owner_t write_target;
  owner_t port_target    [   PORTS];
  int     write_ram_word;
  int     port_ram_word  [   PORTS];

  always_comb begin
    write_ram_word = int'(word_of(write_slot, wr.col, frame_layout));
    write_target   = owner[write_bank][write_ram_word%BANK_WORDS];
    for (int unsigned port = 0; port < PORTS; port++) begin
      port_ram_word[port] = int'(word_of(port_slot[port], port_col[port], layout));
      port_target[port]   = owner[port_bank[port]][port_ram_word[port]%BANK_WORDS];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < LB_BANKS; bank++) begin
        for (int unsigned word = 0; word < BANK_WORDS; word++) begin
          owner[bank][word].valid <= 1'b0;
        end
      end
    end else begin
      // a released line gives up its words
      if (status.release_line) begin
        for (int unsigned bank = 0; bank < LB_BANKS; bank++) begin
          for (int unsigned word = 0; word < BANK_WORDS; word++) begin
            if (owner[bank][word].line == released) owner[bank][word].valid <= 1'b0;
          end
        end
      end

      if (write_fire && column_in_range(wr.col, frame_layout)) begin
        owner[write_bank][write_ram_word] <= '{valid: 1'b1, line: written, col: wr.col};
      end
      if (port_grant[FILTER] && port_write[FILTER] && in_range[FILTER]) begin
        owner[port_bank[FILTER]][port_ram_word[FILTER]] <= '{
            valid: !(status.release_line && line_in(port_slot[FILTER]) == released),
            line: line_in(port_slot[FILTER]),
            col: port_col[FILTER]
        };
      end
    end
  end

  no_write_to_held_line :
  assert property (write_fire |-> !(write_target.valid && line_held(write_target.line)))
  else
    $error(
        "line %0d overwrites column %0d of held line %0d in bank %0d",
        written,
        write_target.col,
        write_target.line,
        write_bank
    );

  for (genvar port = 0; port < PORTS; port++) begin : g_owner
    access_complete_line :
    assert property (port_grant[port] |-> complete[port_slot[port]]
        && 32'(port_col[port]) < words_in(
        port_slot[port]
    ))
    else
      $error(
          "port %0d reaches slot %0d column %0d before it is written",
          port,
          port_slot[port],
          port_col[port]
      );

    access_own_word :
    assert property (port_grant[port] && in_range[port] |-> port_target[port] ==
    '{valid: 1'b1, line: line_in(port_slot[port]), col: port_col[port]}
    )
    else
      $error(
          "port %0d at slot %0d column %0d reaches the word of line %0d column %0d",
          port,
          port_slot[port],
          port_col[port],
          port_target[port].line,
          port_target[port].col
      );
  end

  // contention
  for (genvar port = TILE; port < PORTS; port++) begin : g_cover
    logic held_by_stream;

    assign held_by_stream =
        (write_fire && write_bank == port_bank[port]) ||
        (port_valid[RASTER] && port_bank[RASTER] == port_bank[port]);

    refused_for_stream :
    cover property (port_valid[port] && !port_ready[port] && held_by_stream);
  end

  shared_ports_collide :
  cover property (tile.req_valid && matcher.req_valid && filter.req_valid &&
                  port_bank[TILE] == port_bank[MATCHER] && port_bank[MATCHER] == port_bank[FILTER]);

  ring_full :
  cover property (held == capacity && wr.valid);

  layout_changed :
  cover property (line_start && frame_layout != layout);

endmodule
