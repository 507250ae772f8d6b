module tsh_matcher_prefetch
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        in_valid,
    output logic        in_ready,
    input  block_info_t in_info,
    input  candidates_t in_candidates,
    input  neighbours_t in_neighbours,

    tsh_cache_pin_if.matcher pin_luma,
    tsh_rotate_if.requester rotate,
    input logic ref_done,
    output logic peak_late,
    output ctx_tag_t peak_late_tag,

    output logic            out_valid,
    input  logic            out_pop,
    output prefetch_entry_t out_entry
);

  localparam int unsigned AHEAD_BITS = $clog2(PREFETCH_BLOCKS + 1);
  localparam int unsigned FRAME_COUNT_BITS = 4;
  localparam int unsigned SEAM_REGION = MAX_CANDIDATES;
  localparam logic signed [MV_BITS:0] REACH = (MV_BITS + 1)'(REFINE_REACH);
  localparam logic signed [MV_BITS:0] X_LIMIT = (MV_BITS + 1)'(MV_X_LIMIT);
  localparam logic signed [MV_BITS:0] Y_LIMIT = (MV_BITS + 1)'(MV_Y_LIMIT);

  typedef logic [FRAME_COUNT_BITS-1:0] frame_count_t;
  typedef logic signed [MV_BITS:0] wide_mv_t;

  // mc region union over REFINE_REACH
  function automatic region_t footprint(input mv_t mv, input coord_t x0, input coord_t y0);
    wide_mv_t low_x;
    wide_mv_t high_x;
    wide_mv_t low_y;
    wide_mv_t high_y;
    region_t  region;
    low_x  = wide_mv_t'(mv.x) - REACH;
    high_x = wide_mv_t'(mv.x) + REACH;
    low_y  = wide_mv_t'(mv.y) - REACH;
    high_y = wide_mv_t'(mv.y) + REACH;
    if (low_x < -X_LIMIT) low_x = -X_LIMIT;
    if (high_x > X_LIMIT) high_x = X_LIMIT;
    if (low_y < -Y_LIMIT) low_y = -Y_LIMIT;
    if (high_y > Y_LIMIT) high_y = Y_LIMIT;
    region.x = x0 + (coord_t'(low_x) >>> 1);
    region.y = y0 + (coord_t'(low_y) >>> 1);
    region.width = 7'((high_x >>> 1) - (low_x >>> 1) + wide_mv_t'(REGION_WIDTH));
    region.height = 5'((high_y >>> 1) - (low_y >>> 1) + wide_mv_t'(2 * REGION_HEIGHT));
    return region;
  endfunction

  // read 0 at above vector
  function automatic region_t seam(input mv_t mv, input coord_t x0, input coord_t y0);
    region_t region;
    region.x = x0 + (coord_t'(mv.x) >>> 1);
    region.y = y0 + (coord_t'(mv.y) >>> 1);
    region.width = 7'(REGION_WIDTH);
    region.height = 5'(REGION_HEIGHT);
    return region;
  endfunction

  typedef enum logic [2:0] {
    PREFETCH_IDLE,
    PREFETCH_REFERENCE,
    PREFETCH_ROTATE,
    PREFETCH_REGIONS,
    PREFETCH_LOOKUP
  } prefetch_state_e;

  prefetch_state_e state;
  prefetch_entry_t held;
  logic [LUMA_REGIONS-1:0] remaining;
  region_t regions[LUMA_REGIONS];

  // blocks ahead of the search
  logic queue_full;
  logic queue_empty;
  logic [AHEAD_BITS-1:0] queued;
  logic [AHEAD_BITS:0] ahead;
  logic push;

  assign ahead = (AHEAD_BITS + 1)'(queued) + (AHEAD_BITS + 1)'(state != PREFETCH_IDLE);

  // reference done count
  frame_count_t en_frames;
  frame_count_t ref_frames;
  frame_count_t ref_gap;
  logic ref_written;

  assign ref_gap = en_frames - ref_frames;
  assign ref_written = ref_gap == '0 || ref_gap[FRAME_COUNT_BITS-1];

  // admission
  logic admit;
  logic rotate_first;

  assign rotate_first = in_info.frame_first && in_info.searched;
  assign in_ready = (state == PREFETCH_IDLE && !rotate_first && ahead < (AHEAD_BITS + 1)'(PREFETCH_BLOCKS)) ||
      (state == PREFETCH_ROTATE && rotate.done);
  assign admit = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PREFETCH_IDLE;
      en_frames <= '0;
      ref_frames <= '0;
      rotate.request <= 1'b0;
      peak_late <= 1'b0;
      peak_late_tag <= '0;
    end else begin
      peak_late <= admit && in_info.late_window;
      if (admit) begin
        peak_late_tag <= in_info.tag;
      end
      if (ref_done) begin
        ref_frames <= ref_frames + 1'b1;
      end
      if (admit && in_info.frame_first && in_info.en) begin
        en_frames <= en_frames + 1'b1;
      end

      case (state)
        PREFETCH_IDLE: begin
          if (admit) begin
            state <= in_info.searched ? PREFETCH_REGIONS : PREFETCH_IDLE;
          end else if (in_valid && rotate_first && ahead < (AHEAD_BITS + 1)'(PREFETCH_BLOCKS)) begin
            state <= PREFETCH_REFERENCE;
          end
        end
        PREFETCH_REFERENCE: begin
          if (ref_written) begin
            state <= PREFETCH_ROTATE;
            rotate.request <= 1'b1;
          end
        end
        PREFETCH_ROTATE: begin
          if (rotate.done) begin
            state <= in_info.searched ? PREFETCH_REGIONS : PREFETCH_IDLE;
            rotate.request <= 1'b0;
          end
        end
        PREFETCH_REGIONS: state <= PREFETCH_LOOKUP;
        PREFETCH_LOOKUP: begin
          if (push) begin
            state <= PREFETCH_IDLE;
          end
        end
        default: state <= PREFETCH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == PREFETCH_REFERENCE) begin
      rotate.tag <= in_info.tag;
      rotate.first_seq <= in_info.index[BLOCK_SEQ_BITS-1:0];
    end
  end

  // regions of the held block
  always_ff @(posedge clk) begin
    if (admit) begin
      held <= '{info: in_info, candidates: in_candidates, neighbours: in_neighbours};
    end
    if (state == PREFETCH_REGIONS) begin
      for (int k = 0; k < MAX_CANDIDATES; k++) begin
        regions[k] <=
            footprint(held.candidates.list[k], block_x(held.info.col), block_y(held.info.row));
      end
      regions[SEAM_REGION] <= seam(
          held.neighbours.above_mv, block_x(held.info.col), block_y(held.info.row)
      );
    end
  end

  // region lookups in turn
  logic pin_free;
  logic [LUMA_REGIONS-1:0] next_region;
  logic [$clog2(LUMA_REGIONS)-1:0] next_index;

  assign pin_free = !pin_luma.valid || pin_luma.ready;

  always_comb begin
    next_region = '0;
    next_index  = '0;
    for (int k = LUMA_REGIONS - 1; k >= 0; k--) begin
      if (remaining[k]) begin
        next_index = ($clog2(LUMA_REGIONS))'(k);
      end
    end
    next_region[next_index] = remaining[next_index];
  end

  assign push = (state == PREFETCH_LOOKUP && remaining == '0 && pin_free) ||
      (admit && !in_info.searched);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pin_luma.valid <= 1'b0;
      remaining <= '0;
    end else begin
      if (state == PREFETCH_REGIONS) begin
        remaining <= {held.neighbours.above_usable, held.candidates.keep};
      end else if (state == PREFETCH_LOOKUP && pin_free) begin
        pin_luma.valid <= remaining != '0;
        remaining <= remaining & ~next_region;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == PREFETCH_LOOKUP && pin_free && remaining != '0) begin
      pin_luma.seq <= held.info.index[BLOCK_SEQ_BITS-1:0];
      pin_luma.x <= regions[next_index].x;
      pin_luma.y <= regions[next_index].y;
      pin_luma.width <= regions[next_index].width;
      pin_luma.height <= regions[next_index].height;
    end
  end

  // the queue to the search
  prefetch_entry_t push_entry;

  assign push_entry = admit ?
      '{info: in_info, candidates: in_candidates, neighbours: in_neighbours}
      : held;

  tsh_fifo #(
      .DEPTH(PREFETCH_BLOCKS),
      .WIDTH($bits(prefetch_entry_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .full     (queue_full),
      .pop      (out_pop),
      .pop_data (out_entry),
      .empty    (queue_empty),
      .count    (queued)
  );

  assign out_valid = !queue_empty;

  // never full on admission
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_full;
  assign unused_full = queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
