module tsh_ctrl
  import tsh_pkg::*;
  import tsh_ctrl_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic           [  APB_ADDR_BITS-1:0] paddr,
    input  logic           [               31:0] pwdata,
    input  logic           [                3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // unused by the register map
    input  logic           [                2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                 pready,
    output logic           [               31:0] prdata,
    output logic                                 pslverr,
    output logic                                 irq,
           tsh_ctx_if.ctrl                       ctx,
           tsh_lut_if.ctrl                       lut_match,
           tsh_lut_if.ctrl                       lut_filter,
    input  events_t                              events,
    input  logic                                 input_active,
    input  logic                                 output_active,
    input  logic           [                7:0] confidence_mean,
    input  logic           [               15:0] confidence_low,
    input  logic           [               15:0] peak_late_count,
    output logic           [HIST_INDEX_BITS-1:0] hist_index,
    input  logic           [               15:0] hist_count,
    input  ctx_tag_t                             lut_stats_tag = '0,
    input  logic           [ LUT_INDEX_BITS-1:0] lut_stats_index = '0,
    output sigma_t                               lut_stats_sigma
);

  // The statistics read port is flat, with defaults, so that a top without
  // the statistics unit still connects every port.
  tsh_lut_if lut_stats ();

  assign lut_stats.tag   = lut_stats_tag;
  assign lut_stats.index = lut_stats_index;
  assign lut_stats_sigma = lut_stats.sigma;

  shadow_t                          shadow;
  noise_lut_t                       noise_lut;
  ctx_status_t                      ctx_status;
  logic        [FRAME_NUM_BITS-1:0] frame_number;

  tsh_ctrl_regs #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pready         (pready),
      .prdata         (prdata),
      .pslverr        (pslverr),
      .irq            (irq),
      .commit         (ctx.start),
      .ctx_status     (ctx_status),
      .shadow         (shadow),
      .noise_lut      (noise_lut),
      .frame_number   (frame_number),
      .events         (events),
      .input_active   (input_active),
      .output_active  (output_active),
      .confidence_mean(confidence_mean),
      .confidence_low (confidence_low),
      .peak_late_count(peak_late_count),
      .hist_index     (hist_index),
      .hist_count     (hist_count)
  );

  tsh_ctrl_ctx u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx         (ctx),
      .lut_match   (lut_match),
      .lut_filter  (lut_filter),
      .lut_stats   (lut_stats),
      .shadow      (shadow),
      .noise_lut   (noise_lut),
      .frame_number(frame_number),
      .ctx_status  (ctx_status)
  );

endmodule
