module tsh_filter_fetch
  import tsh_pkg::*;
  import tsh_filter_pkg::*;
#(
    parameter  int unsigned MAX_LINE_WIDTH = 1920,
    localparam int unsigned ERROR_WORDS    = MAX_LINE_WIDTH / ERROR_WORD_ENTRIES,
    localparam int unsigned ERROR_ADDR_BITS = $clog2(ERROR_WORDS)
) (
    input logic clk,
    input logic rst_n,

    input  logic   block_valid,
    input  block_t block,
    output logic   block_pop,

    output logic   next_valid,
    output block_t next_block,
    input  logic   next_pop,

    output logic      read_valid,
    output lb_slot_t  read_slot,
    output lb_col_t   read_col,
    output port_tag_t read_tag,
    input  logic      read_take,
    input  logic      word_valid,
    input  port_tag_t word_tag,
    input  lb_word_t  word_data,

    input  logic      [ROW_INDEX_BITS-1:0] store_row,
    input  logic      [ROW_INDEX_BITS-1:0] store_row_next,
    output luma_row_t                      store_main,
    output sample_t                        store_next,
    output logic      [ROW_INDEX_BITS-1:0] main_rows,
    output logic      [ROW_INDEX_BITS-1:0] next_rows,
    input  logic                           store_pop,

    output logic       above_valid,
    output error_row_t above,
    input  logic       above_pop,

    input logic                       error_we,
    input logic [ERROR_ADDR_BITS-1:0] error_waddr,
    input logic [ERROR_WORD_BITS-1:0] error_wdata
);

  localparam int unsigned BLOCK_COLS = MAX_LINE_WIDTH / BLOCK_WIDTH;
  localparam int unsigned BUFFER_BITS = $clog2(WORD_BUFFERS);
  localparam int unsigned COUNT_BITS = $clog2(WORD_BUFFERS + 1);
  localparam int unsigned ABOVE_DEPTH = 2;
  localparam logic [BUFFER_BITS-1:0] LAST_BUFFER = BUFFER_BITS'(WORD_BUFFERS - 1);

  typedef logic [BUFFER_BITS-1:0] buffer_t;
  typedef logic [ERROR_ADDR_BITS-1:0] error_addr_t;
  typedef error_t [ERROR_WORD_ENTRIES-1:0] error_word_t;

  function automatic buffer_t buffer_next(input buffer_t buffer);
    return (buffer == LAST_BUFFER) ? '0 : buffer + 1'b1;
  endfunction

  localparam int unsigned STORE_WORDS = WORD_BUFFERS * PRED_ROWS;
  localparam int unsigned STORE_ADDR_BITS = $clog2(STORE_WORDS);
  localparam int unsigned UPPER_BITS = (BLOCK_WIDTH - 1) * SAMPLE_BITS;

  typedef logic [STORE_ADDR_BITS-1:0] store_addr_t;
  typedef logic [UPPER_BITS-1:0] upper_t;

  function automatic store_addr_t store_address(input buffer_t buffer,
                                                input logic [ROW_INDEX_BITS-1:0] row);
    return store_addr_t'(buffer) * store_addr_t'(PRED_ROWS) + store_addr_t'(row);
  endfunction

  // word store, column 0 in flops for both read ports
  sample_t [WORD_BUFFERS-1:0][PRED_ROWS-1:0] store_first;
  upper_t store_upper;
  logic [ROW_INDEX_BITS-1:0] rows_done[WORD_BUFFERS];
  buffer_t head;
  buffer_t tail;
  logic [COUNT_BITS-1:0] count;
  buffer_t head_next;

  assign head_next = buffer_next(head);

  // held word is newest
  buffer_t newest;
  assign newest = (tail == '0) ? LAST_BUFFER : tail - 1'b1;
  assign store_main = luma_row_t'({store_upper, store_first[head][store_row]});
  assign store_next = store_first[head_next][store_row];
  assign main_rows = rows_done[head];
  assign next_rows = rows_done[head_next];

  // block being fetched
  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_ISSUE
  } fetch_state_e;

  fetch_state_e state;
  // unused block fields
  /* verilator lint_off UNUSEDSIGNAL */
  block_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fetch_main;
  logic fetch_next;
  buffer_t main_buffer;
  buffer_t next_buffer;
  logic [ROW_INDEX_BITS-1:0] read_row;
  logic read_second;
  logic reads_left;
  logic [ROW_INDEX_BITS-1:0] read_rows;
  logic held;
  logic stale;
  logic previous_read;

  // input block plan
  logic push_main;
  logic push_next;
  logic needs_above;
  logic [COUNT_BITS-1:0] pushes;
  logic fits;
  logic take;
  logic above_room;
  logic above_busy;
  logic [COUNT_BITS-1:0] store_count_next;
  logic q_full;

  buffer_t next_alloc;

  assign next_alloc = push_main ? buffer_next(tail) : tail;
  assign push_main = block.filterable && !held;
  assign push_next = block.filterable && !block.row_end;
  assign needs_above = block.filterable && !block.top;
  assign pushes = COUNT_BITS'(push_main) + COUNT_BITS'(push_next);
  assign fits = 32'(count) + 32'(pushes) <= WORD_BUFFERS;
  assign take = state == FETCH_IDLE && block_valid && !q_full && fits
      && (!needs_above || above_room);
  assign block_pop = take;

  // error row reads
  logic [2:0] ram_reads;
  logic [2:0] ram_step;
  logic ram_left;
  logic ram_issue;
  error_addr_t ram_addr;
  logic corner_read;

  assign corner_read = !block.left_edge && !previous_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= FETCH_IDLE;
      held          <= 1'b0;
      stale         <= 1'b0;
      previous_read <= 1'b0;
      read_row      <= '0;
      read_second   <= 1'b0;
      reads_left    <= 1'b0;
      ram_step      <= '0;
      ram_reads     <= '0;
    end else begin
      if (take) begin
        if (block.filterable) begin
          held  <= !block.row_end;
          stale <= 1'b0;
        end else begin
          held  <= 1'b0;
          stale <= stale || held;
        end
        previous_read <= needs_above;
        read_row <= '0;
        read_second <= !push_main;
        reads_left <= push_main || push_next;
        ram_step <= '0;
        ram_reads     <= needs_above ? 3'(ERROR_BLOCK_WORDS) + 3'(!block.row_end)
            + 3'(corner_read) : '0;
        state <= block.filterable ? FETCH_ISSUE : FETCH_IDLE;
      end else if (state == FETCH_ISSUE) begin
        if (read_take) begin
          if (read_second || !fetch_next) begin
            read_second <= !fetch_main;
            read_row    <= read_row + 1'b1;
            reads_left  <= read_row + 1'b1 != read_rows;
          end else begin
            read_second <= 1'b1;
          end
        end
        if (ram_issue) begin
          ram_step <= ram_step + 1'b1;
        end
        if (!reads_left && ram_step == ram_reads && !above_busy) begin
          state <= FETCH_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      current     <= block;
      fetch_main  <= push_main;
      fetch_next  <= push_next;
      main_buffer <= push_main ? tail : newest;
      next_buffer <= next_alloc;
      read_rows   <= block.has_row8 ? ROW_INDEX_BITS'(PRED_ROWS) : ROW_INDEX_BITS'(BLOCK_HEIGHT);
      ram_left    <= corner_read;
    end
  end

  assign read_valid = state == FETCH_ISSUE && reads_left;
  assign read_slot  = slot_add(current.base_slot, read_row);
  assign read_col   = lb_col_t'(current.col) + lb_col_t'(read_second);
  assign read_tag   = port_tag_t'({read_second ? next_buffer : main_buffer, read_row});

  // store allocation and fills
  logic [ROW_INDEX_BITS-1:0] fill_row;
  buffer_t fill_buffer;
  assign {fill_buffer, fill_row} = word_tag;
  assign store_count_next = count + (take ? pushes : '0) - COUNT_BITS'(store_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
      for (int buffer = 0; buffer < WORD_BUFFERS; buffer++) begin
        rows_done[buffer] <= '0;
      end
    end else begin
      count <= store_count_next;
      if (store_pop) begin
        head <= head_next;
      end
      if (take && pushes == COUNT_BITS'(2)) begin
        tail <= buffer_next(buffer_next(tail));
      end else if (take && pushes == COUNT_BITS'(1)) begin
        tail <= buffer_next(tail);
      end
      for (int buffer = 0; buffer < WORD_BUFFERS; buffer++) begin
        if (take && push_main && tail == buffer_t'(buffer)) begin
          rows_done[buffer] <= '0;
        end else if (take && push_next && next_alloc == buffer_t'(buffer)) begin
          rows_done[buffer] <= '0;
        end else if (word_valid && fill_buffer == buffer_t'(buffer)) begin
          rows_done[buffer] <= rows_done[buffer] + 1'b1;
        end
      end
    end
  end

  upper_t fill_upper;
  upper_t fill_held;
  upper_t store_rdata;
  store_addr_t fill_addr;
  store_addr_t read_addr_next;
  logic fill_hit;

  always_comb begin
    for (int column = 1; column < BLOCK_WIDTH; column++) begin
      fill_upper[(column-1)*SAMPLE_BITS+:SAMPLE_BITS] = word_data[column*PIXEL_BITS+:SAMPLE_BITS];
    end
  end

  assign fill_addr = store_address(fill_buffer, fill_row);
  assign read_addr_next = store_address(store_pop ? head_next : head, store_row_next);

  always_ff @(posedge clk) begin
    if (word_valid) begin
      store_first[fill_buffer][fill_row] <= word_data[SAMPLE_BITS-1:0];
    end
  end

  // Columns 1 to 15 are read a clock ahead at the next head and row, and a
  // word filled at that address in the same clock is taken from its holding
  // register, because the register file returns the old word.
  tsh_ram_1r1w #(
      .DEPTH(STORE_WORDS),
      .WIDTH(UPPER_BITS)
  ) u_store (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_addr_next),
      .rdata(store_rdata),
      .we   (word_valid),
      .waddr(fill_addr),
      .wdata(fill_upper)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_hit <= 1'b0;
    end else begin
      fill_hit <= word_valid && fill_addr == read_addr_next;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      fill_held <= fill_upper;
    end
  end

  assign store_upper = fill_hit ? fill_held : store_rdata;

  // PASS map of row above
  localparam int unsigned BLOCK_COL_INDEX_BITS = $clog2(BLOCK_COLS);

  logic [BLOCK_COLS-1:0] pass_map;
  logic [BLOCK_COL_INDEX_BITS-1:0] pass_index;
  logic [BLOCK_COL_INDEX_BITS-1:0] right_index;
  logic pass_carry;
  logic pass_above;
  logic pass_right;
  logic pass_left;

  assign pass_index  = BLOCK_COL_INDEX_BITS'(block.col);
  assign right_index = pass_index + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_map   <= '0;
      pass_carry <= 1'b0;
    end else if (take) begin
      pass_map[pass_index] <= !block.filterable;
      pass_carry           <= pass_map[pass_index];
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      pass_above <= pass_map[pass_index];
      pass_right <= !block.row_end && pass_map[right_index];
      pass_left  <= pass_carry;
    end
  end

  // error row buffer
  error_word_t ram_data;

  assign ram_issue = state == FETCH_ISSUE && ram_step != ram_reads;
  always_comb begin
    if (ram_step < 3'(ERROR_BLOCK_WORDS)) begin
      ram_addr = error_addr_t'({current.col, 2'b00}) + error_addr_t'(ram_step);
    end else if (ram_step == 3'(ERROR_BLOCK_WORDS) && !current.row_end) begin
      ram_addr = error_addr_t'({current.col, 2'b00}) + error_addr_t'(ERROR_BLOCK_WORDS);
    end else begin
      ram_addr = error_addr_t'({current.col, 2'b00}) - 1'b1;
    end
  end

  tsh_ram_1r1w #(
      .DEPTH(ERROR_WORDS),
      .WIDTH(ERROR_WORD_BITS)
  ) u_error_row (
      .clk  (clk),
      .re   (ram_issue),
      .raddr(ram_addr),
      .rdata(ram_data),
      .we   (error_we),
      .waddr(error_waddr),
      .wdata(error_wdata)
  );

  // above row, 4095 for PASS
  logic ram_back;
  logic [2:0] ram_back_step;
  logic ram_back_last;
  logic above_finish;
  error_row_t assembly;
  error_t corner_carry;
  error_row_t above_in;
  logic [$clog2(ABOVE_DEPTH + 1)-1:0] above_count;
  logic above_empty;
  // full flag not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic above_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign above_room = !above_busy && above_count < ($clog2(ABOVE_DEPTH + 1))'(ABOVE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_back     <= 1'b0;
      above_busy   <= 1'b0;
      above_finish <= 1'b0;
    end else begin
      ram_back     <= ram_issue;
      above_finish <= ram_back && ram_back_last;
      if (take && needs_above) begin
        above_busy <= 1'b1;
      end else if (above_finish) begin
        above_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ram_issue) begin
      ram_back_step <= ram_step;
      ram_back_last <= ram_step + 1'b1 == ram_reads;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_back) begin
      if (ram_back_step < 3'(ERROR_BLOCK_WORDS)) begin
        for (int entry = 0; entry < ERROR_WORD_ENTRIES; entry++) begin
          assembly[1+ram_back_step*ERROR_WORD_ENTRIES+entry] <= pass_above ? ERROR_PASS
              : ram_data[entry];
        end
      end else if (ram_back_step == 3'(ERROR_BLOCK_WORDS) && !current.row_end) begin
        assembly[ERROR_COLUMNS-1] <= pass_right ? ERROR_PASS : ram_data[0];
      end else begin
        assembly[0] <= pass_left ? ERROR_PASS : ram_data[ERROR_WORD_ENTRIES-1];
      end
    end
  end

  // edges repeat nearest column
  always_comb begin
    above_in = assembly;
    if (current.row_end) begin
      above_in[ERROR_COLUMNS-1] = assembly[ERROR_COLUMNS-2];
    end
    if (current.left_edge) begin
      above_in[0] = assembly[1];
    end else if (!ram_left) begin
      above_in[0] = corner_carry;
    end
  end

  always_ff @(posedge clk) begin
    if (above_finish) begin
      corner_carry <= above_in[ERROR_COLUMNS-2];
    end
  end

  tsh_fifo #(
      .DEPTH(ABOVE_DEPTH),
      .WIDTH($bits(error_row_t))
  ) u_above (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (above_finish),
      .push_data(above_in),
      .full     (above_full),
      .pop      (above_pop),
      .pop_data (above),
      .empty    (above_empty),
      .count    (above_count)
  );

  assign above_valid = !above_empty;

  // blocks to the row engine
  block_t block_out;
  logic q_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    block_out = block;
    block_out.drop = block.filterable && stale;
  end

  tsh_fifo #(
      .DEPTH(2),
      .WIDTH($bits(block_t))
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (take),
      .push_data(block_out),
      .full     (q_full),
      .pop      (next_pop),
      .pop_data (next_block),
      .empty    (q_empty),
      .count    (q_count)
  );

  assign next_valid = !q_empty;

endmodule
