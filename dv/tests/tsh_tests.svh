task automatic test_en_clear();
  configure(128, 128, 1'b0);
  random_traffic();
  for (int k = 0; k < 3; k++) send(textured(k));
endtask

task automatic check_en_clear();
  if (tsh_tb_top.u_ddr.writes_accepted != 0 || tsh_tb_top.u_ddr.reads_accepted != 0) begin
    tb_fail($sformatf(
            "%0d writes and %0d reads with EN clear",
            tsh_tb_top.u_ddr.writes_accepted,
            tsh_tb_top.u_ddr.reads_accepted
            ));
  end
endtask

// frame 2 restarts on the RESTART written during frame 1
task automatic test_restart_layout();
  configure(256, 128, 1'b1);
  random_traffic(5);
  for (int k = 0; k < 3; k++) send(textured(k));
  wait_line(1, 40);
  write(REG_CTRL, ctrl_word(1'b1, 1'b0, 1'b1));
endtask

task automatic test_first_frame_layout();
  int width;
  int height;
  if (!$value$plusargs("WIDTH=%d", width)) width = 128;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 128;
  configure(width, height, 1'b1);
  send(textured(0));
endtask

task automatic test_bypass();
  configure(256, 128, 1'b1, 1'b1);
  random_traffic();
  busy_memory();
  for (int k = 0; k < 4; k++) send(textured(k));
endtask

// velocity in half pixels per frame, frame count and noise of the pan tests
int pan_vx;
int pan_vy;
int pan_frames;
int pan_noise;

task automatic pan_arguments(input int vx, input int vy, input int frames, input int noise);
  int width;
  int height;
  if (!$value$plusargs("VX=%d", pan_vx)) pan_vx = vx;
  if (!$value$plusargs("VY=%d", pan_vy)) pan_vy = vy;
  if (!$value$plusargs("FRAMES=%d", pan_frames)) pan_frames = frames;
  if (!$value$plusargs("NOISE=%d", pan_noise)) pan_noise = noise;
  if (!$value$plusargs("WIDTH=%d", width)) width = 256;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 128;
  configure(width, height, 1'b1);
endtask

// the first frame is restarted, so eight frames are filtered
task automatic test_filter_pan();
  pan_arguments(6, 2, 9, 32);
  peak_raster(frame_width, frame_height);
  busy_memory();
  poll_list = '{REG_CONFIDENCE, REG_PEAK_LATE, REG_STATUS, REG_FRAME_OUT};
  start_polling();
  for (int k = 0; k < pan_frames; k++) send(panned(k, pan_vx, pan_vy, pan_noise));
endtask

task automatic check_filter_pan();
  real input_db;
  real output_db;
  real share;
  measure_psnr(panned(pan_frames - 1, pan_vx, pan_vy, pan_noise), panned(
               pan_frames - 1, pan_vx, pan_vy, 0), input_db, output_db);
  share = vector_share(vec_slot(pan_frames), pan_vx, pan_vy);
  $display(
      "measure psnr: pan (%0d, %0d) half pixels, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB against 6 dB",
      pan_vx, pan_vy, pan_frames - 1, input_db, output_db, output_db - input_db);
  $display("measure vectors: %0.1f%% of the blocks within half a pixel of (%0d, %0d) against 95%%",
           share, pan_vx, pan_vy);
  if (output_db - input_db < 6.0) tb_miss($sformatf("PSNR gain %0.2f dB", output_db - input_db));
  if (share < 95.0) tb_miss($sformatf("vector share %0.1f%% within half a pixel", share));
endtask

// The band-limited texture moves by (vx2, vy2) half pixels a frame. Every frame, at an
// integer offset or not, evaluates the same plane waves at its own offset.
function automatic tsh_frame band_panned(input int index, input int vx2, input int vy2,
                                         input int noise = 32);
  tsh_frame frame;
  frame = new(frame_width, frame_height);
  frame.pattern = PATTERN_BAND;
  frame.band_x = real'(index * vx2) / 2.0;
  frame.band_y = real'(index * vy2) / 2.0;
  frame.noise = noise;
  frame.noise_seed = hash32(seed, index, 17);
  return frame;
endfunction

// the first frame is restarted, so eight frames are filtered
task automatic test_band_pan();
  pan_arguments(6, 2, 9, 32);
  peak_raster(frame_width, frame_height);
  busy_memory();
  poll_list = '{REG_CONFIDENCE, REG_PEAK_LATE, REG_STATUS, REG_FRAME_OUT};
  start_polling();
  for (int k = 0; k < pan_frames; k++) send(band_panned(k, pan_vx, pan_vy, pan_noise));
endtask

task automatic check_band_pan();
  real input_db;
  real output_db;
  real share;
  for (int k = 1; k < pan_frames; k++) begin
    measure_psnr(band_panned(k, pan_vx, pan_vy, pan_noise), band_panned(k, pan_vx, pan_vy, 0),
                 input_db, output_db, k);
    $display("measure psnr frame %0d: input %0.2f dB, output %0.2f dB, gain %0.2f dB", k, input_db,
             output_db, output_db - input_db);
  end
  share = vector_share(vec_slot(pan_frames), pan_vx, pan_vy);
  $display(
      "measure psnr: band-limited pan (%0d, %0d) half pixels, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB against 6 dB",
      pan_vx, pan_vy, pan_frames - 1, input_db, output_db, output_db - input_db);
  $display("measure vectors: %0.1f%% of the blocks within half a pixel of (%0d, %0d) against 95%%",
           share, pan_vx, pan_vy);
  if (output_db - input_db < 6.0) tb_miss($sformatf("PSNR gain %0.2f dB", output_db - input_db));
  if (share < 95.0) tb_miss($sformatf("vector share %0.1f%% within half a pixel", share));
endtask

// A camera tracking a player: a textured object stands in the middle of the frame, still or
// moving by (OBJECT_VX, OBJECT_VY) half pixels a frame in whole pixels, while the band-limited
// background pans by (vx2, vy2) half pixels a frame. The object shows another part of the
// same texture, so only its motion tells it apart.
localparam int TRACKED_WIDTH = 96;
localparam int TRACKED_HEIGHT = 64;
localparam real TRACKED_TEXTURE_X = 700.0;
localparam real TRACKED_TEXTURE_Y = 300.0;
localparam int REGIONS = 4;

// a block whose true source leaves the frame is judged apart only where a test asks for it
typedef enum int {
  REGION_OBJECT,
  REGION_BACKGROUND,
  REGION_EDGE,
  REGION_OUTSIDE
} region_e;

int tracked_x;
int tracked_y;
int tracked_vx = 0;
int tracked_vy = 0;
bit tracked_outside = 1'b0;
tsh_frame tracked_sent[$];

// the object's top-left pixel in frame k, so that its vector is (tracked_vx, tracked_vy)
function automatic int object_left(input int index);
  return tracked_x - index * (tracked_vx >>> 1);
endfunction

function automatic int object_top(input int index);
  return tracked_y - index * (tracked_vy >>> 1);
endfunction

function automatic void object_arguments();
  if (!$value$plusargs("OBJECT_VX=%d", tracked_vx)) tracked_vx = 0;
  if (!$value$plusargs("OBJECT_VY=%d", tracked_vy)) tracked_vy = 0;
  if ((tracked_vx & 1) || (tracked_vy & 1)) begin
    tb_fail($sformatf("object vector (%0d, %0d) is not in whole pixels", tracked_vx, tracked_vy));
  end
endfunction

function automatic tsh_frame tracked_frame(input int index, input int vx2, input int vy2,
                                           input int noise);
  tsh_frame frame;
  int left;
  int top;
  frame = band_panned(index, vx2, vy2, noise);
  frame.band_picture = new[frame_width * frame_height];
  left = object_left(index);
  top  = object_top(index);
  for (int y = 0; y < frame_height; y++) begin
    for (int x = 0; x < frame_width; x++) begin
      real u;
      real v;
      if (x >= left && x < left + TRACKED_WIDTH && y >= top && y < top + TRACKED_HEIGHT) begin
        u = x - left + tracked_x + TRACKED_TEXTURE_X;
        v = y - top + tracked_y + TRACKED_TEXTURE_Y;
      end else begin
        u = x + frame.band_x;
        v = y + frame.band_y;
      end
      frame.band_picture[y*frame_width+x] = band_sample(0, u, v) |
          band_sample(1 + (x & 1), u, v) << SAMPLE_BITS;
    end
  end
  return frame;
endfunction

function automatic bit overlaps_object(input int index, input int x0, input int y0, input int x1,
                                       input int y1);
  return x1 > object_left(index) && x0 < object_left(index) + TRACKED_WIDTH &&
      y1 > object_top(index) && y0 < object_top(index) + TRACKED_HEIGHT;
endfunction

// An object block lies wholly inside the object of frame k. A background block lies wholly
// outside it, and the pixels that its true vector predicts it from, interpolation included,
// lie wholly outside the object of frame k - 1. The rest straddle the edge, or are covered or
// uncovered by the object, and are not judged.
function automatic region_e block_region(input int bx, input int by, input int index);
  int x0;
  int y0;
  int source_x;
  int source_y;
  x0 = bx * BLOCK_WIDTH;
  y0 = by * BLOCK_HEIGHT;
  if (x0 >= object_left(index) && x0 + BLOCK_WIDTH <= object_left(index) + TRACKED_WIDTH &&
      y0 >= object_top(index) && y0 + BLOCK_HEIGHT <= object_top(index) + TRACKED_HEIGHT)
    return REGION_OBJECT;
  if (overlaps_object(index, x0, y0, x0 + BLOCK_WIDTH, y0 + BLOCK_HEIGHT)) return REGION_EDGE;
  source_x = x0 + (pan_vx >>> 1);
  source_y = y0 + (pan_vy >>> 1);
  if (overlaps_object(index - 1, source_x, source_y, source_x + BLOCK_WIDTH + 1,
                      source_y + BLOCK_HEIGHT + 1))
    return REGION_EDGE;
  if (tracked_outside && (source_x < 0 || source_y < 0 || source_x + BLOCK_WIDTH + 1 > frame_width
      || source_y + BLOCK_HEIGHT + 1 > frame_height))
    return REGION_OUTSIDE;
  return REGION_BACKGROUND;
endfunction

// the first frame is restarted, so eight frames are filtered
task automatic test_tracked_player();
  pan_arguments(7, 3, 9, 32);
  object_arguments();
  tracked_x = frame_width / 2 - TRACKED_WIDTH / 2 - 3;
  tracked_y = frame_height / 2 - TRACKED_HEIGHT / 2 - 3;
  peak_raster(frame_width, frame_height);
  busy_memory();
  poll_list = '{REG_CONFIDENCE, REG_PEAK_LATE, REG_STATUS, REG_FRAME_OUT};
  start_polling();
  track_region_vectors();
  for (int k = 0; k < pan_frames; k++) begin
    tracked_sent.push_back(tracked_frame(k, pan_vx, pan_vy, pan_noise));
    send(tracked_sent[k]);
  end
endtask

// vector shares of every frame by region, taken before a later frame reuses the slot
real region_share[int][REGIONS];
int region_blocks[int][REGIONS];

function automatic void take_region_vectors(input int frame);
  int good[REGIONS];
  int total[REGIONS];
  longint slot;
  slot = vec_slot(frame + 1);
  good  = '{default: 0};
  total = '{default: 0};
  for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
    for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
      logic [31:0] record;
      region_e region;
      int true_x;
      int true_y;
      int mv_x;
      int mv_y;
      region = block_region(bx, by, frame);
      true_x = (region == REGION_OBJECT) ? tracked_vx : pan_vx;
      true_y = (region == REGION_OBJECT) ? tracked_vy : pan_vy;
      record = vec_record(slot, bx, by);
      mv_x = int'(signed'(record[7:0]));
      mv_y = int'(signed'(record[15:8]));
      total[region]++;
      if (record[16] && mv_x >= true_x - 1 && mv_x <= true_x + 1 && mv_y >= true_y - 1 &&
          mv_y <= true_y + 1)
        good[region]++;
    end
  end
  for (int region = 0; region < REGIONS; region++) begin
    region_blocks[frame][region] = total[region];
    region_share[frame][region] =
        (total[region] > 0) ? 100.0 * real'(good[region]) / real'(total[region]) : 0.0;
  end
endfunction

task automatic track_region_vectors();
  fork
    begin
      for (int k = 0;; k++) begin
        while (tsh_tb_top.u_sink.frames_received < k + 2) tick();
        take_region_vectors(k);
      end
    end
  join_none
endtask

// luma PSNR of output frame k and of its input over the pixels of one region's blocks
task automatic measure_region_psnr(input tsh_frame noisy, input int index, input region_e region,
                                   output real input_db, output real output_db);
  logic [BEAT_BITS-1:0] frame_beats[$];
  real input_error;
  real output_error;
  int beats_per_line;
  int samples;
  output_frame(index, frame_beats);
  beats_per_line = frame_width / BEAT_PIXELS;
  if (frame_beats.size() != beats_per_line * frame_height) begin
    tb_fail($sformatf("output frame %0d has %0d beats", index, frame_beats.size()));
  end
  input_error = 0.0;
  output_error = 0.0;
  samples = 0;
  for (int y = 0; y < frame_height; y++) begin
    for (int x = 0; x < frame_width; x++) begin
      int truth;
      int seen;
      int sent;
      if (block_region(x / BLOCK_WIDTH, y / BLOCK_HEIGHT, index) != region) continue;
      truth = noisy.band_picture[y*frame_width+x] & CODE_MAX;
      sent = int'(noisy.pixel(x, y) & CODE_MAX);
      seen = int'(frame_beats[y*beats_per_line+x/BEAT_PIXELS][PIXEL_BITS*(x%BEAT_PIXELS)+:SAMPLE_BITS]);
      input_error += real'((sent - truth) * (sent - truth));
      output_error += real'((seen - truth) * (seen - truth));
      samples++;
    end
  end
  input_db  = psnr(input_error, samples);
  output_db = psnr(output_error, samples);
endtask

task automatic check_tracked_player();
  real input_db[3];
  real output_db[3];
  string names[3] = '{"object", "background", "edge"};
  take_region_vectors(pan_frames - 1);
  for (int k = 1; k < pan_frames; k++) begin
    for (int region = 0; region < 3; region++) begin
      real region_input;
      real region_output;
      measure_region_psnr(tracked_sent[k], k, region_e'(region), region_input, region_output);
      input_db[region]  = region_input;
      output_db[region] = region_output;
    end
    $display(
        "measure tracked frame %0d: object %0.2f dB gain, %0.1f%% vectors, background %0.2f dB gain, %0.1f%% vectors, edge %0.2f dB gain, %0.1f%% vectors",
        k, output_db[REGION_OBJECT] - input_db[REGION_OBJECT], region_share[k][REGION_OBJECT],
        output_db[REGION_BACKGROUND] - input_db[REGION_BACKGROUND],
        region_share[k][REGION_BACKGROUND], output_db[REGION_EDGE] - input_db[REGION_EDGE],
        region_share[k][REGION_EDGE]);
  end
  for (int region = 0; region < 2; region++) begin
    real gain;
    real share;
    gain  = output_db[region] - input_db[region];
    share = region_share[pan_frames-1][region];
    $display(
        "measure tracked %s: %0d blocks, pan (%0d, %0d) and object (%0d, %0d) half pixels, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB against 6 dB, %0.1f%% of the vectors within half a pixel against 95%%",
        names[region], region_blocks[pan_frames-1][region], pan_vx, pan_vy, tracked_vx, tracked_vy,
        pan_frames - 1, input_db[region], output_db[region], gain, share);
    if (gain < 6.0) tb_miss($sformatf("%s PSNR gain %0.2f dB", names[region], gain));
    if (share < 95.0) tb_miss($sformatf("%s vector share %0.1f%%", names[region], share));
  end
  $display("measure tracked edge: %0d blocks, not judged", region_blocks[pan_frames-1][REGION_EDGE]);
endtask

// A still 96 x 64 object over a textured background panned by (+24, -12) pixels a frame, at the
// 1080p480 raster. Frame 0 is restarted and frame 1 is searched without peaks, so the
// background can have its vectors from frame 2 on and the object from frame 1 on.
int static_frames;

task automatic test_static_pan();
  int height;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 256;
  if (!$value$plusargs("FRAMES=%d", static_frames)) static_frames = 3;
  if (!$value$plusargs("VX=%d", pan_vx)) pan_vx = 48;
  if (!$value$plusargs("VY=%d", pan_vy)) pan_vy = -24;
  configure(1920, height, 1'b1);
  tracked_x = frame_width / 2 - TRACKED_WIDTH / 2 - 3;
  tracked_y = frame_height / 2 - TRACKED_HEIGHT / 2 - 3;
  tracked_outside = 1'b1;
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RASTER;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_sink.record = 1'b0;
  tsh_tb_top.u_ddr.read_latency = 128;
  tsh_tb_top.u_ddr.measuring = 1'b1;
  drain_cycles = 1_000_000;
  track_region_vectors();
  for (int k = 0; k < static_frames; k++) begin
    tsh_frame frame;
    frame = panned(k, pan_vx, pan_vy, 32);
    add_moving(frame, k, tracked_x, tracked_y, TRACKED_WIDTH, TRACKED_HEIGHT, 0, 0);
    send(frame);
  end
endtask

task automatic check_static_pan();
  string object_misses;
  string background_misses;
  real traffic;
  object_misses = "";
  background_misses = "";
  take_region_vectors(static_frames - 1);
  for (int k = 1; k < static_frames; k++) begin
    $display(
        "measure static frame %0d: object %0d blocks %0.1f%%, background %0d blocks %0.1f%%, source outside the frame %0d blocks %0.1f%%, edge %0d blocks %0.1f%% of the vectors within half a pixel",
        k, region_blocks[k][REGION_OBJECT], region_share[k][REGION_OBJECT],
        region_blocks[k][REGION_BACKGROUND], region_share[k][REGION_BACKGROUND],
        region_blocks[k][REGION_OUTSIDE], region_share[k][REGION_OUTSIDE],
        region_blocks[k][REGION_EDGE], region_share[k][REGION_EDGE]);
    if (region_share[k][REGION_OBJECT] < 95.0) begin
      object_misses = add_item(object_misses, $sformatf(
                               "%0.1f%% in frame %0d", region_share[k][REGION_OBJECT], k));
    end
    if (k >= 2 && region_share[k][REGION_BACKGROUND] < 95.0) begin
      background_misses = add_item(background_misses, $sformatf(
                                   "%0.1f%% in frame %0d", region_share[k][REGION_BACKGROUND], k));
    end
  end
  traffic = reference_traffic(static_frames - 1);
  $display(
      "measure traffic static object on pan (%0d, %0d) half pixels: %0.3f frame sizes per searched frame against 1.35, %0d reads, at most %0d and on average %0.2f in flight",
      pan_vx, pan_vy, traffic, tsh_tb_top.u_ddr.reads_accepted,
      tsh_tb_top.u_ddr.reads_in_flight_max,
      real'(tsh_tb_top.u_ddr.measured_in_flight_sum) / real'(tsh_tb_top.u_ddr.measured_cycles));
  if (object_misses != "") tb_miss({"object vector share ", object_misses});
  if (background_misses != "") tb_miss({"background vector share ", background_misses});
  check_input_never_held();
  if (traffic == 0.0) tb_fail("no reference read was measured");
  if (traffic > 1.35) tb_miss($sformatf("read traffic %0.3f frame sizes, above 1.35", traffic));
endtask

// A still flat picture with noise, whose blocks take half-pel vectors because the bilinear
// prediction averages the reference noise.
task automatic test_flat_still();
  pan_arguments(0, 0, 9, 32);
  peak_raster(frame_width, frame_height);
  busy_memory();
  poll_list = '{REG_CONFIDENCE, REG_PEAK_LATE, REG_STATUS, REG_FRAME_OUT};
  start_polling();
  for (int k = 0; k < pan_frames; k++) send(flat_frame(k, pan_noise));
endtask

function automatic tsh_frame flat_frame(input int index, input int noise);
  tsh_frame frame;
  frame = new(frame_width, frame_height);
  frame.pattern = PATTERN_FLAT;
  frame.noise = noise;
  frame.noise_seed = hash32(seed, index, 17);
  return frame;
endfunction

// share of the blocks that are corrected, valid with a confidence of 128 or more and half-pel
function automatic real half_pel_share(input longint slot);
  int count;
  count = 0;
  for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
    for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
      logic [31:0] record;
      record = vec_record(slot, bx, by);
      if (record[16] && !record[17] && record[31:24] >= 8'd128 && (record[0] || record[8])) count++;
    end
  end
  return 100.0 * real'(count) / real'((frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT));
endfunction

task automatic check_flat_still();
  real input_db;
  real output_db;
  real share;
  real corrected;
  for (int k = 1; k < pan_frames; k++) begin
    measure_psnr(flat_frame(k, pan_noise), flat_frame(k, 0), input_db, output_db, k);
    $display("measure psnr frame %0d: input %0.2f dB, output %0.2f dB, gain %0.2f dB", k, input_db,
             output_db, output_db - input_db);
  end
  share = vector_share(vec_slot(pan_frames), 0, 0);
  corrected = half_pel_share(vec_slot(pan_frames));
  $display(
      "measure psnr: flat still picture, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB against 6 dB",
      pan_frames - 1, input_db, output_db, output_db - input_db);
  $display(
      "measure vectors: %0.1f%% of the blocks within half a pixel of (0, 0) against 95%%, %0.1f%% corrected half-pel blocks",
      share, corrected);
  if (output_db - input_db < 6.0) tb_miss($sformatf("PSNR gain %0.2f dB", output_db - input_db));
  if (share < 95.0) tb_miss($sformatf("vector share %0.1f%% within half a pixel", share));

  // the test is built for the correction, so a picture that hardly takes it cannot judge it
  if (corrected < 50.0)
    tb_fail($sformatf("only %0.1f%% of the blocks corrected, below 50%%", corrected));
endtask

// The band-limited half-pel pan with STRENGTH at the ends of its fields. With K_MIN at 128 or
// above every gain is 128, so every output sample must equal its input sample.
int strength_k_min;
int strength_k_max;
int strength_chroma;
tsh_frame strength_sent[$];

task automatic test_strength_pan();
  pan_arguments(5, 3, 9, 32);
  if (!$value$plusargs("K_MIN=%d", strength_k_min)) strength_k_min = 16;
  if (!$value$plusargs("K_MAX=%d", strength_k_max)) strength_k_max = 128;
  if (!$value$plusargs("CHROMA_GAIN=%d", strength_chroma)) strength_chroma = 64;
  write(REG_STRENGTH, {8'h00, 8'(strength_chroma), 8'(strength_k_max), 8'(strength_k_min)});
  peak_raster(frame_width, frame_height);
  busy_memory();
  poll_list = '{REG_CONFIDENCE, REG_PEAK_LATE, REG_STATUS, REG_FRAME_OUT};
  start_polling();
  for (int k = 0; k < pan_frames; k++) begin
    strength_sent.push_back(band_panned(k, pan_vx, pan_vy, pan_noise));
    send(strength_sent[k]);
  end
endtask

// samples of output frame k that differ from the input
function automatic int changed_samples(input int index);
  logic [BEAT_BITS-1:0] frame_beats[$];
  int beats_per_line;
  int changed;
  output_frame(index, frame_beats);
  beats_per_line = frame_width / BEAT_PIXELS;
  if (frame_beats.size() != beats_per_line * frame_height) return -1;
  changed = 0;
  for (int y = 0; y < frame_height; y++) begin
    for (int x = 0; x < frame_width; x++) begin
      logic [PIXEL_BITS-1:0] seen;
      logic [PIXEL_BITS-1:0] sent;
      seen = frame_beats[y*beats_per_line+x/BEAT_PIXELS][PIXEL_BITS*(x%BEAT_PIXELS)+:PIXEL_BITS];
      sent = strength_sent[index].pixel(x, y);
      changed += int'(seen[SAMPLE_BITS-1:0] != sent[SAMPLE_BITS-1:0]);
      changed += int'(seen[PIXEL_BITS-1:SAMPLE_BITS] != sent[PIXEL_BITS-1:SAMPLE_BITS]);
    end
  end
  return changed;
endfunction

task automatic check_strength_pan();
  real input_db;
  real output_db;
  real share;
  real corrected;
  string failures;
  bit unity;
  failures = "";
  unity = strength_k_min >= 128 && strength_chroma >= 64;
  for (int k = 1; k < pan_frames; k++) begin
    int changed;
    measure_psnr(strength_sent[k], band_panned(k, pan_vx, pan_vy, 0), input_db, output_db, k);
    changed = changed_samples(k);
    $display("measure psnr frame %0d: input %0.2f dB, output %0.2f dB, gain %0.2f dB, %0d samples changed",
             k, input_db, output_db, output_db - input_db, changed);
    if (unity && changed != 0) begin
      failures = {failures, $sformatf(", %0d samples of frame %0d changed at a gain of 128", changed, k)};
    end
  end
  share = vector_share(vec_slot(pan_frames), pan_vx, pan_vy);
  corrected = half_pel_share(vec_slot(pan_frames));
  $display(
      "measure strength: K_MIN %0d, K_MAX %0d, CHROMA_GAIN %0d, pan (%0d, %0d) half pixels, frame %0d, gain %0.2f dB, %0.1f%% of the vectors within half a pixel against 95%%, %0.1f%% corrected half-pel blocks",
      strength_k_min, strength_k_max, strength_chroma, pan_vx, pan_vy, pan_frames - 1,
      output_db - input_db, share, corrected);
  if (share < 95.0) tb_miss($sformatf("vector share %0.1f%% within half a pixel", share));
  if (corrected < 50.0)
    failures = {failures, $sformatf(", only %0.1f%% of the blocks corrected", corrected)};
  if (failures != "") tb_fail({"strength", failures});
endtask

// textured pan, towards or away from the frame edges and up to the vector range
task automatic test_pan();
  pan_arguments(6, 2, 6, 32);
  peak_raster(frame_width, frame_height);
  busy_memory();
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_RANDOM;
  tsh_tb_top.u_sink.ready_percent = 90;
  for (int k = 0; k < pan_frames; k++) send(panned(k, pan_vx, pan_vy, pan_noise));
endtask

task automatic check_pan();
  $display("measure vectors: %0.1f%% of the blocks of frame %0d within half a pixel of (%0d, %0d)",
           vector_share(vec_slot(pan_frames), pan_vx, pan_vy), pan_frames - 1, pan_vx, pan_vy);
endtask

// objects on a still background make fallback blocks and seams between different vectors
task automatic test_fallback();
  configure(256, 128, 1'b1);
  scaled_raster(256);
  busy_memory();
  for (int k = 0; k < 6; k++) begin
    tsh_frame frame;
    frame = panned(k, 0, 0, 8);
    add_moving(frame, k, 56, 40, 72, 40, -3, -1);
    add_moving(frame, k, 160, 72, 48, 32, 2, 1);
    send(frame);
  end
endtask

// count the blocks that the last two vector fields show as FALLBACK and the blended seams
task automatic check_fallback();
  int fallback;
  int seams;
  fallback = 0;
  seams = 0;
  for (int slot = 0; slot < 2; slot++) begin
    for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
      for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
        logic [31:0] record;
        logic [31:0] above;
        logic [31:0] left;
        record = vec_record(vec_base + slot * VEC_SLOT_BYTES, bx, by);
        above  = (by > 0) ? vec_record(vec_base + slot * VEC_SLOT_BYTES, bx, by - 1) : '0;
        left   = (bx > 0) ? vec_record(vec_base + slot * VEC_SLOT_BYTES, bx - 1, by) : '0;
        if (!filtered(record)) continue;
        if (record[31:24] < 8'd128) fallback++;
        if (filtered(above) && above[15:0] != record[15:0]) seams++;
        if (filtered(left) && left[15:0] != record[15:0]) seams++;
      end
    end
  end
  $display("measure fallback: %0d FALLBACK blocks and %0d seams between different vectors",
           fallback, seams);
  if (fallback == 0) tb_fail("no FALLBACK block in the last two frames");
  if (seams == 0) tb_fail("no seam between different vectors in the last two frames");
endtask

// a record of a FILTER or FALLBACK block, while every window admits the fallback
function automatic bit filtered(input logic [31:0] record);
  if (!record[16]) return 1'b0;
  return record[31:24] >= 8'd128 || record[15:0] != 16'h0000;
endfunction

task automatic test_short_lines();
  tsh_frame frame;
  configure(128, 128, 1'b1);
  random_traffic();
  send(textured(0));
  frame = textured(1);
  frame.set_line(0, 5);
  frame.set_line(17, 1);
  frame.set_line(18, 31);
  frame.set_line(127, 12);
  send(frame);
  send(textured(2));
  frame = textured(3);
  for (int k = 0; k < 10; k++) frame.set_line(urandom_between(0, 127), urandom_between(1, 31));
  send(frame);
  send(textured(4));
endtask

task automatic test_long_lines();
  tsh_frame frame;
  configure(128, 128, 1'b1);
  random_traffic();
  send(textured(0));
  frame = textured(1);
  frame.set_line(0, 33);
  frame.set_line(3, 72);
  frame.set_line(64, 40);
  frame.set_line(127, 35);
  send(frame);
  send(textured(2));
  frame = textured(3);
  frame.set_line(10, 31);
  frame.set_line(11, 45);
  frame.set_line(12, 32);
  frame.set_line(20, 32, 1'b0);
  frame.set_line(40, 10, 1'b0);
  send(frame);
  send(textured(4));
endtask

// the frame after a short one must be accepted at once
task automatic test_truncated_long();
  tsh_frame frame;
  configure(128, 128, 1'b1);
  scaled_raster(128, 8);
  send(textured(0));
  frame = textured(1);
  frame.truncate(40);
  frame.blank_lines = 0;
  send(frame);
  frame = textured(2);
  frame.truncate(60, 10);
  frame.blank_lines = 0;
  send(frame);
  frame = textured(3);
  frame.extend(24);
  send(frame);
  send(textured(4));
  send(textured(5));
endtask

task automatic check_truncated_long();
  int padding;
  padding = 128 / BEAT_PIXELS - 10;
  foreach (tsh_tb_top.u_src.frame_sof_wait[k]) begin
    $display(
        "measure frame %0d: start of frame waited %0d clocks, %0d clocks held off, %0d clocks tready low",
        k, tsh_tb_top.u_src.frame_sof_wait[k], tsh_tb_top.u_src.frame_stall[k],
        tsh_tb_top.u_src.frame_ready_low[k]);
  end
  // the padding of the cut line may hold off the next frame's first beat or the beats after it
  foreach (tsh_tb_top.u_src.frame_stall[k]) begin
    longint allowed;
    allowed = (k == 3) ? padding + 4 : 0;
    if (tsh_tb_top.u_src.frame_stall[k] > allowed) begin
      tb_fail($sformatf(
              "input held off for %0d clocks in frame %0d, %0d of them on its first beat",
              tsh_tb_top.u_src.frame_stall[k],
              k,
              tsh_tb_top.u_src.frame_sof_wait[k]
              ));
    end
  end
endtask

task automatic test_reg_midframe();
  configure(256, 128, 1'b1);
  random_traffic();
  busy_memory();
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_STALLS;
  tsh_tb_top.u_sink.ready_percent = 60;
  tsh_tb_top.u_sink.stall_per_million = 500;
  send(textured(0));
  send(textured(1));
  for (int k = 0; k < 4; k++) begin
    wait_line(k, 64);
    write(
        REG_STRENGTH, {
        8'h00, 8'(urandom_between(16, 64)), 8'(urandom_between(64, 128)), 8'(urandom_between(0, 32))
        });
    write(REG_MOTION, $urandom & 32'h00FF_FFFF);
    write(REG_SCENE, $urandom & 32'hFF);
    write(REG_NOISE_LUT + 12'(4 * urandom_between(0, 63)), $urandom & 32'hFFF);
    if (k == 2) set_format(128, 128);
    if (k < 3) send(textured(k + 2));
  end
endtask

// REF_BASE1 and DEC_BASE move mid-frame, and a start of frame splits a base pair
task automatic test_base_midframe();
  longint moved;
  configure(128, 128, 1'b1);
  random_traffic(4);
  busy_memory(64);
  for (int k = 0; k < 3; k++) send(textured(k));
  wait_line(1, 50);
  ref_base[1] = REF_AREA + REF_BUFFERS * REF_SPAN;
  write_base(REG_REF_BASE1_LO, ref_base[1]);
  dec_base = DEC_AREA + 4 * DEC_SLOT_BYTES;
  write_base(REG_DEC_BASE_LO, dec_base);
  send(textured(3));
  wait_line(3, frame_height - 1);
  moved = 64'h02_0000_0000 + (REF_BUFFERS + 1) * REF_SPAN;
  write(REG_REF_BASE2_LO, 32'(moved) & 32'hFFFF_F000);
  if (tsh_tb_top.u_sb.frames_in != 4) tb_fail("frame 4 started before the LO write");
  send(textured(4));
  while (tsh_tb_top.u_sb.frames_in < 5) tick();
  write(REG_REF_BASE2_HI, 32'(moved >>> 32));
  send(textured(5));
  wait_line(5, 20);
  write(REG_VEC_BASE_HI, 32'h0000_0002);
  send(textured(6));
endtask

task automatic test_ctrl_toggle();
  configure(128, 128, 1'b1);
  random_traffic();
  busy_memory();
  send(textured(0));
  send(textured(1));
  for (int k = 0; k < 8; k++) begin
    int writes;
    writes = urandom_between(1, 3);
    for (int w = 0; w < writes; w++) begin
      wait_line(k, urandom_between(w * 40, w * 40 + 39));
      write(REG_CTRL, ctrl_word($urandom % 4 != 0, $urandom % 3 == 0, $urandom % 4 == 0));
    end
    send(textured(k + 2));
  end
endtask

task automatic test_reset_traffic();
  tsh_frame frame;
  configure(128, 128, 1'b1);
  random_traffic();
  busy_memory();
  for (int k = 0; k < 3; k++) send(textured(k));
  wait_line(1, 70);
  reset_dut(5);
  configure(128, 128, 1'b1);
  frame = textured(5);
  frame.start_of_frame = 1'b0;
  frame.truncate(3, 7);
  send(frame);
  for (int k = 6; k < 9; k++) send(textured(k));
  tsh_tb_top.u_src.wait_idle();
  tick(300);
  reset_dut(3);
  configure(256, 128, 1'b1);
  for (int k = 10; k < 12; k++) send(textured(k));
endtask

// 1080p480 raster with no output backpressure
task automatic test_throughput();
  int frames;
  int height;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 3;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 1080;
  configure(1920, height, 1'b1);
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RASTER;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_sink.record = 1'b0;
  tsh_tb_top.u_ddr.read_latency = 128;
  drain_cycles = 1_000_000;
  tsh_tb_top.u_ddr.measuring = 1'b1;
  for (int k = 0; k < frames; k++) send(textured(k, 4, 2, 32));
endtask

// lines the line buffer holds in the layout of the last frame
function automatic int lb_capacity();
  return int'(tsh_tb_top.u_dut.u_linebuf.u_linebuf_chk.capacity);
endfunction

task automatic check_throughput();
  int frames;
  longint in_length;
  longint out_length;
  real line_period;
  string slow;
  slow = "";
  frames = tsh_tb_top.u_src.frame_start_cycle.size();
  line_period = real'(tsh_tb_top.u_src.line_period_num) / real'(tsh_tb_top.u_src.line_period_den);
  for (int k = 0; k < frames; k++) begin
    in_length  = tsh_tb_top.u_src.frame_end_cycle[k] - tsh_tb_top.u_src.frame_start_cycle[k];
    out_length = tsh_tb_top.u_sink.frame_last_cycle[k] - tsh_tb_top.u_sink.frame_first_cycle[k];
    $display(
        "measure frame %0d: input %0d clocks, output %0d clocks, %0d output beats, latency %0d clocks, %0d clocks held off, tready low %0d clocks",
        k, in_length, out_length, tsh_tb_top.u_sink.frame_beats[k],
        tsh_tb_top.u_sink.frame_first_cycle[k] - tsh_tb_top.u_src.frame_start_cycle[k],
        tsh_tb_top.u_src.frame_stall[k], tsh_tb_top.u_src.frame_ready_low[k]);
    if (real'(out_length) > real'(in_length) + 16.0 * line_period) begin
      slow = add_item(slow, $sformatf(
                      "%0d clocks in frame %0d against %0d at the input", out_length, k, in_length));
    end
  end
  judge_input_held();
  if (slow != "") tb_miss({"output frame time ", slow});
  $display(
      "measure line buffer: at most %0d of %0d slots held, minimum slack %0d lines (%0.0f clocks)",
      tsh_tb_top.lb_held_max, lb_capacity(), lb_capacity() - tsh_tb_top.lb_held_max,
      real'(lb_capacity() - tsh_tb_top.lb_held_max) * line_period);
  $display(
      "measure reads: %0d bursts, at most %0d in flight, %0.2f in flight on average while the frames ran",
      tsh_tb_top.u_ddr.reads_accepted, tsh_tb_top.u_ddr.reads_in_flight_max,
      real'(tsh_tb_top.u_ddr.measured_in_flight_sum) / real'(tsh_tb_top.u_ddr.measured_cycles));
  $display("measure reference reads: %0d bytes, %0.3f frame sizes per searched frame",
           tsh_tb_top.u_ddr.region_bytes("ref", 1'b1), reference_traffic(frames - 1));
  $display("measure writes: ref %0d, dec %0d, spec %0d, vec %0d bytes",
           tsh_tb_top.u_ddr.region_bytes("ref", 1'b0), tsh_tb_top.u_ddr.region_bytes("dec", 1'b0),
           tsh_tb_top.u_ddr.region_bytes("spec", 1'b0), tsh_tb_top.u_ddr.region_bytes("vec", 1'b0));
endtask

// reference reads on a 1080p pan or the multi-object sequence, the first frame restarted
int traffic_frames;
bit traffic_objects;
bit traffic_limits;
int traffic_x;
int traffic_y;

// objects moving by the vector range limits, in pixels per frame
localparam int LIMIT_COLUMNS = 4;
localparam int LIMIT_ROWS = 3;
localparam int LIMIT_MOTION_X[8] = '{48, -48, -48, 48, 48, 0, -48, 0};
localparam int LIMIT_MOTION_Y[8] = '{24, -24, 24, -24, 0, 24, 0, -24};

task automatic add_limit_objects(input tsh_frame frame, input int index);
  int object_width;
  int object_height;
  if (!$value$plusargs("LIMIT_W=%d", object_width)) object_width = 384;
  if (!$value$plusargs("LIMIT_H=%d", object_height)) object_height = 224;
  for (int row = 0; row < LIMIT_ROWS; row++) begin
    for (int column = 0; column < LIMIT_COLUMNS; column++) begin
      int motion;
      motion = (row * LIMIT_COLUMNS + column) % 8;
      add_moving(frame, index, 96 + column * 480, 100 + row * 340, object_width, object_height,
                 LIMIT_MOTION_X[motion], LIMIT_MOTION_Y[motion]);
    end
  end
endtask

task automatic test_traffic();
  int height;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 1080;
  if (!$value$plusargs("FRAMES=%d", traffic_frames)) traffic_frames = 3;
  if (!$value$plusargs("PAN_X=%d", traffic_x)) traffic_x = 8;
  if (!$value$plusargs("PAN_Y=%d", traffic_y)) traffic_y = 4;
  traffic_objects = $test$plusargs("OBJECTS");
  traffic_limits  = $test$plusargs("LIMITS");
  if (traffic_objects || traffic_limits) begin
    traffic_x = 4;
    traffic_y = 2;
  end
  configure(1920, height, 1'b1);
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RASTER;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_sink.record = 1'b0;
  tsh_tb_top.u_ddr.read_latency = 128;
  tsh_tb_top.u_ddr.measuring = 1'b1;
  drain_cycles = 1_000_000;
  for (int k = 0; k < traffic_frames; k++) begin
    tsh_frame frame;
    frame = panned(k, 2 * traffic_x, 2 * traffic_y, 32);
    if (traffic_objects) begin
      add_moving(frame, k, 300, 200, 256, 160, -16, 6);
      add_moving(frame, k, 1200, 500, 128, 128, 24, -10);
      add_moving(frame, k, 700, 780, 400, 96, -40, 0);
      add_moving(frame, k, 1600, 150, 96, 64, 12, 20);
      add_moving(frame, k, 100, 640, 200, 300, 0, -20);
      add_moving(frame, k, 1500, 860, 240, 120, -8, -12);
    end
    if (traffic_limits) add_limit_objects(frame, k);
    send(frame);
  end
endtask

function automatic string add_item(input string list, input string item);
  return (list == "") ? item : {list, ", ", item};
endfunction

// the throughput target at the input, judged over every frame
task automatic judge_input_held();
  string held;
  string ready_low;
  held = "";
  ready_low = "";
  foreach (tsh_tb_top.u_src.frame_stall[k]) begin
    if (tsh_tb_top.u_src.frame_stall[k] != 0) begin
      held = add_item(held, $sformatf(
                      "%0d clocks in frame %0d", tsh_tb_top.u_src.frame_stall[k], k));
    end
  end
  foreach (tsh_tb_top.u_src.frame_ready_low[k]) begin
    if (tsh_tb_top.u_src.frame_ready_low[k] != 0) begin
      ready_low = add_item(ready_low, $sformatf(
                           "%0d clocks in frame %0d", tsh_tb_top.u_src.frame_ready_low[k], k));
    end
  end
  if (held != "") tb_miss({"input held off with a beat offered for ", held});
  if (ready_low != "") tb_miss({"tready low for ", ready_low});
endtask

// the input check of the throughput test, for the traffic runs at the same raster
task automatic check_input_never_held();
  for (int k = 0; k < tsh_tb_top.u_src.frame_stall.size(); k++) begin
    $display("measure frame %0d: %0d clocks held off, tready low %0d clocks", k,
             tsh_tb_top.u_src.frame_stall[k], tsh_tb_top.u_src.frame_ready_low[k]);
  end
  judge_input_held();
endtask

task automatic check_traffic();
  real   traffic;
  real   target;
  real   tile_share;
  real   tile_byte_share;
  string name;
  traffic = reference_traffic(traffic_frames - 1);
  target = (traffic_objects || traffic_limits) ? 2.5 : 1.35;
  if (traffic_limits) name = "range-limit objects";
  else if (traffic_objects) name = "multi-object sequence";
  else
    name = $sformatf(
        "pan (%s%0d, %s%0d)",
        traffic_x < 0 ? "" : "+",
        traffic_x,
        traffic_y < 0 ? "" : "+",
        traffic_y
    );
  tile_share = reference_reads == 0 ? 0.0 :
      100.0 * real'(reference_tile_reads) / real'(reference_reads);
  tile_byte_share = reference_read_beats == 0 ? 0.0 :
      100.0 * real'(reference_tile_beats) / real'(reference_read_beats);
  $display(
      "measure traffic %s: %0.3f frame sizes per searched frame against %0.2f, %0d reads, at most %0d and on average %0.2f in flight",
      name, traffic, target, tsh_tb_top.u_ddr.reads_accepted, tsh_tb_top.u_ddr.reads_in_flight_max,
      real'(tsh_tb_top.u_ddr.measured_in_flight_sum) / real'(tsh_tb_top.u_ddr.measured_cycles));
  $display(
      "measure reference reads %s: %0d reads, %0.1f%% of them and %0.1f%% of their beats in reads of a whole tile or more, %0d half-tile reads",
      name, reference_reads, tile_share, tile_byte_share, reference_half_reads);
  check_input_never_held();
  if (traffic == 0.0) tb_fail("no reference read was measured");
  if (traffic > target) tb_miss($sformatf("read traffic %0.3f frame sizes, above %0.2f", traffic, target));
  if (traffic_limits && traffic < 2.0) begin
    tb_fail($sformatf(
            "reference traffic %0.3f, so the sequence does not reach the 2 frame sizes it is built for",
            traffic
            ));
  end
endtask

// tiles (5, 6) and (6, 6) of reference buffer 0 are read by frames 1 and 4
task automatic test_read_error();
  int resp;
  longint tiles;
  if (!$value$plusargs("RESP=%d", resp)) resp = int'(AXI_RESP_SLVERR);
  configure(256, 128, 1'b1);
  random_traffic();
  busy_memory();
  tiles = ref_base[0] + 6 * 8192 + 5 * TILE_BYTES;
  tsh_tb_top.u_ddr.add_read_error(tiles, tiles + 2 * TILE_BYTES, 2'(resp));
  tsh_tb_top.u_ddr.add_read_error(vec_base + 10 * VEC_ROW_BYTES, vec_base + 12 * VEC_ROW_BYTES,
                                  AXI_RESP_SLVERR);
  tsh_tb_top.u_ddr.add_read_error(dec_base + DEC_SLOT_BYTES, dec_base + DEC_SLOT_BYTES + 64'h800,
                                  AXI_RESP_DECERR);
  for (int k = 0; k < 5; k++) send(textured(k));
endtask

task automatic check_read_error();
  logic [31:0] seen;
  int degraded;
  degraded = 0;
  for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
    for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
      if (vec_record(vec_base, bx, by) == 32'h0002_0000) degraded++;
    end
  end
  read(REG_ERROR, seen);
  $display("measure read errors: %0d blocks of frame 4 degraded, ERROR 0x%03h, %0d error beats",
           degraded, seen, tsh_tb_top.u_ddr.error_beats);
  if (degraded == 0) tb_fail("no block of frame 4 has a record with ERROR set");
  if (!seen[4] || !seen[5])
    tb_fail($sformatf("ERROR reads 0x%08h without REF_READ and AUX_READ", seen));
endtask

// another scene in frame 5 of a pan, the cut declared at block (CUT_FRAC x 256) >> 8 - 1
int cut_frac;
localparam int CUT_FRAME = 5;
localparam int CUT_FRAMES = 10;
longint cut_frame_start = -1;
longint cut_next_output = -1;
int cut_resumed_valid = -1;
int cut_irq_rises = 0;
longint cut_irq_rise = -1;
logic cut_irq_before = 1'b0;

always @(posedge clk) begin
  if (irq === 1'b1 && !cut_irq_before && rst_n) begin
    cut_irq_rises++;
    if (cut_irq_rise < 0) cut_irq_rise = longint'(cycle);
  end
  cut_irq_before = irq === 1'b1;
end

function automatic int valid_records(input longint slot);
  int count;
  count = 0;
  for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
    for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++)
    count += int'(vec_record(slot, bx, by) [16]);
  end
  return count;
endfunction

// the clocks that bound a cut in frame cut, and the vector field of the second frame after it
task automatic watch_scene_cut(input int cut);
  fork
    begin
      wait_line(cut, 0);
      cut_frame_start = longint'(cycle);
      while (tsh_tb_top.u_sink.frames_received < cut + 2) tick();
      cut_next_output = longint'(cycle);
      while (tsh_tb_top.u_sink.frames_received < cut + 4) tick();
      cut_resumed_valid = valid_records(vec_slot(cut + 3));
    end
  join_none
endtask

task automatic test_scene_cut();
  if (!$value$plusargs("CUT_FRAC=%d", cut_frac)) cut_frac = 128;
  configure(256, 128, 1'b1);
  write(REG_SCENE, 32'(cut_frac));
  write(REG_IRQ_ENABLE, 32'(1) << IRQ_SCENE_CUT);
  peak_raster(256, 128);
  busy_memory();
  start_polling();
  track_vectors(6, 2);
  watch_scene_cut(CUT_FRAME);
  for (int k = 0; k < CUT_FRAMES; k++) begin
    tsh_frame frame;
    frame = panned(k, 6, 2, 32);
    if (k >= CUT_FRAME) frame.scene = 1;

    // the frame after the cut starts at once, before a late cut is declared
    if (k == CUT_FRAME) frame.blank_lines = 0;
    send(frame);
  end
endtask

// exactly one cut, declared in frame cut, and the frame after it sent on unchanged
task automatic judge_scene_cut(input int cut, input tsh_frame sent);
  logic [BEAT_BITS-1:0] frame_beats[$];
  logic [31:0] seen;
  int beats_per_line;
  read(REG_SCENE_CUTS, seen);
  if (seen != 1) tb_fail($sformatf("SCENE_CUTS reads %0d after one cut", seen));
  read(REG_IRQ_STATUS, seen);
  if (!seen[IRQ_SCENE_CUT]) tb_fail($sformatf("IRQ_STATUS reads 0x%0h without SCENE_CUT", seen));
  if (!frame_zero_field.exists(cut + 1)) tb_fail("the frame after the cut never left");
  if (frame_last_record[cut] != 0) tb_fail("the last block of the cut frame has a record");

  // the frame after the cut leaves unchanged with a zero vector field
  output_frame(cut + 1, frame_beats);
  beats_per_line = frame_width / BEAT_PIXELS;
  if (frame_beats.size() != beats_per_line * frame_height)
    tb_fail("the frame after the cut is short");
  foreach (frame_beats[k]) begin
    if (frame_beats[k] !== sent.beat(k / beats_per_line, k % beats_per_line)) begin
      tb_fail($sformatf("beat %0d of the frame after the cut differs from its input", k));
    end
  end
  if (!frame_zero_field[cut+1]) tb_fail("the frame after the cut wrote a record other than zero");

  // the interrupt rises once, while the cut frame is searched
  $display(
      "measure scene cut: irq rose %0d times, in clock %0d, frame %0d started in %0d and frame %0d left from %0d",
      cut_irq_rises, cut_irq_rise, cut, cut_frame_start, cut + 1, cut_next_output);
  if (cut_irq_rises != 1)
    tb_fail($sformatf("irq rose %0d times with SCENE_CUT enabled alone", cut_irq_rises));
  if (cut_irq_rise < cut_frame_start || cut_irq_rise > cut_next_output) begin
    tb_fail($sformatf(
            "irq rose in clock %0d, outside frame %0d from %0d to %0d",
            cut_irq_rise,
            cut,
            cut_frame_start,
            cut_next_output
            ));
  end
endtask

task automatic check_scene_cut();
  tsh_frame sent;
  real share;
  sent = panned(CUT_FRAME + 1, 6, 2, 32);
  sent.scene = 1;
  judge_scene_cut(CUT_FRAME, sent);

  // the second frame after the cut is searched again
  if (cut_resumed_valid != (frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT)) begin
    tb_fail($sformatf(
            "frame %0d, two after the cut, has %0d valid records", CUT_FRAME + 2, cut_resumed_valid
            ));
  end

  // filtering resumes on the third frame after the cut
  share = vector_share(vec_slot(CUT_FRAMES), 6, 2);
  $display("measure vectors: %0.1f%% of the blocks of frame %0d within half a pixel of (6, 2)",
           share, CUT_FRAMES - 1);
  if (share < 90.0)
    tb_fail($sformatf("%0.1f%% of the vectors after the cut follow the pan", share));
endtask

// a fast pan from reset and after a cut, each followed by eight filtered frames, on a frame
// large enough that the content entering at its edges leaves the PSNR target reachable
localparam int RESTART_VX = 24;
localparam int RESTART_VY = 8;
localparam int RESTART_CUT = 10;
localparam int RESTART_FRAMES = 21;

function automatic tsh_frame restart_frame(input int index, input int noise);
  tsh_frame frame;
  frame = panned(index, RESTART_VX, RESTART_VY, noise);
  if (index >= RESTART_CUT) frame.scene = 1;
  return frame;
endfunction

task automatic test_pan_restart();
  configure(512, 256, 1'b1);
  peak_raster(512, 256);
  busy_memory();
  poll_list = '{REG_SCENE_CUTS, REG_CONFIDENCE, REG_STATUS, REG_IRQ_STATUS};
  start_polling();
  track_vectors(RESTART_VX, RESTART_VY);
  for (int k = 0; k < RESTART_FRAMES; k++) send(restart_frame(k, 32));
endtask

// frame first is the first filtered frame of a run of eight
task automatic check_restart_run(input int first, input string name);
  real input_db;
  real output_db;
  real share;
  real unfiltered;
  if (!frame_share.exists(first + 6)) tb_fail($sformatf("frame %0d never left", first + 6));
  unfiltered = frame_share[first-1];
  share = frame_share[first];
  $display("measure vectors: %s, %0.1f%% of frame %0d and %0.1f%% of frame %0d follow the pan",
           name, unfiltered, first - 1, share, first);
  if (unfiltered > 10.0 || share < 90.0)
    tb_fail($sformatf("filtering %s does not start on the third frame", name));
  measure_psnr(restart_frame(first + 7, 32), restart_frame(first + 7, 0), input_db, output_db,
               first + 7);
  if (first + 7 == RESTART_FRAMES - 1)
    share = vector_share(vec_slot(first + 8), RESTART_VX, RESTART_VY);
  else share = frame_share[first+7];
  $display(
      "measure psnr: %s, pan (%0d, %0d) half pixels, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB against 6 dB",
      name, RESTART_VX, RESTART_VY, first + 7, input_db, output_db, output_db - input_db);
  $display(
      "measure vectors: %s, %0.1f%% of the blocks of frame %0d within half a pixel against 95%%",
      name, share, first + 7);
  if (output_db - input_db < 6.0)
    tb_miss($sformatf("PSNR gain %s %0.2f dB", name, output_db - input_db));
  if (share < 95.0) tb_miss($sformatf("vector share %s %0.1f%% within half a pixel", name, share));
endtask

task automatic check_pan_restart();
  logic [31:0] seen;
  check_restart_run(2, "from reset");
  check_restart_run(RESTART_CUT + 3, "after the cut");
  read(REG_SCENE_CUTS, seen);
  if (seen != 1) tb_fail($sformatf("SCENE_CUTS reads %0d", seen));
endtask

// still flat scene with noise of known sigma, unfiltered so that every frame matches the last
int hist_sigma;
int hist_frames;
bit hist_snapshot;
localparam int HIST_LUMA = 2176;

// the mean absolute difference of two independent samples is 2 sigma / sqrt(pi), and a
// difference bin is four codes of it wide
function automatic int hist_expected_entry();
  return 16 * (HIST_LUMA >> 8) + int'($floor(2.0 * real'(hist_sigma) / $sqrt(3.14159265) / 4.0));
endfunction

task automatic test_histogram();
  if (!$value$plusargs("SIGMA=%d", hist_sigma)) hist_sigma = 6;
  if (!$value$plusargs("FRAMES=%d", hist_frames)) hist_frames = 6;
  hist_snapshot = $test$plusargs("SNAPSHOT");
  configure(256, 128, 1'b1);
  write(REG_STRENGTH, 32'h0040_8080);
  // a high CONF_GAIN makes the mean confidence differ from frame to frame, which marks each
  // publication at the statistics unit's outputs
  write(REG_MOTION, hist_snapshot ? 32'h00FF_FF40 : 32'h0020_FF40);
  for (int k = 0; k < NOISE_LUT_ENTRIES; k++)
    write(REG_NOISE_LUT + 12'(4 * k), 32'(16 * hist_sigma));
  random_traffic();
  busy_memory();

  // back to back, so that reads fall in every third clock around each publication
  poll_list = '{REG_HIST + 12'(4 * hist_expected_entry())};
  start_polling();
  for (int k = 0; k < hist_frames; k++) begin
    tsh_frame frame;
    frame = new(frame_width, frame_height);
    frame.pattern = PATTERN_FLAT;
    frame.flat_luma = HIST_LUMA;
    frame.noise = hist_sigma;
    frame.noise_seed = hash32(seed, k, 23);
    send(frame);
  end
endtask

// A publication first shows at the unit's outputs in the clock after the one in which it
// loads them, so a read in that clock must still return the previous value and a read in the
// next clock the new one.
task automatic check_snapshot_reads();
  int in_clock;
  int changed;
  in_clock = 0;
  changed  = 0;
  foreach (publication_clocks[p]) begin
    longint first_shown;
    first_shown = publication_clocks[p];
    foreach (hist_read_clocks[k]) begin
      if (hist_read_clocks[k] != first_shown - 1 || k == 0 || k + 1 >= hist_read_clocks.size())
        continue;
      if (hist_read_addrs[k-1] != hist_read_addrs[k] || hist_read_addrs[k+1] != hist_read_addrs[k])
        continue;
      in_clock++;
      if (hist_read_values[k] != hist_read_values[k-1]) begin
        tb_fail($sformatf(
                "HIST read in the clock of a publication returned 0x%0h, the read before 0x%0h",
                hist_read_values[k],
                hist_read_values[k-1]
                ));
      end
      if (hist_read_values[k+1] != hist_read_values[k]) changed++;
    end
    foreach (hist_read_clocks[k]) begin
      if (hist_read_clocks[k] != first_shown || k + 1 >= hist_read_clocks.size()) continue;
      if (hist_read_addrs[k+1] == hist_read_addrs[k] &&
          hist_read_values[k+1] != hist_read_values[k]) begin
        tb_fail($sformatf(
                "HIST read in the clock after a publication returned 0x%0h, a later read 0x%0h",
                hist_read_values[k],
                hist_read_values[k+1]
                ));
      end
    end
  end
  $display(
      "measure snapshot: %0d publications seen, %0d HIST reads in a publication clock, %0d of them before a change",
      publication_clocks.size(), in_clock, changed);
  if (hist_snapshot && changed == 0)
    tb_fail("no HIST read fell in the clock of a publication that changed it");
endtask

task automatic check_histogram();
  logic [31:0] counts[256];
  int expected_entry;
  int peak;
  check_snapshot_reads();
  expected_entry = hist_expected_entry();
  peak = 0;
  for (int entry = 0; entry < 256; entry++) begin
    read(REG_HIST + 12'(4 * entry), counts[entry]);
    if (counts[entry] > counts[peak]) peak = entry;
  end
  $display(
      "measure histogram: peak at entry %0d with %0d blocks, sigma %0d puts it at %0d, %0d reads in the frames",
      peak, counts[peak], hist_sigma, expected_entry, status_reads.size());
  if (peak != expected_entry)
    tb_fail($sformatf("histogram peak at entry %0d, expected %0d", peak, expected_entry));
  if (counts[peak] < (frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT) / 2) begin
    tb_fail($sformatf("only %0d blocks in the histogram peak", counts[peak]));
  end
endtask

// a cut in frame 5 restarts frame 6, which must read neither its errored previous vectors nor
// its peaks, and frame 7 reads a reference with two errored tiles
localparam int CUT_ERROR_FRAMES = 8;
longint cut_vec_lo;
longint cut_ref_lo;

task automatic test_cut_errors();
  configure(256, 128, 1'b1);
  write(REG_SCENE, 32'd16);
  peak_raster(256, 128);
  busy_memory();
  start_polling();
  track_vectors(6, 2);
  for (int k = 0; k < CUT_FRAME; k++) send(panned(k, 6, 2, 32));

  // frame 4 reads VEC slot 1 and reference buffer 0, so the ranges start after it
  drain();
  wait_memory_quiet();
  cut_vec_lo = vec_base + VEC_SLOT_BYTES;
  cut_ref_lo = ref_base[0] + 6 * 8192 + 5 * TILE_BYTES;
  tsh_tb_top.u_ddr.add_read_error(cut_vec_lo, cut_vec_lo + VEC_SLOT_BYTES, AXI_RESP_SLVERR);
  tsh_tb_top.u_ddr.add_read_error(cut_ref_lo, cut_ref_lo + 2 * TILE_BYTES, AXI_RESP_SLVERR);
  tsh_tb_top.u_ddr.add_region("cut vec", cut_vec_lo, cut_vec_lo + VEC_SLOT_BYTES);
  for (int k = CUT_FRAME; k < CUT_ERROR_FRAMES; k++) begin
    tsh_frame frame;
    frame = panned(k, 6, 2, 32);
    frame.scene = 1;
    send(frame);
  end
endtask

task automatic check_cut_errors();
  logic [BEAT_BITS-1:0] frame_beats[$];
  logic [31:0] seen;
  tsh_frame sent;
  int beats_per_line;
  int degraded;
  int requests;
  read(REG_SCENE_CUTS, seen);
  if (seen != 1) tb_fail($sformatf("SCENE_CUTS reads %0d after one cut", seen));
  if (tsh_model_commit_searched(CUT_FRAME + 1) != 0)
    tb_fail("the model searched the frame after the cut at its commit");

  // the restarted frame leaves as it came, with a zero vector field
  output_frame(CUT_FRAME + 1, frame_beats);
  beats_per_line = frame_width / BEAT_PIXELS;
  sent = panned(CUT_FRAME + 1, 6, 2, 32);
  sent.scene = 1;
  if (frame_beats.size() != beats_per_line * frame_height)
    tb_fail("the frame after the cut is short");
  foreach (frame_beats[k]) begin
    if (frame_beats[k] !== sent.beat(k / beats_per_line, k % beats_per_line)) begin
      tb_fail($sformatf("beat %0d of the frame after the cut differs from its input", k));
    end
  end
  if (!frame_zero_field.exists(CUT_FRAME + 1) || !frame_zero_field[CUT_FRAME+1])
    tb_fail("the frame after the cut wrote a record other than zero");

  // it reads no previous vector and asks for no peak
  requests = tsh_tb_top.u_peaks.requests_of(CUT_FRAME + 1);
  degraded = 0;
  for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
    for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
      if (vec_record(vec_slot(CUT_ERROR_FRAMES), bx, by) == 32'h0002_0000) degraded++;
    end
  end
  read(REG_ERROR, seen);
  $display(
      "measure cut errors: %0d bytes read from the errored VEC slot, %0d peak requests of frame %0d, %0d blocks of frame %0d degraded, ERROR 0x%03h",
      tsh_tb_top.u_ddr.region_bytes("cut vec", 1'b1), requests, CUT_FRAME + 1, degraded,
      CUT_ERROR_FRAMES - 1, seen);
  if (tsh_tb_top.u_ddr.region_bytes("cut vec", 1'b1) != 0)
    tb_fail("the frame restarted by the cut read the previous vector field");
  if (requests != 0)
    tb_fail($sformatf("the frame restarted by the cut made %0d peak requests", requests));
  if (degraded == 0)
    tb_fail($sformatf("no block of frame %0d has a record with ERROR set", CUT_ERROR_FRAMES - 1));
  if (!seen[4] || seen[5])
    tb_fail($sformatf("ERROR reads 0x%03h, expected REF_READ without AUX_READ", seen));
endtask

// still scene, flat or of low contrast, unfiltered so that the reference is the previous input
int hist_contrast;

localparam real SQRT_PI = 1.7724539;

task automatic test_hist_sigma();
  if (!$value$plusargs("SIGMA=%d", hist_sigma)) hist_sigma = 32;
  if (!$value$plusargs("FRAMES=%d", hist_frames)) hist_frames = 4;
  if (!$value$plusargs("CONTRAST=%d", hist_contrast)) hist_contrast = 0;
  configure(256, 128, 1'b1);
  write(REG_STRENGTH, 32'h0040_8080);
  write(REG_MOTION, 32'h0020_FF40);
  for (int k = 0; k < NOISE_LUT_ENTRIES; k++)
    write(REG_NOISE_LUT + 12'(4 * k), 32'(16 * hist_sigma));
  random_traffic();
  busy_memory();
  poll_list = '{REG_HIST + 12'(4 * hist_expected_entry()), REG_CONFIDENCE};
  start_polling();
  for (int k = 0; k < hist_frames; k++) begin
    tsh_frame frame;
    if (hist_contrast > 0) begin
      frame = textured(k, 0, 0, hist_sigma);
      frame.contrast = hist_contrast;
    end else begin
      frame = new(frame_width, frame_height);
      frame.pattern = PATTERN_FLAT;
      frame.flat_luma = HIST_LUMA;
      frame.noise = hist_sigma;
      frame.noise_seed = hash32(seed, k, 23);
    end
    send(frame);
  end
endtask

// sigma from the mean difference bin of the published histogram, each bin taken at its centre
task automatic check_hist_sigma();
  logic [31:0] count;
  real total;
  real weighted;
  real mean_bin;
  real estimate;
  real tolerance;
  int blocks;
  total = 0.0;
  weighted = 0.0;
  for (int entry = 0; entry < 256; entry++) begin
    read(REG_HIST + 12'(4 * entry), count);
    total += real'(count);
    weighted += real'(count) * real'(entry % 16);
  end
  blocks = (frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT);
  mean_bin = total > 0.0 ? weighted / total : 0.0;
  estimate = SQRT_PI / 2.0 * 4.0 * (mean_bin + 0.5);
  tolerance = SQRT_PI + 0.05 * real'(hist_sigma);
  $display(
      "measure histogram: sigma %0d, contrast %0d%%, %0.0f of %0d blocks counted, mean difference bin %0.2f, sigma %0.2f against %0d +- %0.2f",
      hist_sigma, hist_contrast, total, blocks, mean_bin, estimate, hist_sigma, tolerance);
  if (total < real'(blocks) / 2.0)
    tb_fail($sformatf("%0.0f of %0d blocks counted as flat and still", total, blocks));
  else if (estimate < real'(hist_sigma) - tolerance || estimate > real'(hist_sigma) + tolerance)
    tb_fail($sformatf("the histogram gives sigma %0.2f for %0d", estimate, hist_sigma));
endtask

// searched frames on narrow lines at the 1080p480 line period and blanking ratio, and with
// +BELOW narrower than the specification's limit, where the input may be held off
int narrow_frames;
bit narrow_below;
localparam int unsigned ERROR_PEAK_LATE = 7;

task automatic test_narrow();
  int width;
  int height;
  if (!$value$plusargs("WIDTH=%d", width)) width = 640;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 256;
  if (!$value$plusargs("FRAMES=%d", narrow_frames)) narrow_frames = 11;
  narrow_below = $test$plusargs("BELOW");
  configure(width, height, 1'b1);
  scaled_raster(width, (height * 45 + 1079) / 1080);
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_ddr.read_latency = 128;
  drain_cycles = 1_000_000;
  for (int k = 0; k < narrow_frames; k++) send(panned(k, 6, 2, 32));
endtask

task automatic check_narrow();
  logic [31:0] seen;
  longint held;
  int searched;
  held = 0;
  searched = 0;
  for (int k = 0; k < narrow_frames; k++) begin
    searched += int'(tsh_model_commit_searched(k) == 1);
    held += tsh_tb_top.u_src.frame_ready_low[k];
    $display(
        "measure frame %0d: input %0d clocks, %0d clocks held off with a beat offered, tready low %0d clocks",
        k, tsh_tb_top.u_src.frame_end_cycle[k] - tsh_tb_top.u_src.frame_start_cycle[k],
        tsh_tb_top.u_src.frame_stall[k], tsh_tb_top.u_src.frame_ready_low[k]);
  end
  if (!narrow_below) judge_input_held();
  read(REG_ERROR, seen);
  $display("measure narrow: %0d x %0d, %0d searched frames, input held off %0d clocks, ERROR 0x%03h",
           frame_width, frame_height, searched, held, seen);
  if (searched != narrow_frames - 1)
    tb_fail($sformatf("%0d of %0d frames searched", searched, narrow_frames));

  // the peaks of a frame of one window row follow their own timing, which the register check
  // compares with the model
  if ((seen & ~(32'(1) << ERROR_PEAK_LATE)) != 0 ||
      (seen[ERROR_PEAK_LATE] && frame_height >= 2 * WINDOW_PIXELS))
    tb_fail($sformatf("ERROR reads 0x%03h on narrow frames", seen));
endtask

// peaks in time for four frames, then frames back to back so that the correlation falls behind
task automatic test_peak_late();
  configure(256, 128, 1'b1);
  peak_raster(256, 128);
  busy_memory();
  poll_list = '{REG_PEAK_LATE, REG_CONFIDENCE, REG_ERROR};
  start_polling();
  for (int k = 0; k < 8; k++) begin
    tsh_frame frame;
    frame = panned(k, 6, 2, 32);
    if (k >= 3) frame.blank_lines = 0;
    send(frame);
  end
endtask

task automatic check_peak_late();
  logic [31:0] seen;
  $display("measure peaks: %0d requests, %0d windows late", peak_requests_seen(),
           late_windows_seen());
  if (late_windows_seen() == 0) tb_fail("no window was late, so PEAK_LATE was not exercised");
  read(REG_ERROR, seen);
  if (!seen[7]) tb_fail($sformatf("ERROR reads 0x%03h without PEAK_LATE", seen));
endtask

// CONFIDENCE and PEAK_LATE polled on a pan, with the peaks in time or, with +LATE, frames back
// to back from frame 2 so that blocks ask for windows that are still being correlated
bit stats_late;
localparam int STATS_FRAMES = 8;

task automatic test_stats_pan();
  int width;
  int height;
  if (!$value$plusargs("WIDTH=%d", width)) width = 512;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 256;
  stats_late = $test$plusargs("LATE");
  configure(width, height, 1'b1);
  peak_raster(width, height);
  busy_memory();
  poll_list = '{REG_CONFIDENCE, REG_PEAK_LATE};
  start_polling();
  for (int k = 0; k < STATS_FRAMES; k++) begin
    tsh_frame frame;
    frame = panned(k, 6, 2, 32);
    send(frame);

    // back to back from frame 2, faster than the correlation of the last window row
    if (stats_late && k == 1) begin
      wait_line(1, height - 1);
      tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_BACK_TO_BACK;
    end
  end
endtask

task automatic check_stats_pan();
  longint early;
  int late;
  int reads;
  late  = 0;
  reads = 0;
  for (int k = 0; k < tsh_model_publications(); k++) begin
    late += int'(tsh_model_published(k, int'(REG_PEAK_LATE)));
    $display("measure statistics: frame %0d CONFIDENCE 0x%08h PEAK_LATE %0d",
             tsh_model_published_frame(k), tsh_model_published(k, int'(REG_CONFIDENCE)),
             tsh_model_published(k, int'(REG_PEAK_LATE)));
  end
  foreach (status_reads[k]) reads += int'(statistics_register(status_reads[k].addr));
  early = tsh_tb_top.u_peaks.early_not_ready_total;
  $display(
      "measure peaks: %0d requests, %0d late windows, %0d neighbours not ready before their first block, %0d statistics reads",
      peak_requests_seen(), late_windows_seen(), early, reads);
  if (late != int'(late_windows_seen())) begin
    tb_fail($sformatf(
            "the model counts %0d late windows, the peak table answers give %0d",
            late,
            late_windows_seen()
            ));
  end
  if (!stats_late && late != 0)
    tb_fail($sformatf("%0d windows late with blanking for the peaks", late));
  if (stats_late && (late == 0 || early == 0)) begin
    tb_fail($sformatf(
            "%0d late windows and %0d early neighbours, so the late-window rule was not exercised",
            late,
            early
            ));
  end
endtask

// DEC window 1 of slot 1 and SPEC window 0 of slot 0 return errors, SPEC window 1 of slot 0
// refuses writes
longint aux_refused_lo;

task automatic test_aux_errors();
  configure(256, 128, 1'b1);
  peak_raster(256, 128);
  random_traffic();
  busy_memory();
  tsh_tb_top.u_ddr.add_read_error(dec_base + DEC_SLOT_BYTES + DEC_WINDOW_BYTES,
                                  dec_base + DEC_SLOT_BYTES + 2 * DEC_WINDOW_BYTES,
                                  AXI_RESP_DECERR);
  tsh_tb_top.u_ddr.add_read_error(spec_base, spec_base + SPEC_WINDOW_BYTES, AXI_RESP_SLVERR);
  aux_refused_lo = spec_base + SPEC_WINDOW_BYTES;
  tsh_tb_top.u_ddr.add_write_error(aux_refused_lo, aux_refused_lo + SPEC_WINDOW_BYTES,
                                   AXI_RESP_SLVERR);
  start_polling();
  for (int k = 0; k < 7; k++) send(panned(k, 6, 2, 32));
endtask

task automatic check_aux_errors();
  logic [31:0] seen;
  int refused;
  read(REG_ERROR, seen);
  refused = tsh_tb_top.u_ddr.refused_max(aux_refused_lo, aux_refused_lo + SPEC_WINDOW_BYTES);
  $display(
      "measure aux errors: ERROR 0x%03h, %0d error beats, refused spectrum beats offered %0d times",
      seen, tsh_tb_top.u_ddr.error_beats, refused);
  if (!seen[5] || !seen[6])
    tb_fail($sformatf("ERROR reads 0x%03h without AUX_READ and WRITE", seen));
  if (refused != 4)
    tb_fail($sformatf("a refused spectrum beat was offered %0d times in 4 frames", refused));
endtask

// every status register read under traffic, and the write-1-to-clear registers with partial strobes
longint status_refused_lo;

task automatic test_status_traffic();
  tsh_frame frame;
  configure(256, 128, 1'b1);
  random_traffic();
  busy_memory();
  start_polling();
  send(textured(0));
  frame = textured(1);
  frame.set_line(9, 20);
  send(frame);
  send(textured(2));
  frame = textured(3);
  frame.set_line(70, 80);
  send(frame);
  drain();
  wait_memory_quiet();
  check_registers();
  clear_with_strobes();

  // VEC slot 1 refuses block rows 4 to 7 once frame 3 has written them
  status_refused_lo = vec_base + VEC_SLOT_BYTES + 4 * VEC_ROW_BYTES;
  tsh_tb_top.u_ddr.add_write_error(status_refused_lo, status_refused_lo + 4096, AXI_RESP_SLVERR);
  for (int k = 4; k < 9; k++) begin
    frame = textured(k);
    if (k == 6) frame.truncate(100);
    send(frame);
  end
  send(textured(9));
  drain();
  wait_memory_quiet();
  check_registers();
  clear_with_strobes();
endtask

// a byte without its strobe clears nothing
task automatic clear_with_strobes();
  logic [31:0] error;
  logic [31:0] irq_status;
  logic [31:0] seen;
  read(REG_ERROR, error);
  read(REG_IRQ_STATUS, irq_status);
  if (error == 0 || irq_status == 0) tb_fail("no status bit to clear");
  write(REG_ERROR, 32'hFFFF_FFFF, 4'b1110);
  read(REG_ERROR, seen);
  if (seen != (error & 32'h0000_00FF))
    tb_fail($sformatf("ERROR 0x%03h after a clear of bytes 1 to 3, was 0x%03h", seen, error));
  write(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110);
  read(REG_IRQ_STATUS, seen);
  if (seen != irq_status)
    tb_fail($sformatf("IRQ_STATUS 0x%0h after a clear of bytes 1 to 3, was 0x%0h", seen, irq_status
            ));
  write(REG_ERROR, 32'hFFFF_FFFF, 4'b0001);
  write(REG_IRQ_STATUS, 32'(1) << IRQ_FRAME_DONE, 4'b0001);
  read(REG_ERROR, seen);
  if (seen != 0) tb_fail($sformatf("ERROR 0x%03h after a clear of byte 0", seen));
  read(REG_IRQ_STATUS, seen);
  if (seen != (irq_status & ~(32'(1) << IRQ_FRAME_DONE)))
    tb_fail($sformatf("IRQ_STATUS 0x%0h after FRAME_DONE was cleared", seen));
  check_registers();
endtask

task automatic test_fast_pan();
  configure(256, 128, 1'b1);
  random_traffic(3);
  busy_memory();
  for (int k = 0; k < 5; k++) send(textured(k, 70, -30, 16));
endtask

task automatic test_objects();
  tsh_frame frame;
  configure(256, 128, 1'b1);
  scaled_raster(256);
  busy_memory();
  for (int k = 0; k < 5; k++) begin
    frame = textured(k, 2, 0, 24);
    frame.add_object(40 + 3 * k, 30, 48, 40, -5 * k, 2 * k);
    frame.add_object(160 - 2 * k, 70, 64, 32, 6 * k, -k);
    send(frame);
  end
endtask

// moving objects in the top block rows of the right half, where a row of vector records at the
// widest line takes a second burst
localparam int WIDE_OBJECTS = 16;

task automatic test_wide_objects();
  int width;
  int height;
  int frames;
  int object_x[WIDE_OBJECTS];
  int object_y[WIDE_OBJECTS];
  int object_width[WIDE_OBJECTS];
  int object_height[WIDE_OBJECTS];
  int object_vx[WIDE_OBJECTS];
  int object_vy[WIDE_OBJECTS];
  if (!$value$plusargs("WIDTH=%d", width)) width = 4096;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 128;
  if (!$value$plusargs("FRAMES=%d", frames)) frames = 4;
  configure(width, height, 1'b1);
  peak_raster(frame_width, frame_height);
  busy_memory();

  for (int n = 0; n < WIDE_OBJECTS; n++) begin
    object_x[n] = width / 2 + n * (width / 2) / WIDE_OBJECTS + int'(urandom_between(0, 32));
    object_y[n] = urandom_between(0, 8);
    object_width[n] = urandom_between(32, 96);
    object_height[n] = urandom_between(12, 28);
    object_vx[n] = int'(urandom_between(0, 24)) - 12;
    object_vy[n] = int'(urandom_between(0, 8)) - 4;
  end

  for (int k = 0; k < frames; k++) begin
    tsh_frame frame;
    frame = textured(k, 2, 1, 16);
    for (int n = 0; n < WIDE_OBJECTS; n++) begin
      frame.add_object(object_x[n] + k * object_vx[n], object_y[n] + k * object_vy[n],
                       object_width[n], object_height[n], -k * object_vx[n], -k * object_vy[n]);
    end
    send(frame);
  end
endtask

// single-line frames fill the frame contexts while the output is held off
task automatic test_short_frames();
  tsh_frame frame;
  configure(128, 128, 1'b1);
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_STALLS;
  tsh_tb_top.u_sink.ready_percent = 30;
  tsh_tb_top.u_sink.stall_per_million = 2000;
  send(textured(0));
  for (int k = 1; k < 10; k++) begin
    frame = textured(k);
    frame.truncate(urandom_between(0, 2), urandom_between(0, 31));
    if (frame.line_beats.size() == 0) frame.truncate(0, 1);
    frame.blank_lines = 0;
    send(frame);
  end
  send(textured(10));
  send(textured(11));
endtask

task automatic test_registers();
  logic [31:0] seen;
  logic [31:0] expected;
  read(REG_ID, seen);
  if (seen != ID_VALUE) tb_fail($sformatf("ID reads 0x%08h", seen));
  read(REG_FMT, seen);
  expected = fmt_word((MAX_LINE_WIDTH < 1920) ? MAX_LINE_WIDTH : 1920, 1080);
  if (seen != expected) tb_fail($sformatf("FMT resets to 0x%08h, expected 0x%08h", seen, expected));
  read(REG_STRENGTH, seen);
  if (seen != 32'h0040_8010) tb_fail($sformatf("STRENGTH resets to 0x%08h", seen));
  read(REG_MOTION, seen);
  if (seen != 32'h0020_0440) tb_fail($sformatf("MOTION resets to 0x%08h", seen));
  read(REG_SCENE, seen);
  if (seen != 32'h0000_0080) tb_fail($sformatf("SCENE resets to 0x%08h", seen));
  for (int k = 0; k < NOISE_LUT_ENTRIES; k++) begin
    read(REG_NOISE_LUT + 12'(4 * k), seen);
    if (seen != 32'h200) tb_fail($sformatf("NOISE_LUT[%0d] resets to 0x%08h", k, seen));
  end
  check_registers();

  // format limits
  write(REG_FMT, fmt_word(8191, 8191));
  read(REG_FMT, seen);
  if (seen != fmt_word(MAX_LINE_WIDTH, 4096)) tb_fail($sformatf("FMT limited to 0x%08h", seen));
  write(REG_FMT, fmt_word(100, 7));
  read(REG_FMT, seen);
  if (seen != fmt_word(128, 128)) tb_fail($sformatf("FMT limited to 0x%08h", seen));
  write(REG_FMT, fmt_word(333, 201));
  read(REG_FMT, seen);
  if (seen != fmt_word(320, 200)) tb_fail($sformatf("FMT rounded to 0x%08h", seen));

  // base pairs
  write_base(REG_DEC_BASE_LO, 64'h12_3456_7000);
  write(REG_DEC_BASE_LO, 32'hABCD_E123);
  read(REG_DEC_BASE_LO, seen);
  if (seen != 32'hABCD_E000) tb_fail($sformatf("staged DEC_BASE_LO reads 0x%08h", seen));
  read(REG_DEC_BASE_HI, seen);
  if (seen != 32'h12) tb_fail($sformatf("DEC_BASE_HI reads 0x%08h before its write", seen));
  write(REG_DEC_BASE_HI, 32'hFFFF_FF34);
  read(REG_DEC_BASE_HI, seen);
  if (seen != 32'h34) tb_fail($sformatf("DEC_BASE_HI reads 0x%08h", seen));

  // read-only and reserved bits
  write(REG_ID, 32'h0);
  write(REG_FRAME_IN, 32'hFFFF);
  write(REG_CTRL, 32'hFFFF_FFFF);
  read(REG_CTRL, seen);
  if (seen != 32'h7) tb_fail($sformatf("CTRL reads 0x%08h after all ones", seen));
  write(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  read(REG_IRQ_ENABLE, seen);
  if (seen != 32'hF) tb_fail($sformatf("IRQ_ENABLE reads 0x%08h after all ones", seen));

  // byte strobes
  write(REG_MOTION, 32'h0011_2233, 4'b0101);
  write(REG_STRENGTH, 32'h0000_5500, 4'b0010);
  write(REG_NOISE_LUT + 12'h10, 32'h0000_0ABC, 4'b0001);
  write(REG_NOISE_LUT + 12'h14, 32'h0000_0ABC, 4'b0010);
  write(REG_REF_BASE1_LO, 32'h7654_3000, 4'b1100);
  write(REG_REF_BASE1_HI, 32'h0000_0099, 4'b0001);

  // everything written so far, checked against the model
  check_registers();

  // a frame commits the shadow set and consumes RESTART
  configure(128, 128, 1'b1);
  write(REG_CTRL, ctrl_word(1'b1, 1'b0, 1'b1));
  send(textured(0));
endtask

task automatic check_registers_after();
  logic [31:0] seen;
  read(REG_CTRL, seen);
  if (seen[CTRL_RESTART]) tb_fail("RESTART still reads 1 after the commit");
endtask

// random registers, formats and input shapes on a fixed seed
task automatic test_random();
  int frames;
  random_traffic(urandom_between(0, 20));
  busy_memory(urandom_between(16, 160));
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_STALLS;
  tsh_tb_top.u_sink.ready_percent = urandom_between(40, 100);
  tsh_tb_top.u_sink.stall_per_million = urandom_between(0, 1000);
  tsh_tb_top.u_apb.idle_max = 8;
  configure(16 * urandom_between(8, 16), 8 * urandom_between(16, 20), 1'b1);
  frames = 8;
  for (int k = 0; k < frames; k++) begin
    tsh_frame frame;
    int choice;
    frame = textured(k, int'(urandom_between(0, 8)) - 4, int'(urandom_between(0, 4)) - 2,
                     urandom_between(0, 48));
    choice = $urandom % 10;
    if (choice == 0) frame.truncate(urandom_between(1, frame_height - 1), $urandom % 8);
    if (choice == 1) frame.extend(urandom_between(1, 16));
    if (choice == 2) frame.set_line(urandom_between(0, frame_height - 1), urandom_between(1, 40));
    if (choice == 3) frame.pattern = PATTERN_RANDOM;
    send(frame);
    for (int w = 0; w < 4; w++) begin
      logic [11:0] addr;
      logic [31:0] data;
      wait_line(k, urandom_between(w * 30, w * 30 + 29));
      case ($urandom % 9)
        0: begin
          addr = REG_CTRL;
          data = ctrl_word($urandom % 5 != 0, $urandom % 4 == 0, $urandom % 5 == 0);
        end
        1: begin
          addr = REG_STRENGTH;
          data = $urandom;
        end
        2: begin
          addr = REG_NOISE_LUT + 12'(4 * urandom_between(0, 63));
          data = $urandom;
        end
        3: begin
          addr = REG_ERROR;
          data = $urandom;
        end
        4: begin
          addr = REG_IRQ_STATUS;
          data = $urandom;
        end
        5: begin
          addr = 12'h044 + 12'(4 * urandom_between(0, 14));
          data = $urandom;
        end
        6: begin
          addr = REG_HIST + 12'(4 * urandom_between(0, 255));
          data = $urandom;
        end
        7: begin
          addr = REG_MOTION;
          data = $urandom;
        end
        default: begin
          addr = REG_IRQ_ENABLE;
          data = $urandom;
        end
      endcase
      if (addr == REG_STRENGTH || addr == REG_MOTION) write(addr, data, 4'($urandom | 1));
      else write(addr, data);
    end
    if (k == frames / 2) begin
      set_format(16 * urandom_between(8, 16), 8 * urandom_between(16, 20));
    end
  end

  // a full frame last, so that a cut frame before it ends
  send(textured(frames));
endtask

localparam int unsigned ERROR_WRITE = 6;

int irq_rises = 0;
longint irq_first_rise = -1;
logic irq_before = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    irq_before = 1'b0;
  end else begin
    if (irq === 1'b1 && !irq_before) begin
      irq_rises++;
      if (irq_first_rise < 0) irq_first_rise = longint'(cycle);
    end
    irq_before = irq === 1'b1;
  end
end

// refused ranges in reference buffer 1, DEC slot 0 from frame 3 on and VEC slot 1, each of whole
// 4 KiB pages
longint write_error_lo[3];
longint write_error_hi[3];
int write_error_frames[3];

task automatic test_write_error();
  int resp;
  if (!$value$plusargs("RESP=%d", resp)) resp = int'(AXI_RESP_SLVERR);
  configure(512, 128, 1'b1);
  write(REG_IRQ_ENABLE, 32'(1) << IRQ_MEMORY_ERROR);
  random_traffic();
  busy_memory();
  write_error_lo[0] = ref_base[1] + 3 * 16384 + 4096;
  write_error_lo[1] = dec_base + 4096;
  write_error_lo[2] = vec_base + VEC_SLOT_BYTES + 4096;
  foreach (write_error_lo[k]) write_error_hi[k] = write_error_lo[k] + 4096;
  write_error_frames = '{2, 1, 3};
  tsh_tb_top.u_ddr.add_write_error(write_error_lo[0], write_error_hi[0], 2'(resp));
  tsh_tb_top.u_ddr.add_write_error(write_error_lo[2], write_error_hi[2], 2'(resp));

  // frames 0 to 2, then a check and a clear at a quiet point
  for (int k = 0; k < 3; k++) send(textured(k));
  restart_each(0, 3);
  drain();
  wait_memory_quiet();
  if (tsh_tb_top.u_ddr.error_responses == 0) tb_fail("no write response other than OKAY");
  if (irq !== 1'b1) tb_fail("irq low after the first write errors");
  if (irq_first_rise < tsh_tb_top.u_ddr.first_error_response_cycle) begin
    tb_fail($sformatf(
            "irq rose in clock %0d, before the first error response in clock %0d",
            irq_first_rise,
            tsh_tb_top.u_ddr.first_error_response_cycle
            ));
  end
  check_registers();
  write(REG_ERROR, 32'hFFFF_FFFF);
  write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  tick(2);
  if (irq !== 1'b0) tb_fail("irq still high after ERROR and IRQ_STATUS were cleared");

  // the correlation of frame 4 reads its own refused DEC windows, which still hold frame 2's
  tsh_tb_top.u_ddr.add_write_error(write_error_lo[1], write_error_hi[1], AXI_RESP_DECERR);

  // frames 3 to 5 hit all three ranges again
  for (int k = 3; k < 6; k++) send(textured(k));
  restart_each(3, 6);
endtask

// the frame after each one is restarted, so that no frame reads refused bytes
task automatic restart_each(input int first, input int last);
  for (int k = first; k < last; k++) begin
    wait_line(k, 10);
    write(REG_CTRL, ctrl_word(1'b1, 1'b0, 1'b1));
  end
endtask

task automatic check_write_error();
  logic [31:0] seen;
  if (irq_rises != 2) tb_fail($sformatf("irq rose %0d times, expected 2", irq_rises));
  if (tsh_tb_top.u_sb.frames_completed() != 6) begin
    tb_fail($sformatf("%0d of 6 frames completed", tsh_tb_top.u_sb.frames_completed()));
  end
  read(REG_ERROR, seen);
  if (seen != 32'(1) << ERROR_WRITE) tb_fail($sformatf("ERROR reads 0x%08h", seen));
  read(REG_IRQ_STATUS, seen);
  if (seen != (32'(1) << IRQ_MEMORY_ERROR | 32'(1) << IRQ_FRAME_DONE)) begin
    tb_fail($sformatf("IRQ_STATUS reads 0x%08h", seen));
  end

  // every refused beat was offered once per frame that writes its range
  foreach (write_error_lo[k]) begin
    int most;
    most = tsh_tb_top.u_ddr.refused_max(write_error_lo[k], write_error_hi[k]);
    if (most != write_error_frames[k]) begin
      tb_fail($sformatf(
              "a beat in [0x%0h, 0x%0h) was refused %0d times, %0d frames write it",
              write_error_lo[k],
              write_error_hi[k],
              most,
              write_error_frames[k]
              ));
    end
  end
  $display("measure write errors: %0d bursts refused, %0d error responses, irq rose %0d times",
           tsh_tb_top.u_ddr.refused_bursts, tsh_tb_top.u_ddr.error_responses, irq_rises);
endtask

// A write stall at the 1080p480 raster that begins with the first decimated
// luma beat of a line group, the worst phase for the decimated luma queue.
// The list gives the stall length, and +OVER marks a stall longer than the
// block absorbs.
int stall_length;
int stall_line;
bit stall_over;
int stall_queue_max;
longint stall_room_low;
longint stall_ready_low_cycle;
int stall_ready_low_line;

task automatic stall_monitor();
  forever begin
    @(posedge clk);
    if (!rst_n) continue;
    if (int'(tsh_tb_top.u_dut.u_ingress.u_dec_writer.sample_count) > stall_queue_max) begin
      stall_queue_max = int'(tsh_tb_top.u_dut.u_ingress.u_dec_writer.sample_count);
    end
    if (tsh_tb_top.u_src.in_frame) begin
      if (!tsh_tb_top.u_dut.u_ingress.u_dec_writer.room) stall_room_low++;
      if (!tsh_tb_top.s_axis_tready && stall_ready_low_cycle < 0) begin
        stall_ready_low_cycle = longint'(cycle);
        stall_ready_low_line  = tsh_tb_top.u_src.frame_line;
      end
    end
  end
endtask

task automatic test_write_stall();
  int height;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 1080;
  if (!$value$plusargs("STALL_LINE=%d", stall_line)) stall_line = 515;
  stall_over = $test$plusargs("OVER");
  if (!$value$plusargs("STALL_CYCLES=%d", stall_length)) begin
    tb_fail("write_stall needs +STALL_CYCLES");
  end
  stall_queue_max = 0;
  stall_room_low = 0;
  stall_ready_low_cycle = -1;
  stall_ready_low_line = -1;
  configure(1920, height, 1'b1);
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RASTER;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_ddr.read_latency = 128;
  drain_cycles = 1_000_000;
  fork
    stall_monitor();
  join_none
  send(textured(0, 4, 2, 32));
  wait_line(0, stall_line);
  do @(negedge clk); while (!tsh_tb_top.u_dut.u_ingress.u_dec_writer.sample_push);

  // ready is registered in the model, so it is low for exactly the clocks counted here
  tsh_tb_top.u_ddr.aw_ready_percent = 0;
  tsh_tb_top.u_ddr.w_ready_percent  = 0;
  repeat (stall_length) @(negedge clk);
  tsh_tb_top.u_ddr.aw_ready_percent = 100;
  tsh_tb_top.u_ddr.w_ready_percent  = 100;
endtask

task automatic check_write_stall();
  $display(
      "measure write stall: %0d clocks from line %0d, at most %0d of %0d decimated luma beats queued, room low %0d clocks",
      stall_length, stall_line, stall_queue_max,
      tsh_tb_top.u_dut.u_ingress.u_dec_writer.SAMPLE_DEPTH, stall_room_low);
  $display(
      "measure write stall: s_axis_tready low %0d clocks with a beat offered, %0d clocks in all, first at line %0d, line buffer at most %0d of %0d slots",
      tsh_tb_top.u_src.frame_stall[0], tsh_tb_top.u_src.frame_ready_low[0], stall_ready_low_line,
      tsh_tb_top.lb_held_max, lb_capacity());
  // a longer stall may hold the input off, and the scoreboard and memory checks still apply
  if (!stall_over && tsh_tb_top.u_src.frame_ready_low[0] != 0) begin
    tb_fail($sformatf(
            "s_axis_tready low for %0d clocks, first at line %0d, with a %0d-clock write stall",
            tsh_tb_top.u_src.frame_ready_low[0],
            stall_ready_low_line,
            stall_length
            ));
  end
endtask

// FFT engine occupancy per frame at a full raster, 1080p480 by default and 2160p120 with +WIDTH
// and +HEIGHT, the blanking scaled as 45 lines in 1,125
int fft_frames;
int fft_blank;

task automatic test_fft_busy();
  int width;
  int height;
  if (!$value$plusargs("WIDTH=%d", width)) width = 1920;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 1080;
  if (!$value$plusargs("FRAMES=%d", fft_frames)) fft_frames = 3;
  fft_blank = (height * 45) / 1080;
  configure(width, height, 1'b1);
  scaled_raster(width, fft_blank);
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_sink.record = 1'b0;
  tsh_tb_top.u_ddr.read_latency = 128;
  drain_cycles = 1_000_000;
  for (int k = 0; k < fft_frames; k++) send(textured(k, 4, 2, 32));
endtask

// a window is busy from its first sample to its last phase-plane point, and the next window's
// load overlaps the inverse row pass, so the busy clocks of a frame are the union of its windows
task automatic check_fft_busy();
  int windows;
  real line_period;
  real frame_clocks;
  windows = (frame_width / WINDOW_PIXELS) * (frame_height / WINDOW_PIXELS);
  line_period = real'(tsh_tb_top.u_src.line_period_num) / real'(tsh_tb_top.u_src.line_period_den);
  frame_clocks = real'(frame_height + fft_blank) * line_period;
  $display("measure fft: %0d windows started, %0d finished, %0d per frame, %0d clocks out held",
           fft_window_first.size(), fft_window_done.size(), windows, fft_out_held);
  if (fft_window_first.size() != windows * fft_frames ||
      fft_window_done.size() != windows * fft_frames) begin
    tb_fail($sformatf(
            "%0d windows started and %0d finished, %0d frames of %0d windows expected",
            fft_window_first.size(),
            fft_window_done.size(),
            fft_frames,
            windows
            ));
  end
  for (int frame = 0; frame < fft_frames; frame++) begin
    longint busy;
    longint covered;
    longint longest;
    longint input_end;
    int first;
    int last;
    real share;
    busy = 0;
    covered = 0;
    longest = 0;
    first = frame * windows;
    last = first + windows - 1;
    for (int w = first; w <= last; w++) begin
      longint start;
      longint stop;
      start = fft_window_first[w];
      stop  = fft_window_done[w] + 1;
      if (stop - start > longest) longest = stop - start;
      if (start < covered) start = covered;
      if (stop > start) busy += stop - start;
      if (stop > covered) covered = stop;
    end
    share = 100.0 * real'(busy) / frame_clocks;
    input_end = tsh_tb_top.u_src.frame_end_cycle[frame];
    $display(
        "measure fft frame %0d: %0d windows busy %0d of %0.0f clocks (%0.1f%%), margin %0.0f clocks, %0.0f clocks per window, longest %0d, last window done %0d clocks after the input frame",
        frame, windows, busy, frame_clocks, share, frame_clocks - real'(busy),
        real'(busy) / real'(windows), longest, fft_window_done[last] - input_end);
    if (real'(busy) > frame_clocks) begin
      tb_fail($sformatf(
              "the FFT engine is busy %0d clocks in frame %0d, which lasts %0.0f clocks",
              busy,
              frame,
              frame_clocks
              ));
    end
  end
endtask

// status registers read at random times while frames stream, and ERROR and IRQ_STATUS cleared
// under traffic with random strobes
localparam int STATUS_CLEAR_FRAMES = 6;

longint status_error_lo;
int status_partial_clears = 0;
int status_bits_cleared = 0;

task automatic poll_random(input int gap_max);
  logic [11:0] every[$];
  every = '{
      REG_STATUS,
      REG_ERROR,
      REG_IRQ_STATUS,
      REG_FRAME_IN,
      REG_FRAME_OUT,
      REG_SCENE_CUTS,
      REG_CONFIDENCE,
      REG_PEAK_LATE,
      REG_HIST + 12'(4 * urandom_between(0, 255)),
      REG_HIST + 12'(4 * urandom_between(0, 255)),
      REG_HIST + 12'(4 * urandom_between(0, 255))
  };
  polling = 1'b1;
  while (polling) begin
    logic [31:0] data;
    traffic_read(every[$urandom%every.size()], data);
    tick(urandom_between(0, gap_max));
  end
endtask

function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
  logic [31:0] mask;
  for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
  return mask;
endfunction

// a bit outside the strobed bytes never clears, and a strobed bit reads clear after the write
// or after a second full clear, unless memory responses can set it again at any clock
task automatic clear_under_traffic(input logic [11:0] addr);
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] last_value;
  logic [31:0] kept;
  logic [31:0] recurring;
  logic [ 3:0] strb;
  string name;
  name = addr == REG_ERROR ? "ERROR" : "IRQ_STATUS";
  recurring = addr == REG_ERROR ? 32'h0000_0170 : 32'(1) << IRQ_MEMORY_ERROR;
  strb = 4'($urandom);
  read(addr, old_value);
  write(addr, 32'hFFFF_FFFF, strb);
  read(addr, new_value);
  status_partial_clears++;
  kept = old_value & ~strobe_mask(strb);
  if ((kept & ~new_value) != 0) begin
    tb_fail($sformatf(
            "%s 0x%03h after a clear with strobes %04b under traffic, was 0x%03h",
            name,
            new_value,
            strb,
            old_value
            ));
  end
  status_bits_cleared += $countones(old_value & strobe_mask(strb) & ~new_value);
  if ((old_value & new_value & strobe_mask(strb) & ~recurring) == 0) return;
  write(addr, 32'hFFFF_FFFF);
  read(addr, last_value);
  if ((old_value & new_value & last_value & strobe_mask(strb) & ~recurring) != 0) begin
    tb_fail($sformatf(
            "%s bits 0x%03h still set after two clears under traffic",
            name,
            old_value & new_value & last_value & ~recurring
            ));
  end
endtask

task automatic test_status_random();
  tsh_frame frame;
  configure(256, 128, 1'b1);
  random_traffic();
  busy_memory();

  // two tile rows of buffer 0 fail, so that frames 1 and 4 lose more lines than the error table holds
  status_error_lo = ref_base[0] + 4 * 8192;
  tsh_tb_top.u_ddr.add_read_error(status_error_lo, status_error_lo + 2 * 8192, AXI_RESP_SLVERR);
  fork
    poll_random(120);
  join_none
  for (int k = 0; k < STATUS_CLEAR_FRAMES; k++) begin
    frame = textured(k);
    if (k == 2) frame.set_line(30, 12);
    if (k == 3) frame.extend(8);
    if (k == 4) frame.truncate(90);
    send(frame);
  end
  while (tsh_tb_top.u_sb.frames_completed() < STATUS_CLEAR_FRAMES) begin
    tick(urandom_between(200, 3000));
    clear_under_traffic(($urandom % 2) ? REG_ERROR : REG_IRQ_STATUS);
  end

  // a full clear at a quiet point, so that the model and the block agree again
  drain();
  wait_memory_quiet();
  write(REG_ERROR, 32'hFFFF_FFFF);
  write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
  check_registers();
  for (int k = STATUS_CLEAR_FRAMES; k < STATUS_CLEAR_FRAMES + 3; k++) send(textured(k));
endtask

task automatic check_status_random();
  logic [31:0] seen;
  read(REG_ERROR, seen);
  $display(
      "measure status: %0d reads under traffic, %0d clears with random strobes, %0d bits cleared, ERROR 0x%03h at the end",
      status_reads.size(), status_partial_clears, status_bits_cleared, seen);
  if (status_bits_cleared == 0) tb_fail("no status bit was cleared under traffic");
endtask

task automatic run_test(input string name);
  case (name)
    "en_clear": test_en_clear();
    "first_frame_layout": test_first_frame_layout();
    "restart_layout": test_restart_layout();
    "bypass": test_bypass();
    "filter_pan": test_filter_pan();
    "band_pan": test_band_pan();
    "tracked_player": test_tracked_player();
    "static_pan": test_static_pan();
    "flat_still": test_flat_still();
    "strength_pan": test_strength_pan();
    "short_lines": test_short_lines();
    "long_lines": test_long_lines();
    "truncated_long": test_truncated_long();
    "reg_midframe": test_reg_midframe();
    "base_midframe": test_base_midframe();
    "ctrl_toggle": test_ctrl_toggle();
    "reset_traffic": test_reset_traffic();
    "throughput": test_throughput();
    "read_error": test_read_error();
    "scene_cut": test_scene_cut();
    "fast_pan": test_fast_pan();
    "objects": test_objects();
    "wide_objects": test_wide_objects();
    "short_frames": test_short_frames();
    "registers": test_registers();
    "random": test_random();
    "write_error": test_write_error();
    "pan": test_pan();
    "fallback": test_fallback();
    "traffic": test_traffic();
    "pan_restart": test_pan_restart();
    "histogram": test_histogram();
    "cut_errors": test_cut_errors();
    "hist_sigma": test_hist_sigma();
    "narrow": test_narrow();
    "peak_late": test_peak_late();
    "aux_errors": test_aux_errors();
    "status_traffic": test_status_traffic();
    "write_stall": test_write_stall();
    "fft_busy": test_fft_busy();
    "status_random": test_status_random();
    "stats_pan": test_stats_pan();
    "hist_lut": test_hist_lut();
    "back_to_back": test_back_to_back();
    "pan_reads": test_pan_reads();
    "short_relayout": test_short_relayout();
    "done_latency": test_done_latency();
    "halfpel_pan": test_halfpel_pan();
    "halfpel_vectors": test_halfpel_vectors();
    "texture_pan": test_texture_pan();
    "texture_cut": test_texture_cut();
    "occlusion": test_occlusion();
    "stall_pan": test_stall_pan();
    "short_long_pan": test_short_long_pan();
    default: tb_fail($sformatf("no test named %s", name));
  endcase
endtask

task automatic check_test(input string name);
  case (name)
    "en_clear": check_en_clear();
    "first_frame_layout": check_last_restarted_frame(1);
    "restart_layout": check_last_restarted_frame(3);
    "truncated_long": check_truncated_long();
    "throughput": check_throughput();
    "registers": check_registers_after();
    "write_error": check_write_error();
    "filter_pan": check_filter_pan();
    "band_pan": check_band_pan();
    "tracked_player": check_tracked_player();
    "static_pan": check_static_pan();
    "flat_still": check_flat_still();
    "strength_pan": check_strength_pan();
    "pan": check_pan();
    "fallback": check_fallback();
    "read_error": check_read_error();
    "traffic": check_traffic();
    "scene_cut": check_scene_cut();
    "pan_restart": check_pan_restart();
    "histogram": check_histogram();
    "cut_errors": check_cut_errors();
    "hist_sigma": check_hist_sigma();
    "narrow": check_narrow();
    "peak_late": check_peak_late();
    "aux_errors": check_aux_errors();
    "write_stall": check_write_stall();
    "fft_busy": check_fft_busy();
    "status_random": check_status_random();
    "stats_pan": check_stats_pan();
    "hist_lut": check_hist_lut();
    "back_to_back": check_back_to_back();
    "pan_reads": check_pan_reads();
    "short_relayout": check_short_relayout();
    "done_latency": check_done_latency();
    "halfpel_pan": check_halfpel_pan();
    "halfpel_vectors": check_halfpel_vectors();
    "texture_pan": check_texture_pan();
    "texture_cut": check_texture_cut();
    "occlusion": check_occlusion();
    "stall_pan": check_stall_pan();
    "short_long_pan": report_row_edge_writes();
    default: ;
  endcase
endtask

// The histogram scene with a NOISE_LUT that changes at every commit. Even frames get a sigma
// under which no block is flat, odd frames one under which every block is, so each frame's
// counts show which frame's LUT the statistics unit used.
localparam int HIST_LUT_FRAMES = 6;
localparam int HIST_LUT_LOW_SIGMA = 8;

function automatic int hist_lut_sigma(input int frame);
  return frame % 2 == 1 ? 16 * hist_sigma : HIST_LUT_LOW_SIGMA;
endfunction

task automatic write_hist_lut(input int frame);
  for (int k = 0; k < NOISE_LUT_ENTRIES; k++)
    write(REG_NOISE_LUT + 12'(4 * k), 32'(hist_lut_sigma(frame)));
endtask

task automatic test_hist_lut();
  hist_sigma = 6;
  configure(256, 128, 1'b1);
  write(REG_STRENGTH, 32'h0040_8080);
  write(REG_MOTION, 32'h0020_FF40);
  write_hist_lut(0);
  random_traffic();
  busy_memory();
  poll_list = '{REG_HIST + 12'(4 * hist_expected_entry())};
  start_polling();

  // each LUT is written while the frame before it is in progress
  for (int k = 0; k < HIST_LUT_FRAMES; k++) begin
    tsh_frame frame;
    if (k > 0) begin
      wait_line(k - 1, 64);
      write_hist_lut(k);
    end
    frame = new(frame_width, frame_height);
    frame.pattern = PATTERN_FLAT;
    frame.flat_luma = HIST_LUMA;
    frame.noise = hist_sigma;
    frame.noise_seed = hash32(seed, k, 29);
    send(frame);
  end
endtask

task automatic check_hist_lut();
  int blocks;
  int expected_entry;
  int last;
  int filled;
  logic [31:0] seen;
  blocks = (frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT);
  expected_entry = hist_expected_entry();
  filled = 0;

  // the model must show the pattern that the test relies on
  for (int p = 0; p < tsh_model_publications(); p++) begin
    int frame;
    int total;
    int count;
    frame = tsh_model_published_frame(p);
    if (frame < 0) continue;
    total = 0;
    for (int entry = 0; entry < 256; entry++)
      total += int'(tsh_model_published(p, int'(REG_HIST) + 4 * entry));
    count = int'(tsh_model_published(p, int'(REG_HIST) + 4 * expected_entry));
    $display("measure histogram: frame %0d sigma %0d, %0d blocks counted, %0d at entry %0d",
             frame, hist_lut_sigma(frame), total, count, expected_entry);
    if (frame % 2 == 0 && total != 0)
      tb_fail($sformatf("the model counts %0d flat blocks in frame %0d", total, frame));
    if (frame % 2 == 1 && count >= blocks / 2) filled++;
  end
  last = tsh_model_publications() - 1;
  if (tsh_model_published_frame(last) != HIST_LUT_FRAMES - 1)
    tb_fail($sformatf("the last publication is frame %0d", tsh_model_published_frame(last)));
  if (filled < 2)
    tb_fail($sformatf("only %0d odd frames fill entry %0d", filled, expected_entry));

  read(REG_HIST + 12'(4 * expected_entry), seen);
  if (seen != tsh_model_published(last, int'(REG_HIST) + 4 * expected_entry))
    tb_fail($sformatf("HIST entry %0d reads %0d", expected_entry, seen));
endtask

// Input faster than the rate rule, on the (+8, +4) pixel pan of the traffic tests. The pan is
// beyond the reach of the refinement from the zero vector, so the first vectors come from peaks.
localparam int RATE_PAN_X2 = 16;
localparam int RATE_PAN_Y2 = 8;

int rate_frames;

// held-off clocks printed as each input frame ends, so a run that fails later still shows them
task automatic report_frames();
  fork
    begin
      for (int k = 0;; k++) begin
        while (tsh_tb_top.u_src.frame_end_cycle.size() <= k) tick();
        $display(
            "measure frame %0d: input %0d clocks, %0d clocks held off with a beat offered, tready low %0d clocks",
            k, tsh_tb_top.u_src.frame_end_cycle[k] - tsh_tb_top.u_src.frame_start_cycle[k],
            tsh_tb_top.u_src.frame_stall[k], tsh_tb_top.u_src.frame_ready_low[k]);
      end
    end
  join_none
endtask

// spectrum writes at the AXI port, counted in whole windows per slot and window
localparam int SPECTRUM_WINDOW_BYTES = 4096;
localparam int SPECTRUM_ROW_BYTES = 131072;
localparam int SPECTRUM_ROWS = 1 << WINDOW_ROW_BITS;
localparam int SPECTRUM_COLUMNS = 1 << WINDOW_COL_BITS;
localparam int SPECTRUM_KEYS = 2 * SPECTRUM_ROWS * SPECTRUM_COLUMNS;

bit spectrum_watch = 1'b0;
longint spectrum_bytes[SPECTRUM_KEYS];
longint spectrum_done[SPECTRUM_KEYS][$];

function automatic int spectrum_key(input int slot, input int wx, input int wy);
  return (slot * SPECTRUM_ROWS + wy) * SPECTRUM_COLUMNS + wx;
endfunction

always @(posedge clk) begin
  if (spectrum_watch && rst_n && tsh_tb_top.m_axi_awvalid && tsh_tb_top.m_axi_awready &&
      longint'(tsh_tb_top.m_axi_awaddr) >= SPEC_AREA &&
      longint'(tsh_tb_top.m_axi_awaddr) < SPEC_AREA + 2 * longint'(SPEC_SLOT_BYTES)) begin
    longint offset;
    int slot;
    int key;
    longint earlier;
    offset = longint'(tsh_tb_top.m_axi_awaddr) - SPEC_AREA;
    slot = int'(offset / longint'(SPEC_SLOT_BYTES));
    offset = offset % longint'(SPEC_SLOT_BYTES);
    key = spectrum_key(slot, int'((offset % SPECTRUM_ROW_BYTES) / SPECTRUM_WINDOW_BYTES),
                       int'(offset / SPECTRUM_ROW_BYTES));
    earlier = spectrum_bytes[key];
    spectrum_bytes[key] += (longint'(tsh_tb_top.m_axi_awlen) + 1) * AXI_BEAT_BYTES;
    if (spectrum_bytes[key] / SPECTRUM_WINDOW_BYTES != earlier / SPECTRUM_WINDOW_BYTES)
      spectrum_done[key].push_back(longint'(cycle));
  end
end

// Decimated luma at the AXI port, per 32-byte beat. A frame's correlation must read its windows
// before the frame two later writes the same slot, or it would correlate the newer luma.
localparam int DEC_WATCH_BEATS = 2 * int'(DEC_SLOT_BYTES) / AXI_BEAT_BYTES;

bit dec_watch = 1'b0;
int dec_beat_writes[DEC_WATCH_BEATS];
int dec_beat_read_at[DEC_WATCH_BEATS];

function automatic bit dec_address(input logic [AXI_ADDR_BITS-1:0] addr);
  return longint'(addr) >= DEC_AREA && longint'(addr) < DEC_AREA + 2 * longint'(DEC_SLOT_BYTES);
endfunction

function automatic string dec_place(input int beat);
  longint offset;
  offset = longint'(beat) * AXI_BEAT_BYTES % longint'(DEC_SLOT_BYTES);
  return $sformatf("DEC slot %0d window (%0d, %0d) row %0d", beat * AXI_BEAT_BYTES / int'(DEC_SLOT_BYTES),
                   (offset % DEC_WINDOW_ROW_PITCH) / DEC_WINDOW_BYTES, offset / DEC_WINDOW_ROW_PITCH,
                   (offset % DEC_WINDOW_BYTES) / DEC_ROW_BYTES);
endfunction

always @(posedge clk) begin
  if (dec_watch && rst_n && tsh_tb_top.m_axi_awvalid && tsh_tb_top.m_axi_awready &&
      dec_address(tsh_tb_top.m_axi_awaddr)) begin
    int first;
    first = int'((longint'(tsh_tb_top.m_axi_awaddr) - DEC_AREA) / AXI_BEAT_BYTES);
    for (int beat = first; beat <= first + int'(tsh_tb_top.m_axi_awlen); beat++) begin
      if (dec_beat_writes[beat] != dec_beat_read_at[beat]) begin
        tb_fail($sformatf(
                "input frame %0d writes %s at clock %0d before any read of what frame %0d wrote there",
                tsh_tb_top.u_sb.frames_in - 1,
                dec_place(
                    beat
                ),
                cycle,
                tsh_tb_top.u_sb.frames_in - 3
                ));
      end
      dec_beat_writes[beat]++;
    end
  end
  if (dec_watch && rst_n && tsh_tb_top.m_axi_arvalid && tsh_tb_top.m_axi_arready &&
      dec_address(tsh_tb_top.m_axi_araddr)) begin
    int first;
    first = int'((longint'(tsh_tb_top.m_axi_araddr) - DEC_AREA) / AXI_BEAT_BYTES);
    for (int beat = first; beat <= first + int'(tsh_tb_top.m_axi_arlen); beat++)
      dec_beat_read_at[beat] = dec_beat_writes[beat];
  end
end

// Every frame with EN set stores the spectrum of each of its windows, and a slot is written by
// every second frame, so the n-th window written in slot s belongs to frame 2n + s.
function automatic void report_spectra(input int frames, output int short_total,
                                       output int first_short);
  int windows_x;
  int windows_y;
  windows_x   = frame_width / WINDOW_PIXELS;
  windows_y   = frame_height / WINDOW_PIXELS;
  first_short = -1;
  short_total = 0;
  for (int f = 0; f < frames; f++) begin
    int written;
    longint last_done;
    written   = 0;
    last_done = 0;
    for (int wy = 0; wy < windows_y; wy++) begin
      for (int wx = 0; wx < windows_x; wx++) begin
        int key;
        key = spectrum_key(f % 2, wx, wy);
        if (spectrum_done[key].size() > f / 2) begin
          written++;
          if (spectrum_done[key][f/2] > last_done) last_done = spectrum_done[key][f/2];
        end
      end
    end
    $display(
        "measure spectra frame %0d: %0d of %0d windows written, the last %0d clocks after the input frame ended",
        f, written, windows_x * windows_y, last_done - tsh_tb_top.u_src.frame_end_cycle[f]);
    if (written < windows_x * windows_y) begin
      short_total += windows_x * windows_y - written;
      if (first_short < 0) first_short = f;
    end
  end
  for (int slot = 0; slot < 2; slot++) begin
    for (int wy = 0; wy < windows_y; wy++) begin
      for (int wx = 0; wx < windows_x; wx++) begin
        int expected;
        int key;
        expected = (frames - slot + 1) / 2;
        key = spectrum_key(slot, wx, wy);
        if (spectrum_done[key].size() != expected) begin
          $display("measure spectra slot %0d window (%0d, %0d): %0d writes for %0d frames", slot,
                   wx, wy, spectrum_done[key].size(), expected);
        end
      end
    end
  end
endfunction

task automatic check_spectra(input int frames);
  int first_short;
  int short_total;
  report_spectra(frames, short_total, first_short);

  // counts alone place a missing window at the last frame of its slot, so the frame named is
  // the first that the counts can blame
  if (short_total > 0) begin
    tb_fail($sformatf(
            "%0d window spectra of %0d frames were never written, the first missing from frame %0d by the counts per slot",
            short_total,
            frames,
            first_short
            ));
  end
endtask

// a run that fails before its checks still shows how far the spectra and the searches got
final begin
  if (spectrum_watch && test_failed) begin
    int short_total;
    int first_short;
    string kinds;
    kinds = "";
    for (int k = 0; k < tsh_tb_top.u_src.frame_end_cycle.size(); k++)
      kinds = {kinds, tsh_model_commit_searched(k) == 1 ? "s" : "r"};
    $display("measure searched frames: %s (s searched, r restarted or not committed)", kinds);
    report_spectra(tsh_tb_top.u_src.frame_end_cycle.size(), short_total, first_short);
  end
end

// every frame leaves whole, exactly once
task automatic check_frames_whole(input int frames);
  longint beats;
  beats = longint'(frame_width / BEAT_PIXELS) * frame_height;
  if (tsh_tb_top.u_sink.frames_received != frames) begin
    tb_fail($sformatf(
            "%0d frames left m_axis, %0d were sent", tsh_tb_top.u_sink.frames_received, frames));
  end
  for (int k = 0; k < frames; k++) begin
    if (tsh_tb_top.u_sink.frame_beats[k] != beats) begin
      tb_fail($sformatf(
              "output frame %0d has %0d beats, the input frame %0d",
              k,
              tsh_tb_top.u_sink.frame_beats[k],
              beats
              ));
    end
  end
endtask

// frames of 1920 pixels back to back at one beat a clock, no output backpressure
task automatic test_back_to_back();
  int width;
  int height;
  if (!$value$plusargs("WIDTH=%d", width)) width = 1920;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 256;
  if (!$value$plusargs("FRAMES=%d", rate_frames)) rate_frames = 30;
  configure(width, height, 1'b1);
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_BACK_TO_BACK;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_sink.record = 1'b0;
  tsh_tb_top.u_ddr.read_latency = 128;
  tsh_tb_top.u_ddr.measuring = 1'b1;
  drain_cycles = 1_000_000;
  foreach (spectrum_bytes[k]) spectrum_bytes[k] = 0;
  foreach (dec_beat_writes[k]) begin
    dec_beat_writes[k]  = 0;
    dec_beat_read_at[k] = 0;
  end
  spectrum_watch = 1'b1;
  dec_watch = 1'b1;
  report_frames();
  for (int k = 0; k < rate_frames; k++) send(panned(k, RATE_PAN_X2, RATE_PAN_Y2, 32));
endtask

task automatic check_back_to_back();
  logic [31:0] seen;
  logic [31:0] cuts;
  longint held;
  int searched;
  int late;
  held = 0;
  searched = 0;
  late = 0;
  for (int k = 0; k < rate_frames; k++) begin
    held += tsh_tb_top.u_src.frame_stall[k];
    searched += int'(tsh_model_commit_searched(k) == 1);
  end
  check_frames_whole(rate_frames);
  check_spectra(rate_frames);

  // the model's late windows of each frame against the monitor's own count
  for (int p = 0; p < tsh_model_publications(); p++) begin
    int frame;
    int model_late;
    int seen_late;
    frame = tsh_model_published_frame(p);
    if (frame < 0) continue;
    model_late = int'(tsh_model_published(p, int'(REG_PEAK_LATE)));
    seen_late = tsh_tb_top.u_peaks.late_of(frame);
    $display(
        "measure peaks frame %0d: %0d requests, %0d not ready, %0d windows late, model PEAK_LATE %0d",
        frame, tsh_tb_top.u_peaks.requests_of(frame), tsh_tb_top.u_peaks.not_ready_of(frame),
        seen_late, model_late);
    late += model_late;
    if (model_late != seen_late) begin
      tb_fail($sformatf(
              "frame %0d: the model counts %0d late windows, the peak table answers give %0d",
              frame,
              model_late,
              seen_late
              ));
    end
  end

  read(REG_ERROR, seen);
  read(REG_SCENE_CUTS, cuts);
  $display(
      "measure back to back: %0d x %0d, %0d frames, %0d searched, %0d scene cuts, input held off %0d clocks, %0d late windows, ERROR 0x%03h",
      frame_width, frame_height, rate_frames, searched, cuts, held, late, seen);
  $display("measure vectors: %0.1f%% of the blocks of frame %0d within half a pixel of (%0d, %0d)",
           vector_share(vec_slot(rate_frames), RATE_PAN_X2, RATE_PAN_Y2), rate_frames - 1,
           RATE_PAN_X2, RATE_PAN_Y2);
  $display("measure reads: %0d bursts, at most %0d in flight, %0.2f in flight on average",
           tsh_tb_top.u_ddr.reads_accepted, tsh_tb_top.u_ddr.reads_in_flight_max,
           real'(tsh_tb_top.u_ddr.measured_in_flight_sum) / real'(tsh_tb_top.u_ddr.measured_cycles));

  // the hold-off sets no ERROR bit, and late windows set PEAK_LATE by the rules of the peaks
  if ((seen & ~(32'(1) << ERROR_PEAK_LATE)) != 0)
    tb_fail($sformatf("ERROR reads 0x%03h with frames back to back", seen));
  if (seen[ERROR_PEAK_LATE] != (late != 0)) begin
    tb_fail($sformatf("ERROR reads 0x%03h with %0d late windows", seen, late));
  end
endtask

// A (+8, +4) pixel pan at the 1080p480 line period and blanking scaled to the width. The min
// build takes lines of at most 640 pixels, which have the same 39.5 clocks per block.
int pan_reads_frames;

task automatic test_pan_reads();
  int width;
  int height;
  if (!$value$plusargs("WIDTH=%d", width)) width = MAX_LINE_WIDTH < 1920 ? MAX_LINE_WIDTH : 1920;
  if (!$value$plusargs("HEIGHT=%d", height)) height = 1080;
  if (!$value$plusargs("FRAMES=%d", pan_reads_frames)) pan_reads_frames = 3;
  configure(width, height, 1'b1);
  scaled_raster(width, (height * 45) / 1080);
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_sink.record = 1'b0;
  tsh_tb_top.u_ddr.read_latency = 128;
  tsh_tb_top.u_ddr.measuring = 1'b1;
  drain_cycles = 1_000_000;
  report_frames();
  for (int k = 0; k < pan_reads_frames; k++) send(panned(k, 16, 8, 32));
endtask

task automatic check_pan_reads();
  logic [31:0] seen;
  longint held;
  held = 0;
  for (int k = 0; k < pan_reads_frames; k++) held += tsh_tb_top.u_src.frame_stall[k];
  check_frames_whole(pan_reads_frames);
  read(REG_ERROR, seen);
  $display(
      "measure pan reads: %0d x %0d at %0d reads, %0.3f frame sizes per searched frame, input held off %0d clocks, ERROR 0x%03h",
      frame_width, frame_height, MAX_OUTSTANDING_READS, reference_traffic(pan_reads_frames - 1),
      held, seen);
  $display(
      "measure reads: %0d bursts, %0d reference reads of %0.2f beats on average, at most %0d and on average %0.2f in flight",
      tsh_tb_top.u_ddr.reads_accepted, reference_reads,
      reference_reads == 0 ? 0.0 : real'(reference_read_beats) / real'(reference_reads),
      tsh_tb_top.u_ddr.reads_in_flight_max,
      real'(tsh_tb_top.u_ddr.measured_in_flight_sum) / real'(tsh_tb_top.u_ddr.measured_cycles));
  if (reference_reads == 0) tb_fail("no reference read was measured");
endtask

`include "tsh_tests_frames.svh"
