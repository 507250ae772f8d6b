// frames sent at one beat a clock, each followed by its own blanking
task automatic send_spaced(input tsh_frame frame, input int blank_clocks);
  send(frame);
  tsh_tb_top.u_src.wait_idle();
  tick(blank_clocks);
endtask

// A short frame and then a frame in another line buffer layout. The short frame ends only
// with the next start of frame, and that frame's first line waits for the short one to leave.
localparam int RELAYOUT_IDLE_CLOCKS = 2000;
localparam int RELAYOUT_REPORT_CLOCKS = 10000;

// where the input stops, reported before the watchdog ends the run
task automatic watch_hold_off();
  fork
    begin
      int frame;
      int beats;
      int held;
      frame = -1;
      beats = 0;
      held = 0;
      forever begin
        @(posedge clk);
        if (tsh_tb_top.s_axis_tvalid && tsh_tb_top.s_axis_tready) begin
          if (tsh_tb_top.s_axis_tuser) begin
            frame++;
            beats = 0;
          end
          beats++;
        end
        if (tsh_tb_top.s_axis_tvalid && !tsh_tb_top.s_axis_tready) held++;
        else held = 0;
        if (held == RELAYOUT_REPORT_CLOCKS) begin
          $display("measure hold-off: s_axis_tready low for %0d clocks after beat %0d of frame %0d",
                   held, beats, frame);
        end
      end
    end
  join_none
endtask

