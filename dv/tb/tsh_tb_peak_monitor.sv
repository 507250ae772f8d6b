module tsh_tb_peak_monitor (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  req_valid,
    input logic [     tsh_pkg::CTX_TAG_BITS-1:0] req_tag,
    input logic [tsh_pkg::WINDOW_INDEX_BITS-1:0] req_window,
    input logic                                  rsp_valid,
    input logic                                  rsp_ready
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  localparam int unsigned WINDOWS = 1 << WINDOW_INDEX_BITS;
  localparam int unsigned REQUESTS_PER_BLOCK = 3;

  typedef struct {
    int frame;
    int number;
    int wx;
    int wy;
  } request_t;

  request_t waiting[$];

  // per frame, counted from 0 after reset like the model's commits
  int requests[int];
  int not_ready[int];
  int late_windows[int];
  bit late_seen[longint];
  longint requests_total = 0;
  longint not_ready_total = 0;
  longint early_not_ready_total = 0;

  // tags follow the commits, so the live frame with a tag is the newest one that has it
  function automatic int frame_of(input int tag);
    int newest;
    newest = tsh_tb_top.u_sb.frames_in - 1;
    return newest - (((newest - tag) % CTX_DEPTH) + CTX_DEPTH) % CTX_DEPTH;
  endfunction

  function automatic int requests_of(input int frame);
    return requests.exists(frame) ? requests[frame] : 0;
  endfunction

  function automatic int not_ready_of(input int frame);
    return not_ready.exists(frame) ? not_ready[frame] : 0;
  endfunction

  // The model commits a frame only when its input reaches the model, after the
  // answers, so the frames that cannot be late are left out when the count is read.
  function automatic int late_of(input int frame);
    if (tsh_model_commit_searched(frame) == 0) return 0;
    if (frame > 0 && tsh_model_commit_searched(frame - 1) == 0) return 0;
    return late_windows.exists(frame) ? late_windows[frame] : 0;
  endfunction

  function automatic longint late_total();
    longint total = 0;
    foreach (late_windows[frame]) total += late_of(frame);
    return total;
  endfunction

  // A window is late when it is not ready for the own request of its first block. Blocks ask
  // three times each in block order, so the request number gives the block. A frame that is
  // not searched, and a frame after one, has no late window. The model says which frames those
  // are, because a restart by a scene cut is not visible at the ports.
  function automatic void count_late(input request_t request);
    int width;
    int height;
    int blocks_x;
    int block;
    int first;
    longint key;
    if (!tsh_tb_top.u_sb.frame_width.exists(request.frame)) return;
    if (tsh_tb_top.u_sb.frame_restarted.exists(
            request.frame - 1
        ) && tsh_tb_top.u_sb.frame_restarted[request.frame-1])
      return;
    width  = tsh_tb_top.u_sb.frame_width[request.frame];
    height = tsh_tb_top.u_sb.frame_height[request.frame];
    if (request.wx >= width / WINDOW_PIXELS || request.wy >= height / WINDOW_PIXELS) return;
    blocks_x = width / BLOCK_WIDTH;
    block = request.number / REQUESTS_PER_BLOCK;
    first = request.wy * (WINDOW_PIXELS / BLOCK_HEIGHT) * blocks_x +
        request.wx * (WINDOW_PIXELS / BLOCK_WIDTH);

    // a neighbour asked before its own first block does not become late
    if (block < first) early_not_ready_total++;
    if (block != first || request.number % REQUESTS_PER_BLOCK != 0) return;
    key = longint'(request.frame) * WINDOWS + request.wy * (1 << WINDOW_COL_BITS) + request.wx;
    if (late_seen.exists(key)) return;
    late_seen[key] = 1'b1;
    late_windows[request.frame] = (late_windows.exists(request.frame) ?
        late_windows[request.frame] : 0) + 1;
  endfunction

  final begin
    foreach (requests[frame]) begin
      $display("peak table: frame %0d, %0d requests, %0d not ready, %0d windows late", frame,
               requests[frame], not_ready_of(frame), late_of(frame));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      requests.delete();
      not_ready.delete();
      late_windows.delete();
      late_seen.delete();
    end else begin
      if (rsp_valid) begin
        if (waiting.size() == 0) begin
          tb_fail("peak table response without a request");
        end else begin
          request_t request;
          request = waiting.pop_front();
          if (!rsp_ready) begin
            not_ready[request.frame] = not_ready_of(request.frame) + 1;
            not_ready_total++;
            count_late(request);
          end
          tsh_model_peak_answer(request.frame, request.wx, request.wy, int'(rsp_ready));
        end
      end
      if (req_valid) begin
        request_t request;
        request.frame = frame_of(int'(req_tag));
        request.number = requests_of(request.frame);
        request.wx = int'(req_window[WINDOW_COL_BITS-1:0]);
        request.wy = int'(req_window[WINDOW_INDEX_BITS-1:WINDOW_COL_BITS]);
        waiting.push_back(request);
        requests[request.frame] = requests_of(request.frame) + 1;
        requests_total++;
      end
    end
  end

endmodule
