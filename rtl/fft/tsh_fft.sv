module tsh_fft
  import tsh_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tsh_fft_if.engine fft
);

  localparam int unsigned POINTS = FFT_POINTS * FFT_POINTS;
  localparam int unsigned INDEX_BITS = FFT_INDEX_BITS;
  localparam int unsigned HALF_BITS = INDEX_BITS / 2;
  localparam int unsigned COUNT_BITS = INDEX_BITS + 1;
  localparam int unsigned VALUE_BITS = FFT_SAMPLE_BITS;
  localparam int unsigned WORD_BITS = 2 * VALUE_BITS;
  localparam int unsigned OR_BITS = VALUE_BITS - 1;
  localparam int unsigned SHIFT_BITS = 6;
  localparam int unsigned TAG_BITS = 3;
  localparam int unsigned FEED_DEPTH = 8;
  localparam int unsigned FEED_COUNT_BITS = $clog2(FEED_DEPTH + 1);
  localparam int unsigned CREDIT_BITS = FEED_COUNT_BITS + 1;
  localparam int unsigned RESULT_DEPTH = 4;
  localparam int unsigned RESULT_COUNT_BITS = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned OCCUPANCY_BITS = 6;
  localparam int unsigned TRANSFORM_GAIN = 10;
  localparam logic [COUNT_BITS-1:0] PASS_POINTS = COUNT_BITS'(POINTS);

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic signed [VALUE_BITS-1:0] sample_t;
  typedef logic signed [SHIFT_BITS-1:0] shift_t;
  typedef logic signed [FFT_EXP_BITS-1:0] exponent_t;

  typedef enum logic [2:0] {
    PROC_IDLE            = 3'd0,
    PROC_FORWARD_ROWS    = 3'd1,
    PROC_FORWARD_COLUMNS = 3'd2,
    PROC_INVERSE_COLUMNS = 3'd3,
    PROC_INVERSE_ROWS    = 3'd4
  } proc_state_e;

  typedef struct packed {
    fft_pass_e pass;
    sample_t   re;
    sample_t   im;
  } feed_t;

  typedef struct packed {
    fft_pass_e pass;
    sample_t   re;
    sample_t   im;
    exponent_t exponent;
    index_t    index;
    logic      last;
  } result_t;

  typedef struct packed {
    logic      real_item;
    fft_pass_e pass;
  } tag_t;

  function automatic logic [HALF_BITS-1:0] reverse(logic [HALF_BITS-1:0] value);
    logic [HALF_BITS-1:0] result;
    for (int i = 0; i < HALF_BITS; i++) begin
      result[i] = value[HALF_BITS-1-i];
    end
    return result;
  endfunction

  // passes work in place with maps that alternate by window parity, so the next window
  // loads behind the inverse row pass
  function automatic index_t buffer_address(fft_pass_e pass, logic parity, index_t order);
    logic [HALF_BITS-1:0] high;
    logic [HALF_BITS-1:0] low;
    index_t mapped;
    high = order[INDEX_BITS-1:HALF_BITS];
    low  = order[HALF_BITS-1:0];
    case (pass)
      FFT_FORWARD_ROWS: mapped = order;
      FFT_FORWARD_COLUMNS: mapped = {low, reverse(high)};
      FFT_INVERSE_COLUMNS: mapped = {reverse(low), reverse(high)};
      default: mapped = {high, reverse(low)};
    endcase
    if (parity) begin
      mapped = {mapped[INDEX_BITS-1:HALF_BITS], reverse(mapped[HALF_BITS-1:0])};
    end
    return mapped;
  endfunction

  function automatic shift_t block_shift(logic [OR_BITS-1:0] magnitudes);
    shift_t result;
    result = shift_t'(OR_BITS - 1);
    for (int i = 0; i < OR_BITS; i++) begin
      if (magnitudes[i]) begin
        result = shift_t'(OR_BITS - 2 - i);
      end
    end
    return result;
  endfunction

  function automatic logic [OR_BITS-1:0] magnitude(sample_t value);
    return value[VALUE_BITS-1] ? ~value[OR_BITS-1:0] : value[OR_BITS-1:0];
  endfunction

  function automatic sample_t apply_shift(sample_t value, shift_t shift);
    sample_t halved;
    halved = sample_t'(({value[VALUE_BITS-1], value} + 1'b1) >> 1);
    return shift < 0 ? halved : value <<< shift;
  endfunction

  proc_state_e                         state;
  logic                                parity;
  logic                                load_parity;
  count_t                              load_count;
  logic                                load_open;
  logic                                sample_fire;
  logic                                loader_ready;
  logic        [  DEC_SAMPLE_BITS-1:0] loader_mean;
  logic        [       SHIFT_BITS-1:0] loader_shift;
  logic                                take;
  logic        [  DEC_SAMPLE_BITS-1:0] window_mean;
  logic        [       SHIFT_BITS-1:0] window_shift;
  shift_t                              column_shift;
  shift_t                              row_shift;
  exponent_t                           spectrum_exponent;
  exponent_t                           plane_exponent;

  count_t                              feed_count;
  count_t                              product_count;
  count_t                              write_count;
  count_t                              plane_count;
  logic        [          OR_BITS-1:0] pass_or;
  logic                                feed_done;
  logic                                read_issue;
  index_t                              read_address;
  logic                                read_valid;
  proc_state_e                         read_state;
  index_t                              read_sequence;
  logic        [        WORD_BITS-1:0] read_data;
  sample_t                             read_re;
  sample_t                             read_im;
  logic                                window_valid;
  sample_t                             window_re;
  logic                                shift_valid;
  feed_t                               shift_item;

  logic                                feed_issue;
  logic                                pipe_push;
  logic                                product_fire;
  feed_t                               feed_in;
  feed_t                               feed_head;
  logic                                feed_push;
  logic                                feed_pop;
  logic                                feed_empty;
  logic        [  FEED_COUNT_BITS-1:0] feed_level;
  logic        [  FEED_COUNT_BITS-1:0] feed_flight;
  logic                                feed_room;

  result_t                             result_in;
  result_t                             result_out;
  logic                                result_push;
  logic                                result_full;
  logic                                result_empty;
  logic        [RESULT_COUNT_BITS-1:0] result_level;
  logic                                drain_flight;
  logic                                drain_room;

  logic        [                  4:0] core_phase;
  logic                                dummy_run;
  logic                                dummy_now;
  logic                                flush_needed;
  logic                                feed_pending;
  logic                                advance;
  logic                                blocked;
  logic        [   OCCUPANCY_BITS-1:0] occupancy;
  tag_t                                core_in_tag;
  tag_t                                core_out_tag;
  sample_t                             core_in_re;
  sample_t                             core_in_im;
  sample_t                             core_out_re;
  sample_t                             core_out_im;
  logic                                core_write;
  logic                                core_plane;
  logic                                ram_we;
  index_t                              ram_waddr;
  logic        [        WORD_BITS-1:0] ram_wdata;

  // flags for the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                                sample_last_unused;
  logic                                product_last_unused;
  logic                                feed_full;
  // verilator lint_on UNUSEDSIGNAL

  assign sample_last_unused = fft.sample_last;
  assign product_last_unused = fft.product_last;

  // window load
  assign load_open = load_count != PASS_POINTS && !loader_ready &&
      (state == PROC_IDLE || (state == PROC_INVERSE_ROWS && load_count < feed_count));
  assign fft.sample_ready = load_open;
  assign sample_fire = fft.sample_valid && load_open;

  tsh_fft_load u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (sample_fire),
      .push_sample(fft.sample),
      .push_index (index_t'(load_count)),
      .push_last  (load_count == PASS_POINTS - 1'b1),
      .ready      (loader_ready),
      .mean       (loader_mean),
      .shift      (loader_shift),
      .take       (take)
  );

  // pass sequence
  assign feed_done = feed_count == PASS_POINTS;
  assign take = loader_ready && (state == PROC_IDLE || (state == PROC_INVERSE_ROWS && feed_done));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PROC_IDLE;
      parity <= 1'b0;
      load_parity <= 1'b0;
      load_count <= '0;
      feed_count <= '0;
      product_count <= '0;
      write_count <= '0;
      plane_count <= '0;
      pass_or <= '0;
      window_mean <= '0;
      window_shift <= '0;
      column_shift <= '0;
      row_shift <= '0;
    end else begin
      if (sample_fire) begin
        load_count <= load_count + 1'b1;
      end
      if (read_issue) begin
        feed_count <= feed_count + 1'b1;
      end
      if (product_fire) begin
        product_count <= product_count + 1'b1;
      end
      if (core_write) begin
        write_count <= write_count + 1'b1;
        pass_or <= pass_or | magnitude(core_out_re) | magnitude(core_out_im);
      end
      if (core_plane) begin
        plane_count <= plane_count == PASS_POINTS - 1'b1 ? '0 : plane_count + 1'b1;
      end

      if (take) begin
        state <= PROC_FORWARD_ROWS;
        parity <= load_parity;
        load_parity <= !load_parity;
        load_count <= '0;
        feed_count <= '0;
        write_count <= '0;
        pass_or <= '0;
        window_mean <= loader_mean;
        window_shift <= loader_shift;
      end else begin
        case (state)
          PROC_FORWARD_ROWS: begin
            if (write_count == PASS_POINTS) begin
              state <= PROC_FORWARD_COLUMNS;
              column_shift <= block_shift(pass_or);
              feed_count <= '0;
              write_count <= '0;
              pass_or <= '0;
            end
          end
          PROC_FORWARD_COLUMNS: begin
            if (write_count == PASS_POINTS) begin
              state <= PROC_INVERSE_COLUMNS;
              feed_count <= '0;
              product_count <= '0;
              write_count <= '0;
              pass_or <= '0;
            end
          end
          PROC_INVERSE_COLUMNS: begin
            if (write_count == PASS_POINTS && feed_done) begin
              state <= PROC_INVERSE_ROWS;
              row_shift <= block_shift(pass_or);
              feed_count <= '0;
              write_count <= '0;
              pass_or <= '0;
            end
          end
          PROC_INVERSE_ROWS: begin
            if (feed_done) begin
              state <= PROC_IDLE;
            end
          end
          default: state <= PROC_IDLE;
        endcase
      end
    end
  end

  assign spectrum_exponent = exponent_t'(TRANSFORM_GAIN) - exponent_t'({1'b0, window_shift}) -
      exponent_t'(column_shift);
  assign plane_exponent = exponent_t'(TRANSFORM_GAIN) - exponent_t'(row_shift);

  // buffer reads
  assign feed_room = CREDIT_BITS'(feed_level) + CREDIT_BITS'(feed_flight) <
      CREDIT_BITS'(FEED_DEPTH);
  assign drain_room = result_level + RESULT_COUNT_BITS'(drain_flight) <
      RESULT_COUNT_BITS'(RESULT_DEPTH);

  always_comb begin
    read_issue = 1'b0;
    if (!feed_done) begin
      case (state)
        PROC_FORWARD_ROWS, PROC_FORWARD_COLUMNS, PROC_INVERSE_ROWS: read_issue = feed_room;
        PROC_INVERSE_COLUMNS: read_issue = drain_room;
        default: read_issue = 1'b0;
      endcase
    end
  end

  always_comb begin
    case (state)
      PROC_FORWARD_ROWS:
      read_address = buffer_address(FFT_FORWARD_ROWS, parity, index_t'(feed_count));
      PROC_FORWARD_COLUMNS:
      read_address = buffer_address(FFT_FORWARD_COLUMNS, parity, index_t'(feed_count));
      PROC_INVERSE_COLUMNS:
      read_address = buffer_address(FFT_INVERSE_COLUMNS, parity, index_t'(feed_count));
      default: read_address = buffer_address(FFT_INVERSE_ROWS, parity, index_t'(feed_count));
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_state <= PROC_IDLE;
    end else begin
      read_valid <= read_issue;
      read_state <= state;
    end
  end

  always_ff @(posedge clk) begin
    read_sequence <= index_t'(feed_count);
  end

  // in-place writes, passes first
  assign ram_we = core_write || sample_fire;
  assign ram_waddr = core_write ? buffer_address(
      core_out_tag.pass, parity, index_t'(write_count)
  ) : buffer_address(
      FFT_FORWARD_ROWS, load_parity, index_t'(load_count)
  );
  assign ram_wdata = core_write ? {core_out_im, core_out_re} :
      {sample_t'(0), sample_t'({1'b0, fft.sample})};

  tsh_ram_1r1w #(
      .DEPTH(POINTS),
      .WIDTH(WORD_BITS)
  ) u_buffer (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_address),
      .rdata(read_data),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  assign read_re = read_data[VALUE_BITS-1:0];
  assign read_im = read_data[WORD_BITS-1:VALUE_BITS];

  // row pass input
  tsh_fft_window u_window (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid && read_state == PROC_FORWARD_ROWS),
      .in_sample(read_re[DEC_SAMPLE_BITS-1:0]),
      .in_index (read_sequence),
      .mean     (window_mean),
      .shift    (window_shift),
      .out_valid(window_valid),
      .out_re   (window_re)
  );

  // column and inverse row input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
    end else begin
      shift_valid <= read_valid &&
          (read_state == PROC_FORWARD_COLUMNS || read_state == PROC_INVERSE_ROWS);
    end
  end

  always_ff @(posedge clk) begin
    if (read_state == PROC_FORWARD_COLUMNS) begin
      shift_item.pass <= FFT_FORWARD_COLUMNS;
      shift_item.re   <= apply_shift(read_re, column_shift);
      shift_item.im   <= apply_shift(read_im, column_shift);
    end else begin
      shift_item.pass <= FFT_INVERSE_ROWS;
      shift_item.re   <= apply_shift(read_re, row_shift);
      shift_item.im   <= apply_shift(read_im, row_shift);
    end
  end

  // a product enters only after its spectrum point is read, because its result is written
  // back to the same address
  assign fft.product_ready = state == PROC_INVERSE_COLUMNS && product_count < feed_count &&
      feed_room;


  assign feed_issue = read_issue && state != PROC_INVERSE_COLUMNS;
  assign pipe_push = window_valid || shift_valid;
  assign product_fire = fft.product_valid && fft.product_ready;
  assign feed_push = pipe_push || product_fire;

  always_comb begin
    if (window_valid) begin
      feed_in = '{pass: FFT_FORWARD_ROWS, re: window_re, im: '0};
    end else if (shift_valid) begin
      feed_in = shift_item;
    end else begin
      feed_in = '{pass: FFT_INVERSE_COLUMNS, re: fft.product_re, im: -fft.product_im};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_flight <= '0;
    end else if (feed_issue && !pipe_push) begin
      feed_flight <= feed_flight + 1'b1;
    end else if (!feed_issue && pipe_push) begin
      feed_flight <= feed_flight - 1'b1;
    end
  end

  tsh_fifo #(
      .DEPTH(FEED_DEPTH),
      .WIDTH($bits(feed_t))
  ) u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (feed_push),
      .push_data(feed_in),
      .full     (feed_full),
      .pop      (feed_pop),
      .pop_data (feed_head),
      .empty    (feed_empty),
      .count    (feed_level)
  );

  // dummy frames start only on a frame boundary, so they flush the core without mixing into
  // a frame
  assign feed_pending = (state == PROC_INVERSE_COLUMNS) ? product_count != PASS_POINTS :
      state != PROC_IDLE && (!feed_done || feed_flight != '0);
  assign flush_needed = !feed_pending && occupancy != '0;
  assign dummy_now = dummy_run || (core_phase == '0 && feed_empty && flush_needed);
  assign blocked = core_out_tag.real_item && core_out_tag.pass == FFT_INVERSE_ROWS && result_full;
  assign advance = !blocked && (dummy_now || !feed_empty);
  assign feed_pop = advance && !dummy_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      core_phase <= '0;
      dummy_run  <= 1'b0;
      occupancy  <= '0;
    end else if (advance) begin
      core_phase <= core_phase + 1'b1;
      dummy_run  <= dummy_now && core_phase != '1;
      if (feed_pop && !core_out_tag.real_item) begin
        occupancy <= occupancy + 1'b1;
      end else if (!feed_pop && core_out_tag.real_item) begin
        occupancy <= occupancy - 1'b1;
      end
    end
  end

  assign core_in_re  = dummy_now ? '0 : feed_head.re;
  assign core_in_im  = dummy_now ? '0 : feed_head.im;
  assign core_in_tag = '{real_item: !dummy_now, pass: feed_head.pass};

  tsh_fft_core #(
      .TAG_BITS(TAG_BITS)
  ) u_core (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(advance),
      .in_re  (core_in_re),
      .in_im  (core_in_im),
      .in_tag (core_in_tag),
      .out_re (core_out_re),
      .out_im (core_out_im),
      .out_tag(core_out_tag)
  );

  assign core_write = advance && core_out_tag.real_item && core_out_tag.pass != FFT_INVERSE_ROWS;
  assign core_plane = advance && core_out_tag.real_item && core_out_tag.pass == FFT_INVERSE_ROWS;

  // results towards the client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_flight <= 1'b0;
    end else begin
      drain_flight <= read_issue && state == PROC_INVERSE_COLUMNS;
    end
  end

  always_comb begin
    if (core_plane) begin
      result_in.pass = FFT_INVERSE_ROWS;
      result_in.re = core_out_re;
      result_in.im = -core_out_im;
      result_in.exponent = plane_exponent;
      result_in.index = {plane_count[INDEX_BITS-1:HALF_BITS], reverse(plane_count[HALF_BITS-1:0])};
      result_in.last = plane_count == PASS_POINTS - 1'b1;
      result_push = 1'b1;
    end else begin
      result_in.pass = FFT_FORWARD_COLUMNS;
      result_in.re = read_re;
      result_in.im = read_im;
      result_in.exponent = spectrum_exponent;
      result_in.index = {read_sequence[HALF_BITS-1:0], read_sequence[INDEX_BITS-1:HALF_BITS]};
      result_in.last = read_sequence == index_t'(POINTS - 1);
      result_push = drain_flight;
    end
  end

  tsh_fifo #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(result_t))
  ) u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (result_push),
      .push_data(result_in),
      .full     (result_full),
      .pop      (fft.out_valid && fft.out_ready),
      .pop_data (result_out),
      .empty    (result_empty),
      .count    (result_level)
  );

  assign fft.out_valid = !result_empty;
  assign fft.out_pass = result_out.pass;
  assign fft.out_re = result_out.re;
  assign fft.out_im = result_out.im;
  assign fft.out_exponent = result_out.exponent;
  assign fft.out_index = result_out.index;
  assign fft.out_last = result_out.last;

endmodule
