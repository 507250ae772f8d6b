module tsh_tb_axis_sink (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          tvalid,
    output logic                          tready,
    input  logic [tsh_pkg::BEAT_BITS-1:0] tdata,
    input  logic                          tuser,
    input  logic                          tlast
);
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS
  } ready_e;

  // backpressure controls
  ready_e mode = READY_ALWAYS;
  int ready_percent = 70;
  int stall_per_million = 200;
  int stall_min = 200;
  int stall_max = 3000;

  // recorded beats, consumed by the scoreboard
  logic [BEAT_BITS+1:0] beats[$];
  bit record = 1'b1;

  // measurements
  longint beats_received = 0;
  longint lines_received = 0;
  int frames_received = 0;
  longint valid_stall_cycles = 0;
  longint frame_first_cycle[$];
  longint frame_last_cycle[$];
  longint frame_beats[$];
  longint last_beat_cycle = 0;

  int stall_left = 0;

  initial tready = 1'b0;

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      if (record) beats.push_back({tuser, tlast, tdata});
      if (tuser) begin
        frames_received++;
        frame_first_cycle.push_back(longint'(cycle));
        frame_last_cycle.push_back(longint'(cycle));
        frame_beats.push_back(0);
      end
      if (frame_beats.size() > 0) begin
        frame_beats[$]++;
        frame_last_cycle[$] = longint'(cycle);
      end
      beats_received++;
      if (tlast) lines_received++;
      last_beat_cycle = longint'(cycle);
    end
    if (rst_n && tvalid && !tready) valid_stall_cycles++;

    case (mode)
      READY_ALWAYS: tready <= 1'b1;
      READY_RANDOM: tready <= ($urandom % 100) < ready_percent;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          tready <= 1'b0;
        end else if (($urandom % 1000000) < stall_per_million) begin
          stall_left = urandom_between(stall_min, stall_max);
          tready <= 1'b0;
        end else begin
          tready <= ($urandom % 100) < ready_percent;
        end
      end
    endcase
  end

endmodule
