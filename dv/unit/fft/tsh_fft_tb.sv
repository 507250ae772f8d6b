module tsh_fft_tb;
  import tsh_pkg::*;

  import "DPI-C" function int tsh_fft_tb_error_count();
  import "DPI-C" function void tsh_fft_tb_seed(input int seed);
  import "DPI-C" function int tsh_fft_tb_random(input int limit);
  import "DPI-C" function void tsh_fft_tb_make(
    input int window,
    input int kind,
    input int products
  );
  import "DPI-C" function int tsh_fft_tb_sample(
    input int window,
    input int index
  );
  import "DPI-C" function void tsh_fft_tb_product(
    input  int window,
    input  int n,
    output int re,
    output int im
  );
  import "DPI-C" function void tsh_fft_tb_expected(
    input  int window,
    input  int plane,
    input  int n,
    output int index,
    output int re,
    output int im,
    output int exponent
  );

  localparam int POINTS = 1024;
  localparam int RING = 8;
  localparam longint HANG_CLOCKS = 20000;
  localparam longint CLOCKS_PER_WINDOW_LIMIT = 12000;
  localparam longint QUIET_CLOCKS = 500;
  localparam int MISMATCHES_SHOWN = 8;

  // one window row of 1080p480 input (75,900 clocks) holds 15 windows
  localparam longint WINDOW_BUDGET = 5060;

  typedef enum int {
    KIND_RANDOM,
    KIND_IMPULSE,
    KIND_CONSTANT,
    KIND_FULL_SCALE,
    KIND_LOW_LEVEL,
    KIND_TEXTURED,
    KIND_MIXED
  } kind_e;

  typedef enum int {
    PRODUCTS_CROSS,
    PRODUCTS_RANDOM,
    PRODUCTS_EXTREME,
    PRODUCTS_ZERO,
    PRODUCTS_MIXED
  } products_e;

  typedef enum int {
    RESET_IN_LOAD,
    RESET_IN_SPECTRUM,
    RESET_IN_PRODUCTS,
    RESET_IN_PLANE
  } reset_phase_e;

  logic clk;
  logic rst_n;

  tsh_fft_if fft_bus ();

  tsh_fft u_fft (
      .clk  (clk),
      .rst_n(rst_n),
      .fft  (fft_bus.engine)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // test settings
  string test_name;
  int seed;
  int windows;
  kind_e kind;
  products_e products;
  int sample_gap;
  int product_gap;
  int out_stall;
  int long_stall;
  int eager;
  int resets;
  bit measure;

  // progress
  longint cycle = 0;
  longint last_progress = 0;
  int made = 0;
  int sample_window = 0;
  int sample_index = 0;
  int product_window = 0;
  int product_index = 0;
  int out_window = 0;
  int out_plane = 0;
  int out_count = 0;
  int completed = 0;
  int abandoned = 0;
  longint compared = 0;
  int mismatches = 0;
  int stall_left = 0;
  int reset_hold = 0;
  int resets_done = 0;
  reset_phase_e reset_phase;
  int reset_point = 0;
  int reset_count[4] = '{default: 0};
  bit window_eager[RING];
  longint plane_done[$];
  longint sample_held = 0;
  longint product_held = 0;
  longint out_held = 0;
  bit finished = 1'b0;

  function automatic kind_e kind_of(int window);
    kind_e order[7] = '{
        KIND_RANDOM,
        KIND_IMPULSE,
        KIND_CONSTANT,
        KIND_FULL_SCALE,
        KIND_LOW_LEVEL,
        KIND_TEXTURED,
        KIND_TEXTURED
    };
    return kind == KIND_MIXED ? order[window%7] : kind;
  endfunction

  function automatic products_e products_of(int window);
    return products == PRODUCTS_MIXED ? products_e'(window % 4) : products;
  endfunction

  function automatic void configure();
    windows = 12;
    kind = KIND_RANDOM;
    products = PRODUCTS_CROSS;
    sample_gap = 10;
    product_gap = 10;
    out_stall = 10;
    long_stall = 0;
    eager = 0;
    resets = 0;
    measure = 1'b0;
    case (test_name)
      "random": windows = 48;
      "impulse": begin
        kind = KIND_IMPULSE;
        windows = 48;
      end
      "constant": begin
        kind = KIND_CONSTANT;
        windows = 12;
      end
      "full_scale": begin
        kind = KIND_FULL_SCALE;
        windows = 32;
      end
      "low_level": begin
        kind = KIND_LOW_LEVEL;
        windows = 32;
      end
      "textured": begin
        kind = KIND_TEXTURED;
        windows = 32;
      end
      "products": begin
        products = PRODUCTS_MIXED;
        kind = KIND_MIXED;
        windows = 32;
      end
      "back_to_back": begin
        kind = KIND_MIXED;
        windows = 32;
        sample_gap = 0;
        product_gap = 0;
        out_stall = 0;
        eager = 100;
        measure = 1'b1;
      end
      "backpressure": begin
        kind = KIND_MIXED;
        windows = 48;
        sample_gap = 30;
        product_gap = 30;
        out_stall = 50;
        long_stall = 2;
        eager = 50;
      end
      "reset": begin
        kind = KIND_MIXED;
        windows = 32;
        resets = 24;
        out_stall = 20;
        eager = 50;
      end
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
  endfunction

  // $finish would let the rest of the clock run and print PASS, so a failure stops at once
  function automatic void fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  function automatic void choose_reset();
    reset_phase = reset_phase_e'(resets_done % 4);
    reset_point = 1 + tsh_fft_tb_random(POINTS - 1);
  endfunction

  // a reset abandons every window in flight and the test goes on with new ones
  function automatic void restart_windows();
    abandoned += made - completed;
    sample_window = made;
    sample_index = 0;
    product_window = made;
    product_index = 0;
    out_window = made;
    out_plane = 0;
    out_count = 0;
    completed = made;
    stall_left = 0;
  endfunction

  function automatic bit reset_due();
    if (resets_done >= resets || completed - abandoned < resets_done) return 1'b0;
    case (reset_phase)
      RESET_IN_LOAD: return sample_window == made - 1 && sample_index == reset_point;
      RESET_IN_SPECTRUM: return out_plane == 0 && out_count == reset_point;
      RESET_IN_PRODUCTS: return product_window == out_window && product_index == reset_point;
      default: return out_plane == 1 && out_count == reset_point;
    endcase
  endfunction

  function automatic bit product_available(int window, int n);
    if (window >= made || window >= windows + abandoned) return 1'b0;
    if (window_eager[window%RING]) return 1'b1;
    return out_window > window || (out_window == window && (out_plane == 1 || out_count > n));
  endfunction

  function automatic void check_output();
    int index;
    int re;
    int im;
    int exponent;
    fft_pass_e pass;
    int seen_index;
    int seen_re;
    int seen_im;
    int seen_exponent;

    tsh_fft_tb_expected(out_window, out_plane, out_count, index, re, im, exponent);
    pass = out_plane != 0 ? FFT_INVERSE_ROWS : FFT_FORWARD_COLUMNS;
    seen_index = int'(fft_bus.out_index);
    seen_re = int'(fft_bus.out_re);
    seen_im = int'(fft_bus.out_im);
    seen_exponent = int'(fft_bus.out_exponent);
    compared++;
    if (fft_bus.out_pass != pass || seen_index != index || seen_re != re || seen_im != im ||
        seen_exponent != exponent || fft_bus.out_last != (out_count == POINTS - 1)) begin
      mismatches++;
      if (mismatches <= MISMATCHES_SHOWN) begin
        $display("mismatch window %0d %s point %0d: expected index %0d (%0d, %0d) exponent %0d",
                 out_window, out_plane != 0 ? "plane" : "spectrum", out_count, index, re, im,
                 exponent);
        $display("  seen %s index %0d (%0d, %0d) exponent %0d last %0d", fft_bus.out_pass.name(),
                 seen_index, seen_re, seen_im, seen_exponent, fft_bus.out_last);
      end
    end
    out_count++;
    if (out_count == POINTS) begin
      out_count = 0;
      if (out_plane == 1) begin
        out_window++;
        completed++;
        plane_done.push_back(cycle);
      end
      out_plane = 1 - out_plane;
    end
  endfunction

  function automatic void report();
    string timing = "";
    if (measure) begin
      longint clocks = (plane_done[$] - plane_done[1]) / (longint'(plane_done.size()) - 2);

      timing = $sformatf(", %0d clocks per window back to back", clocks);
      if (clocks > WINDOW_BUDGET) begin
        fail($sformatf("%0d clocks per window, budget %0d", clocks, WINDOW_BUDGET));
      end
    end
    if (resets_done < resets)
      fail($sformatf("only %0d of %0d resets were applied", resets_done, resets));
    if (resets > 0) begin
      timing = $sformatf(
          ", %0d resets (load %0d, spectrum %0d, products %0d, plane %0d), %0d windows abandoned",
          resets_done,
          reset_count[0],
          reset_count[1],
          reset_count[2],
          reset_count[3],
          abandoned
      );
    end
    $display(
        "PASS %s: %0d windows, %0d points compared%s, held clocks: sample %0d, product %0d, out %0d",
        test_name, completed - abandoned, compared, timing, sample_held, product_held, out_held);
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    configure();
    tsh_fft_tb_seed(seed);
    choose_reset();
    reset_hold = 4;
    rst_n = 1'b0;
    fft_bus.sample_valid = 1'b0;
    fft_bus.sample = '0;
    fft_bus.sample_last = 1'b0;
    fft_bus.product_valid = 1'b0;
    fft_bus.product_re = '0;
    fft_bus.product_im = '0;
    fft_bus.product_last = 1'b0;
    fft_bus.out_ready = 1'b0;
  end

  always @(posedge clk) begin
    int re;
    int im;
    bit offer;
    longint limit;

    cycle++;
    if (tsh_fft_tb_error_count() != 0) begin
      fail($sformatf("%0d simulator errors, the first is printed above", tsh_fft_tb_error_count()));
    end
    limit = (longint'(windows) + longint'(resets)) * CLOCKS_PER_WINDOW_LIMIT + HANG_CLOCKS;
    if (cycle > limit) fail($sformatf("watchdog: %0d clocks for %0d windows", cycle, windows));
    if (cycle - last_progress > HANG_CLOCKS) begin
      fail($sformatf("no handshake for %0d clocks in window %0d", HANG_CLOCKS, out_window));
    end

    if (!rst_n) begin
      last_progress = cycle;
      if (reset_hold > 0) reset_hold--;
      if (reset_hold == 0) rst_n <= 1'b1;
    end else if (!finished) begin
      // handshakes of the clock that ends now
      if (fft_bus.sample_valid && !fft_bus.sample_ready) sample_held++;
      if (fft_bus.product_valid && !fft_bus.product_ready) product_held++;
      if (fft_bus.out_valid && !fft_bus.out_ready) out_held++;
      if (fft_bus.sample_valid && fft_bus.sample_ready) begin
        last_progress = cycle;
        sample_index++;
        if (sample_index == POINTS) begin
          sample_index = 0;
          sample_window++;
        end
      end
      if (fft_bus.product_valid && fft_bus.product_ready) begin
        last_progress = cycle;
        product_index++;
        if (product_index == POINTS) begin
          product_index = 0;
          product_window++;
        end
      end
      if (fft_bus.out_valid && fft_bus.out_ready) begin
        last_progress = cycle;
        if (completed >= windows + abandoned) fail("output after the last window");
        check_output();
      end

      if (reset_due()) begin
        reset_count[reset_phase]++;
        resets_done++;
        reset_hold = 1 + tsh_fft_tb_random(4);
        rst_n <= 1'b0;
        restart_windows();
        choose_reset();
        fft_bus.sample_valid <= 1'b0;
        fft_bus.product_valid <= 1'b0;
        fft_bus.out_ready <= 1'b0;
      end else begin
        // samples, held until taken
        if (!(fft_bus.sample_valid && !fft_bus.sample_ready)) begin
          if (sample_window < windows + abandoned && tsh_fft_tb_random(100) >= sample_gap) begin
            if (sample_index == 0 && sample_window == made) begin
              tsh_fft_tb_make(made, kind_of(made), products_of(made));
              window_eager[made%RING] = tsh_fft_tb_random(100) < eager;
              made++;
            end
            fft_bus.sample_valid <= 1'b1;
            fft_bus.sample <= DEC_SAMPLE_BITS'(tsh_fft_tb_sample(sample_window, sample_index));
            fft_bus.sample_last <= sample_index == POINTS - 1;
          end else begin
            fft_bus.sample_valid <= 1'b0;
          end
        end

        // products, in spectrum order
        if (!(fft_bus.product_valid && !fft_bus.product_ready)) begin
          offer = product_available(product_window, product_index);
          if (offer) offer = tsh_fft_tb_random(100) >= product_gap;
          if (offer) begin
            tsh_fft_tb_product(product_window, product_index, re, im);
            fft_bus.product_valid <= 1'b1;
            fft_bus.product_re <= FFT_SAMPLE_BITS'(re);
            fft_bus.product_im <= FFT_SAMPLE_BITS'(im);
            fft_bus.product_last <= product_index == POINTS - 1;
          end else begin
            fft_bus.product_valid <= 1'b0;
          end
        end

        // result backpressure, with rare long stalls
        if (stall_left > 0) begin
          stall_left--;
          fft_bus.out_ready <= 1'b0;
        end else if (long_stall > 0 && tsh_fft_tb_random(1000) < long_stall) begin
          stall_left = 100 + tsh_fft_tb_random(900);
          fft_bus.out_ready <= 1'b0;
        end else begin
          fft_bus.out_ready <= tsh_fft_tb_random(100) >= out_stall;
        end
      end

      if (completed >= windows + abandoned) begin
        finished = 1'b1;
        last_progress = cycle;
        fft_bus.sample_valid <= 1'b0;
        fft_bus.product_valid <= 1'b0;
        fft_bus.out_ready <= 1'b1;
      end
    end else begin
      if (fft_bus.out_valid) fail("output after the last window");
      if (cycle - last_progress > QUIET_CLOCKS) begin
        if (mismatches > 0) begin
          fail($sformatf("%0d of %0d points differ from the model", mismatches, compared));
        end
        report();
        $finish;
      end
    end
  end

endmodule
