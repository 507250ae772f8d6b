module tsh_corr_dec
  import tsh_pkg::*;
  import tsh_corr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  addr_t                                     job_addr,
    input  logic                                      job_valid,
    output logic                                      job_done,
    output logic                                      job_error,
           tsh_axi_rd_if.client                       rd,
    output logic                                      sample_valid,
    input  logic                                      sample_ready,
    output logic                [DEC_SAMPLE_BITS-1:0] sample,
    output logic                                      sample_last,
    output logic                                      read_error
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned BURST_BEATS = 8;
  localparam int unsigned BURSTS = DEC_WINDOW_BYTES / (BURST_BEATS * AXI_BEAT_BYTES);
  localparam int unsigned LANES = AXI_DATA_BITS / DEC_SAMPLE_BITS;
  localparam int unsigned BEAT_INDEX_BITS = $clog2(BURST_BEATS);
  localparam int unsigned BURST_COUNT_BITS = $clog2(BURSTS + 1);
  localparam int unsigned LANE_BITS = $clog2(LANES);
  localparam int unsigned BURST_BYTE_BITS = $clog2(BURST_BEATS * AXI_BEAT_BYTES);
  localparam axi_len_t BURST_LEN = axi_len_t'(BURST_BEATS - 1);

  typedef logic [BEAT_INDEX_BITS:0] beat_count_t;

  logic        [BURST_COUNT_BITS-1:0] issued;
  logic                               issue_slot;
  logic        [           SLOTS-1:0] slot_busy;
  beat_count_t                        slot_beats    [SLOTS];
  logic        [           SLOTS-1:0] slot_error;
  logic                               ar_fire;
  logic                               beat_slot;
  logic                               fetch_slot;
  logic        [ BEAT_INDEX_BITS-1:0] fetch_beat;
  logic                               fetch;
  logic                               fetch_last;
  logic                               beat_valid;
  logic        [       LANE_BITS-1:0] lane;
  logic        [      POINT_BITS-1:0] sent;
  logic                               sample_fire;
  logic                               beat_used;
  logic                               error_seen;
  axi_data_t                          beat_data;

  // tag slot bit only
  // verilator lint_off UNUSEDSIGNAL
  rd_tag_t                            r_tag_unused;
  logic                               r_last_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign r_tag_unused = rd.r_tag;
  assign r_last_unused = rd.r_last;

  // one burst per free slot
  assign rd.ar_valid = job_valid && issued != BURST_COUNT_BITS'(BURSTS) && !slot_busy[issue_slot];
  assign rd.ar_addr = job_addr + addr_t'({issued, BURST_BYTE_BITS'(0)});
  assign rd.ar_len = BURST_LEN;
  assign rd.ar_tag = rd_tag_t'(issue_slot);
  assign ar_fire = rd.ar_valid && rd.ar_ready;

  // landing, slots may interleave
  assign beat_slot = rd.r_tag[0];

  tsh_ram_1r1w #(
      .DEPTH(SLOTS * BURST_BEATS),
      .WIDTH(AXI_DATA_BITS)
  ) u_beats (
      .clk  (clk),
      .re   (fetch),
      .raddr({fetch_slot, fetch_beat}),
      .rdata(beat_data),
      .we   (rd.r_valid),
      .waddr({beat_slot, slot_beats[beat_slot][BEAT_INDEX_BITS-1:0]}),
      .wdata(rd.r_data)
  );

  // the last word read stays on rdata as the beat being sent
  assign sample_fire = sample_valid && sample_ready;
  assign beat_used = sample_fire && lane == '1;
  assign fetch = (!beat_valid || beat_used) &&
      slot_beats[fetch_slot] > beat_count_t'(fetch_beat) && (slot_busy[fetch_slot]);
  assign fetch_last = fetch_beat == BEAT_INDEX_BITS'(BURST_BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      issue_slot <= 1'b0;
      slot_busy <= '0;
      slot_error <= '0;
      fetch_slot <= 1'b0;
      fetch_beat <= '0;
      beat_valid <= 1'b0;
      lane <= '0;
      sent <= '0;
      error_seen <= 1'b0;
      read_error <= 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_beats[i] <= '0;
      end
    end else begin
      read_error <= rd.r_valid && rd.r_resp != AXI_RESP_OKAY;

      if (rd.r_valid) begin
        slot_beats[beat_slot] <= slot_beats[beat_slot] + 1'b1;
        if (rd.r_resp != AXI_RESP_OKAY) begin
          slot_error[beat_slot] <= 1'b1;
        end
      end

      if (ar_fire) begin
        issued <= issued + 1'b1;
        issue_slot <= !issue_slot;
        slot_busy[issue_slot] <= 1'b1;
        slot_beats[issue_slot] <= '0;
        slot_error[issue_slot] <= 1'b0;
      end

      if (fetch) begin
        fetch_beat <= fetch_last ? '0 : fetch_beat + 1'b1;
        if (fetch_last) begin
          fetch_slot <= !fetch_slot;
          slot_busy[fetch_slot] <= 1'b0;
        end
      end

      if (fetch) begin
        beat_valid <= 1'b1;
      end else if (beat_used) begin
        beat_valid <= 1'b0;
      end

      if (sample_fire) begin
        lane <= lane + 1'b1;
        sent <= sent + 1'b1;
      end

      if (fetch && fetch_last && (slot_error[fetch_slot] ||
          (rd.r_valid && beat_slot == fetch_slot && rd.r_resp != AXI_RESP_OKAY))) begin
        error_seen <= 1'b1;
      end

      if (job_done) begin
        issued <= '0;
        error_seen <= 1'b0;
      end
    end
  end

  assign sample_valid = beat_valid;
  assign sample = beat_data[lane*DEC_SAMPLE_BITS+:DEC_SAMPLE_BITS];
  assign sample_last = sent == '1;
  assign job_done = sample_fire && sample_last;
  assign job_error = error_seen;

endmodule
