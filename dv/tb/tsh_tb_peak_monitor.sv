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

  typedef struct {
    int frame;
    int wx;
    int wy;
  } request_t;

  request_t waiting[$];

  // per frame, counted from 0 after reset like the model's commits
  int requests[int];
  int late_windows[int];
  bit late_seen[longint];
  longint requests_total = 0;
  longint late_total = 0;

  // tags follow the commits, so the live frame with a tag is the newest one that has it
  function automatic int frame_of(input int tag);
    int newest;
    newest = tsh_tb_top.u_sb.frames_in - 1;
    return newest - (((newest - tag) % CTX_DEPTH) + CTX_DEPTH) % CTX_DEPTH;
  endfunction

  function automatic int requests_of(input int frame);
    return requests.exists(frame) ? requests[frame] : 0;
  endfunction

  function automatic int late_of(input int frame);
    return late_windows.exists(frame) ? late_windows[frame] : 0;
  endfunction

  function automatic void report(input request_t request);
    longint key;
    key = longint'(request.frame) * WINDOWS + request.wy * (1 << WINDOW_COL_BITS) + request.wx;
    if (late_seen.exists(key)) return;
    late_seen[key] = 1'b1;
    late_windows[request.frame] = late_of(request.frame) + 1;
    late_total++;
    tsh_model_peak_late(request.frame, request.wx, request.wy);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      requests.delete();
      late_windows.delete();
      late_seen.delete();
    end else begin
      if (rsp_valid) begin
        if (waiting.size() == 0) begin
          tb_fail("peak table response without a request");
        end else begin
          request_t request;
          request = waiting.pop_front();
          if (!rsp_ready) report(request);
        end
      end
      if (req_valid) begin
        request_t request;
        request.frame = frame_of(int'(req_tag));
        request.wx = int'(req_window[WINDOW_COL_BITS-1:0]);
        request.wy = int'(req_window[WINDOW_INDEX_BITS-1:WINDOW_COL_BITS]);
        waiting.push_back(request);
        requests[request.frame] = requests_of(request.frame) + 1;
        requests_total++;
      end
    end
  end

endmodule
