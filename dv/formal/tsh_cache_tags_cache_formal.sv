module tsh_cache_tags_cache_formal
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter int unsigned CACHE_KB              = 16,
    parameter int unsigned MAX_OUTSTANDING_READS = 8
) (
    input logic clk,
    input logic rst_n,

    input frame_ctx_t                 ctx_in [CTX_DEPTH],
    input logic       [CTX_DEPTH-1:0] live_in,

    input logic       rotate_request,
    input ctx_tag_t   rotate_tag,
    input block_seq_t rotate_first_seq,
    input block_seq_t rotate_oldest,

    input logic             luma_valid,
    input block_seq_t       luma_seq,
    input coord_t           luma_x,
    input coord_t           luma_y,
    input logic       [6:0] luma_width,
    input logic       [4:0] luma_height,

    input logic             chroma_valid,
    input block_seq_t       chroma_seq,
    input coord_t           chroma_x,
    input coord_t           chroma_y,
    input logic       [6:0] chroma_width,
    input logic       [4:0] chroma_height,

    input logic       match_valid,
    input block_seq_t match_seq,
    input coord_t     match_x,
    input coord_t     match_y,
    input logic       mc_valid,
    input block_seq_t mc_seq,
    input coord_t     mc_x,
    input coord_t     mc_y,
    input logic       chroma_read_valid,
    input block_seq_t chroma_read_seq,
    input coord_t     chroma_read_x,
    input coord_t     chroma_read_y,

    input logic            ar_ready,
    input logic            r_valid,
    input axi_data_t       r_data,
    input logic      [1:0] r_resp,
    input logic            r_last,
    input rd_tag_t         r_tag
);

  localparam int unsigned LUMA_SETS = CACHE_KB / 2;
  localparam int unsigned LUMA_WAYS = 16;
  localparam int unsigned CHROMA_WAYS = (CACHE_KB <= 32) ? 16 : 8;
  localparam int unsigned CHROMA_SETS = 2 * CACHE_KB / CHROMA_WAYS;
  localparam int unsigned CHROMA_ROWS = ($clog2(CHROMA_SETS) >= 4) ? 2 : 1;
  localparam logic [1:0] ROTATE_WAIT = 2'd1;

  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // the requester holds a rotation request and its fields until done
  logic       request_open;
  ctx_tag_t   request_tag;
  block_seq_t request_first_seq;

  always_ff @(posedge clk) begin
    request_open      <= rst_n && rotate_request && !rotate.done;
    request_tag       <= rotate_tag;
    request_first_seq <= rotate_first_seq;
  end

  always_comb begin
    if (rst_n && request_open) begin
      assume (rotate_request && rotate_tag == request_tag && rotate_first_seq == request_first_seq);
    end
  end

  tsh_ctx_if ctx ();
  tsh_rotate_if rotate ();
  tsh_cache_pin_if pin_luma ();
  tsh_cache_pin_if pin_chroma ();
  tsh_cache_read_if read_match ();
  tsh_cache_read_if read_mc ();
  tsh_cache_read_if read_chroma ();
  tsh_axi_rd_if fill ();
  logic ref_read_error;

  for (genvar tag = 0; tag < CTX_DEPTH; tag++) begin : g_ctx
    assign ctx.ctx[tag] = ctx_in[tag];
  end
  assign ctx.live = live_in;
  assign ctx.start = 1'b0;
  assign ctx.input_error = 1'b0;
  assign ctx.full = 1'b0;
  assign ctx.start_tag = '0;
  assign ctx.next = '0;
  assign ctx.retire = 1'b0;
  assign ctx.retire_tag = '0;

  assign rotate.request = rotate_request;
  assign rotate.tag = rotate_tag;
  assign rotate.first_seq = rotate_first_seq;
  assign rotate.oldest = rotate_oldest;

  assign pin_luma.valid = luma_valid;
  assign pin_luma.seq = luma_seq;
  assign pin_luma.x = luma_x;
  assign pin_luma.y = luma_y;
  assign pin_luma.width = luma_width;
  assign pin_luma.height = luma_height;

  assign pin_chroma.valid = chroma_valid;
  assign pin_chroma.seq = chroma_seq;
  assign pin_chroma.x = chroma_x;
  assign pin_chroma.y = chroma_y;
  assign pin_chroma.width = chroma_width;
  assign pin_chroma.height = chroma_height;

  assign read_match.req_valid = match_valid;
  assign read_match.req_seq = match_seq;
  assign read_match.req_x = match_x;
  assign read_match.req_y = match_y;
  assign read_mc.req_valid = mc_valid;
  assign read_mc.req_seq = mc_seq;
  assign read_mc.req_x = mc_x;
  assign read_mc.req_y = mc_y;
  assign read_chroma.req_valid = chroma_read_valid;
  assign read_chroma.req_seq = chroma_read_seq;
  assign read_chroma.req_x = chroma_read_x;
  assign read_chroma.req_y = chroma_read_y;

  assign fill.ar_ready = ar_ready;
  assign fill.r_valid = r_valid;
  assign fill.r_data = r_data;
  assign fill.r_resp = r_resp;
  assign fill.r_last = r_last;
  assign fill.r_tag = r_tag;

  tsh_cache #(
      .CACHE_KB             (CACHE_KB),
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) u_cache (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx           (ctx),
      .rotate        (rotate),
      .pin_luma      (pin_luma),
      .pin_chroma    (pin_chroma),
      .read_match    (read_match),
      .read_mc       (read_mc),
      .read_chroma   (read_chroma),
      .fill          (fill),
      .ref_read_error(ref_read_error)
  );

  function automatic logic aligned(line_t base, int unsigned rows);
    return !base.tc[0] && (rows == 1 || !base.hr[0]);
  endfunction

  logic luma_live;
  logic chroma_live;

  always_comb begin
    luma_live = 1'b0;
    for (int set = 0; set < LUMA_SETS; set++) begin
      for (int way = 0; way < LUMA_WAYS; way++) begin
        if (u_cache.u_luma_tags.state[set][way] != LINE_INVALID ||
            u_cache.u_luma_tags.pinned[set][way]) begin
          luma_live = 1'b1;
        end
      end
    end
    chroma_live = 1'b0;
    for (int set = 0; set < CHROMA_SETS; set++) begin
      for (int way = 0; way < CHROMA_WAYS; way++) begin
        if (u_cache.u_chroma_tags.state[set][way] != LINE_INVALID ||
            u_cache.u_chroma_tags.pinned[set][way]) begin
          chroma_live = 1'b1;
        end
      end
    end
  end

  // properties, and the step rule of the tag store harness
  always_comb begin
    if (rst_n) begin
      no_line_survives_rotation : assert (!rotate.done || (!luma_live && !chroma_live));
      rotation_waits_for_fills :
      assert (!u_cache.invalidate || (u_cache.mshr_idle && rotate.request &&
          rotate.oldest == rotate.first_seq));
      luma_step_aligned : assert (!u_cache.luma_step_valid || aligned(u_cache.luma_step.base, 2));
      chroma_step_aligned :
      assert (!u_cache.chroma_step_valid || aligned(u_cache.chroma_step.base, CHROMA_ROWS));
    end
  end

  // lemmas on the rotation wait and the steps held by the walkers
  always_comb begin
    if (rst_n) begin
      wait_has_request : assert (u_cache.rotate_state != ROTATE_WAIT || request_open);
      luma_held_aligned :
      assert (!u_cache.u_luma_walk.held_valid || aligned(u_cache.u_luma_walk.held.base, 2));
      chroma_held_aligned :
      assert (!u_cache.u_chroma_walk.held_valid || aligned(
          u_cache.u_chroma_walk.held.base, CHROMA_ROWS
      ));
    end
  end

  // a rotation that clears a valid, pinned line of each group
  logic luma_valid_pinned;
  logic chroma_valid_pinned;

  always_comb begin
    luma_valid_pinned = 1'b0;
    for (int set = 0; set < LUMA_SETS; set++) begin
      for (int way = 0; way < LUMA_WAYS; way++) begin
        if (u_cache.u_luma_tags.state[set][way] == LINE_VALID &&
            u_cache.u_luma_tags.pinned[set][way]) begin
          luma_valid_pinned = 1'b1;
        end
      end
    end
    chroma_valid_pinned = 1'b0;
    for (int set = 0; set < CHROMA_SETS; set++) begin
      for (int way = 0; way < CHROMA_WAYS; way++) begin
        if (u_cache.u_chroma_tags.state[set][way] == LINE_VALID &&
            u_cache.u_chroma_tags.pinned[set][way]) begin
          chroma_valid_pinned = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      rotation_of_valid_luma : cover (u_cache.invalidate && luma_valid_pinned);
      rotation_of_valid_chroma : cover (u_cache.invalidate && chroma_valid_pinned);
    end
  end

endmodule
