module tsh_tb_tests #(
    parameter int MAX_LINE_WIDTH = 1920,
    parameter int CACHE_KB = 64,
    parameter int MAX_OUTSTANDING_READS = 24
) (
    input  logic clk,
    output logic rst_n,
    input  logic irq
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  // A reference buffer of a 4096 x 4096 frame takes 64 MiB, so no frame
  // size lets one buffer run into the next. The span after the three buffers
  // is left free for the one that a base test moves there.
  localparam longint REF_AREA = 64'h01_0000_0000;
  localparam longint REF_SPAN = 64'h00_0400_0000;
  localparam longint DEC_AREA = 64'h01_1000_0000;
  localparam longint SPEC_AREA = 64'h01_1100_0000;
  localparam longint VEC_AREA = 64'h01_1200_0000;
  localparam int unsigned REG_TOP = 12'h600;
  localparam int PEAK_WINDOW_CLOCKS = 5000;
  localparam int PEAK_ROW_CLOCKS = 5000;
  localparam logic [11:0] UNMAPPED[6] = '{12'h018, 12'h01C, 12'h044, 12'h0B0, 12'h600, 12'hFFC};

  // test configuration as last written
  longint ref_base[REF_BUFFERS];
  longint dec_base;
  longint spec_base;
  longint vec_base;
  int frame_width;
  int frame_height;
  int frame_count;
  int seed;
  longint drain_cycles = 400_000;
  bit error_written = 1'b0;

  // status registers read under traffic, checked against the model once it has caught up
  typedef struct {
    logic [11:0] addr;
    logic [31:0] value;
    int commits_before;
    int commits_after;
    int frames_out_started;
    int clear_count;
  } status_read_t;

  status_read_t status_reads[$];
  int clears = 0;
  bit polling = 1'b0;
  logic [11:0] poll_list[$];

  initial rst_n = 1'b0;

  // reference reads at the AXI port by burst length
  longint reference_reads = 0;
  longint reference_tile_reads = 0;
  longint reference_half_reads = 0;
  longint reference_read_beats = 0;
  longint reference_tile_beats = 0;

  always @(posedge clk) begin
    if (rst_n && tsh_tb_top.m_axi_arvalid && tsh_tb_top.m_axi_arready &&
        longint'(tsh_tb_top.m_axi_araddr) >= REF_AREA &&
        longint'(tsh_tb_top.m_axi_araddr) < REF_AREA + REF_BUFFERS * REF_SPAN) begin
      int beats;
      beats = int'(tsh_tb_top.m_axi_arlen) + 1;
      reference_reads++;
      reference_read_beats += beats;
      if (beats >= TILE_BEATS) begin
        reference_tile_reads++;
        reference_tile_beats += beats;
      end
      if (beats == HALF_TILE_BEATS) reference_half_reads++;
    end
  end

  // bench access

  task automatic tick(input int count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_dut(input int cycles = 16);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    tick();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf);
    if (addr == REG_ERROR) error_written = 1'b1;
    if (addr == REG_ERROR || addr == REG_IRQ_STATUS) clears++;
    tsh_tb_top.u_apb.write(addr, data, strb);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    tsh_tb_top.u_apb.read(addr, data);
  endtask

  task automatic write_base(input logic [11:0] lo_addr, input longint base);
    write(lo_addr, 32'(base) & 32'hFFFF_F000);
    write(lo_addr + 12'h4, 32'(base >>> 32) & 32'h0000_00FF);
  endtask

  function automatic logic [31:0] ctrl_word(input bit en, input bit bypass, input bit restart);
    logic [31:0] word = '0;
    word[CTRL_EN] = en;
    word[CTRL_BYPASS] = bypass;
    word[CTRL_RESTART] = restart;
    return word;
  endfunction

  function automatic logic [31:0] fmt_word(input int width, input int height);
    return {3'b000, 13'(height), 3'b000, 13'(width)};
  endfunction

  task automatic set_format(input int width, input int height);
    frame_width  = width;
    frame_height = height;
    write(REG_FMT, fmt_word(width, height));
  endtask

  task automatic set_bases();
    for (int k = 0; k < REF_BUFFERS; k++) begin
      ref_base[k] = REF_AREA + k * REF_SPAN;
      write_base(REG_REF_BASE0_LO + 12'(8 * k), ref_base[k]);
    end
    dec_base  = DEC_AREA;
    spec_base = SPEC_AREA;
    vec_base  = VEC_AREA;
    write_base(REG_DEC_BASE_LO, dec_base);
    write_base(REG_SPEC_BASE_LO, spec_base);
    write_base(REG_VEC_BASE_LO, vec_base);
  endtask

  task automatic add_regions();
    tsh_tb_top.u_ddr.add_region("ref", REF_AREA, REF_AREA + REF_BUFFERS * REF_SPAN);
    tsh_tb_top.u_ddr.add_region("dec", DEC_AREA, DEC_AREA + 2 * DEC_SLOT_BYTES);
    tsh_tb_top.u_ddr.add_region("spec", SPEC_AREA, SPEC_AREA + 2 * SPEC_SLOT_BYTES);
    tsh_tb_top.u_ddr.add_region("vec", VEC_AREA, VEC_AREA + 2 * VEC_SLOT_BYTES);
  endtask

  task automatic configure(input int width, input int height, input bit en,
                           input bit bypass = 1'b0);
    set_format(width, height);
    set_bases();
    write(REG_IRQ_ENABLE, 32'h0000_000F);
    write(REG_CTRL, ctrl_word(en, bypass, 1'b0));
  endtask

  function automatic tsh_frame textured(input int index, input int shift_x = 3,
                                        input int shift_y = 1, input int noise = 24);
    tsh_frame frame;
    frame = new(frame_width, frame_height);
    frame.offset_x = index * shift_x;
    frame.offset_y = index * shift_y;
    frame.noise = noise;
    frame.noise_seed = hash32(seed, index, 17);
    return frame;
  endfunction

  // the texture moves by (vx2, vy2) half pixels per frame, so that is the true vector
  function automatic tsh_frame panned(input int index, input int vx2, input int vy2,
                                      input int noise = 32);
    tsh_frame frame;
    frame = new(frame_width, frame_height);
    frame.offset_x = (index * vx2) >>> 1;
    frame.offset_y = (index * vy2) >>> 1;
    frame.half_x = 1'((index * vx2) & 1);
    frame.half_y = 1'((index * vy2) & 1);
    frame.noise = noise;
    frame.noise_seed = hash32(seed, index, 17);
    return frame;
  endfunction

  // an object whose content was (vx, vy) pixels away in the frame before
  function automatic void add_moving(input tsh_frame frame, input int index, input int x,
                                     input int y, input int width, input int height, input int vx,
                                     input int vy);
    frame.add_object(x - index * vx, y - index * vy, width, height, index * vx, index * vy);
  endfunction

  task automatic send(input tsh_frame frame);
    frame_count++;
    tsh_tb_top.u_src.queue_frame(frame);
  endtask

  task automatic wait_line(input int frame, input int line);
    tsh_tb_top.u_src.wait_frame_line(frame, line);
  endtask

  task automatic random_traffic(input int gap_percent = 10);
    tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RANDOM;
    tsh_tb_top.u_src.gap_percent = gap_percent;
    tsh_tb_top.u_sink.mode = tsh_tb_top.u_sink.READY_RANDOM;
    tsh_tb_top.u_sink.ready_percent = 80;
  endtask

  // raster at the 1080p480 ratio of line period to active beats
  task automatic scaled_raster(input int width, input int blank = 4);
    tsh_tb_top.u_src.timing = tsh_tb_top.u_src.TIMING_RASTER;
    tsh_tb_top.u_src.line_period_num = (width / BEAT_PIXELS) * 16000;
    tsh_tb_top.u_src.line_period_den = 480 * 27;
    tsh_tb_top.u_src.blank_lines = blank;
  endtask

  // 1080p480 line ratio with enough blanking for the correlation of a frame's last window row
  // to finish before the next frame searches that row
  task automatic peak_raster(input int width, input int height);
    int line_period;
    int correlation_lines;
    int blank;
    line_period = ((width / BEAT_PIXELS) * 16000) / (480 * 27);
    correlation_lines = ((width / WINDOW_PIXELS) * PEAK_WINDOW_CLOCKS + PEAK_ROW_CLOCKS) / line_period;
    blank = correlation_lines - (height / WINDOW_PIXELS - 1) * WINDOW_PIXELS + 1;
    scaled_raster(width, blank > 4 ? blank : 4);
  endtask

  task automatic busy_memory(input int latency = 128);
    tsh_tb_top.u_ddr.read_latency = latency;
    tsh_tb_top.u_ddr.read_jitter = latency / 2;
    tsh_tb_top.u_ddr.ar_ready_percent = 60;
    tsh_tb_top.u_ddr.aw_ready_percent = 60;
    tsh_tb_top.u_ddr.w_ready_percent = 70;
    tsh_tb_top.u_ddr.write_latency = 40;
  endtask

  // reads under traffic

  task automatic traffic_read(input logic [11:0] addr, output logic [31:0] data);
    status_read_t entry;
    entry.addr = addr;
    entry.commits_before = tsh_tb_top.u_sb.frames_in;
    entry.clear_count = clears;
    read(addr, data);
    entry.value = data;
    entry.commits_after = tsh_tb_top.u_sb.frames_in;
    entry.frames_out_started = tsh_tb_top.u_sb.out_total.size();
    status_reads.push_back(entry);
  endtask

  // every status register in turn, or the poll list when a test sets one
  task automatic poll_status();
    logic [11:0] every[$];
    int index;
    every = '{
        REG_STATUS,
        REG_ERROR,
        REG_IRQ_STATUS,
        REG_FRAME_IN,
        REG_FRAME_OUT,
        REG_SCENE_CUTS,
        REG_CONFIDENCE,
        REG_PEAK_LATE,
        REG_HIST,
        REG_HIST + 12'h204,
        REG_HIST + 12'h3FC
    };
    index = 0;
    polling = 1'b1;
    while (polling) begin
      logic [31:0] data;
      if (poll_list.size() > 0) traffic_read(poll_list[index%poll_list.size()], data);
      else traffic_read(every[index%every.size()], data);
      index++;
    end
  endtask

  task automatic start_polling();
    fork
      poll_status();
    join_none
  endtask

  function automatic bit statistics_register(input logic [11:0] addr);
    return addr == REG_CONFIDENCE || addr == REG_PEAK_LATE ||
        (addr >= REG_HIST && addr < REG_HIST + 12'h400);
  endfunction

  // each value must be one that the model passes through, in the order the model takes them
  task automatic check_status_reads();
    int publication;
    logic [31:0] last_value[logic [11:0]];
    int last_clears[logic [11:0]];
    publication = 0;
    foreach (status_reads[k]) begin
      status_read_t entry;
      logic [31:0] value;
      string where;
      entry = status_reads[k];
      value = entry.value;
      where = $sformatf("read %0d of register 0x%03h under traffic", k, entry.addr);
      if (statistics_register(entry.addr)) begin
        while (publication < tsh_model_publications() && tsh_model_published(
            publication, int'(entry.addr)
        ) != value)
        publication++;
        if (publication == tsh_model_publications()) begin
          tb_fail($sformatf(
                  "%s returned 0x%08h, which no later publication of the model holds", where, value
                  ));
        end
      end else if (entry.addr == REG_ERROR || entry.addr == REG_IRQ_STATUS) begin
        if ((value & ~tsh_model_status_ever(int'(entry.addr))) != 0) begin
          tb_fail($sformatf("%s returned 0x%08h with bits the model never set", where, value));
        end
        if (last_value.exists(
                entry.addr
            ) && last_clears[entry.addr] == entry.clear_count &&
                (last_value[entry.addr] & ~value) != 0) begin
          tb_fail($sformatf(
                  "%s returned 0x%08h after 0x%08h without a clear",
                  where,
                  value,
                  last_value[entry.addr]
                  ));
        end
      end else if (entry.addr == REG_FRAME_IN) begin
        if (value[15:0] < 16'(entry.commits_before) || value[15:0] > 16'(entry.commits_after)) begin
          tb_fail($sformatf(
                  "%s returned %0d with %0d to %0d frames started",
                  where,
                  value,
                  entry.commits_before,
                  entry.commits_after
                  ));
        end
      end else if (entry.addr == REG_FRAME_OUT || entry.addr == REG_SCENE_CUTS) begin
        logic [31:0] final_value;
        final_value = tsh_model_reg_read(int'(entry.addr));
        if (value > final_value || (last_value.exists(
                entry.addr
            ) && value < last_value[entry.addr])) begin
          tb_fail($sformatf(
                  "%s returned %0d, after %0d and with %0d at the end",
                  where,
                  value,
                  last_value.exists(
                      entry.addr
                  ) ? last_value[entry.addr] : 0,
                  final_value
                  ));
        end
        if (entry.addr == REG_FRAME_OUT && value > 32'(entry.frames_out_started)) begin
          tb_fail($sformatf(
                  "%s returned %0d with %0d frames started at the output",
                  where,
                  value,
                  entry.frames_out_started
                  ));
        end
      end else if (entry.addr == REG_STATUS) begin
        int earlier;
        int after;
        earlier = entry.commits_before > 0 ? tsh_model_commit_status(entry.commits_before - 1) : 0;
        after   = entry.commits_after > 0 ? tsh_model_commit_status(entry.commits_after - 1) : 0;
        if (32'(value[4:2]) != 32'(earlier) >> 2 && 32'(value[4:2]) != 32'(after) >> 2) begin
          tb_fail(
              $sformatf(
              "%s returned 0x%08h, the commits give 0x%02h or 0x%02h", where, value, earlier, after
              ));
        end
        if (value[10:8] > CTX_DEPTH || ((value[0] || value[1]) && value[10:8] == 0)) begin
          tb_fail($sformatf("%s returned 0x%08h, which counts no frame inside", where, value));
        end
      end
      last_value[entry.addr]  = value;
      last_clears[entry.addr] = entry.clear_count;
    end
  endtask

  // end of test

  task automatic drain();
    longint last_progress;
    longint last_count;
    last_progress = longint'(cycle);
    last_count = -1;
    tsh_tb_top.u_src.wait_idle();
    while (tsh_tb_top.u_sb.made_beats.size() > 0 || tsh_tb_top.u_sb.raster_beats.size() > 0) begin
      tick();
      if (tsh_tb_top.u_sb.beats_out != last_count) begin
        last_count = tsh_tb_top.u_sb.beats_out;
        last_progress = longint'(cycle);
      end
      if (longint'(cycle) - last_progress > drain_cycles) begin
        tb_fail($sformatf(
                "no m_axis beat for %0d clocks with %0d beats of the input still due",
                drain_cycles,
                tsh_tb_top.u_sb.made_beats.size()
                ));
      end
    end
  endtask

  // The correlation unit keeps transforming the last window row after the
  // frame has left, and is silent on the AXI port for about 3,400 clocks in
  // each window, so the wait must outlast one window.
  localparam int unsigned MEMORY_QUIET_CYCLES = 8192;

  task automatic wait_memory_quiet();
    int quiet_for = 0;
    longint start = longint'(cycle);
    while (quiet_for < MEMORY_QUIET_CYCLES) begin
      tick();
      if (tsh_tb_top.u_ddr.quiet() && !tsh_tb_top.m_axi_awvalid && !tsh_tb_top.m_axi_wvalid &&
          !tsh_tb_top.m_axi_arvalid)
        quiet_for++;
      else quiet_for = 0;
      if (longint'(cycle) - start > 200_000) tb_fail("AXI traffic still running after the output");
    end
  endtask

  task automatic check_memory();
    string reason;
    reason = tsh_tb_top.u_ddr.check_image();
    if (reason != "") tb_fail(reason);
    if (tsh_tb_top.u_ddr.reads_accepted !=
        tsh_tb_top.u_ddr.reads_completed + tsh_tb_top.u_ddr.reads_cancelled) begin
      tb_fail($sformatf(
              "%0d reads accepted, %0d completed, %0d cancelled by reset",
              tsh_tb_top.u_ddr.reads_accepted,
              tsh_tb_top.u_ddr.reads_completed,
              tsh_tb_top.u_ddr.reads_cancelled
              ));
    end
    if (tsh_tb_top.u_ddr.writes_accepted !=
        tsh_tb_top.u_ddr.responses_sent + tsh_tb_top.u_ddr.writes_cancelled) begin
      tb_fail($sformatf(
              "%0d writes accepted, %0d responses taken, %0d cancelled by reset",
              tsh_tb_top.u_ddr.writes_accepted,
              tsh_tb_top.u_ddr.responses_sent,
              tsh_tb_top.u_ddr.writes_cancelled
              ));
    end
  endtask

  task automatic check_registers();
    logic [31:0] irq_status;
    logic [31:0] irq_enable;
    tsh_tb_top.u_sb.flush_model();
    for (int addr = 0; addr < REG_TOP; addr += 4) begin
      logic [31:0] seen;
      logic [31:0] expected;
      if (!tsh_tb_top.u_apb.mapped(12'(addr))) continue;
      read(12'(addr), seen);
      expected = tsh_model_reg_read(addr);
      if (seen !== expected) begin
        tb_fail($sformatf("register 0x%03h reads 0x%08h, model 0x%08h", addr, seen, expected));
      end
      if (12'(addr) == REG_IRQ_STATUS) irq_status = seen;
      if (12'(addr) == REG_IRQ_ENABLE) irq_enable = seen;
      if (12'(addr) == REG_FRAME_IN && seen[15:0] != 16'(tsh_tb_top.u_sb.frames_in)) begin
        tb_fail($sformatf("FRAME_IN %0d, %0d frames started", seen[15:0], tsh_tb_top.u_sb.frames_in
                ));
      end
      if (12'(addr) == REG_FRAME_OUT && seen[15:0] != 16'(tsh_tb_top.u_sb.frames_completed())) begin
        tb_fail(
            $sformatf(
            "FRAME_OUT %0d, %0d frames completed", seen[15:0], tsh_tb_top.u_sb.frames_completed()));
      end
      if (12'(addr) == REG_ERROR && !error_written &&
          seen[3:0] != tsh_tb_top.u_sb.input_errors) begin
        tb_fail($sformatf(
                "ERROR[3:0] 0x%0h, the input made 0x%0h", seen[3:0], tsh_tb_top.u_sb.input_errors));
      end
    end
    tick(2);
    if (irq !== |(irq_status & irq_enable)) begin
      tb_fail($sformatf(
              "irq %0b with IRQ_STATUS 0x%0h and IRQ_ENABLE 0x%0h", irq, irq_status, irq_enable));
    end
    foreach (UNMAPPED[k]) begin
      logic [31:0] seen;
      read(UNMAPPED[k], seen);
    end
  endtask

  task automatic finish();
    bit [BEAT_BITS-1:0] data;
    int user;
    int last;
    string reason;
    drain();
    tsh_tb_top.u_ddr.measuring = 1'b0;
    wait_memory_quiet();
    reason = tsh_tb_top.u_sb.drained();
    if (reason != "") tb_fail(reason);
    if (tsh_model_output_pop(data, user, last) != 0) begin
      tb_fail(
          $sformatf(
          "m_axis stopped after %0d beats, the model expects more", tsh_tb_top.u_sb.beats_compared
          ));
    end
    if (frame_count > 0 && tsh_tb_top.u_sb.beats_compared == 0) begin
      tb_fail("no output beat was compared");
    end
    check_memory();
    if (tsh_model_undefined_reads() != 0) begin
      tb_fail($sformatf(
              "the model read %0d bytes of reference or vector field that were never written",
              tsh_model_undefined_reads()
              ));
    end
    polling = 1'b0;
    check_registers();
    check_status_reads();
    check_peak_reports();
    $display(
        "summary: %0d frames in, %0d out, %0d beats compared, %0d memory beats compared, %0d writes, %0d reads",
        tsh_tb_top.u_sb.frames_in, tsh_tb_top.u_sb.frames_out, tsh_tb_top.u_sb.beats_compared,
        tsh_model_mem_count(), tsh_tb_top.u_ddr.writes_accepted, tsh_tb_top.u_ddr.reads_accepted);
  endtask

  // the published PEAK_LATE against the late windows seen on the peak table interface
  task automatic check_peak_reports();
    logic [31:0] seen;
    int frame;
    int late;
    if (tsh_model_bad_peak_answers() != 0) begin
      tb_fail($sformatf(
              "%0d peak table answers do not follow the blocks that the model searched",
              tsh_model_bad_peak_answers()
              ));
    end
    frame = tsh_model_published_frame(tsh_model_publications() - 1);
    if (frame < 0) return;
    read(REG_PEAK_LATE, seen);
    late = tsh_tb_top.u_peaks.late_of(frame);
    if (seen != 32'(late)) begin
      tb_fail($sformatf(
              "PEAK_LATE reads %0d, the peak table answered %0d windows of frame %0d late",
              seen,
              late,
              frame
              ));
    end
  endtask

  function automatic longint late_windows_seen();
    return tsh_tb_top.u_peaks.late_total();
  endfunction

  function automatic longint peak_requests_seen();
    return tsh_tb_top.u_peaks.requests_total;
  endfunction

  // tile, decimation and vector layouts read back independently of the model
  function automatic int unsigned sample_at(input longint addr, input int bit_offset);
    longint byte_addr;
    int unsigned value;
    byte_addr = addr + bit_offset / 8;
    value = {
      tsh_tb_top.u_ddr.byte_at(byte_addr + 2),
      tsh_tb_top.u_ddr.byte_at(byte_addr + 1),
      tsh_tb_top.u_ddr.byte_at(byte_addr)
    };
    return (value >> (bit_offset % 8)) & CODE_MAX;
  endfunction

  function automatic string check_layout(input logic [BEAT_BITS-1:0] frame_beats[$],
                                         input int width, input int height, input longint ref_at,
                                         input longint dec_at, input longint vec_at);
    int pitch;
    int beats_per_line;
    beats_per_line = width / BEAT_PIXELS;
    pitch = 512;
    while (pitch < 512 * (width / BLOCK_WIDTH)) pitch *= 2;
    if (frame_beats.size() != beats_per_line * height) begin
      return $sformatf("last frame has %0d beats, expected %0d", frame_beats.size(),
                       beats_per_line * height);
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        logic [PIXEL_BITS-1:0] pixel;
        longint slot;
        int n;
        pixel = frame_beats[y*beats_per_line+x/BEAT_PIXELS][PIXEL_BITS*(x%BEAT_PIXELS)+:PIXEL_BITS];
        slot = ref_at + (y / BLOCK_HEIGHT) * pitch + (x / BLOCK_WIDTH / 8) * 4096 +
            ((x / BLOCK_WIDTH) % 8) * 192;
        n = (y % BLOCK_HEIGHT) * BLOCK_WIDTH + (x % BLOCK_WIDTH);
        if (sample_at(slot, 12 * n) != pixel[SAMPLE_BITS-1:0]) begin
          return $sformatf(
              "luma tile sample (%0d, %0d) at 0x%0h is 0x%03h, output 0x%03h",
              x,
              y,
              slot,
              sample_at(
                  slot, 12 * n
              ),
              pixel[SAMPLE_BITS-1:0]
          );
        end
        if (sample_at(slot + 2048, 12 * n) != pixel[PIXEL_BITS-1:SAMPLE_BITS]) begin
          return $sformatf(
              "chroma tile sample (%0d, %0d) is 0x%03h, output 0x%03h",
              x,
              y,
              sample_at(
                  slot + 2048, 12 * n
              ),
              pixel[PIXEL_BITS-1:SAMPLE_BITS]
          );
        end
      end
    end
    for (int dy = 0; dy < (height / WINDOW_PIXELS) * WINDOW_SIZE; dy++) begin
      for (int dx = 0; dx < (width / WINDOW_PIXELS) * WINDOW_SIZE; dx++) begin
        int sum;
        longint addr;
        int stored;
        sum = 0;
        for (int j = 0; j < DECIMATION; j++) begin
          for (int i = 0; i < DECIMATION; i++) begin
            int x;
            int y;
            x = DECIMATION * dx + i;
            y = DECIMATION * dy + j;
            sum += int'(frame_beats[y*beats_per_line+x/BEAT_PIXELS][PIXEL_BITS*(x%BEAT_PIXELS)+:SAMPLE_BITS]);
          end
        end
        addr = dec_at + (dy / 32) * DEC_WINDOW_ROW_PITCH + (dx / 32) * DEC_WINDOW_BYTES +
            (dy % 32) * DEC_ROW_BYTES + (dx % 32) * 2;
        stored = {tsh_tb_top.u_ddr.byte_at(addr + 1), tsh_tb_top.u_ddr.byte_at(addr)};
        if (stored != sum) begin
          return $sformatf(
              "decimated sample (%0d, %0d) at 0x%0h is %0d, the output sums to %0d",
              dx,
              dy,
              addr,
              stored,
              sum
          );
        end
      end
    end
    for (int by = 0; by < height / BLOCK_HEIGHT; by++) begin
      for (int bx = 0; bx < width / BLOCK_WIDTH; bx++) begin
        longint addr;
        addr = vec_at + by * VEC_ROW_BYTES + bx * VEC_RECORD_BYTES;
        for (int k = 0; k < VEC_RECORD_BYTES; k++) begin
          if (tsh_tb_top.u_ddr.byte_at(addr + k) != 8'h00) begin
            return $sformatf("vector record (%0d, %0d) of a restarted frame is not zero", bx, by);
          end
        end
      end
    end
    return "";
  endfunction

  // pixels of the newest complete frame seen at the output
  function automatic void last_output_frame(output logic [BEAT_BITS-1:0] frame_beats[$]);
    int start;
    start = -1;
    frame_beats.delete();
    foreach (tsh_tb_top.u_sink.beats[k]) if (tsh_tb_top.u_sink.beats[k][BEAT_BITS+1]) start = k;
    if (start < 0) return;
    for (int k = start; k < tsh_tb_top.u_sink.beats.size(); k++) begin
      frame_beats.push_back(tsh_tb_top.u_sink.beats[k][BEAT_BITS-1:0]);
    end
  endfunction

  // pixels of output frame k
  function automatic void output_frame(input int index,
                                       output logic [BEAT_BITS-1:0] frame_beats[$]);
    int frame;
    frame = -1;
    frame_beats.delete();
    foreach (tsh_tb_top.u_sink.beats[k]) begin
      if (tsh_tb_top.u_sink.beats[k][BEAT_BITS+1]) frame++;
      if (frame == index) frame_beats.push_back(tsh_tb_top.u_sink.beats[k][BEAT_BITS-1:0]);
      if (frame > index) break;
    end
  endfunction

  // frames committed with EN set since reset write buffer index mod 3 and slot index mod 2
  task automatic check_last_restarted_frame(input int en_frames);
    logic [BEAT_BITS-1:0] frame_beats[$];
    string reason;
    int index;
    index = en_frames - 1;
    last_output_frame(frame_beats);
    reason = check_layout(
        frame_beats,
        frame_width,
        frame_height,
        ref_base[index%REF_BUFFERS],
        dec_base + (index % 2) * DEC_SLOT_BYTES,
        vec_base + (index % 2) * VEC_SLOT_BYTES
    );
    if (reason != "") tb_fail(reason);
  endtask

  // measurements on the newest frames

  function automatic longint vec_slot(input int en_frames);
    return vec_base + ((en_frames - 1) % 2) * VEC_SLOT_BYTES;
  endfunction

  function automatic logic [31:0] vec_record(input longint slot, input int bx, input int by);
    longint addr;
    addr = slot + by * VEC_ROW_BYTES + bx * VEC_RECORD_BYTES;
    return {
      tsh_tb_top.u_ddr.byte_at(addr + 3),
      tsh_tb_top.u_ddr.byte_at(addr + 2),
      tsh_tb_top.u_ddr.byte_at(addr + 1),
      tsh_tb_top.u_ddr.byte_at(addr)
    };
  endfunction

  // percentage of the blocks whose valid vector lies within half a pixel of (vx2, vy2)
  function automatic real vector_share(input longint slot, input int vx2, input int vy2);
    int good;
    int total;
    good  = 0;
    total = 0;
    for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
      for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++) begin
        logic [31:0] record;
        int mv_x;
        int mv_y;
        record = vec_record(slot, bx, by);
        mv_x   = int'(signed'(record[7:0]));
        mv_y   = int'(signed'(record[15:8]));
        total++;
        if (record[16] && mv_x >= vx2 - 1 && mv_x <= vx2 + 1 && mv_y >= vy2 - 1 && mv_y <= vy2 + 1)
          good++;
      end
    end
    return 100.0 * real'(good) / real'(total);
  endfunction

  function automatic bit records_zero(input longint slot);
    for (int by = 0; by < frame_height / BLOCK_HEIGHT; by++) begin
      for (int bx = 0; bx < frame_width / BLOCK_WIDTH; bx++)
      if (vec_record(slot, bx, by) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // vector fields of every frame, taken before a later frame reuses the slot
  real frame_share[int];
  logic [31:0] frame_last_record[int];
  bit frame_zero_field[int];

  function automatic void take_vectors(input int frame, input int vx2, input int vy2);
    longint slot;
    slot = vec_slot(frame + 1);
    frame_share[frame] = vector_share(slot, vx2, vy2);
    frame_last_record[frame] =
        vec_record(slot, frame_width / BLOCK_WIDTH - 1, frame_height / BLOCK_HEIGHT - 1);
    frame_zero_field[frame] = records_zero(slot);
  endfunction

  // frame k has left, its writes answered, once frame k + 1 starts at the output
  task automatic track_vectors(input int vx2, input int vy2);
    fork
      begin
        for (int k = 0;; k++) begin
          while (tsh_tb_top.u_sink.frames_received < k + 2) tick();
          take_vectors(k, vx2, vy2);
        end
      end
    join_none
  endtask

  function automatic real psnr(input real squared_error, input int samples);
    if (squared_error == 0.0) return 99.0;
    return 10.0 * $log10(real'(CODE_MAX) * real'(CODE_MAX) * real'(samples) / squared_error);
  endfunction

  // luma PSNR of output frame k, the newest by default, and of its input against the noiseless picture
  task automatic measure_psnr(input tsh_frame noisy, input tsh_frame clean, output real input_db,
                              output real output_db, input int index = -1);
    logic [BEAT_BITS-1:0] frame_beats[$];
    real input_error;
    real output_error;
    int beats_per_line;
    if (index < 0) last_output_frame(frame_beats);
    else output_frame(index, frame_beats);
    beats_per_line = frame_width / BEAT_PIXELS;
    if (frame_beats.size() != beats_per_line * frame_height) begin
      tb_fail($sformatf("the measured output frame has %0d beats", frame_beats.size()));
    end
    input_error  = 0.0;
    output_error = 0.0;
    for (int y = 0; y < frame_height; y++) begin
      for (int x = 0; x < frame_width; x++) begin
        int truth;
        int seen;
        int sent;
        truth = int'(clean.pixel(x, y) & CODE_MAX);
        sent = int'(noisy.pixel(x, y) & CODE_MAX);
        seen = int'(frame_beats[y*beats_per_line+x/BEAT_PIXELS][PIXEL_BITS*(x%BEAT_PIXELS)+:SAMPLE_BITS]);
        input_error += real'((sent - truth) * (sent - truth));
        output_error += real'((seen - truth) * (seen - truth));
      end
    end
    input_db  = psnr(input_error, frame_width * frame_height);
    output_db = psnr(output_error, frame_width * frame_height);
  endtask

  // reference bytes read per searched frame, in frame sizes of three bytes per pixel
  function automatic real reference_traffic(input int searched_frames);
    real frame_bytes;
    frame_bytes = real'(frame_width) * real'(frame_height) * 3.0;
    if (searched_frames <= 0) return 0.0;
    return real'(tsh_tb_top.u_ddr.region_bytes("ref", 1'b1)) / (frame_bytes * searched_frames);
  endfunction

  // tests

  `include "tsh_tests.svh"

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "none";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    test_name = name;
    void'($urandom(seed));
    texture_build(32'(seed) * 7 + 1);
    band_build(32'(seed) * 7 + 1);
    frame_count = 0;
    add_regions();
    reset_dut();
    run_test(name);
    finish();
    check_test(name);
    tb_pass();
  end

endmodule
