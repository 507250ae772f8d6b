module tsh_top
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920,
    parameter int unsigned CACHE_KB = 64,
    parameter int unsigned MAX_OUTSTANDING_READS = 24
) (
    input logic clk,
    input logic rst_n,

    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [BEAT_BITS-1:0] s_axis_tdata,
    input  logic                 s_axis_tuser,
    input  logic                 s_axis_tlast,

    output logic                 m_axis_tvalid,
    input  logic                 m_axis_tready,
    output logic [BEAT_BITS-1:0] m_axis_tdata,
    output logic                 m_axis_tuser,
    output logic                 m_axis_tlast,

    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [  AXI_ID_BITS-1:0] m_axi_awid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_BITS-1:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awlock,
    output logic [              3:0] m_axi_awcache,
    output logic [              2:0] m_axi_awprot,
    output logic [              3:0] m_axi_awqos,

    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,

    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,

    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [AXI_ADDR_BITS-1:0] m_axi_araddr,
    output logic [ AXI_LEN_BITS-1:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arlock,
    output logic [              3:0] m_axi_arcache,
    output logic [              2:0] m_axi_arprot,
    output logic [              3:0] m_axi_arqos,

    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,

    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [APB_ADDR_BITS-1:0] paddr,
    input  logic [             31:0] pwdata,
    input  logic [              3:0] pstrb,
    input  logic [              2:0] pprot,
    output logic                     pready,
    output logic [             31:0] prdata,
    output logic                     pslverr,

    output logic irq
);

  // parameter ranges
  if (MAX_LINE_WIDTH < 640 || MAX_LINE_WIDTH > 4096 || MAX_LINE_WIDTH % 64 != 0) begin : g_bad_width
    $error("MAX_LINE_WIDTH must be a multiple of 64 from 640 to 4096");
  end
  if (CACHE_KB < 16 || CACHE_KB > 128 || (CACHE_KB & (CACHE_KB - 1)) != 0) begin : g_bad_cache
    $error("CACHE_KB must be a power of two from 16 to 128");
  end
  if (MAX_OUTSTANDING_READS < 8 || MAX_OUTSTANDING_READS > 32) begin : g_bad_reads
    $error("MAX_OUTSTANDING_READS must be from 8 to 32");
  end

  // unit buses
  tsh_ctx_if ctx_bus ();
  tsh_lb_wr_if lb_wr ();
  tsh_lb_status_if lb_status ();
  tsh_lb_port_if lb_raster ();
  tsh_lb_port_if lb_tile ();
  tsh_lb_port_if lb_matcher ();
  tsh_lb_port_if lb_filter ();
  tsh_axi_rd_if rd_cache ();
  tsh_axi_rd_if rd_vec ();
  tsh_axi_rd_if rd_spec ();
  tsh_axi_rd_if rd_dec ();
  tsh_axi_wr_if wr_tile ();
  tsh_axi_wr_if wr_vec ();
  tsh_axi_wr_if wr_dec ();
  tsh_axi_wr_if wr_spec ();
  tsh_record_if records ();
  tsh_window_if window ();
  tsh_lut_if lut_match ();
  tsh_lut_if lut_filter ();
  tsh_lut_if lut_stats ();

  events_t ingress_events;
  events_t writer_events;
  events_t events;
  logic dec_write_error;
  logic input_active;
  logic output_active;
  logic [7:0] hist_index;
  logic [15:0] hist_count;
  logic [7:0] confidence_mean;
  logic [15:0] confidence_low;
  logic [15:0] peak_late_count;
  logic scene_cut;
  logic restart_next;
  ctx_tag_t restart_tag;
  logic frame_has_peaks;
  ctx_tag_t peaks_tag;
  ctx_tag_t peak_tag;

  // motion path and filter buses
  tsh_cache_pin_if pin_luma ();
  tsh_cache_pin_if pin_chroma ();
  tsh_cache_read_if read_match ();
  tsh_cache_read_if read_mc ();
  tsh_cache_read_if read_chroma ();
  tsh_rotate_if rotate ();
  tsh_search_if search ();
  tsh_job_if jobs_match ();
  tsh_job_if jobs_mc ();
  tsh_job_if jobs_filter ();
  tsh_pred_if pred ();
  tsh_peak_if peaks ();


  logic ref_done;
  ctx_tag_t ref_done_tag;
  logic ref_read_error;
  logic aux_read_error;
  logic peak_late;
  logic table_full_seen;
  events_t corr_events;
  events_t top_events;
  tsh_fft_if fft_bus ();

  // The full error table stays set for the rest of the frame, so only its rise is reported.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_full_seen <= 1'b0;
    end else begin
      table_full_seen <= rotate.error_table_full;
    end
  end

  // Units drive zero on the fields they do not own, so the buses merge by OR.
  always_comb begin
    top_events                  = '0;
    top_events.scene_cut        = scene_cut;
    top_events.error_table_full = rotate.error_table_full && !table_full_seen;
    top_events.peak_late        = peak_late;
    top_events.write_error      = dec_write_error;
    top_events.aux_read_error   = aux_read_error;
    top_events.ref_read_error   = ref_read_error;
  end

  assign events = ingress_events | writer_events | corr_events | top_events;

  // control
  tsh_ctrl #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr),
      .irq(irq),
      .ctx(ctx_bus.ctrl),
      .lut_match(lut_match.ctrl),
      .lut_filter(lut_filter.ctrl),
      .events(events),
      .input_active(input_active),
      .output_active(output_active),
      .confidence_mean(confidence_mean),
      .confidence_low(confidence_low),
      .peak_late_count(peak_late_count),
      .hist_index(hist_index),
      .hist_count(hist_count),
      .lut_stats_tag(lut_stats.tag),
      .lut_stats_index(lut_stats.index),
      .lut_stats_sigma(lut_stats.sigma)
  );

  // pixel path
  tsh_ingress #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .ctx(ctx_bus.ingress),
      .lb(lb_wr.ingress),
      .dec_wr(wr_dec.client),
      .window(window.ingress),
      .events(ingress_events),
      .dec_write_error(dec_write_error),
      .input_active(input_active)
  );

  tsh_linebuf #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_linebuf (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.unit),
      .wr(lb_wr.linebuf),
      .status(lb_status.linebuf),
      .raster(lb_raster.linebuf),
      .tile(lb_tile.linebuf),
      .matcher(lb_matcher.linebuf),
      .filter(lb_filter.linebuf)
  );

  tsh_writer #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_writer (
      .clk(clk),
      .rst_n(rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .ctx(ctx_bus.writer),
      .lb_status(lb_status.writer),
      .raster(lb_raster.client),
      .tile(lb_tile.client),
      .records(records.sink),
      .tile_wr(wr_tile.client),
      .vec_wr(wr_vec.client),
      .events(writer_events),
      .ref_done(ref_done),
      .ref_done_tag(ref_done_tag),
      .output_active(output_active)
  );

  // memory port
  tsh_axi_arb #(
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) u_axi_arb (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .rd_cache(rd_cache.arbiter),
      .rd_vec(rd_vec.arbiter),
      .rd_spec(rd_spec.arbiter),
      .rd_dec(rd_dec.arbiter),
      .wr_tile(wr_tile.arbiter),
      .wr_vec(wr_vec.arbiter),
      .wr_dec(wr_dec.arbiter),
      .wr_spec(wr_spec.arbiter)
  );

  tsh_matcher #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.unit),
      .lb_status(lb_status.monitor),
      .lb(lb_matcher.client),
      .lut(lut_match.reader),
      .peaks(peaks.matcher),
      .vec_rd(rd_vec.client),
      .pin_luma(pin_luma.matcher),
      .pin_chroma(pin_chroma.matcher),
      .rotate(rotate.requester),
      .search(search.control),
      .jobs(jobs_match.source),
      .final_jobs(jobs_filter.monitor),
      .ref_done(ref_done),
      .ref_done_tag(ref_done_tag),
      .restart_next(restart_next),
      .restart_tag(restart_tag),
      .aux_read_error(aux_read_error),
      .peak_late(peak_late),
      .peak_late_tag(peak_tag),
      .frame_has_peaks(frame_has_peaks),
      .peaks_tag(peaks_tag)
  );


  // statistics between matcher and mc fetch
  tsh_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.unit),
      .jobs_in(jobs_match.sink),
      .jobs_out(jobs_mc.source),
      .final_jobs(jobs_filter.monitor),
      .lut(lut_stats.reader),
      .frame_has_peaks(frame_has_peaks),
      .peaks_tag(peaks_tag),
      .peak_late(peak_late),
      .peak_late_tag(peak_tag),
      .scene_cut(scene_cut),
      .restart_next(restart_next),
      .restart_tag(restart_tag),
      .confidence_mean(confidence_mean),
      .confidence_low(confidence_low),
      .peak_late_count(peak_late_count),
      .hist_index(hist_index),
      .hist_count(hist_count)
  );

  tsh_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .search(search.engine),
      .read(read_match.client)
  );

  tsh_cache #(
      .CACHE_KB(CACHE_KB),
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.unit),
      .rotate(rotate.cache),
      .pin_luma(pin_luma.cache),
      .pin_chroma(pin_chroma.cache),
      .read_match(read_match.cache),
      .read_mc(read_mc.cache),
      .read_chroma(read_chroma.cache),
      .fill(rd_cache.client),
      .ref_read_error(ref_read_error)
  );

  tsh_mcfetch u_mcfetch (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.unit),
      .jobs_in(jobs_mc.sink),
      .jobs_out(jobs_filter.source),
      .pred(pred.source),
      .read_luma(read_mc.client),
      .read_chroma(read_chroma.client),
      .retire(rotate.retire)
  );

  tsh_filter #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .ctx(ctx_bus.unit),
      .jobs(jobs_filter.sink),
      .pred(pred.sink),
      .lb_status(lb_status.processing),
      .lb(lb_filter.client),
      .lut(lut_filter.reader),
      .records(records.source)
  );

  // motion estimation

  tsh_fft u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .fft(fft_bus.engine)
  );

  tsh_corr #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
  ) u_corr (
      .clk(clk),
      .rst_n(rst_n),
      .window(window.correlation),
      .ctx(ctx_bus.unit),
      .fft(fft_bus.client),
      .dec_rd(rd_dec.client),
      .spec_rd(rd_spec.client),
      .spec_wr(wr_spec.client),
      .peaks(peaks.table_side),
      .events(corr_events)
  );

endmodule
