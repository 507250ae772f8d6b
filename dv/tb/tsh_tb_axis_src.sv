module tsh_tb_axis_src (
    input  logic                          clk,
    input  logic                          rst_n,
    output logic                          tvalid,
    input  logic                          tready,
    output logic [tsh_pkg::BEAT_BITS-1:0] tdata,
    output logic                          tuser,
    output logic                          tlast
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  typedef enum int {
    TIMING_BACK_TO_BACK,
    TIMING_RASTER,
    TIMING_RANDOM
  } timing_e;

  mailbox #(tsh_frame) frames = new();

  // timing controls
  timing_e timing = TIMING_BACK_TO_BACK;
  int line_period_num = 16000;
  int line_period_den = 27;
  int blank_lines = 45;
  int gap_percent = 10;
  int gap_max = 6;
  int line_gap_max = 40;

  // progress
  int frames_sent = 0;
  int frame_line = 0;
  bit sending = 1'b0;
  bit in_frame = 1'b0;
  longint beats_sent = 0;

  // per-frame measurements, one entry per frame sent
  longint frame_start_cycle[$];
  longint frame_end_cycle[$];
  longint frame_ready_low[$];
  longint frame_stall[$];
  longint frame_sof_wait[$];
  longint stall_cycles = 0;
  longint ready_low_cycles = 0;
  longint ready_low_count = 0;

  longint raster_start = 0;
  longint raster_line = 0;
  bit aborted = 1'b0;
  bit verbose = 1'b0;

  initial verbose = $test$plusargs("VERBOSE");

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = 1'b0;
    tlast  = 1'b0;
  end

  task automatic queue_frame(input tsh_frame frame);
    frames.put(frame);
  endtask

  function automatic bit idle();
    return !sending && frames.num() == 0;
  endfunction

  task automatic wait_idle();
    while (!idle()) @(posedge clk);
  endtask

  task automatic wait_frame_line(input int frame, input int line);
    while (frames_sent < frame || (frames_sent == frame && frame_line < line)) @(posedge clk);
  endtask

  function automatic longint nominal_line_start(input longint line);
    return raster_start + (line * line_period_num) / line_period_den;
  endfunction

  // drive on the falling edge and sample on the rising one, so that no update races the DUT
  task automatic idle_cycles(input int count);
    tvalid = 1'b0;
    repeat (count) begin
      @(negedge clk);
      if (!rst_n) return;
    end
  endtask

  task automatic send_beat(input logic [BEAT_BITS-1:0] data, input bit user, input bit last,
                           output longint waited);
    waited = 0;
    tvalid = 1'b1;
    tdata  = data;
    tuser  = user;
    tlast  = last;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (tready) break;
      waited++;
      stall_cycles++;
    end
    @(negedge clk);
    tvalid = 1'b0;
    tuser  = 1'b0;
    tlast  = 1'b0;
  endtask

  task automatic send_frame(input tsh_frame frame);
    int blank;
    longint waited;
    longint frame_stalls;
    longint sof_wait;
    blank = (frame.blank_lines >= 0) ? frame.blank_lines : blank_lines;
    if (timing == TIMING_RASTER && longint'(cycle) > nominal_line_start(raster_line + 1)) begin
      raster_start = longint'(cycle) + 1;
      raster_line  = 0;
    end
    frame_stalls = 0;
    sof_wait = 0;
    ready_low_count = ready_low_cycles;
    in_frame = 1'b1;
    if (verbose) begin
      $display("[%0d] source: frame %0d, %0d lines, %0d beats", cycle, frames_sent,
               frame.line_beats.size(), frame.beats());
    end
    for (int line = 0; line < frame.line_beats.size(); line++) begin
      frame_line = line;
      if (timing == TIMING_RASTER) begin
        while (longint'(cycle) < nominal_line_start(
            raster_line
        )) begin
          @(negedge clk);
          if (!rst_n) aborted = 1'b1;
          if (aborted) break;
        end
      end else if (timing == TIMING_RANDOM && line > 0) begin
        idle_cycles(urandom_between(0, line_gap_max));
        if (!rst_n) aborted = 1'b1;
      end
      if (aborted) break;
      for (int index = 0; index < frame.line_beats[line]; index++) begin
        bit user;
        bit last;
        if (timing == TIMING_RANDOM && index > 0 && ($urandom % 100) < gap_percent) begin
          idle_cycles(urandom_between(1, gap_max));
          if (!rst_n) aborted = 1'b1;
          if (aborted) break;
        end
        if (line == 0 && index == 0) frame_start_cycle.push_back(longint'(cycle));
        user = frame.start_of_frame && line == 0 && index == 0;
        last = frame.line_tlast[line] && index == frame.line_beats[line] - 1;
        send_beat(frame.beat(line, index), user, last, waited);
        if (aborted) break;
        if (user) sof_wait = waited;
        frame_stalls += waited;
        beats_sent++;
      end
      if (aborted) break;
      raster_line++;
    end
    in_frame = 1'b0;
    if (frame_start_cycle.size() == frame_end_cycle.size()) begin
      frame_start_cycle.push_back(longint'(cycle));
    end
    frame_end_cycle.push_back(longint'(cycle));
    frame_ready_low.push_back(ready_low_cycles - ready_low_count);
    frame_stall.push_back(frame_stalls);
    frame_sof_wait.push_back(sof_wait);
    if (timing == TIMING_RASTER && !aborted) raster_line += blank;
    frame_line = 0;
    if (frame.start_of_frame) frames_sent++;
  endtask

  initial begin
    forever begin
      tsh_frame frame;
      frames.get(frame);
      sending = 1'b1;
      aborted = 1'b0;
      @(negedge clk);
      if (rst_n) send_frame(frame);
      sending = 1'b0;
    end
  end

  // reset drops every frame not yet sent
  always @(posedge clk) begin
    if (!rst_n) begin
      tsh_frame frame;
      while (frames.try_get(frame) > 0);
    end
  end

  always @(posedge clk) begin
    if (in_frame && rst_n && !tready) ready_low_cycles++;
  end

endmodule
