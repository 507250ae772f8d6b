module tsh_ctrl_ctx
  import tsh_pkg::*;
  import tsh_ctrl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           tsh_ctx_if.ctrl                      ctx,
           tsh_lut_if.ctrl                      lut_match,
           tsh_lut_if.ctrl                      lut_filter,
    input  shadow_t                             shadow,
    input  noise_lut_t                          noise_lut,
    input  logic           [FRAME_NUM_BITS-1:0] frame_number,
    input  logic                                scene_cut,
    output ctx_status_t                         ctx_status
);

  localparam logic [1:0] LAST_BUFFER = 2'(REF_BUFFERS - 1);
  localparam base_t DEC_SLOT = base_t'(DEC_SLOT_BYTES >> BASE_ALIGN_BITS);
  localparam base_t SPEC_SLOT = base_t'(SPEC_SLOT_BYTES >> BASE_ALIGN_BITS);
  localparam base_t VEC_SLOT = base_t'(VEC_SLOT_BYTES >> BASE_ALIGN_BITS);

  // ceil(log2(tiles)) for the tile row pitch
  function automatic logic [TILE_PITCH_BITS-1:0] pitch_log2(logic [DIM_BITS-5:0] tiles);
    logic [TILE_PITCH_BITS-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < DIM_BITS - 4; bit_index++) begin
      if ((DIM_BITS - 4)'(1 << bit_index) < tiles) begin
        result = TILE_PITCH_BITS'(bit_index + 1);
      end
    end
    return result;
  endfunction

  // ring state
  frame_ctx_t                 ring             [CTX_DEPTH];
  logic       [CTX_DEPTH-1:0] live;
  ctx_tag_t                   start_tag;

  // rotation and restart state
  logic                       first_frame;
  logic                       scene_pending;
  logic                       previous_en;
  dim_t                       previous_width;
  dim_t                       previous_height;
  logic       [          1:0] ref_index;
  logic                       slot_parity;
  base_t                      ref_written;
  base_t                      dec_written;
  base_t                      spec_written;
  base_t                      vec_written;
  logic                       newest_restarted;
  logic                       newest_en;
  logic                       newest_bypass;

  // next context
  frame_ctx_t                 next;
  base_t                      ref_base;
  base_t                      dec_base;
  base_t                      spec_base;
  base_t                      vec_base;
  logic                       restart;

  always_comb begin
    unique case (ref_index)
      2'd1: ref_base = shadow.base[BASE_REF1];
      2'd2: ref_base = shadow.base[BASE_REF2];
      default: ref_base = shadow.base[BASE_REF0];
    endcase
  end

  assign dec_base = shadow.base[BASE_DEC] + (slot_parity ? DEC_SLOT : '0);
  assign spec_base = shadow.base[BASE_SPEC] + (slot_parity ? SPEC_SLOT : '0);
  assign vec_base = shadow.base[BASE_VEC] + (slot_parity ? VEC_SLOT : '0);

  assign restart = first_frame
      || shadow.restart
      || (shadow.en && !previous_en)
      || shadow.width != previous_width
      || shadow.height != previous_height
      || ctx.input_error
      || scene_pending;

  always_comb begin
    next                 = '0;
    next.number          = frame_number;
    next.en              = shadow.en;
    next.bypass          = shadow.bypass;
    next.restart         = restart;
    next.width           = shadow.width;
    next.height          = shadow.height;
    next.tile_pitch_log2 = pitch_log2(shadow.width[DIM_BITS-1:4]);
    next.k_min           = shadow.k_min;
    next.k_max           = shadow.k_max;
    next.chroma_gain     = shadow.chroma_gain;
    next.peak_frac       = shadow.peak_frac;
    next.lambda          = shadow.lambda;
    next.conf_gain       = shadow.conf_gain;
    next.cut_frac        = shadow.cut_frac;
    next.ref_wr_index    = ref_index;
    next.ref_rd_index    = (ref_index == '0) ? LAST_BUFFER : ref_index - 1'b1;
    next.ref_wr_base     = {ref_base, BASE_ALIGN_BITS'(0)};
    next.ref_rd_base     = {ref_written, BASE_ALIGN_BITS'(0)};
    next.dec_wr_base     = {dec_base, BASE_ALIGN_BITS'(0)};
    next.dec_rd_base     = {dec_written, BASE_ALIGN_BITS'(0)};
    next.spec_wr_base    = {spec_base, BASE_ALIGN_BITS'(0)};
    next.spec_rd_base    = {spec_written, BASE_ALIGN_BITS'(0)};
    next.vec_wr_base     = {vec_base, BASE_ALIGN_BITS'(0)};
    next.vec_rd_base     = {vec_written, BASE_ALIGN_BITS'(0)};
  end

  // commit and retire
  logic [CTX_DEPTH-1:0] start_mask;
  logic [CTX_DEPTH-1:0] retire_mask;

  assign start_mask  = ctx.start ? CTX_DEPTH'(1) << start_tag : '0;
  assign retire_mask = ctx.retire ? CTX_DEPTH'(1) << ctx.retire_tag : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < CTX_DEPTH; entry++) begin
        ring[entry] <= '0;
      end
      live             <= '0;
      start_tag        <= '0;
      first_frame      <= 1'b1;
      scene_pending    <= 1'b0;
      previous_en      <= 1'b0;
      previous_width   <= '0;
      previous_height  <= '0;
      ref_index        <= '0;
      slot_parity      <= 1'b0;
      ref_written      <= '0;
      dec_written      <= '0;
      spec_written     <= '0;
      vec_written      <= '0;
      newest_restarted <= 1'b0;
      newest_en        <= 1'b0;
      newest_bypass    <= 1'b0;
    end else begin
      live <= (live & ~retire_mask) | start_mask;

      // a cut reported in the commit clock belongs to the next frame
      if (ctx.start) begin
        scene_pending <= scene_cut;
      end else if (scene_cut) begin
        scene_pending <= 1'b1;
      end

      if (ctx.start) begin
        ring[start_tag]  <= next;
        start_tag        <= start_tag + 1'b1;
        first_frame      <= 1'b0;
        previous_en      <= shadow.en;
        previous_width   <= shadow.width;
        previous_height  <= shadow.height;
        newest_restarted <= restart;
        newest_en        <= shadow.en;
        newest_bypass    <= shadow.bypass;
        if (shadow.en) begin
          ref_index    <= (ref_index == LAST_BUFFER) ? '0 : ref_index + 1'b1;
          slot_parity  <= !slot_parity;
          ref_written  <= ref_base;
          dec_written  <= dec_base;
          spec_written <= spec_base;
          vec_written  <= vec_base;
        end
      end
    end
  end

  assign ctx_status = '{
          restarted: newest_restarted,
          en: newest_en,
          bypass: newest_bypass,
          frames: FRAMES_BITS'($countones(live))
      };

  assign ctx.next = next;
  assign ctx.start_tag = start_tag;
  assign ctx.full = live[start_tag];
  assign ctx.live = live;

  assign ctx.ctx = ring;

  // Every tag has its own lut bank, copied whole at the commit. The banks are
  // data only and read one clock after the request.
  noise_lut_t lut_bank[CTX_DEPTH];

  always_ff @(posedge clk) begin
    if (ctx.start) begin
      lut_bank[start_tag] <= noise_lut;
    end
  end

  always_ff @(posedge clk) begin
    lut_match.sigma  <= lut_bank[lut_match.tag][lut_match.index];
    lut_filter.sigma <= lut_bank[lut_filter.tag][lut_filter.index];
  end

endmodule
