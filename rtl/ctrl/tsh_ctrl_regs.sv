module tsh_ctrl_regs
  import tsh_pkg::*;
  import tsh_ctrl_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic        [  APB_ADDR_BITS-1:0] paddr,
    input  logic        [               31:0] pwdata,
    input  logic        [                3:0] pstrb,
    output logic                              pready,
    output logic        [               31:0] prdata,
    output logic                              pslverr,
    output logic                              irq,
    input  logic                              commit,
    input  ctx_status_t                       ctx_status,
    output shadow_t                           shadow,
    output noise_lut_t                        noise_lut,
    output logic        [ FRAME_NUM_BITS-1:0] frame_number,
    input  events_t                           events,
    input  logic                              input_active,
    input  logic                              output_active,
    input  logic        [                7:0] confidence_mean,
    input  logic        [               15:0] confidence_low,
    input  logic        [               15:0] peak_late_count,
    output logic        [HIST_INDEX_BITS-1:0] hist_index,
    input  logic        [               15:0] hist_count
);

  localparam int unsigned WORD_BITS = APB_ADDR_BITS - 2;

  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [COUNTER_BITS-1:0] counter_t;

  localparam word_t ID_WORD = word_t'(REG_ID >> 2);
  localparam word_t CTRL_WORD = word_t'(REG_CTRL >> 2);
  localparam word_t FMT_WORD = word_t'(REG_FMT >> 2);
  localparam word_t STRENGTH_WORD = word_t'(REG_STRENGTH >> 2);
  localparam word_t MOTION_WORD = word_t'(REG_MOTION >> 2);
  localparam word_t SCENE_WORD = word_t'(REG_SCENE >> 2);
  localparam word_t STATUS_WORD = word_t'(REG_STATUS >> 2);
  localparam word_t ERROR_WORD = word_t'(REG_ERROR >> 2);
  localparam word_t IRQ_STATUS_WORD = word_t'(REG_IRQ_STATUS >> 2);
  localparam word_t IRQ_ENABLE_WORD = word_t'(REG_IRQ_ENABLE >> 2);
  localparam word_t FRAME_IN_WORD = word_t'(REG_FRAME_IN >> 2);
  localparam word_t FRAME_OUT_WORD = word_t'(REG_FRAME_OUT >> 2);
  localparam word_t SCENE_CUTS_WORD = word_t'(REG_SCENE_CUTS >> 2);
  localparam word_t CONFIDENCE_WORD = word_t'(REG_CONFIDENCE >> 2);
  localparam word_t PEAK_LATE_WORD = word_t'(REG_PEAK_LATE >> 2);
  localparam word_t BASE_WORD = word_t'(REG_REF_BASE0_LO >> 2);
  localparam word_t BASE_LAST_WORD = word_t'(REG_VEC_BASE_HI >> 2);
  localparam word_t LUT_WORD = word_t'(REG_NOISE_LUT >> 2);
  localparam word_t HIST_WORD = word_t'(REG_HIST >> 2);
  localparam word_t HIST_LAST_WORD = word_t'(int'(HIST_WORD) + HIST_LUMA_BINS * HIST_DIFF_BINS - 1);

  localparam logic [31:0] STRENGTH_RESET = 32'h0040_8010;
  localparam logic [31:0] MOTION_RESET = 32'h0020_0440;
  localparam logic [31:0] SCENE_RESET = 32'h0000_0080;
  localparam sigma_t SIGMA_RESET = sigma_t'(12'h200);
  localparam dim_t WIDTH_RESET = dim_t'((MAX_LINE_WIDTH < 1920) ? MAX_LINE_WIDTH : 1920);
  localparam dim_t HEIGHT_RESET = dim_t'(1080);
  localparam dim_t WIDTH_MIN = dim_t'(MIN_WIDTH);
  localparam dim_t WIDTH_MAX = dim_t'(MAX_LINE_WIDTH);
  localparam dim_t HEIGHT_MIN = dim_t'(MIN_HEIGHT);
  localparam dim_t HEIGHT_MAX = dim_t'(MAX_HEIGHT);

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                              logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic dim_t limit_width(logic [DIM_BITS-1:4] value);
    dim_t rounded;
    dim_t result;
    rounded = {value, 4'b0000};
    if (rounded < WIDTH_MIN) begin
      result = WIDTH_MIN;
    end else if (rounded > WIDTH_MAX) begin
      result = WIDTH_MAX;
    end else begin
      result = rounded;
    end
    return result;
  endfunction

  function automatic dim_t limit_height(logic [DIM_BITS-1:3] value);
    dim_t rounded;
    dim_t result;
    rounded = {value, 3'b000};
    if (rounded < HEIGHT_MIN) begin
      result = HEIGHT_MIN;
    end else if (rounded > HEIGHT_MAX) begin
      result = HEIGHT_MAX;
    end else begin
      result = rounded;
    end
    return result;
  endfunction

  // apb phases
  logic  setup;
  logic  access;
  word_t word;
  logic  aligned;
  logic  mapped;
  logic  write_access;

  assign setup  = psel && !penable;
  assign access = psel && penable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word    <= '0;
      aligned <= 1'b0;
    end else if (setup) begin
      word    <= paddr[APB_ADDR_BITS-1:2];
      aligned <= paddr[1:0] == 2'b00;
    end
  end

  always_comb begin
    mapped = 1'b0;
    if (word <= SCENE_WORD) begin
      mapped = 1'b1;
    end
    if (word >= STATUS_WORD && word <= PEAK_LATE_WORD) begin
      mapped = 1'b1;
    end
    if (word >= BASE_WORD && word <= BASE_LAST_WORD) begin
      mapped = 1'b1;
    end
    if (word >= LUT_WORD && word <= HIST_LAST_WORD) begin
      mapped = 1'b1;
    end
    mapped = mapped && aligned;
  end

  assign write_access = access && pwrite && mapped;
  assign pready = 1'b1;
  assign pslverr = access && !mapped;

  // histogram index, setup phase only
  logic                       hist_setup;
  logic [HIST_INDEX_BITS-1:0] hist_index_held;

  assign hist_setup = setup && !pwrite && paddr[1:0] == 2'b00 &&
      paddr[APB_ADDR_BITS-1:2] >= HIST_WORD && paddr[APB_ADDR_BITS-1:2] <= HIST_LAST_WORD;
  assign hist_index = hist_setup ? HIST_INDEX_BITS'(paddr[APB_ADDR_BITS-1:2] - HIST_WORD) :
      hist_index_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_index_held <= '0;
    end else if (hist_setup) begin
      hist_index_held <= hist_index;
    end
  end

  // register state
  logic                            ctrl_en;
  logic                            ctrl_bypass;
  logic                            restart_pending;
  dim_t                            fmt_width;
  dim_t                            fmt_height;
  logic       [              23:0] strength;
  logic       [              23:0] motion;
  logic       [               7:0] scene;
  base_lo_t   [    BASE_COUNT-1:0] base_staged;
  base_t      [    BASE_COUNT-1:0] base_pair;
  noise_lut_t                      lut;
  logic       [    ERROR_BITS-1:0] error_flags;
  logic       [      IRQ_BITS-1:0] irq_status;
  logic       [      IRQ_BITS-1:0] irq_enable;
  counter_t                        frame_in;
  counter_t                        frame_out;
  counter_t                        scene_cuts;

  // write decode
  logic                            base_write;
  logic       [               2:0] base_index;
  logic                            base_high;
  logic       [LUT_INDEX_BITS-1:0] lut_index;
  logic       [              31:0] rw_value;
  logic       [              31:0] read_value;
  logic       [              31:0] write_value;

  assign base_write  = write_access && word >= BASE_WORD && word <= BASE_LAST_WORD;
  assign base_index  = 3'((word - BASE_WORD) >> 1);
  assign base_high   = word[0];
  assign lut_index   = word[LUT_INDEX_BITS-1:0];

  // byte strobe merge
  assign write_value = merge_bytes(rw_value, pwdata, pstrb);

  // shadow registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_en         <= 1'b0;
      ctrl_bypass     <= 1'b0;
      restart_pending <= 1'b0;
      fmt_width       <= WIDTH_RESET;
      fmt_height      <= HEIGHT_RESET;
      strength        <= STRENGTH_RESET[23:0];
      motion          <= MOTION_RESET[23:0];
      scene           <= SCENE_RESET[7:0];
      base_staged     <= '0;
      base_pair       <= '0;
      irq_enable      <= '0;
    end else begin
      // new request wins over commit
      if (commit) begin
        restart_pending <= 1'b0;
      end

      if (write_access) begin
        unique case (word)
          CTRL_WORD: begin
            ctrl_en     <= write_value[CTRL_EN];
            ctrl_bypass <= write_value[CTRL_BYPASS];
            if (pstrb[0] && pwdata[CTRL_RESTART]) begin
              restart_pending <= 1'b1;
            end
          end
          FMT_WORD: begin
            fmt_width  <= limit_width(write_value[DIM_BITS-1:4]);
            fmt_height <= limit_height(write_value[16+DIM_BITS-1:16+3]);
          end
          STRENGTH_WORD: strength <= write_value[23:0];
          MOTION_WORD: motion <= write_value[23:0];
          SCENE_WORD: scene <= write_value[7:0];
          IRQ_ENABLE_WORD: irq_enable <= write_value[IRQ_BITS-1:0];
          default: ;
        endcase
      end

      // Every high-word write forms the pair, and bytes without a strobe keep their old value.
      if (base_write) begin
        if (!base_high) begin
          base_staged[base_index] <= write_value[31:BASE_ALIGN_BITS];
        end else begin
          base_pair[base_index] <= {write_value[BASE_HI_BITS-1:0], base_staged[base_index]};
        end
      end
    end
  end

  // noise lut shadow
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lut <= {NOISE_LUT_ENTRIES{SIGMA_RESET}};
    end else if (write_access && word >= LUT_WORD && word < HIST_WORD) begin
      lut[lut_index] <= write_value[NOISE_SIGMA_BITS-1:0];
    end
  end

  assign shadow.en = ctrl_en;
  assign shadow.bypass = ctrl_bypass;
  assign shadow.restart = restart_pending;
  assign shadow.width = fmt_width;
  assign shadow.height = fmt_height;
  assign shadow.k_min = strength[7:0];
  assign shadow.k_max = strength[15:8];
  assign shadow.chroma_gain = strength[23:16];
  assign shadow.peak_frac = motion[7:0];
  assign shadow.lambda = motion[15:8];
  assign shadow.conf_gain = motion[23:16];
  assign shadow.cut_frac = scene;
  assign shadow.base = base_pair;
  assign noise_lut = lut;
  assign frame_number = frame_in;

  // status events
  logic [ERROR_BITS-1:0] error_set;
  logic [  IRQ_BITS-1:0] irq_set;
  logic [ERROR_BITS-1:0] error_clear;
  logic [  IRQ_BITS-1:0] irq_clear;
  logic [  IRQ_BITS-1:0] irq_status_next;
  logic [  IRQ_BITS-1:0] irq_enable_next;

  assign error_set = {
    events.error_table_full,
    events.peak_late,
    events.write_error,
    events.aux_read_error,
    events.ref_read_error,
    events.long_frame,
    events.short_frame,
    events.long_line,
    events.short_line
  };

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_FRAME_DONE] = events.frame_done;
    irq_set[IRQ_INPUT_ERROR] = |error_set[INPUT_ERROR_BITS-1:0];
    irq_set[IRQ_MEMORY_ERROR] = |error_set[ERROR_BITS-1:INPUT_ERROR_BITS];
    irq_set[IRQ_SCENE_CUT] = events.scene_cut;
  end

  assign error_clear = (write_access && word == ERROR_WORD) ?
      ERROR_BITS'({pstrb[1] ? pwdata[15:8] : 8'd0, pstrb[0] ? pwdata[7:0] : 8'd0}) : '0;
  assign irq_clear = (write_access && word == IRQ_STATUS_WORD && pstrb[0]) ?
      pwdata[IRQ_BITS-1:0] : '0;

  assign irq_status_next = (irq_status & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_access && word == IRQ_ENABLE_WORD) ?
      write_value[IRQ_BITS-1:0] : irq_enable;

  // sticky flags and counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      error_flags <= '0;
      irq_status  <= '0;
      irq         <= 1'b0;
      frame_in    <= '0;
      frame_out   <= '0;
      scene_cuts  <= '0;
    end else begin
      error_flags <= (error_flags & ~error_clear) | error_set;
      irq_status  <= irq_status_next;
      irq         <= |(irq_status_next & irq_enable_next);
      if (commit) begin
        frame_in <= frame_in + 1'b1;
      end
      if (events.frame_done) begin
        frame_out <= frame_out + 1'b1;
      end
      if (events.scene_cut) begin
        scene_cuts <= scene_cuts + 1'b1;
      end
    end
  end

  // read data
  always_comb begin
    rw_value = '0;
    unique case (word)
      CTRL_WORD: rw_value = {29'd0, restart_pending, ctrl_bypass, ctrl_en};
      FMT_WORD: rw_value = {3'd0, fmt_height, 3'd0, fmt_width};
      STRENGTH_WORD: rw_value = {8'd0, strength};
      MOTION_WORD: rw_value = {8'd0, motion};
      SCENE_WORD: rw_value = {24'd0, scene};
      IRQ_ENABLE_WORD: rw_value = 32'(irq_enable);
      default: begin
        if (word >= BASE_WORD && word <= BASE_LAST_WORD) begin
          if (base_high) begin
            rw_value = 32'(base_pair[base_index][BASE_BITS-1:BASE_LO_BITS]);
          end else begin
            rw_value = {base_staged[base_index], BASE_ALIGN_BITS'(0)};
          end
        end else if (word >= LUT_WORD && word < HIST_WORD) begin
          rw_value = 32'(lut[lut_index]);
        end
      end
    endcase
  end

  always_comb begin
    read_value = rw_value;
    unique case (word)
      ID_WORD: read_value = ID_VALUE;
      STATUS_WORD: begin
        read_value[0] = input_active;
        read_value[1] = output_active;
        read_value[2] = ctx_status.restarted;
        read_value[3] = ctx_status.en;
        read_value[4] = ctx_status.bypass;
        read_value[8+:FRAMES_BITS] = ctx_status.frames;
      end
      ERROR_WORD: read_value = 32'(error_flags);
      IRQ_STATUS_WORD: read_value = 32'(irq_status);
      FRAME_IN_WORD: read_value = 32'(frame_in);
      FRAME_OUT_WORD: read_value = 32'(frame_out);
      SCENE_CUTS_WORD: read_value = 32'(scene_cuts);
      CONFIDENCE_WORD: read_value = {confidence_low, 8'd0, confidence_mean};
      PEAK_LATE_WORD: read_value = 32'(peak_late_count);
      default: begin
        if (word >= HIST_WORD) begin
          read_value = 32'(hist_count);
        end
      end
    endcase
  end

  assign prdata = mapped ? read_value : '0;

endmodule
