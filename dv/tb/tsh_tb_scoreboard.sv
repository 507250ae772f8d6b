module tsh_tb_scoreboard #(
    parameter int MAX_LINE_WIDTH = 1920,
    parameter int CACHE_KB = 64,
    parameter int MAX_OUTSTANDING_READS = 24
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_tvalid,
    input logic                          s_tready,
    input logic [tsh_pkg::BEAT_BITS-1:0] s_tdata,
    input logic                          s_tuser,
    input logic                          s_tlast,
    input logic                          m_tvalid,
    input logic                          m_tready,
    input logic [tsh_pkg::BEAT_BITS-1:0] m_tdata,
    input logic                          m_tuser,
    input logic                          m_tlast,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic [                  11:0] paddr,
    input logic [                  31:0] pwdata,
    input logic [                   3:0] pstrb,
    input logic                          pready
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  typedef struct packed {
    logic identity;
    logic tuser;
    logic tlast;
    logic [BEAT_BITS-1:0] data;
  } entry_t;

  typedef enum int {
    EVENT_BEAT,
    EVENT_APB_WRITE,
    EVENT_READ_ERROR,
    EVENT_WRITE_ERROR
  } event_e;

  typedef struct {
    event_e kind;
    logic [BEAT_BITS-1:0] data;
    bit user;
    bit last;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    longint lo;
    longint hi;
    int resp;
  } model_event_t;

  // events reach the model only when an output beat needs them, so the model searches a block
  // row after the block has had the answer to every peak request of that row
  model_event_t model_events[$];

  // streams waiting for their match
  logic [BEAT_BITS+1:0] dut_beats[$];
  logic [BEAT_BITS+1:0] raster_beats[$];
  entry_t made_beats[$];

  // shadow and committed state as the registers describe it
  int shadow_width;
  int shadow_height;
  bit shadow_en;
  bit shadow_bypass;
  bit restart_pending;
  int width;
  int height;
  bit en;
  bit committed_any;
  bit identity;

  // committed format and restart of every frame, for the peak table monitor
  int frame_width[int];
  int frame_height[int];
  bit frame_restarted[int];

  // frames inside the block, from the input start of frame to the last output beat
  localparam int unsigned FRAMES_INSIDE = 4;
  int made_total[$];
  int out_total[$];
  int frames_left;

  // input length checks
  bit in_frame;
  int line;
  int beat;
  bit dropping;
  bit frame_error;
  logic [BEAT_BITS-1:0] last_data;
  logic [3:0] input_errors;

  // counts since reset
  int frames_in;
  int frames_out;
  longint beats_in;
  longint beats_out;
  longint beats_compared;
  int out_frame;
  int out_line;
  int out_beat;
  bit in_reset = 1'b0;

  function automatic int limit_width(input int value);
    value = value & ~15;
    if (value < int'(MIN_WIDTH)) return int'(MIN_WIDTH);
    if (value > MAX_LINE_WIDTH) return MAX_LINE_WIDTH;
    return value;
  endfunction

  function automatic int limit_height(input int value);
    value = value & ~7;
    if (value < int'(MIN_HEIGHT)) return int'(MIN_HEIGHT);
    if (value > int'(MAX_HEIGHT)) return int'(MAX_HEIGHT);
    return value;
  endfunction

  function automatic void apply_event(input model_event_t event_entry);
    case (event_entry.kind)
      EVENT_BEAT:
      tsh_model_input_beat(event_entry.data, int'(event_entry.user), int'(event_entry.last));
      EVENT_APB_WRITE:
      tsh_model_apb_write(int'(event_entry.addr), event_entry.wdata, int'(event_entry.strb));
      EVENT_READ_ERROR: tsh_model_read_error(event_entry.lo, event_entry.hi, event_entry.resp);
      default: tsh_model_write_error(event_entry.lo, event_entry.hi, event_entry.resp);
    endcase
  endfunction

  function automatic void feed_model();
    while (model_events.size() > 0 && tsh_model_output_count() == 0) begin
      apply_event(model_events.pop_front());
    end
  endfunction

  // only at points where the block has finished everything it was given
  function automatic void flush_model();
    while (model_events.size() > 0) apply_event(model_events.pop_front());
  endfunction

  function automatic void queue_read_error(input longint lo, input longint hi, input int resp);
    model_event_t event_entry;
    event_entry.kind = EVENT_READ_ERROR;
    event_entry.lo   = lo;
    event_entry.hi   = hi;
    event_entry.resp = resp;
    model_events.push_back(event_entry);
  endfunction

  function automatic void queue_write_error(input longint lo, input longint hi, input int resp);
    model_event_t event_entry;
    event_entry.kind = EVENT_WRITE_ERROR;
    event_entry.lo   = lo;
    event_entry.hi   = hi;
    event_entry.resp = resp;
    model_events.push_back(event_entry);
  endfunction

  function automatic void queue_beat(input logic [BEAT_BITS-1:0] data, input bit user,
                                     input bit last);
    model_event_t event_entry;
    event_entry.kind = EVENT_BEAT;
    event_entry.data = data;
    event_entry.user = user;
    event_entry.last = last;
    model_events.push_back(event_entry);
  endfunction

  function automatic void queue_apb_write(input logic [11:0] addr, input logic [31:0] data,
                                          input logic [3:0] strb);
    model_event_t event_entry;
    event_entry.kind  = EVENT_APB_WRITE;
    event_entry.addr  = addr;
    event_entry.wdata = data;
    event_entry.strb  = strb;
    model_events.push_back(event_entry);
  endfunction

  // error ranges describe the memory, so they outlast a reset of the block
  function automatic void clear();
    foreach (model_events[k]) begin
      if (model_events[k].kind == EVENT_READ_ERROR || model_events[k].kind == EVENT_WRITE_ERROR)
        apply_event(model_events[k]);
    end
    model_events.delete();
    dut_beats.delete();
    raster_beats.delete();
    made_beats.delete();
    shadow_width = (MAX_LINE_WIDTH < 1920) ? MAX_LINE_WIDTH : 1920;
    shadow_height = 1080;
    shadow_en = 1'b0;
    shadow_bypass = 1'b0;
    restart_pending = 1'b0;
    width = shadow_width;
    height = shadow_height;
    en = 1'b0;
    committed_any = 1'b0;
    identity = 1'b0;
    frame_width.delete();
    frame_height.delete();
    frame_restarted.delete();
    in_frame = 1'b0;
    line = 0;
    beat = 0;
    dropping = 1'b0;
    frame_error = 1'b0;
    last_data = '0;
    input_errors = '0;
    frames_in = 0;
    frames_out = 0;
    beats_in = 0;
    beats_out = 0;
    beats_compared = 0;
    made_total.delete();
    out_total.delete();
    frames_left = 0;
    out_frame = -1;
    out_line = 0;
    out_beat = 0;
    tsh_model_init(MAX_LINE_WIDTH, CACHE_KB, MAX_OUTSTANDING_READS);
    tsh_model_correlation(1);
    tsh_model_peak_reporting(1);
  endfunction

  function automatic void make_beat(input logic [BEAT_BITS-1:0] data);
    entry_t entry;
    entry.identity = identity;
    entry.tuser = line == 0 && beat == 0;
    entry.tlast = beat == width / BEAT_PIXELS - 1;
    entry.data = data;
    made_beats.push_back(entry);
    made_total[$]--;
    last_data = data;
    beat++;
    if (beat == width / BEAT_PIXELS) begin
      beat = 0;
      line++;
      if (line == height) end_frame();
    end
  endfunction

  // a frame's count turns positive once its last beat is known
  function automatic void end_frame();
    if (made_total.size() > 0 && made_total[$] < 0) made_total[$] = -made_total[$];
  endfunction

  function automatic void update_left();
    while (frames_left < made_total.size() && made_total[frames_left] > 0 &&
           frames_left < out_total.size() && out_total[frames_left] == made_total[frames_left]) begin
      frames_left++;
    end
  endfunction

  // a frame cut short by the end of the test has not completed
  function automatic int frames_completed();
    update_left();
    return frames_left;
  endfunction

  function automatic void pad_line();
    input_errors[0] = 1'b1;
    frame_error = 1'b1;
    while (beat != 0) make_beat(last_data);
  endfunction

  // restart rule, as far as the testbench can see it; a scene cut is not visible
  function automatic void commit();
    bit restarted;
    restarted = !committed_any || restart_pending || frame_error ||
        (shadow_en && !en) || shadow_width != width || shadow_height != height;
    width = shadow_width;
    height = shadow_height;
    en = shadow_en;
    frame_width[frames_in] = width;
    frame_height[frames_in] = height;
    frame_restarted[frames_in] = restarted || !en;
    identity = !en || restarted || shadow_bypass;
    restart_pending = 1'b0;
    committed_any = 1'b1;
  endfunction

  function automatic void input_beat(input logic [BEAT_BITS-1:0] data, input bit user,
                                     input bit last);
    beats_in++;
    if (user) begin
      if (in_frame) begin
        if (!dropping && beat != 0) pad_line();
        if (line < height) begin
          input_errors[2] = 1'b1;
          frame_error = 1'b1;
        end
        end_frame();
      end
      compare_raster();
      update_left();
      if (made_total.size() - frames_left >= FRAMES_INSIDE) begin
        tb_fail($sformatf(
                "start of frame %0d accepted with %0d frames inside, the oldest sent %0d of %0d beats",
                made_total.size(),
                made_total.size() - frames_left,
                (out_total.size() > frames_left) ? out_total[frames_left] : 0,
                made_total[frames_left]
                ));
      end
      made_total.push_back(0);
      commit();
      frames_in++;
      in_frame = 1'b1;
      line = 0;
      beat = 0;
      dropping = 1'b0;
      frame_error = 1'b0;
    end
    if (!in_frame) return;
    if (dropping) begin
      if (last) dropping = 1'b0;
      return;
    end
    if (line >= height) begin
      input_errors[3] = 1'b1;
      frame_error = 1'b1;
      return;
    end
    make_beat(data);
    if (last && beat != 0) begin
      pad_line();
    end else if (!last && beat == 0) begin
      input_errors[1] = 1'b1;
      frame_error = 1'b1;
      dropping = 1'b1;
    end
  endfunction

  // bytes without their strobe keep the shadow value, and clear nothing in ERROR
  function automatic void apb_write(input logic [11:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb);
    logic [31:0] old;
    old = '0;
    if (addr == REG_CTRL) begin
      old[CTRL_EN] = shadow_en;
      old[CTRL_BYPASS] = shadow_bypass;
      old[CTRL_RESTART] = restart_pending;
    end else if (addr == REG_FMT) begin
      old[12:0]  = 13'(shadow_width);
      old[28:16] = 13'(shadow_height);
    end
    for (int k = 0; k < 4; k++)
    if (!strb[k]) data[8*k+:8] = (addr == REG_ERROR) ? 8'h00 : old[8*k+:8];
    if (addr == REG_CTRL) begin
      shadow_en = data[CTRL_EN];
      shadow_bypass = data[CTRL_BYPASS];
      if (data[CTRL_RESTART]) restart_pending = 1'b1;
    end else if (addr == REG_FMT) begin
      shadow_width  = limit_width(int'(data[12:0]));
      shadow_height = limit_height(int'(data[28:16]));
    end else if (addr == REG_ERROR) begin
      input_errors = input_errors & ~data[3:0];
    end
  endfunction

  function automatic void output_beat(input logic [BEAT_BITS-1:0] data, input bit user,
                                      input bit last);
    beats_out++;
    if (user) frames_out++;
    dut_beats.push_back({user, last, data});
    raster_beats.push_back({user, last, data});
  endfunction

  function automatic string position();
    return $sformatf("output frame %0d line %0d beat %0d", out_frame, out_line, out_beat);
  endfunction

  function automatic void advance_position(input bit last);
    out_beat++;
    if (last) begin
      out_beat = 0;
      out_line++;
    end
  endfunction

  function automatic void compare_model();
    while (dut_beats.size() > 0) begin
      bit [BEAT_BITS-1:0] data;
      int user;
      int last;
      logic [BEAT_BITS+1:0] seen;
      feed_model();
      if (tsh_model_output_pop(data, user, last) == 0) break;
      seen = dut_beats.pop_front();
      if (seen[BEAT_BITS-1:0] !== data || seen[BEAT_BITS+1] !== user[0] ||
          seen[BEAT_BITS] !== last[0]) begin
        $display("ERROR m_axis beat %0d: tuser %0d tlast %0d data %024h", beats_compared,
                 seen[BEAT_BITS+1], seen[BEAT_BITS], seen[BEAT_BITS-1:0]);
        $display("ERROR model   beat %0d: tuser %0d tlast %0d data %024h", beats_compared, user,
                 last, data);
        tb_fail($sformatf("m_axis beat %0d differs from the model", beats_compared));
      end
      beats_compared++;
    end
  endfunction

  function automatic void compare_raster();
    while (raster_beats.size() > 0 && made_beats.size() > 0) begin
      logic [BEAT_BITS+1:0] seen;
      entry_t entry;
      seen  = raster_beats.pop_front();
      entry = made_beats.pop_front();
      if (seen[BEAT_BITS+1]) begin
        out_frame++;
        out_line = 0;
        out_beat = 0;
        out_total.push_back(0);
      end
      if (out_total.size() > 0) out_total[$]++;
      if (seen[BEAT_BITS+1] !== entry.tuser || seen[BEAT_BITS] !== entry.tlast) begin
        tb_fail($sformatf(
                "%s: tuser %0d tlast %0d where the raster has %0d %0d",
                position(),
                seen[BEAT_BITS+1],
                seen[BEAT_BITS],
                entry.tuser,
                entry.tlast
                ));
      end
      if (entry.identity && seen[BEAT_BITS-1:0] !== entry.data) begin
        $display("ERROR %s: %024h, input made %024h", position(), seen[BEAT_BITS-1:0], entry.data);
        tb_fail($sformatf("%s of an unchanged frame differs from the input", position()));
      end
      advance_position(seen[BEAT_BITS]);
    end
  endfunction

  // end of test: every stream drained and matched
  function automatic string drained();
    bit [BEAT_BITS-1:0] data;
    int user;
    int last;
    compare_model();
    flush_model();
    compare_model();
    compare_raster();
    if (dut_beats.size() > 0)
      return $sformatf("%0d m_axis beats the model does not expect", dut_beats.size());
    if (tsh_model_output_pop(data, user, last) != 0) begin
      return $sformatf("m_axis stopped after %0d beats, the model expects more", beats_compared);
    end
    if (raster_beats.size() > 0)
      return $sformatf("%0d m_axis beats beyond the input frames", raster_beats.size());
    if (made_beats.size() > 0)
      return $sformatf("%0d beats of the input frames never left", made_beats.size());
    return "";
  endfunction

  function automatic int pending_output();
    return made_beats.size();
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) clear();
      in_reset = 1'b1;
    end else begin
      in_reset = 1'b0;

      // output first, so that a frame leaving in this clock is no longer inside
      if (m_tvalid && m_tready) output_beat(m_tdata, m_tuser, m_tlast);
      compare_raster();

      if (s_tvalid && s_tready) begin
        queue_beat(s_tdata, s_tuser, s_tlast);
        input_beat(s_tdata, s_tuser, s_tlast);
      end
      if (psel && penable && pready && pwrite) begin
        queue_apb_write(paddr, pwdata, pstrb);
        apb_write(paddr, pwdata, pstrb);
      end
      compare_model();
      compare_raster();
    end
  end


endmodule
