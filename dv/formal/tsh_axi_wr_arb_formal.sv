module tsh_axi_wr_arb_formal
  import tsh_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0]      aw_valid,
    input logic [3:0][7:0] aw_addr,
    input logic [3:0][1:0] aw_len,
    input logic [3:0]      w_valid,
    input logic [3:0][7:0] w_data,

    input logic       m_axi_awready,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic [1:0] m_axi_bresp
);

  localparam int unsigned CLIENTS = 4;
  localparam int unsigned COUNT_BITS = 4;

  typedef logic [COUNT_BITS-1:0] count_t;

  typedef struct packed {
    logic [7:0] addr;
    logic [1:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic [7:0] data;
    logic       last;
  } w_entry_t;

  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  tsh_axi_wr_if wr[CLIENTS] ();

  logic [CLIENTS-1:0] aw_ready;
  logic [CLIENTS-1:0] w_ready;
  logic [CLIENTS-1:0] b_valid;
  logic [CLIENTS-1:0][1:0] b_resp;
  logic [CLIENTS-1:0][1:0] burst_len;
  logic [CLIENTS-1:0][1:0] burst_beat;
  logic [CLIENTS-1:0] w_last;

  // every client sends len + 1 beats for each burst it was granted
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assign wr[client].aw_valid = aw_valid[client];
    assign wr[client].aw_addr  = addr_t'(aw_addr[client]);
    assign wr[client].aw_len   = axi_len_t'(aw_len[client]);
    assign wr[client].w_valid  = w_valid[client];
    assign wr[client].w_data   = axi_data_t'(w_data[client]);
    assign wr[client].w_strb   = '1;
    assign wr[client].w_last   = w_last[client];
    assign aw_ready[client]    = wr[client].aw_ready;
    assign w_ready[client]     = wr[client].w_ready;
    assign b_valid[client]     = wr[client].b_valid;
    assign b_resp[client]      = wr[client].b_resp;
    assign w_last[client]      = burst_beat[client] == burst_len[client];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        burst_beat[client] <= '0;
      end else if (w_valid[client] && w_ready[client]) begin
        burst_beat[client] <= w_last[client] ? '0 : burst_beat[client] + 1'b1;
      end
      if (aw_valid[client] && aw_ready[client]) burst_len[client] <= aw_len[client];
    end
  end

  // clients hold a request until it is taken
  logic [CLIENTS-1:0] held;
  logic [CLIENTS-1:0][7:0] held_addr;
  logic [CLIENTS-1:0][1:0] held_len;

  always_ff @(posedge clk) begin
    held      <= rst_n ? aw_valid & ~aw_ready : '0;
    held_addr <= aw_addr;
    held_len  <= aw_len;
  end

  for (genvar client = 0; client < CLIENTS; client++) begin : g_hold
    always_comb begin
      if (rst_n && held[client]) begin
        assume (aw_valid[client] && aw_addr[client] == held_addr[client]
            && aw_len[client] == held_len[client]);
      end
    end
  end

  logic                        m_axi_awvalid;
  logic      [AXI_ID_BITS-1:0] m_axi_awid;
  addr_t                       m_axi_awaddr;
  axi_len_t                    m_axi_awlen;
  logic                        m_axi_wvalid;
  axi_data_t                   m_axi_wdata;
  axi_strb_t                   m_axi_wstrb;
  logic                        m_axi_wlast;
  logic                        m_axi_bready;

  /* verilator lint_off PINCONNECTEMPTY */
  tsh_axi_wr_arb #(
      .ORDER_DEPTH(ORDER_DEPTH)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_awlock (),
      .m_axi_awcache(),
      .m_axi_awprot (),
      .m_axi_awqos  (),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    ('0),
      .m_axi_bresp  (m_axi_bresp),
      .wr_tile      (wr[0]),
      .wr_vec       (wr[1]),
      .wr_dec       (wr[2]),
      .wr_spec      (wr[3])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic           take;
  logic     [1:0] granted;
  logic           port_aw;
  logic           port_w;
  logic           port_w_last;
  logic           client_w;
  logic     [1:0] w_client;
  w_entry_t       client_beat;

  assign take = |(aw_valid & aw_ready);
  assign port_aw = m_axi_awvalid && m_axi_awready;
  assign port_w = m_axi_wvalid && m_axi_wready;
  assign port_w_last = port_w && m_axi_wlast;
  assign client_w = |(w_valid & w_ready);

  always_comb begin
    granted  = '0;
    w_client = '0;
    for (int client = CLIENTS - 1; client >= 0; client--) begin
      if (aw_ready[client]) granted = 2'(client);
      if (w_ready[client]) w_client = 2'(client);
    end
  end

  assign client_beat = '{data: w_data[w_client], last: w_last[w_client]};

  // the memory answers only bursts whose address and last beat it has seen
  count_t aw_sent;
  count_t last_sent;
  count_t answered;

  always_comb begin
    if (rst_n && m_axi_bvalid) assume (answered != aw_sent && answered != last_sent);
  end

  // grants in order: address slice, data owner and response order
  aw_entry_t       aw_queue      [          2];
  logic      [1:0] aw_fill;
  w_entry_t        w_queue       [          2];
  logic      [1:0] w_fill;
  logic      [1:0] order         [ORDER_DEPTH];
  count_t          order_fill;
  logic            data_open;
  logic      [1:0] data_client;
  logic            response_due;
  logic      [1:0] response_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_fill      <= '0;
      w_fill       <= '0;
      order_fill   <= '0;
      data_open    <= 1'b0;
      response_due <= 1'b0;
      aw_sent      <= '0;
      last_sent    <= '0;
      answered     <= '0;
    end else begin
      if (port_aw) aw_queue[0] <= aw_queue[1];
      if (take) begin
        aw_queue[aw_fill-2'(port_aw)] <= '{addr: aw_addr[granted], len: aw_len[granted]};
      end
      aw_fill <= aw_fill + 2'(take) - 2'(port_aw);

      if (port_w) w_queue[0] <= w_queue[1];
      if (client_w) w_queue[w_fill-2'(port_w)] <= client_beat;
      w_fill <= w_fill + 2'(client_w) - 2'(port_w);

      if (take) begin
        data_open   <= 1'b1;
        data_client <= granted;
      end else if (client_w && client_beat.last) begin
        data_open <= 1'b0;
      end

      if (response_due) begin
        for (int entry = 0; entry < ORDER_DEPTH - 1; entry++) order[entry] <= order[entry+1];
      end
      if (take) order[order_fill-count_t'(response_due)] <= granted;
      order_fill <= order_fill + count_t'(take) - count_t'(response_due);

      response_due    <= m_axi_bvalid;
      response_code   <= m_axi_bresp;

      aw_sent   <= aw_sent + count_t'(port_aw);
      last_sent <= last_sent + count_t'(port_w_last);
      answered  <= answered + count_t'(m_axi_bvalid);
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      aw_in_grant_order :
      assert (!port_aw || (m_axi_awid == '0 && m_axi_awaddr == addr_t'(aw_queue[0].addr)
          && m_axi_awlen == axi_len_t'(aw_queue[0].len) && aw_fill != '0));
      one_grant : assert ((aw_ready & (aw_ready - 1'b1)) == '0 && (aw_ready & ~aw_valid) == '0);
      w_to_data_owner : assert (w_ready == '0 || (data_open && w_ready == 4'(1 << data_client)));
      w_in_order :
      assert (!port_w || (m_axi_wdata == axi_data_t'(w_queue[0].data)
          && m_axi_wlast == w_queue[0].last && m_axi_wstrb == '1 && w_fill != '0));
      b_to_issuer :
      assert (response_due ? (order_fill != '0 && b_valid == 4'(1 << order[0])
          && b_resp[order[0]] == response_code) : b_valid == '0);
      b_ready_high : assert (m_axi_bready);
      order_within_depth : assert (order_fill <= count_t'(ORDER_DEPTH));
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      order_full : cover (order_fill == count_t'(ORDER_DEPTH));
      w_stalled_full : cover (w_fill == 2'd2 && aw_fill == 2'd2);
    end
  end

endmodule
