module tsh_linebuf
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
  localparam int unsigned PART_WORDS = BANK_WORDS / LB_BANK_LINES;
  localparam int unsigned WORD_ADDR_BITS = $clog2(BANK_WORDS);
  localparam int unsigned HELD_BITS = $clog2(LB_LINES + 1);
  localparam int unsigned PART_BITS = $clog2(LB_BANK_LINES);
  localparam lb_slot_t LAST_SLOT = lb_slot_t'(LB_LINES - 1);

  // port indices
  localparam int unsigned READ_PORTS = 4;
  localparam int unsigned RASTER = 0;
  localparam int unsigned TILE = 1;
  localparam int unsigned MATCHER = 2;
  localparam int unsigned FILTER = 3;
  localparam int unsigned SHARED_PORTS = READ_PORTS - 1;

  typedef logic [WORD_ADDR_BITS-1:0] word_addr_t;
  typedef logic [PART_BITS-1:0] part_t;
  typedef logic [SHARED_PORTS-1:0] shared_t;

  function automatic lb_layout_e layout_of(input dim_t width);
    lb_layout_e result;
    if (32'(width) <= MAX_LINE_WIDTH / 4) begin
      result = LB_LAYOUT_QUARTER;
    end else if (32'(width) <= MAX_LINE_WIDTH / 2) begin
      result = LB_LAYOUT_HALF;
    end else begin
      result = LB_LAYOUT_FULL;
    end
    return result;
  endfunction

  function automatic logic [HELD_BITS-1:0] capacity_of(input lb_layout_e layout);
    logic [HELD_BITS-1:0] result;
    case (layout)
      LB_LAYOUT_QUARTER: result = HELD_BITS'(LB_BANKS * 4);
      LB_LAYOUT_HALF:    result = HELD_BITS'(LB_BANKS * 2);
      default:           result = HELD_BITS'(LB_BANKS);
    endcase
    return result;
  endfunction

  // slot s is part s / 20 of bank s mod 20
  function automatic part_t slot_part(input lb_slot_t slot);
    part_t part;
    part = '0;
    for (int unsigned index = 1; index < LB_BANK_LINES; index++) begin
      if (32'(slot) >= index * LB_BANKS) begin
        part = part_t'(index);
      end
    end
    return part;
  endfunction

  function automatic lb_bank_t slot_bank(input lb_slot_t slot, input part_t part);
    return lb_bank_t'(slot - lb_slot_t'(32'(part) * LB_BANKS));
  endfunction

  // first word of slot part
  function automatic word_addr_t part_base(input part_t part, input lb_layout_e layout);
    word_addr_t result;
    case (layout)
      LB_LAYOUT_QUARTER: result = word_addr_t'(32'(part) * PART_WORDS);
      LB_LAYOUT_HALF:    result = part[0] ? word_addr_t'(2 * PART_WORDS) : '0;
      default:           result = '0;
    endcase
    return result;
  endfunction

  // round-robin from one-hot turn
  function automatic shared_t rotate_grant(input shared_t request, input shared_t turn);
    shared_t grant;
    grant = '0;
    for (int unsigned first = 0; first < SHARED_PORTS; first++) begin
      logic taken;
      taken = 1'b0;
      for (int unsigned offset = 0; offset < SHARED_PORTS; offset++) begin
        int unsigned index;
        index = first + offset;
        if (index >= SHARED_PORTS) begin
          index = index - SHARED_PORTS;
        end
        if (turn[first] && request[index] && !taken) begin
          grant[index] = 1'b1;
        end
        taken = taken || request[index];
      end
    end
    return grant;
  endfunction

  // line counts and layout
  line_seq_t                  written;
  line_seq_t                  released;
  logic       [HELD_BITS-1:0] held;
  logic       [HELD_BITS-1:0] held_next;
  logic                       slot_free;
  logic                       empty;
  lb_layout_e                 layout;
  lb_layout_e                 layout_next;
  lb_layout_e                 frame_layout;
  lb_layout_e                 tag_layout   [CTX_DEPTH];
  lb_slot_t                   write_slot;
  lb_slot_t                   done_slot;
  logic                       write_fire;
  logic                       line_done;

  // every context layout is decoded in parallel, so only a 4:1 multiplexer lies behind ready
  always_comb begin
    for (int unsigned tag = 0; tag < CTX_DEPTH; tag++) begin
      tag_layout[tag] = layout_of(ctx.ctx[tag].width);
    end
  end

  assign frame_layout = tag_layout[wr.meta.tag];

  // line start condition
  assign wr.ready     = slot_free && (frame_layout == layout || empty);

  assign write_fire   = wr.valid && wr.ready;
  assign line_done    = write_fire && wr.last;
  assign held_next    = held + HELD_BITS'(line_done) - HELD_BITS'(status.release_line);
  assign layout_next  = write_fire ? frame_layout : layout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written    <= '0;
      released   <= '0;
      held       <= '0;
      slot_free  <= 1'b1;
      empty      <= 1'b1;
      layout     <= LB_LAYOUT_FULL;
      write_slot <= '0;
      done_slot  <= LAST_SLOT;
    end else begin
      if (line_done) begin
        written    <= written + 1'b1;
        write_slot <= lb_next_slot(write_slot);
        done_slot  <= write_slot;
      end
      if (status.release_line) begin
        released <= released + 1'b1;
      end
      held      <= held_next;
      slot_free <= held_next < capacity_of(layout_next);
      empty     <= held_next == '0;
      layout    <= layout_next;
    end
  end

  assign status.written  = written;
  assign status.released = released;

  // line meta
  line_meta_t meta[LB_LINES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < LB_LINES; slot++) begin
        meta[slot] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < LB_LINES; slot++) begin
        if (line_done && write_slot == lb_slot_t'(slot)) begin
          meta[slot] <= wr.meta;
        end
        if (wr.mark_eof && done_slot == lb_slot_t'(slot)) begin
          meta[slot].eof <= 1'b1;
        end
      end
    end
  end

  assign status.meta = meta;

  // request fields by port
  logic       port_valid [READ_PORTS];
  lb_slot_t   port_slot  [READ_PORTS];
  part_t      port_part  [READ_PORTS];
  lb_bank_t   port_bank  [READ_PORTS];
  word_addr_t port_addr  [READ_PORTS];
  logic       port_ready [READ_PORTS];
  logic       port_read  [READ_PORTS];
  part_t      write_part;
  lb_bank_t   write_bank;
  word_addr_t write_addr;

  // upper column bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  lb_col_t    wr_col;
  lb_col_t    port_col   [READ_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr_col = wr.col;
  assign port_valid[RASTER] = raster.req_valid;
  assign port_valid[TILE] = tile.req_valid;
  assign port_valid[MATCHER] = matcher.req_valid;
  assign port_valid[FILTER] = filter.req_valid;
  assign port_slot[RASTER] = raster.req_slot;
  assign port_slot[TILE] = tile.req_slot;
  assign port_slot[MATCHER] = matcher.req_slot;
  assign port_slot[FILTER] = filter.req_slot;
  assign port_col[RASTER] = raster.req_col;
  assign port_col[TILE] = tile.req_col;
  assign port_col[MATCHER] = matcher.req_col;
  assign port_col[FILTER] = filter.req_col;

  // a write takes the layout of its own frame, because its first word may set it
  assign write_part = slot_part(write_slot);
  assign write_bank = slot_bank(write_slot, write_part);
  assign write_addr = part_base(write_part, frame_layout) + wr_col[WORD_ADDR_BITS-1:0];

  for (genvar port = 0; port < READ_PORTS; port++) begin : g_port_addr
    assign port_part[port] = slot_part(port_slot[port]);
    assign port_bank[port] = slot_bank(port_slot[port], port_part[port]);
    assign port_addr[port] = part_base(
        port_part[port], layout
    ) + port_col[port][WORD_ADDR_BITS-1:0];
  end

  assign port_read[RASTER] = port_ready[RASTER];
  assign port_read[TILE] = port_ready[TILE];
  assign port_read[MATCHER] = port_ready[MATCHER];
  assign port_read[FILTER] = port_ready[FILTER] && !filter.req_write;

  // bank arbitration and storage
  logic     [READ_PORTS-1:0] bank_grant[LB_BANKS];
  lb_word_t                  bank_rdata[LB_BANKS];

  for (genvar bank = 0; bank < LB_BANKS; bank++) begin : g_bank
    logic                        ingress_hit;
    logic       [READ_PORTS-1:0] request;
    logic                        shared_open;
    shared_t                     shared_request;
    shared_t                     shared_grant;
    shared_t                     turn;
    logic                        ram_en;
    logic                        ram_we;
    word_addr_t                  ram_addr;
    lb_word_t                    ram_wdata;

    assign ingress_hit = write_fire && write_bank == lb_bank_t'(bank);

    always_comb begin
      for (int unsigned port = 0; port < READ_PORTS; port++) begin
        request[port] = port_valid[port] && port_bank[port] == lb_bank_t'(bank);
      end
    end

    // ingress, raster, then shared
    assign shared_open = !ingress_hit && !request[RASTER];
    assign shared_request = request[FILTER:TILE];
    assign shared_grant = shared_open ? rotate_grant(shared_request, turn) : '0;
    assign bank_grant[bank] = {shared_grant, request[RASTER] && !ingress_hit};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        turn <= shared_t'(1);
      end else if (shared_grant != '0) begin
        turn <= {shared_grant[SHARED_PORTS-2:0], shared_grant[SHARED_PORTS-1]};
      end
    end

    // address from the one-hot grant
    always_comb begin
      ram_addr = ingress_hit ? write_addr : '0;
      for (int unsigned port = 0; port < READ_PORTS; port++) begin
        if (bank_grant[bank][port]) begin
          ram_addr = ram_addr | port_addr[port];
        end
      end
    end

    assign ram_en = ingress_hit || bank_grant[bank] != '0;
    assign ram_we = ingress_hit || (bank_grant[bank][FILTER] && filter.req_write);
    assign ram_wdata = ingress_hit ? wr.data : filter.req_wdata;

    tsh_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(LB_WORD_BITS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(bank_rdata[bank])
    );
  end

  always_comb begin
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      port_ready[port] = 1'b0;
      for (int unsigned bank = 0; bank < LB_BANKS; bank++) begin
        port_ready[port] = port_ready[port] || bank_grant[bank][port];
      end
    end
  end

  assign raster.req_ready  = port_ready[RASTER];
  assign tile.req_ready    = port_ready[TILE];
  assign matcher.req_ready = port_ready[MATCHER];
  assign filter.req_ready  = port_ready[FILTER];

  // read responses
  logic     read_issued[READ_PORTS];
  lb_bank_t read_bank  [READ_PORTS];
  logic     rsp_valid  [READ_PORTS];
  lb_word_t rsp_data   [READ_PORTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < READ_PORTS; port++) begin
        read_issued[port] <= 1'b0;
        rsp_valid[port]   <= 1'b0;
      end
    end else begin
      for (int unsigned port = 0; port < READ_PORTS; port++) begin
        read_issued[port] <= port_read[port];
        rsp_valid[port]   <= read_issued[port];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < READ_PORTS; port++) begin
      if (port_read[port]) begin
        read_bank[port] <= port_bank[port];
      end
      if (read_issued[port]) begin
        rsp_data[port] <= bank_rdata[read_bank[port]];
      end
    end
  end

  assign raster.rsp_valid  = rsp_valid[RASTER];
  assign raster.rsp_data   = rsp_data[RASTER];
  assign tile.rsp_valid    = rsp_valid[TILE];
  assign tile.rsp_data     = rsp_data[TILE];
  assign matcher.rsp_valid = rsp_valid[MATCHER];
  assign matcher.rsp_data  = rsp_data[MATCHER];
  assign filter.rsp_valid  = rsp_valid[FILTER];
  assign filter.rsp_data   = rsp_data[FILTER];

endmodule
