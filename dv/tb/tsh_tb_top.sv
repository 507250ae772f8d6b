`ifndef TSH_MAX_LINE_WIDTH
`define TSH_MAX_LINE_WIDTH 1920
`endif
`ifndef TSH_CACHE_KB
`define TSH_CACHE_KB 64
`endif
`ifndef TSH_MAX_OUTSTANDING_READS
`define TSH_MAX_OUTSTANDING_READS 24
`endif

module tsh_tb_top;
  import tsh_pkg::*;
  import tsh_tb_pkg::*;

  localparam int MAX_LINE_WIDTH = `TSH_MAX_LINE_WIDTH;
  localparam int CACHE_KB = `TSH_CACHE_KB;
  localparam int MAX_OUTSTANDING_READS = `TSH_MAX_OUTSTANDING_READS;

  logic clk;
  logic rst_n;

  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [BEAT_BITS-1:0] s_axis_tdata;
  logic s_axis_tuser;
  logic s_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [BEAT_BITS-1:0] m_axis_tdata;
  logic m_axis_tuser;
  logic m_axis_tlast;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [AXI_ID_BITS-1:0] m_axi_awid;
  logic [AXI_ADDR_BITS-1:0] m_axi_awaddr;
  logic [AXI_LEN_BITS-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [AXI_DATA_BITS-1:0] m_axi_wdata;
  logic [AXI_STRB_BITS-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [AXI_ID_BITS-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [AXI_ID_BITS-1:0] m_axi_arid;
  logic [AXI_ADDR_BITS-1:0] m_axi_araddr;
  logic [AXI_LEN_BITS-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic [3:0] m_axi_arqos;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [AXI_ID_BITS-1:0] m_axi_rid;
  logic [AXI_DATA_BITS-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  // 320 MHz, the two half periods add up to exactly 3.125 ns
  initial begin
    clk = 1'b0;
    forever begin
      #1.562ns clk = 1'b1;
      #1.563ns clk = 1'b0;
    end
  end

  always @(negedge clk) cycle++;

  // line buffer occupancy, read off the documented status bus for the report
  int unsigned lb_held_max;
  logic [15:0] lb_held;

  assign lb_held = u_dut.lb_status.written - u_dut.lb_status.released;

  always @(posedge clk) begin
    if (!rst_n) lb_held_max <= 0;
    else if (int'(lb_held) > lb_held_max) lb_held_max <= int'(lb_held);
  end

  tsh_top #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH),
      .CACHE_KB(CACHE_KB),
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tuser(s_axis_tuser),
      .s_axis_tlast(s_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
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
      .irq(irq)
  );

  tsh_tb_axis_src u_src (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(s_axis_tvalid),
      .tready(s_axis_tready),
      .tdata(s_axis_tdata),
      .tuser(s_axis_tuser),
      .tlast(s_axis_tlast)
  );

  tsh_tb_axis_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready),
      .tdata(m_axis_tdata),
      .tuser(m_axis_tuser),
      .tlast(m_axis_tlast)
  );

  tsh_tb_ddr u_ddr (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast)
  );

  tsh_tb_apb u_apb (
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
      .pslverr(pslverr)
  );

  tsh_tb_scoreboard #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH),
      .CACHE_KB(CACHE_KB),
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) u_sb (
      .clk(clk),
      .rst_n(rst_n),
      .s_tvalid(s_axis_tvalid),
      .s_tready(s_axis_tready),
      .s_tdata(s_axis_tdata),
      .s_tuser(s_axis_tuser),
      .s_tlast(s_axis_tlast),
      .m_tvalid(m_axis_tvalid),
      .m_tready(m_axis_tready),
      .m_tdata(m_axis_tdata),
      .m_tuser(m_axis_tuser),
      .m_tlast(m_axis_tlast),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready)
  );

  // the one place where the testbench looks inside the block
  tsh_tb_peak_monitor u_peaks (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(u_dut.peaks.req_valid),
      .req_tag(u_dut.peaks.req_tag),
      .req_window(u_dut.peaks.req_window),
      .rsp_valid(u_dut.peaks.rsp_valid),
      .rsp_ready(u_dut.peaks.rsp_ready)
  );

  tsh_tb_watchdog u_watchdog (
      .clk(clk),
      .rst_n(rst_n),
      .s_tvalid(s_axis_tvalid),
      .s_tready(s_axis_tready),
      .m_tvalid(m_axis_tvalid),
      .m_tready(m_axis_tready)
  );

  tsh_tb_tests #(
      .MAX_LINE_WIDTH(MAX_LINE_WIDTH),
      .CACHE_KB(CACHE_KB),
      .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
  ) u_tests (
      .clk  (clk),
      .rst_n(rst_n),
      .irq  (irq)
  );

endmodule
