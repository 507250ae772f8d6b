module tsh_ctrl_ctx
  import tsh_pkg::*;
  import tsh_ctrl_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           tsh_ctx_if.ctrl                      ctx,
           tsh_lut_if.ctrl                      lut_match,
           tsh_lut_if.ctrl                      lut_filter,
           tsh_lut_if.ctrl                      lut_stats,
    input  shadow_t                             shadow,
    input  noise_lut_t                          noise_lut,
    input  logic           [FRAME_NUM_BITS-1:0] frame_number,
    output ctx_status_t                         ctx_status
);

  localparam logic [1:0] LAST_BUFFER = 2'(REF_BUFFERS - 1);
  localparam base_t DEC_SLOT = base_t'(DEC_SLOT_BYTES >> BASE_ALIGN_BITS);
  localparam base_t SPEC_SLOT = base_t'(SPEC_SLOT_BYTES >> BASE_ALIGN_BITS);
  localparam base_t VEC_SLOT = base_t'(VEC_SLOT_BYTES >> BASE_ALIGN_BITS);

  // tile row pitch bits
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
      || ctx.input_error;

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

  // Filtered frames take the two LUT banks in turn. The earlier owner of a bank has made its
  // last read by then, or the frame between them was short and restarted this one.
  if (LB_LINES > MIN_HEIGHT) begin : g_bad_banks
    $error("two noise lut banks need a line buffer shorter than the smallest frame");
  end

  localparam int unsigned LUT_BANKS = 2;
  localparam int unsigned LUT_PORTS = 3;

  logic take_bank;
  logic newest_bank;
  logic [CTX_DEPTH-1:0] tag_bank;
  noise_lut_t lut_bank[LUT_BANKS];

  assign take_bank = ctx.start && shadow.en && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_bank <= 1'b1;
      tag_bank    <= '0;
    end else if (take_bank) begin
      newest_bank         <= !newest_bank;
      tag_bank[start_tag] <= !newest_bank;
    end
  end

  // data-only banks, loaded at commit
  always_ff @(posedge clk) begin
    if (take_bank) begin
      lut_bank[!newest_bank] <= noise_lut;
    end
  end

  // read ports, one-clock latency
  ctx_tag_t read_tag[LUT_PORTS];
  logic [LUT_INDEX_BITS-1:0] read_index[LUT_PORTS];
  sigma_t read_sigma[LUT_PORTS];

  assign read_tag[0]   = lut_match.tag;
  assign read_tag[1]   = lut_filter.tag;
  assign read_tag[2]   = lut_stats.tag;
  assign read_index[0] = lut_match.index;
  assign read_index[1] = lut_filter.index;
  assign read_index[2] = lut_stats.index;

  always_ff @(posedge clk) begin
    for (int port = 0; port < LUT_PORTS; port++) begin
      read_sigma[port] <= lut_bank[tag_bank[read_tag[port]]][read_index[port]];
    end
  end

  assign lut_match.sigma  = read_sigma[0];
  assign lut_filter.sigma = read_sigma[1];
  assign lut_stats.sigma  = read_sigma[2];

endmodule
