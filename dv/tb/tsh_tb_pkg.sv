package tsh_tb_pkg;

  import tsh_pkg::*;

  // reference model
  import "DPI-C" function void tsh_model_init(
    input int max_line_width,
    input int cache_kb,
    input int max_outstanding_reads
  );
  import "DPI-C" function void tsh_model_correlation(input int built);
  import "DPI-C" function void tsh_model_apb_write(
    input int addr,
    input int unsigned data,
    input int strb
  );
  import "DPI-C" function void tsh_model_input_beat(
    input bit [BEAT_BITS-1:0] tdata,
    input int tuser,
    input int tlast
  );
  import "DPI-C" function void tsh_model_read_error(
    input longint addr_lo,
    input longint addr_hi,
    input int resp
  );
  import "DPI-C" function void tsh_model_write_error(
    input longint addr_lo,
    input longint addr_hi,
    input int resp
  );
  import "DPI-C" function int tsh_model_output_count();
  import "DPI-C" function int tsh_model_output_pop(
    output bit [BEAT_BITS-1:0] tdata,
    output int tuser,
    output int tlast
  );
  import "DPI-C" function int tsh_model_mem_count();
  import "DPI-C" function void tsh_model_mem_get(
    input int index,
    output longint addr,
    output bit [AXI_DATA_BITS-1:0] data,
    output int unsigned strb
  );
  import "DPI-C" function int unsigned tsh_model_reg_read(input int addr);
  import "DPI-C" function int tsh_model_undefined_reads();
  import "DPI-C" function void tsh_model_peak_answer(
    input int frame,
    input int window_x,
    input int window_y,
    input int ready
  );
  import "DPI-C" function void tsh_model_peak_reporting(input int reported);
  import "DPI-C" function int tsh_model_bad_peak_answers();
  import "DPI-C" function int tsh_model_publications();
  import "DPI-C" function int unsigned tsh_model_published(
    input int index,
    input int addr
  );
  import "DPI-C" function int tsh_model_published_frame(input int index);
  import "DPI-C" function int unsigned tsh_model_status_ever(input int addr);
  import "DPI-C" function int tsh_model_commit_status(input int frame);
  import "DPI-C" function int tsh_model_commit_searched(input int frame);

  // simulator error count, so that assertion failures end the test
  import "DPI-C" function int tsh_tb_error_count();

  localparam int unsigned TEXTURE_BITS = 10;
  localparam int unsigned TEXTURE_SIZE = 1 << TEXTURE_BITS;
  localparam int unsigned TEXTURE_MASK = TEXTURE_SIZE - 1;
  localparam int unsigned CODE_MAX = (1 << SAMPLE_BITS) - 1;

  typedef enum int {
    PATTERN_TEXTURE,
    PATTERN_RANDOM,
    PATTERN_RAMP,
    PATTERN_FLAT,
    PATTERN_BAND
  } pattern_e;

  // test state
  string test_name = "none";
  bit test_failed = 1'b0;
  bit test_passed = 1'b0;
  int targets_missed = 0;
  longint unsigned cycle = 0;

  // FFT engine windows at its interface, from the first sample to the last phase-plane point
  longint fft_window_first[$];
  longint fft_window_done[$];
  longint fft_out_held = 0;
  longint fft_products = 0;
  // publications of the statistics unit and HIST reads, in the clocks of tsh_tb_stats_probe
  longint publication_clocks[$];
  longint hist_read_clocks[$];
  logic [11:0] hist_read_addrs[$];
  logic [31:0] hist_read_values[$];

  function automatic void tb_fail(input string reason);
    if (test_failed || test_passed) return;
    test_failed = 1'b1;
    $display("FAIL %s: %s", test_name, reason);
    $finish;
  endfunction

  // A missed target is reported and the run goes on, so that every later target
  // of the same run is judged as well. A run that missed one ends on a MISSED line
  // in place of its PASS line, which tells the runner that no fatal fault stopped it.
  function automatic void tb_miss(input string reason);
    if (test_failed || test_passed) return;
    targets_missed++;
    $display("FAIL %s: %s", test_name, reason);
  endfunction

  function automatic void tb_pass();
    if (test_failed || test_passed) return;
    test_passed = 1'b1;
    if (targets_missed == 0) $display("PASS %s", test_name);
    else $display("MISSED %s: %0d targets", test_name, targets_missed);
    $finish;
  endfunction

  function automatic int unsigned hash32(input int unsigned a, input int unsigned b,
                                         input int unsigned c);
    int unsigned h;
    h = a * 32'h9E37_79B1 ^ b * 32'h85EB_CA77 ^ c * 32'hC2B2_AE3D;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    h = h ^ (h >> 15);
    return h;
  endfunction

  function automatic int clamp_code(input int value);
    if (value < 0) return 0;
    if (value > CODE_MAX) return CODE_MAX;
    return value;
  endfunction

  function automatic int unsigned urandom_between(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // value-noise textures sampled by every textured frame
  logic [SAMPLE_BITS-1:0] texture_luma[TEXTURE_SIZE*TEXTURE_SIZE];
  logic [SAMPLE_BITS-1:0] texture_cb[TEXTURE_SIZE*TEXTURE_SIZE];
  logic [SAMPLE_BITS-1:0] texture_cr[TEXTURE_SIZE*TEXTURE_SIZE];
  bit texture_ready = 1'b0;

  function automatic int lattice(input int unsigned seed, input int spacing, input int amplitude,
                                 input int x, input int y);
    int cells;
    int gx;
    int gy;
    int fx;
    int fy;
    int v00;
    int v01;
    int v10;
    int v11;
    cells = TEXTURE_SIZE / spacing;
    gx = x / spacing;
    gy = y / spacing;
    fx = x % spacing;
    fy = y % spacing;
    v00 = int'(hash32(seed, gx, gy) % (2 * amplitude + 1)) - amplitude;
    v01 = int'(hash32(seed, (gx + 1) % cells, gy) % (2 * amplitude + 1)) - amplitude;
    v10 = int'(hash32(seed, gx, (gy + 1) % cells) % (2 * amplitude + 1)) - amplitude;
    v11 = int'(hash32(seed, (gx + 1) % cells, (gy + 1) % cells) % (2 * amplitude + 1)) - amplitude;
    return (v00 * (spacing - fx) * (spacing - fy) + v01 * fx * (spacing - fy) +
            v10 * (spacing - fx) * fy + v11 * fx * fy) / (spacing * spacing);
  endfunction

  function automatic void texture_build(input int unsigned seed);
    for (int y = 0; y < TEXTURE_SIZE; y++) begin
      for (int x = 0; x < TEXTURE_SIZE; x++) begin
        int luma;
        int cb;
        int cr;
        luma = 2048 + lattice(seed, 64, 1200, x, y) + lattice(seed + 1, 16, 500, x, y) +
            lattice(seed + 2, 4, 200, x, y) + int'(hash32(seed + 3, x, y) % 121) - 60;
        cb = 2048 + lattice(seed + 4, 64, 700, x, y) + lattice(seed + 5, 8, 150, x, y);
        cr = 2048 + lattice(seed + 6, 64, 700, x, y) + lattice(seed + 7, 8, 150, x, y);
        texture_luma[y*TEXTURE_SIZE+x] = SAMPLE_BITS'(clamp_code(luma));
        texture_cb[y*TEXTURE_SIZE+x] = SAMPLE_BITS'(clamp_code(cb));
        texture_cr[y*TEXTURE_SIZE+x] = SAMPLE_BITS'(clamp_code(cr));
      end
    end
    texture_ready = 1'b1;
  endfunction

  // band-limited texture, a sum of plane waves that any frame can sample at any offset
  localparam int BAND_WAVES = 64;
  localparam int BAND_PLANES = 3;
  localparam real BAND_LUMA_LIMIT = 0.125;
  localparam real BAND_CHROMA_LIMIT = 0.0625;
  localparam real BAND_LOWEST = 0.015625;
  localparam real BAND_LUMA_RMS = 400.0;
  localparam real BAND_CHROMA_RMS = 200.0;
  localparam real PI = 3.14159265358979323846;

  real band_fx[BAND_PLANES][BAND_WAVES];
  real band_fy[BAND_PLANES][BAND_WAVES];
  real band_phase[BAND_PLANES][BAND_WAVES];
  real band_amplitude[BAND_PLANES][BAND_WAVES];

  function automatic real unit_random(input int unsigned seed, input int index, input int draw);
    return (real'(longint'(hash32(seed, index, draw))) + 0.5) / 4294967296.0;
  endfunction

  // Radii are drawn uniformly over the disc and amplitudes fall as 1/f, so the power
  // spectrum falls as 1/f^2 up to the limit, as in natural pictures.
  function automatic void band_build(input int unsigned seed);
    for (int plane = 0; plane < BAND_PLANES; plane++) begin
      real limit;
      real rms;
      real power;
      limit = (plane == 0) ? BAND_LUMA_LIMIT : BAND_CHROMA_LIMIT;
      rms   = (plane == 0) ? BAND_LUMA_RMS : BAND_CHROMA_RMS;
      power = 0.0;
      for (int k = 0; k < BAND_WAVES; k++) begin
        real radius;
        real angle;
        radius = BAND_LOWEST + (limit - BAND_LOWEST) * $sqrt(unit_random(seed + plane, k, 1));
        angle = 2.0 * PI * unit_random(seed + plane, k, 2);
        band_fx[plane][k] = radius * $cos(angle);
        band_fy[plane][k] = radius * $sin(angle);
        band_phase[plane][k] = 2.0 * PI * unit_random(seed + plane, k, 3);
        band_amplitude[plane][k] = limit / radius;
        power += band_amplitude[plane][k] * band_amplitude[plane][k] / 2.0;
      end
      for (int k = 0; k < BAND_WAVES; k++) band_amplitude[plane][k] *= rms / $sqrt(power);
    end
  endfunction

  function automatic int band_sample(input int plane, input real x, input real y);
    real sum;
    sum = 2048.0;
    for (int k = 0; k < BAND_WAVES; k++) begin
      sum += band_amplitude[plane][k] *
          $cos(2.0 * PI * (band_fx[plane][k] * x + band_fy[plane][k] * y) + band_phase[plane][k]);
    end
    return clamp_code(int'(sum));
  endfunction

  // one input frame: its shape at the port and its picture
  class tsh_frame;
    int width;
    int height;
    int line_beats[$];
    bit line_tlast[$];
    bit start_of_frame = 1'b1;
    int blank_lines = -1;
    bit identity = 1'b0;
    pattern_e pattern = PATTERN_TEXTURE;
    int scene = 0;
    int offset_x = 0;
    int offset_y = 0;
    bit half_x = 1'b0;
    bit half_y = 1'b0;
    real band_x = 0.0;
    real band_y = 0.0;
    int band_picture[];
    int noise = 0;
    int unsigned noise_seed = 0;
    int flat_luma = 2048;
    int flat_chroma = 2048;
    int contrast = 100;
    int object_x[$];
    int object_y[$];
    int object_width[$];
    int object_height[$];
    int object_offset_x[$];
    int object_offset_y[$];

    function new(input int width, input int height);
      this.width  = width;
      this.height = height;
      for (int line = 0; line < height; line++) begin
        line_beats.push_back(width / BEAT_PIXELS);
        line_tlast.push_back(1'b1);
      end
    endfunction

    function void set_line(input int line, input int beats, input bit tlast = 1'b1);
      line_beats[line] = beats;
      line_tlast[line] = tlast;
    endfunction

    // keep full lines, then a partial line without tlast
    function void truncate(input int lines, input int beats = 0);
      while (line_beats.size() > lines) begin
        void'(line_beats.pop_back());
        void'(line_tlast.pop_back());
      end
      if (beats > 0) begin
        line_beats.push_back(beats);
        line_tlast.push_back(1'b0);
      end
    endfunction

    function void extend(input int lines);
      for (int line = 0; line < lines; line++) begin
        line_beats.push_back(width / BEAT_PIXELS);
        line_tlast.push_back(1'b1);
      end
    endfunction

    function void add_object(input int x, input int y, input int object_w, input int object_h,
                             input int shift_x, input int shift_y);
      object_x.push_back(x);
      object_y.push_back(y);
      object_width.push_back(object_w);
      object_height.push_back(object_h);
      object_offset_x.push_back(shift_x);
      object_offset_y.push_back(shift_y);
    endfunction

    function int beats();
      int total = 0;
      foreach (line_beats[line]) total += line_beats[line];
      return total;
    endfunction

    function logic [PIXEL_BITS-1:0] pixel(input int x, input int y);
      int tx;
      int ty;
      int span_x;
      int span_y;
      int texels;
      int luma;
      int chroma;
      int index;
      case (pattern)
        PATTERN_RANDOM: begin
          int unsigned h;
          h = hash32(noise_seed, x, y);
          return PIXEL_BITS'(h);
        end
        PATTERN_RAMP: begin
          luma   = (x * 8 + y * 3 + scene * 97) & CODE_MAX;
          chroma = ((x & 1) ? x * 5 + y : 4095 - x * 5 - y * 2) & CODE_MAX;
          return {SAMPLE_BITS'(chroma), SAMPLE_BITS'(luma)};
        end
        PATTERN_FLAT: if (noise == 0) return {SAMPLE_BITS'(flat_chroma), SAMPLE_BITS'(flat_luma)};
        default: ;
      endcase
      tx = x + offset_x + scene * 389;
      ty = y + offset_y + scene * 211;
      span_x = half_x;
      span_y = half_y;
      foreach (object_x[k]) begin
        if (x >= object_x[k] && x < object_x[k] + object_width[k] && y >= object_y[k] &&
            y < object_y[k] + object_height[k]) begin
          tx = x + object_offset_x[k] + 512;
          ty = y + object_offset_y[k] + 512;
          span_x = 0;
          span_y = 0;
        end
      end

      if (pattern == PATTERN_BAND) begin
        // each frame is rendered once, the first time a pixel of it is asked for
        if (band_picture.size() == 0) begin
          band_picture = new[width * height];
          for (int py = 0; py < height; py++) begin
            for (int px = 0; px < width; px++) begin
              band_picture[py*width+px] = band_sample(0, px + band_x, py + band_y) |
                  band_sample(1 + (px & 1), px + band_x, py + band_y) << SAMPLE_BITS;
            end
          end
        end
        luma   = band_picture[y*width+x] & CODE_MAX;
        chroma = band_picture[y*width+x] >> SAMPLE_BITS;
      end else begin
        // a half-pixel offset averages the neighbouring texels, rounded
        luma   = 0;
        chroma = 0;
        for (int dy = 0; dy <= span_y; dy++) begin
          for (int dx = 0; dx <= span_x; dx++) begin
            index = ((ty + dy) & TEXTURE_MASK) * TEXTURE_SIZE + ((tx + dx) & TEXTURE_MASK);
            luma += int'(texture_luma[index]);
            chroma += (x & 1) ? int'(texture_cr[index]) : int'(texture_cb[index]);
          end
        end
        texels = (span_x + 1) * (span_y + 1);
        luma   = (luma + texels / 2) / texels;
        chroma = (chroma + texels / 2) / texels;
      end
      if (scene & 1) luma = CODE_MAX - luma;
      if (pattern == PATTERN_FLAT) begin
        luma   = flat_luma;
        chroma = flat_chroma;
      end
      if (contrast != 100) luma = 2048 + ((luma - 2048) * contrast) / 100;
      if (noise > 0) begin
        int unsigned h;
        int sum;
        h = hash32(noise_seed, x, y);
        sum = int'(h[7:0]) + int'(h[15:8]) + int'(h[23:16]) + int'(h[31:24]) - 510;
        luma = clamp_code(luma + (sum * noise * 443) / 65536);
        sum = int'(h[3:0]) + int'(h[11:8]) + int'(h[19:16]) + int'(h[27:24]) - 30;
        chroma = clamp_code(chroma + (sum * noise) / 18);
      end
      return {SAMPLE_BITS'(chroma), SAMPLE_BITS'(luma)};
    endfunction

    function logic [BEAT_BITS-1:0] beat(input int line, input int index);
      logic [BEAT_BITS-1:0] data;
      for (int i = 0; i < BEAT_PIXELS; i++) begin
        data[PIXEL_BITS*i+:PIXEL_BITS] = pixel(index * BEAT_PIXELS + i, line);
      end
      return data;
    endfunction
  endclass

endpackage
