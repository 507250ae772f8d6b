module tsh_axi_arb_formal
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING_READS = 8
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        m_axi_arready,
    input logic                                        m_axi_rvalid,
    input logic     [AXI_ID_BITS-1:0]                  m_axi_rid,
    input logic     [            1:0]                  m_axi_rresp,
    input logic                                        m_axi_rlast,
    input logic     [            3:0]                  ar_valid,
    input logic     [            3:0][RD_TAG_BITS-1:0] ar_tag,
    input axi_len_t                                    ar_len
);

  localparam int unsigned IDS = MAX_OUTSTANDING_READS;
  localparam int unsigned ID_SPACE = 1 << AXI_ID_BITS;
  localparam int unsigned PIXEL_LIMIT = IDS - NONPIXEL_READ_IDS;
  localparam int unsigned COUNT_BITS = $clog2(IDS + 1) + 1;
  localparam int unsigned WAIT_BITS = 4;

  typedef logic [COUNT_BITS-1:0] count_t;

  // the write side is covered by the top-level tests and idles here
  tsh_axi_rd_if rd[4] ();
  tsh_axi_wr_if wr[4] ();

  logic                        m_axi_arvalid;
  logic      [AXI_ID_BITS-1:0] m_axi_arid;
  addr_t                       m_axi_araddr;
  axi_len_t                    m_axi_arlen;
  logic      [            2:0] m_axi_arsize;
  logic      [            1:0] m_axi_arburst;
  logic                        m_axi_arlock;
  logic      [            3:0] m_axi_arcache;
  logic      [            2:0] m_axi_arprot;
  logic      [            3:0] m_axi_arqos;
  logic                        m_axi_rready;
  logic                        m_axi_awvalid;
  logic      [AXI_ID_BITS-1:0] m_axi_awid;
  addr_t                       m_axi_awaddr;
  axi_len_t                    m_axi_awlen;
  logic      [            2:0] m_axi_awsize;
  logic      [            1:0] m_axi_awburst;
  logic                        m_axi_awlock;
  logic      [            3:0] m_axi_awcache;
  logic      [            2:0] m_axi_awprot;
  logic      [            3:0] m_axi_awqos;
  logic                        m_axi_wvalid;
  axi_data_t                   m_axi_wdata;
  axi_strb_t                   m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bready;

  logic      [            3:0] ar_ready;
  logic      [            3:0] r_valid;
  logic      [            3:0] r_last;
  rd_tag_t   [            3:0] r_tag;

  for (genvar client = 0; client < 4; client++) begin : g_client
    assign rd[client].ar_valid = ar_valid[client];
    assign rd[client].ar_addr  = '0;
    assign rd[client].ar_len   = ar_len;
    assign rd[client].ar_tag   = ar_tag[client];
    assign ar_ready[client]    = rd[client].ar_ready;
    assign r_valid[client]     = rd[client].r_valid;
    assign r_last[client]      = rd[client].r_last;
    assign r_tag[client]       = rd[client].r_tag;

    assign wr[client].aw_valid = 1'b0;
    assign wr[client].aw_addr  = '0;
    assign wr[client].aw_len   = '0;
    assign wr[client].w_valid  = 1'b0;
    assign wr[client].w_data   = '0;
    assign wr[client].w_strb   = '0;
    assign wr[client].w_last   = 1'b0;
  end

  tsh_axi_arb #(
      .MAX_OUTSTANDING_READS(IDS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    ('0),
      .m_axi_bresp  ('0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  ('0),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .rd_cache     (rd[0]),
      .rd_vec       (rd[1]),
      .rd_spec      (rd[2]),
      .rd_dec       (rd[3]),
      .wr_tile      (wr[0]),
      .wr_vec       (wr[1]),
      .wr_dec       (wr[2]),
      .wr_spec      (wr[3])
  );

  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // clients hold a request until it is taken
  logic [3:0] held;
  logic [3:0][RD_TAG_BITS-1:0] held_tag;

  always_ff @(posedge clk) begin
    held     <= rst_n ? ar_valid & ~ar_ready : '0;
    held_tag <= ar_tag;
  end

  for (genvar client = 0; client < 4; client++) begin : g_hold
    always_comb begin
      if (rst_n && held[client]) begin
        assume (ar_valid[client] && ar_tag[client] == held_tag[client]);
      end
    end
  end

  // reads granted and not yet on the port, in order
  logic [1:0] queue_client[2];
  rd_tag_t queue_tag[2];
  logic [1:0] queue_fill;
  logic [1:0] granted;
  logic take;
  logic write_slot;

  always_comb begin
    granted = 2'd0;
    for (int client = 3; client >= 0; client--) begin
      if (ar_ready[client]) granted = 2'(client);
    end
  end

  assign take = |(ar_valid & ar_ready);

  // reads on the port, by id
  logic [ID_SPACE-1:0] issued;
  logic [1:0] issuer[ID_SPACE];
  rd_tag_t issuer_tag[ID_SPACE];
  logic port_ar;
  logic port_r;

  assign port_ar = m_axi_arvalid && m_axi_arready;
  assign port_r = m_axi_rvalid && m_axi_rready;
  assign write_slot = queue_fill == 2'd2 || (queue_fill == 2'd1 && !port_ar);

  // the memory answers only ids that are on the port
  always_comb begin
    if (rst_n && m_axi_rvalid) assume (issued[m_axi_rid]);
  end

  // routed beat one clock after the port
  logic beat_owned;
  logic [1:0] beat_issuer;
  rd_tag_t beat_issuer_tag;

  // pixel-class reads, from grant to routed last beat
  count_t pixel_held;

  // ids held, from the grant that takes one to the routed last beat
  typedef logic [$clog2(IDS)-1:0] id_t;

  logic [IDS-1:0] allocated;
  logic [IDS-1:0] allocate_mask;
  logic [IDS-1:0] release_mask;
  id_t chosen;
  id_t beat_id;
  logic routed_last;

  assign chosen = u_arb.u_rd.free_id;
  assign routed_last = |(r_valid & r_last);
  assign allocate_mask = take ? IDS'(1) << chosen : '0;
  assign release_mask = routed_last ? IDS'(1) << beat_id : '0;

  logic [WAIT_BITS-1:0] pixel_passes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_fill   <= '0;
      issued       <= '0;
      beat_owned   <= 1'b0;
      pixel_passes <= '0;
      allocated    <= '0;
      pixel_held   <= '0;
    end else begin
      if (port_ar) begin
        issuer[m_axi_arid]     <= queue_client[0];
        issuer_tag[m_axi_arid] <= queue_tag[0];
        issued[m_axi_arid]     <= 1'b1;
        queue_client[0]        <= queue_client[1];
        queue_tag[0]           <= queue_tag[1];
      end
      if (take) begin
        queue_client[write_slot] <= granted;
        queue_tag[write_slot]    <= ar_tag[granted];
      end
      queue_fill <= queue_fill + 2'(take) - 2'(port_ar);

      if (port_r && m_axi_rlast) issued[m_axi_rid] <= 1'b0;
      beat_owned <= port_r;
      beat_issuer <= issuer[m_axi_rid];
      beat_issuer_tag <= issuer_tag[m_axi_rid];
      beat_id <= id_t'(m_axi_rid);
      allocated <= (allocated | allocate_mask) & ~release_mask;

      pixel_held <= pixel_held + count_t'(|(ar_valid[1:0] & ar_ready[1:0]))
          - count_t'(|(r_valid[1:0] & r_last[1:0]));

      if (|(ar_valid[3:2] & ar_ready[3:2]) || !(|ar_valid[3:2])) begin
        pixel_passes <= '0;
      end else if (|(ar_valid[1:0] & ar_ready[1:0])) begin
        pixel_passes <= pixel_passes + 1'b1;
      end
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      grant_fits_slice : assert (queue_fill <= 2'd2 && !(queue_fill == 2'd2 && take && !port_ar));
      port_after_grant : assert (!port_ar || queue_fill != 2'd0);
      id_in_pool : assert (!m_axi_arvalid || 32'(m_axi_arid) < IDS);
      id_free_at_issue : assert (!port_ar || !issued[m_axi_arid]);
      pool_matches_reads : assert (u_arb.u_rd.busy == allocated);
      chosen_in_pool : assert (!take || 32'(chosen) < IDS);
      chosen_free : assert (!take || !allocated[chosen]);
      release_allocated : assert (!routed_last || allocated[beat_id]);
      port_ids_busy : assert ((issued[IDS-1:0] & ~u_arb.u_rd.busy) == '0);
      one_client_per_beat : assert ((r_valid & (r_valid - 1'b1)) == '0);
      beat_to_issuer : assert (!beat_owned || r_valid == 4'(1 << beat_issuer));
      beat_tag_of_issuer : assert (!beat_owned || r_tag[beat_issuer] == beat_issuer_tag);
      no_beat_without_read : assert (beat_owned || r_valid == '0);
      beat_to_held_id : assert (r_valid == '0 || allocated[beat_id]);
      pixel_count_agrees : assert (pixel_held == count_t'(u_arb.u_rd.pixel_count));
      pixel_within_limit : assert (pixel_held <= count_t'(PIXEL_LIMIT));
      other_within_wait : assert (pixel_passes <= WAIT_BITS'(ARB_WAIT_LIMIT));
      rready_high : assert (m_axi_rready);
    end
  end

  // Lemmas that make the properties inductive. They tie the state kept here
  // to the address slice, the id pool and the registered read beat.
  localparam int unsigned AR_BITS = AXI_ID_BITS + AXI_ADDR_BITS + AXI_LEN_BITS;

  logic                   skid_valid;
  logic [AXI_ID_BITS-1:0] skid_id;
  logic [AXI_ID_BITS-1:0] out_id;
  logic [ COUNT_BITS-1:0] pixel_owned;

  assign skid_valid = u_arb.u_rd.u_ar_skid.skid_valid;
  assign skid_id = u_arb.u_rd.u_ar_skid.skid_data[AR_BITS-1-:AXI_ID_BITS];
  assign out_id = m_axi_arid;

  always_comb begin
    pixel_owned = '0;
    for (int id = 0; id < IDS; id++) begin
      pixel_owned = pixel_owned
          + count_t'(u_arb.u_rd.busy[id] && u_arb.u_rd.owner[id] inside {2'd0, 2'd1});
    end
  end

  always_comb begin
    if (rst_n) begin
      slice_fill :
      assert (queue_fill == 2'(m_axi_arvalid) + 2'(skid_valid) && (m_axi_arvalid || !skid_valid));
      slice_out_held :
      assert (!m_axi_arvalid || (u_arb.u_rd.busy[id_t'(out_id)]
          && !issued[out_id] && 2'(u_arb.u_rd.owner[id_t'(out_id)]) == queue_client[0]
          && u_arb.u_rd.owner_tag[id_t'(out_id)] == queue_tag[0]));
      slice_skid_held :
      assert (!skid_valid || (32'(skid_id) < IDS
          && u_arb.u_rd.busy[id_t'(skid_id)] && !issued[skid_id] && skid_id != out_id
          && 2'(u_arb.u_rd.owner[id_t'(skid_id)]) == queue_client[1]
          && u_arb.u_rd.owner_tag[id_t'(skid_id)] == queue_tag[1]));
      beat_registered : assert (beat_owned == u_arb.u_rd.beat_valid);
      beat_id_registered :
      assert (!beat_owned || (u_arb.u_rd.beat_id == AXI_ID_BITS'(beat_id)
          && u_arb.u_rd.busy[beat_id]
          && beat_issuer == 2'(u_arb.u_rd.owner[beat_id])
          && beat_issuer_tag == u_arb.u_rd.owner_tag[beat_id]
          && issued[beat_id] == !u_arb.u_rd.beat_last));
      pixel_count_owned : assert (pixel_owned == count_t'(u_arb.u_rd.pixel_count));
      wait_tracks_grant :
      assert (pixel_passes <= WAIT_BITS'(u_arb.u_rd.u_grant.wait_count)
          && u_arb.u_rd.u_grant.wait_count <= 3'(ARB_WAIT_LIMIT));
    end
  end

  for (genvar id = IDS; id < ID_SPACE; id++) begin : g_id_outside
    always_comb begin
      if (rst_n) begin
        id_outside_idle : assert (!issued[id]);
      end
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_id_lemma
    always_comb begin
      if (rst_n) begin
        issued_owned :
        assert (!issued[id] || (u_arb.u_rd.busy[id] && issuer[id] == 2'(u_arb.u_rd.owner[id])
            && issuer_tag[id] == u_arb.u_rd.owner_tag[id]));
        busy_accounted :
        assert (!u_arb.u_rd.busy[id] || issued[id]
            || (m_axi_arvalid && out_id == AXI_ID_BITS'(id))
            || (skid_valid && skid_id == AXI_ID_BITS'(id))
            || (beat_owned && u_arb.u_rd.beat_last && beat_id == id_t'(id)));
      end
    end
  end

  // reachability of the limits
  always_comb begin
    if (rst_n) begin
      pool_full : cover (&allocated);
      pixel_full : cover (pixel_held == count_t'(PIXEL_LIMIT) && !m_axi_arvalid);
      other_served_after_wait : cover (pixel_passes == WAIT_BITS'(ARB_WAIT_LIMIT));
    end
  end

endmodule
