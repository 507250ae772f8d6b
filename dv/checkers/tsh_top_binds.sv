bind tsh_top tsh_axi_chk #(
    .MAX_OUTSTANDING_READS(MAX_OUTSTANDING_READS)
) u_axi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid(m_axi_awid),
    .awaddr(m_axi_awaddr),
    .awlen(m_axi_awlen),
    .awsize(m_axi_awsize),
    .awburst(m_axi_awburst),
    .awlock(m_axi_awlock),
    .awcache(m_axi_awcache),
    .awprot(m_axi_awprot),
    .awqos(m_axi_awqos),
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
    .arsize(m_axi_arsize),
    .arburst(m_axi_arburst),
    .arlock(m_axi_arlock),
    .arcache(m_axi_arcache),
    .arprot(m_axi_arprot),
    .arqos(m_axi_arqos),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rid(m_axi_rid),
    .rdata(m_axi_rdata),
    .rresp(m_axi_rresp),
    .rlast(m_axi_rlast)
);

bind tsh_top tsh_axis_chk #(
    .IS_OUTPUT(1'b0),
    .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
) u_axis_in_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis_tvalid),
    .tready(s_axis_tready),
    .tdata(s_axis_tdata),
    .tuser(s_axis_tuser),
    .tlast(s_axis_tlast)
);

bind tsh_top tsh_axis_chk #(
    .IS_OUTPUT(1'b1),
    .MAX_LINE_WIDTH(MAX_LINE_WIDTH)
) u_axis_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(m_axis_tvalid),
    .tready(m_axis_tready),
    .tdata(m_axis_tdata),
    .tuser(m_axis_tuser),
    .tlast(m_axis_tlast)
);

bind tsh_top tsh_apb_chk u_apb_chk (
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
    .irq(irq)
);

bind tsh_top tsh_top_chk u_top_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ingress_events(ingress_events),
    .writer_events(writer_events),
    .corr_events(corr_events),
    .top_events(top_events)
);
