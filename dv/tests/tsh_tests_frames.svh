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
// The interface specification names no figure, so the bound is the register path of a few
// clocks from the beat to the irq line.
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
  longint irq_worst;
  longint count_worst;
  string irq_list;
  string count_list;
  bit irq_late;
  bit count_late;
  irq_worst = 0;
  count_worst = 0;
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
    if (irq_clocks > irq_worst || irq_clocks < 0) irq_worst = irq_clocks < 0 ? -1 : irq_clocks;
    if (count_clocks > count_worst || count_clocks < 0)
      count_worst = count_clocks < 0 ? -1 : count_clocks;
    irq_list = {irq_list, frame > 0 ? ", " : "", $sformatf("%0d", irq_clocks)};
    count_list = {count_list, frame > 0 ? ", " : "", $sformatf("%0d", count_clocks)};
  end
  if (irq_late) begin
    tb_miss($sformatf(
            "FRAME_DONE latency: irq rose %s clocks after the last m_axis beat of each frame, the bound is %0d",
            irq_list, FRAME_DONE_CLOCKS));
  end
  if (count_late) begin
    tb_miss($sformatf(
            "FRAME_OUT latency: FRAME_OUT counted each frame %s clocks after its last m_axis beat, the bound is %0d",
            count_list, FRAME_DONE_CLOCKS));
  end
endtask