task automatic test_short_relayout();
  tsh_frame frame;
  int first_width;
  int second_width;
  int short_lines;
  int lead;
  if (!$value$plusargs("FIRST_WIDTH=%d", first_width)) first_width = 1920;
  if (!$value$plusargs("SECOND_WIDTH=%d", second_width)) second_width = 480;
  if (!$value$plusargs("SHORT_LINES=%d", short_lines)) short_lines = 7;
  if (!$value$plusargs("LEAD=%d", lead)) lead = 0;
  configure(first_width, 128, 1'b0);
  watch_hold_off();
  for (int k = 0; k < lead; k++) send(textured(k));
  frame = textured(lead);
  frame.truncate(short_lines);
  send(frame);

  // new format once the short frame has committed, then the input idles
  while (tsh_tb_top.u_sb.frames_in < lead + 1) tick();
  set_format(second_width, 128);
  tsh_tb_top.u_src.wait_idle();
  tick(RELAYOUT_IDLE_CLOCKS);

  send(textured(lead + 1));
  send(textured(lead + 2));
endtask

task automatic check_short_relayout();
  foreach (tsh_tb_top.u_src.frame_stall[k]) begin
    $display("measure frame %0d: input held off %0d clocks, %0d of them on its first beat", k,
             tsh_tb_top.u_src.frame_stall[k], tsh_tb_top.u_src.frame_sof_wait[k]);
  end
endtask

// FRAME_DONE and FRAME_OUT against the last m_axis beat of each frame, under slow writes.
// The bound of 4 clocks covers the register path from the beat to the irq line.
localparam int DONE_FRAMES = 3;
localparam int DONE_BLANK_CLOCKS = 5800;
localparam int FRAME_DONE_CLOCKS = 4;

longint done_irq_rise[$];
longint status_read_cycle[$];
logic [31:0] status_read_value[$];
longint count_read_cycle[$];
logic [31:0] count_read_value[$];

// irq edges and status reads as seen at the ports
task automatic watch_frame_done();
  fork
    begin
      bit irq_before;
      irq_before = 1'b0;
      forever begin
        @(posedge clk);
        if (rst_n && irq && !irq_before) done_irq_rise.push_back(longint'(cycle));
        irq_before = irq;
        if (tsh_tb_top.psel && tsh_tb_top.penable && tsh_tb_top.pready && !tsh_tb_top.pwrite) begin
          if (tsh_tb_top.paddr == REG_IRQ_STATUS) begin
            status_read_cycle.push_back(longint'(cycle));
            status_read_value.push_back(tsh_tb_top.prdata);
          end
          if (tsh_tb_top.paddr == REG_FRAME_OUT) begin
            count_read_cycle.push_back(longint'(cycle));
            count_read_value.push_back(tsh_tb_top.prdata);
          end
        end
      end
    end
  join_none
endtask

// FRAME_DONE is cleared as soon as it is seen, so that each frame raises irq again
task automatic poll_frame_done();
  fork
    begin
      polling = 1'b1;
      while (polling) begin
        logic [31:0] data;
        read(REG_IRQ_STATUS, data);
        if (data[IRQ_FRAME_DONE]) write(REG_IRQ_STATUS, 32'(1) << IRQ_FRAME_DONE);
        read(REG_FRAME_OUT, data);
      end
    end
  join_none
endtask

task automatic test_done_latency();
  configure(128, 128, 1'b1);
  write(REG_IRQ_ENABLE, 32'(1) << IRQ_FRAME_DONE);
  tsh_tb_top.u_ddr.aw_ready_percent = 5;
  tsh_tb_top.u_ddr.w_ready_percent = 10;
  tsh_tb_top.u_ddr.write_latency = 200;
  tsh_tb_top.u_ddr.write_jitter = 200;
  watch_frame_done();
  poll_frame_done();
  for (int k = 0; k < DONE_FRAMES; k++) send_spaced(textured(k), DONE_BLANK_CLOCKS);
endtask

// the first read sampled at or after a clock
function automatic int first_read_after(input longint reads[$], input longint from);
  foreach (reads[k]) if (reads[k] >= from) return k;
  return -1;
endfunction

task automatic check_done_latency();
  string irq_list;
  string count_list;
  bit irq_late;
  bit count_late;
  irq_list = "";
  count_list = "";
  irq_late = 1'b0;
  count_late = 1'b0;
  if (tsh_tb_top.u_sink.frame_last_cycle.size() != DONE_FRAMES) begin
    tb_fail($sformatf("%0d frames left m_axis", tsh_tb_top.u_sink.frame_last_cycle.size()));
  end
  for (int frame = 0; frame < DONE_FRAMES; frame++) begin
    longint last_beat;
    longint irq_clocks;
    longint status_clocks;
    longint count_clocks;
    int index;
    last_beat = tsh_tb_top.u_sink.frame_last_cycle[frame];
    irq_clocks = -1;
    foreach (done_irq_rise[k]) begin
      if (done_irq_rise[k] >= last_beat) begin
        irq_clocks = done_irq_rise[k] - last_beat;
        break;
      end
    end
    status_clocks = -1;
    foreach (status_read_cycle[k]) begin
      if (status_read_cycle[k] >= last_beat && status_read_value[k][IRQ_FRAME_DONE]) begin
        status_clocks = status_read_cycle[k] - last_beat;
        break;
      end
    end
    count_clocks = -1;
    foreach (count_read_cycle[k]) begin
      if (count_read_cycle[k] >= last_beat && count_read_value[k][15:0] >= 16'(frame + 1)) begin
        count_clocks = count_read_cycle[k] - last_beat;
        break;
      end
    end
    $display(
        "measure frame_done: frame %0d, irq %0d, IRQ_STATUS read %0d, FRAME_OUT read %0d clocks after its last m_axis beat, against %0d",
        frame, irq_clocks, status_clocks, count_clocks, FRAME_DONE_CLOCKS);

    // a read sampled after the bound and before the first sign of the frame is a miss
    if (irq_clocks < 0 || irq_clocks > FRAME_DONE_CLOCKS) irq_late = 1'b1;
    index = first_read_after(status_read_cycle, last_beat + FRAME_DONE_CLOCKS);
    if (status_clocks < 0 || (index >= 0 && status_read_cycle[index] < last_beat + status_clocks))
      irq_late = 1'b1;
    index = first_read_after(count_read_cycle, last_beat + FRAME_DONE_CLOCKS);
    if (count_clocks < 0 || (index >= 0 && count_read_cycle[index] < last_beat + count_clocks))
      count_late = 1'b1;
    irq_list = {irq_list, frame > 0 ? ", " : "", $sformatf("%0d", irq_clocks)};
    count_list = {count_list, frame > 0 ? ", " : "", $sformatf("%0d", count_clocks)};
  end
  if (irq_late) begin
    tb_miss($sformatf(
            "FRAME_DONE latency %s clocks from the last m_axis beat of each frame to irq, at most %0d",
            irq_list, FRAME_DONE_CLOCKS));
  end
  if (count_late) begin
    tb_miss($sformatf(
            "FRAME_OUT latency %s clocks from the last m_axis beat of each frame to its count, at most %0d",
            count_list, FRAME_DONE_CLOCKS));
  end
endtask

// Half-pel pans of a random grid at twice the resolution. A pixel is the mean of a 2 x 2
// group of grid samples, so moving the grid by (vx2, vy2) samples a frame moves the picture
// by (vx2, vy2) half pixels, the true vector.
localparam int GRID_WIDTH = 1024;
localparam int GRID_HEIGHT = 512;
localparam int GRID_SAMPLES = GRID_WIDTH * GRID_HEIGHT;
// eight filtered frames after the restarted first one, as in the other pans
localparam int GRID_FRAMES = 9;
localparam int GRID_BLANK_CLOCKS = 11000;
localparam real GRID_LUMA_SIGMA = 32.0;
localparam real GRID_CHROMA_SIGMA = 16.0;
localparam int GRID_PASSES = 2;
localparam real GRID_SCALE = 1.5;

int grid[];
int grid_vx;
int grid_vy;
int grid_frames;
int grid_cut_frame = -1;

// Picture p fills planes 3p to 3p + 2, Y, Cb and Cr, each wrapping at the grid edges. The
// [1 2 1] passes are summed and divided once at the end, so two passes are [1 4 6 4 1]/16
// and a scale of 0 gives a flat picture at 2048.
function automatic void grid_build(input int picture, input int unsigned grid_seed,
                                   input int passes, input real scale);
  int smoothed[];
  int next[];
  int divisor;
  if (grid.size() < 3 * (picture + 1) * GRID_SAMPLES)
    grid = new[3 * (picture + 1) * GRID_SAMPLES] (grid);
  smoothed = new[GRID_SAMPLES];
  next = new[GRID_SAMPLES];
  divisor = 1 << (4 * passes);
  for (int plane = 0; plane < 3; plane++) begin
    int amplitude;
    amplitude = plane == 0 ? 1000 : 500;
    for (int y = 0; y < GRID_HEIGHT; y++) begin
      for (int x = 0; x < GRID_WIDTH; x++) begin
        smoothed[y*GRID_WIDTH+x] =
            int'(hash32(grid_seed + plane, x, y) % (2 * amplitude + 1)) - amplitude;
      end
    end

    // passes along x, then along y
    for (int pass = 0; pass < 2 * passes; pass++) begin
      for (int y = 0; y < GRID_HEIGHT; y++) begin
        for (int x = 0; x < GRID_WIDTH; x++) begin
          int previous;
          int following;
          if (pass < passes) begin
            previous = y * GRID_WIDTH + ((x - 1) & (GRID_WIDTH - 1));
            following = y * GRID_WIDTH + ((x + 1) & (GRID_WIDTH - 1));
          end else begin
            previous = ((y - 1) & (GRID_HEIGHT - 1)) * GRID_WIDTH + x;
            following = ((y + 1) & (GRID_HEIGHT - 1)) * GRID_WIDTH + x;
          end
          next[y*GRID_WIDTH+x] =
              smoothed[previous] + 2 * smoothed[y*GRID_WIDTH+x] + smoothed[following];
        end
      end
      smoothed = next;
    end
    for (int k = 0; k < GRID_SAMPLES; k++) begin
      grid[(3*picture+plane)*GRID_SAMPLES+k] =
          clamp_code(2048 + int'(scale * real'(smoothed[k]) / real'(divisor)));
    end
  end
endfunction

// luma standard deviation of the pixels that the picture gives at rest
function automatic real grid_deviation(input int picture);
  real sum;
  real squares;
  int pixels;
  sum = 0.0;
  squares = 0.0;
  pixels = GRID_SAMPLES / 4;
  for (int y = 0; y < GRID_HEIGHT; y += 2) begin
    for (int x = 0; x < GRID_WIDTH; x += 2) begin
      int at;
      int luma;
      at = 3 * picture * GRID_SAMPLES + y * GRID_WIDTH + x;
      luma = (grid[at] + grid[at+1] + grid[at+GRID_WIDTH] + grid[at+GRID_WIDTH+1] + 2) / 4;
      sum += real'(luma);
      squares += real'(luma) * real'(luma);
    end
  end
  sum /= real'(pixels);
  return $sqrt(squares / real'(pixels) - sum * sum);
endfunction

// picture p from +SMOOTH and +SCALE, each name prefixed
task automatic grid_picture(input int picture, input int unsigned grid_seed, input string name);
  int passes;
  real scale;
  if (!$value$plusargs({name, "SMOOTH=%d"}, passes)) passes = GRID_PASSES;
  if (!$value$plusargs({name, "SCALE=%f"}, scale)) scale = GRID_SCALE;
  if (passes < 0 || passes > 2) tb_fail($sformatf("+%sSMOOTH=%0d, not 0, 1 or 2", name, passes));
  grid_build(picture, grid_seed, passes, scale);
  $display("measure texture %0d: %0d passes, scale %0.3f, luma standard deviation %0.1f codes",
           picture, passes, scale, grid_deviation(picture));
endtask

task automatic grid_arguments(input int frames);
  if (!$value$plusargs("VX=%d", grid_vx)) grid_vx = 7;
  if (!$value$plusargs("VY=%d", grid_vy)) grid_vy = 1;
  if (!$value$plusargs("FRAMES=%d", grid_frames)) grid_frames = frames;
  grid_picture(0, 32'(seed) * 13 + 5, "");
endtask

function automatic real gaussian(input int unsigned noise_seed, input int index);
  real u1;
  real u2;
  u1 = unit_random(noise_seed, index, 1);
  u2 = unit_random(noise_seed, index, 2);
  return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
endfunction

// the picture is rendered into the frame, noise included, so the frame adds none of its own
function automatic tsh_frame grid_frame(input int index, input bit noisy);
  tsh_frame frame;
  int unsigned noise_seed;
  int base;
  frame = new(frame_width, frame_height);
  frame.pattern = PATTERN_BAND;
  frame.band_picture = new[frame_width * frame_height];
  noise_seed = hash32(seed, index, 17);
  base = grid_cut_frame >= 0 && index >= grid_cut_frame ? 3 * GRID_SAMPLES : 0;
  for (int y = 0; y < frame_height; y++) begin
    for (int x = 0; x < frame_width; x++) begin
      int luma;
      int chroma;
      int plane;
      int pixel;
      luma = 0;
      chroma = 0;
      plane = 1 + (x & 1);
      for (int dy = 0; dy < 2; dy++) begin
        for (int dx = 0; dx < 2; dx++) begin
          int gx;
          int gy;
          gx = (2 * x + dx + index * grid_vx) & (GRID_WIDTH - 1);
          gy = (2 * y + dy + index * grid_vy) & (GRID_HEIGHT - 1);
          luma += grid[base+gy*GRID_WIDTH+gx];
          chroma += grid[base+plane*GRID_SAMPLES+gy*GRID_WIDTH+gx];
        end
      end
      luma = (luma + 2) / 4;
      chroma = (chroma + 2) / 4;
      pixel = y * frame_width + x;
      if (noisy) begin
        luma = clamp_code(luma + int'(GRID_LUMA_SIGMA * gaussian(noise_seed, 2 * pixel)));
        chroma = clamp_code(chroma + int'(GRID_CHROMA_SIGMA * gaussian(noise_seed, 2 * pixel + 1)));
      end
      frame.band_picture[pixel] = luma | chroma << SAMPLE_BITS;
    end
  end
  return frame;
endfunction

// every tuning register keeps its reset value
task automatic send_grid_pan();
  set_format(256, 128);
  set_bases();
  write(REG_CTRL, ctrl_word(1'b1, 1'b0, 1'b0));
  for (int k = 0; k < grid_frames; k++) send_spaced(grid_frame(k, 1'b1), GRID_BLANK_CLOCKS);
endtask

task automatic test_halfpel_pan();
  grid_arguments(GRID_FRAMES);
  send_grid_pan();
endtask

// luma PSNR of every frame, and the frames whose output PSNR is below the input's
task automatic measure_grid_psnr(output real input_db, output real output_db,
                                 output string floor_misses);
  floor_misses = "";
  for (int k = 0; k < grid_frames; k++) begin
    measure_psnr(grid_frame(k, 1'b1), grid_frame(k, 1'b0), input_db, output_db, k);
    $display("measure psnr frame %0d: input %0.2f dB, output %0.2f dB, gain %0.2f dB", k, input_db,
             output_db, output_db - input_db);
    if (output_db < input_db) begin
      floor_misses = {
        floor_misses,
        floor_misses == "" ? "" : ", ",
        $sformatf("%0.2f dB in frame %0d", input_db - output_db, k)
      };
    end
  end
endtask

task automatic check_halfpel_pan();
  real input_db;
  real output_db;
  string floor_misses;
  measure_grid_psnr(input_db, output_db, floor_misses);
  $display(
      "measure psnr: half-pel grid pan (%0d, %0d) half pixels, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB against 6 dB",
      grid_vx, grid_vy, grid_frames - 1, input_db, output_db, output_db - input_db);
  judge_grid_vectors();
  if (output_db - input_db < 6.0) begin
    tb_miss($sformatf("PSNR gain %0.2f dB in frame %0d against 6 dB", output_db - input_db,
                      grid_frames - 1));
  end
  if (floor_misses != "") tb_miss({"PSNR floor below the input by ", floor_misses});
endtask

// last frame's vector share and the scene cuts of a grid pan
task automatic judge_grid_vectors();
  real share;
  logic [31:0] cuts;
  share = vector_share(vec_slot(grid_frames), grid_vx, grid_vy);
  read(REG_SCENE_CUTS, cuts);
  $display("measure vectors: %0.1f%% of the blocks within half a pixel of (%0d, %0d) against 95%%",
           share, grid_vx, grid_vy);
  $display("measure scene cuts: %0d", cuts[15:0]);
  if (cuts[15:0] != 0) tb_miss($sformatf("scene cuts %0d on a pan", cuts[15:0]));
  if (share < 95.0) begin
    tb_miss($sformatf("vector share %0.1f%% of the last frame's vectors within half a pixel",
                      share));
  end
endtask

// CONFIDENCE read once each frame has left m_axis. The frame's statistics are published
// when its last block is filtered, before that beat, and the next frame's only once that
// frame has arrived after 11,000 clocks of blanking, so the read holds the frame.
status_read_t frame_confidence[int];

task automatic watch_confidence();
  fork
    begin
      for (int k = 0; k < grid_frames; k++) begin
        logic [31:0] data;
        while (tsh_tb_top.u_sb.frames_completed() < k + 1) tick();
        traffic_read(REG_CONFIDENCE, data);
        frame_confidence[k] = status_reads[$];
      end
    end
  join_none
endtask

// the read must hold the frame and nothing later
task automatic frame_confidence_read(input int frame, output logic [31:0] value);
  logic [31:0] published;
  int publication;
  value = '0;
  if (!frame_confidence.exists(frame)) begin
    tb_fail($sformatf("CONFIDENCE was not read after frame %0d", frame));
    return;
  end
  value = frame_confidence[frame].value;
  if (frame_confidence[frame].commits_after > frame + 1) begin
    tb_fail($sformatf("CONFIDENCE of frame %0d was read after %0d commits", frame,
                      frame_confidence[frame].commits_after));
  end
  publication = -1;
  for (int p = 0; p < tsh_model_publications(); p++)
    if (tsh_model_published_frame(p) == frame) publication = p;
  if (publication < 0) begin
    tb_fail($sformatf("the model published no statistics of frame %0d", frame));
    return;
  end
  published = tsh_model_published(publication, int'(REG_CONFIDENCE));
  if (value != published) begin
    tb_fail($sformatf("CONFIDENCE reads 0x%08h after frame %0d, the model published 0x%08h",
                      value, frame, published));
  end
endtask

task automatic report_frame_shares();
  for (int k = 0; k < grid_frames - 1; k++) begin
    if (frame_share.exists(k))
      $display("measure vectors frame %0d: %0.1f%% within half a pixel", k, frame_share[k]);
  end
endtask

task automatic report_grid_frames();
  int blocks;
  blocks = (frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT);
  for (int k = 0; k < grid_frames; k++) begin
    logic [31:0] value;
    frame_confidence_read(k, value);
    $display("measure confidence frame %0d: %0d of %0d blocks low, mean %0d", k, value[31:16],
             blocks, value[7:0]);
  end
  report_frame_shares();
endtask

// The halfpel_pan stimulus judged on its vectors, its scene cuts and the confidence of
// frame 2, the first with peaks.
localparam int HALFPEL_PEAK_FRAME = 2;
localparam int HALFPEL_LOW_LIMIT = 64;

task automatic test_halfpel_vectors();
  grid_arguments(GRID_FRAMES);
  if (grid_frames <= HALFPEL_PEAK_FRAME)
    tb_fail($sformatf("%0d frames leave no frame %0d to judge", grid_frames, HALFPEL_PEAK_FRAME));
  track_vectors(grid_vx, grid_vy);
  watch_confidence();
  send_grid_pan();
endtask

task automatic check_halfpel_vectors();
  logic [31:0] value;
  int low;
  int blocks;
  blocks = (frame_width / BLOCK_WIDTH) * (frame_height / BLOCK_HEIGHT);
  frame_confidence_read(HALFPEL_PEAK_FRAME, value);
  low = int'(value[31:16]);
  report_frame_shares();
  $display("measure confidence: frame %0d, %0d of %0d blocks low against fewer than %0d, mean %0d",
           HALFPEL_PEAK_FRAME, low, blocks, HALFPEL_LOW_LIMIT, value[7:0]);
  if (low >= HALFPEL_LOW_LIMIT) begin
    tb_miss($sformatf(
            "low confidence in %0d of the %0d blocks of frame %0d, the first with peaks, against fewer than %0d",
            low, blocks, HALFPEL_PEAK_FRAME, HALFPEL_LOW_LIMIT));
  end
  judge_grid_vectors();
endtask

// A pan of eight frames of a grid texture of any detail and contrast, judged on its scene
// cuts, its vectors and the PSNR floor. The PSNR gain is reported only.
localparam int TEXTURE_FRAMES = 8;

task automatic test_texture_pan();
  grid_arguments(TEXTURE_FRAMES);
  track_vectors(grid_vx, grid_vy);
  watch_confidence();
  send_grid_pan();
endtask

task automatic check_texture_pan();
  real input_db;
  real output_db;
  string floor_misses;
  report_grid_frames();
  measure_grid_psnr(input_db, output_db, floor_misses);
  $display(
      "measure psnr: texture pan (%0d, %0d) half pixels, frame %0d, input %0.2f dB, output %0.2f dB, gain %0.2f dB",
      grid_vx, grid_vy, grid_frames - 1, input_db, output_db, output_db - input_db);
  judge_grid_vectors();
  if (floor_misses != "") tb_miss({"PSNR floor below the input by ", floor_misses});
endtask

// The same pan with an independent texture of another seed from frame +CUT_FRAME on, of
// +CUT_SMOOTH passes and scale +CUT_SCALE, or a flat picture at scale 0. SCENE_CUT is the
// only interrupt enabled, so irq tells the frame of the cut.
task automatic test_texture_cut();
  grid_arguments(TEXTURE_FRAMES);
  if (!$value$plusargs("CUT_FRAME=%d", grid_cut_frame)) grid_cut_frame = CUT_FRAME;
  if (grid_cut_frame < HALFPEL_PEAK_FRAME || grid_cut_frame + 2 >= grid_frames) begin
    tb_fail($sformatf("+CUT_FRAME=%0d in %0d frames, not from %0d to %0d", grid_cut_frame,
                      grid_frames, HALFPEL_PEAK_FRAME, grid_frames - 3));
  end
  grid_picture(1, 32'(seed) * 13 + 8, "CUT_");
  track_vectors(grid_vx, grid_vy);
  watch_confidence();
  watch_scene_cut(grid_cut_frame);
  write(REG_IRQ_ENABLE, 32'(1) << IRQ_SCENE_CUT);
  send_grid_pan();
endtask

task automatic check_texture_cut();
  real input_db;
  real output_db;
  string floor_misses;
  logic [31:0] cuts;
  report_grid_frames();
  measure_grid_psnr(input_db, output_db, floor_misses);
  read(REG_SCENE_CUTS, cuts);
  $display("measure scene cuts: %0d, the picture changes in frame %0d", cuts[15:0], grid_cut_frame);

  // a cut that is not declared is a miss of the detection, not a fault of the frames
  if (cuts[15:0] == 0) begin
    tb_miss($sformatf("scene cut not declared at the change in frame %0d", grid_cut_frame));
    return;
  end
  judge_scene_cut(grid_cut_frame, grid_frame(grid_cut_frame + 1, 1'b1));
endtask

// A still textured background beside an object whose texture recedes by OCCLUSION_SHIFT
// pixels a frame behind fixed edges, which lie in columns 4 and 12 of the blocks they cross.
// The background fills most of the window, so its phase plane has a valid peak and passes
// the zero test, and the edge blocks that end on the object's vector with low confidence
// are FALLBACK blocks whose gains are not gated.
localparam int OCCLUSION_FRAMES = 9;
localparam int OCCLUSION_LEFT = 36;
localparam int OCCLUSION_WIDTH = 56;
localparam int OCCLUSION_SHIFT = 4;

function automatic tsh_frame occlusion_frame(input int index, input int noise);
  tsh_frame frame;
  frame = panned(index, 0, 0, noise);
  frame.add_object(OCCLUSION_LEFT, 0, OCCLUSION_WIDTH, frame_height, index * OCCLUSION_SHIFT, 0);
  return frame;
endfunction

function automatic bit occlusion_edge_block(input int bx);
  return bx == OCCLUSION_LEFT / BLOCK_WIDTH || bx == (OCCLUSION_LEFT + OCCLUSION_WIDTH) / BLOCK_WIDTH;
endfunction

task automatic test_occlusion();
  configure(256, 128, 1'b1);
  peak_raster(frame_width, frame_height);
  busy_memory();
  for (int k = 0; k < OCCLUSION_FRAMES; k++) send(occlusion_frame(k, 32));
endtask

// luma PSNR gain of output frame k over the still or the object columns of the edge blocks
task automatic measure_occlusion(input int index, input bit object, output real gain);
  logic [BEAT_BITS-1:0] frame_beats[$];
  tsh_frame noisy;
  tsh_frame clean;
  real input_error;
  real output_error;
  int beats_per_line;
  output_frame(index, frame_beats);
  beats_per_line = frame_width / BEAT_PIXELS;
  if (frame_beats.size() != beats_per_line * frame_height) begin
    tb_fail($sformatf("output frame %0d has %0d beats", index, frame_beats.size()));
  end
  noisy = occlusion_frame(index, 32);
  clean = occlusion_frame(index, 0);
  input_error  = 0.0;
  output_error = 0.0;
  for (int y = 0; y < frame_height; y++) begin
    for (int x = 0; x < frame_width; x++) begin
      int truth;
      int sent;
      int seen;
      bit on_object;
      if (!occlusion_edge_block(x / BLOCK_WIDTH)) continue;
      on_object = x >= OCCLUSION_LEFT && x < OCCLUSION_LEFT + OCCLUSION_WIDTH;
      if (on_object != object) continue;
      truth = int'(clean.pixel(x, y) & CODE_MAX);
      sent = int'(noisy.pixel(x, y) & CODE_MAX);
      seen = int'(frame_beats[y*beats_per_line+x/BEAT_PIXELS][PIXEL_BITS*(x%BEAT_PIXELS)+:SAMPLE_BITS]);
      input_error += real'((sent - truth) * (sent - truth));
      output_error += real'((seen - truth) * (seen - truth));
    end
  end
  gain = 10.0 * $log10(input_error / output_error);
endtask

// edge blocks of the last two frames whose records show low confidence off the zero vector
task automatic check_occlusion();
  int fallback;
  real still;
  real moving;
  for (int k = 1; k < OCCLUSION_FRAMES; k++) begin
    measure_occlusion(k, 1'b0, still);
    measure_occlusion(k, 1'b1, moving);
    $display("measure occlusion frame %0d: edge blocks gain %0.2f dB on the still columns, %0.2f dB on the object columns",
             k, still, moving);
  end
  fallback = 0;
  for (int slot = 0; slot < 2; slot++) begin
    for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
      for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
        logic [31:0] record;
        if (!occlusion_edge_block(bx)) continue;
        record = vec_record(vec_base + slot * VEC_SLOT_BYTES, bx, by);
        if (record[16] && record[31:24] < 8'd128 && record[15:0] != 16'h0000) fallback++;
      end
    end
  end
  $display("measure occlusion: %0d of %0d edge blocks of the last two frames FALLBACK", fallback,
           4 * (frame_height / BLOCK_HEIGHT));
  if (fallback == 0) tb_fail("no FALLBACK edge block in the last two frames");
endtask

// pans under slow or random memory timing, for write-backs granted as processed passes a row
localparam int STALL_PAN_FRAMES = 4;
localparam int STALL_PAN_BLANK_CLOCKS = 17400;
localparam int SHORT_LONG_FRAMES = 6;
localparam int SHORT_LONG_BLANK_CLOCKS = 8700;

task automatic test_stall_pan();
  configure(128, 128, 1'b1);
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RANDOM;
  tsh_tb_top.u_src.gap_percent = 10;
  tsh_tb_top.u_src.gap_max = 1;
  tsh_tb_top.u_src.line_gap_max = 0;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_ALWAYS;
  tsh_tb_top.u_ddr.aw_ready_percent = 5;
  tsh_tb_top.u_ddr.w_ready_percent = 10;
  tsh_tb_top.u_ddr.write_latency = 200;
  tsh_tb_top.u_ddr.write_jitter = 200;
  tsh_tb_top.u_ddr.read_latency = 20;
  tsh_tb_top.u_ddr.read_jitter = 0;
  tsh_tb_top.u_ddr.address_stall_frame = 2;
  tsh_tb_top.u_ddr.address_stall_cycles = 3000;
  tsh_tb_top.u_ddr.take_plusargs();
  for (int k = 0; k < STALL_PAN_FRAMES; k++) begin
    send_spaced(textured(k, 2, 1, 32), STALL_PAN_BLANK_CLOCKS);
  end
endtask

// random timing at every port, then a short frame of 10 lines and a long one of 168
task automatic test_short_long_pan();
  configure(128, 128, 1'b1);
  tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RANDOM;
  tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_STALLS;
  tsh_tb_top.u_sink.ready_percent = urandom_between(50, 100);
  tsh_tb_top.u_sink.stall_min = 1;
  tsh_tb_top.u_sink.stall_max = 300;
  tsh_tb_top.u_ddr.ar_ready_percent = urandom_between(30, 100);
  tsh_tb_top.u_ddr.aw_ready_percent = urandom_between(30, 100);
  tsh_tb_top.u_ddr.w_ready_percent = urandom_between(30, 100);
  tsh_tb_top.u_ddr.read_latency = 1;
  tsh_tb_top.u_ddr.read_jitter = 259;
  tsh_tb_top.u_ddr.write_latency = 1;
  tsh_tb_top.u_ddr.write_jitter = 119;
  tsh_tb_top.u_ddr.take_plusargs();
  for (int k = 0; k < SHORT_LONG_FRAMES; k++) begin
    tsh_frame frame;
    frame = textured(k, 2, 1, 32);
    if (k == 2) frame.truncate(10);
    if (k == 3) frame.extend(40);
    send_spaced(frame, SHORT_LONG_BLANK_CLOCKS);
  end
endtask

// write-backs granted in the clock in which processed advances, as the filter checker counts them
task automatic report_row_edge_writes();
  int unsigned writes;
  int unsigned last_row_writes;
  writes = tsh_tb_top.u_dut.u_filter.u_filter_chk.row_edge_writes;
  last_row_writes = tsh_tb_top.u_dut.u_filter.u_filter_chk.row_edge_last_row_writes;
  $display(
      "measure row edge: %0d write-backs granted in the clock in which processed advances, %0d of them into the last block row with jobs",
      writes, last_row_writes);
endtask

task automatic check_stall_pan();
  $display("measure address stall: AR and AW held for %0d clocks from the start of frame %0d",
           tsh_tb_top.u_ddr.address_stall_cycles, tsh_tb_top.u_ddr.address_stall_frame);
  if (!tsh_tb_top.u_ddr.address_stall_done) tb_fail("the address stall never started");
  report_row_edge_writes();
endtask

