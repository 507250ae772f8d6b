module tsh_axi_arb_order_chk
  import tsh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        awvalid,
    input logic                        awready,
    input logic      [AXI_ID_BITS-1:0] awid,
    input addr_t                       awaddr,
    input axi_len_t                    awlen,
    input logic                        wvalid,
    input logic                        wready,
    input axi_data_t                   wdata,
    input axi_strb_t                   wstrb,
    input logic                        wlast,
    input logic                        bvalid,
    input logic                        bready,
    input logic      [            1:0] bresp,

    input logic      [3:0]      aw_valid,
    input logic      [3:0]      aw_ready,
    input addr_t     [3:0]      aw_addr,
    input axi_len_t  [3:0]      aw_len,
    input logic      [3:0]      w_valid,
    input logic      [3:0]      w_ready,
    input axi_data_t [3:0]      w_data,
    input axi_strb_t [3:0]      w_strb,
    input logic      [3:0]      w_last,
    input logic      [3:0]      b_valid,
    input logic      [3:0][1:0] b_resp
);

  typedef struct packed {
    addr_t    addr;
    axi_len_t len;
  } aw_entry_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } w_entry_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic take;
  logic [1:0] granted;
  logic client_w;
  logic [1:0] w_client;
  logic port_aw;
  logic port_w;

  assign take = |(aw_valid & aw_ready);
  assign client_w = |(w_valid & w_ready);
  assign port_aw = awvalid && awready;
  assign port_w = wvalid && wready;

  always_comb begin
    granted  = '0;
    w_client = '0;
    for (int client = 3; client >= 0; client--) begin
      if (aw_ready[client]) granted = 2'(client);
      if (w_ready[client]) w_client = 2'(client);
    end
  end

  // grants, client beats and bursts awaiting a response, in order
  aw_entry_t aw_queue[$];
  w_entry_t w_queue[$];
  logic [1:0] order[$];
  logic data_open;
  logic [1:0] data_client;
  logic response_due;
  logic [1:0] response_code;
  aw_entry_t aw_head;
  w_entry_t w_head;
  logic [1:0] order_head;
  logic aw_known;
  logic w_known;
  logic order_known;

  assign aw_known = aw_queue.size() != 0;
  assign w_known = w_queue.size() != 0;
  assign order_known = order.size() != 0;
  assign aw_head = aw_known ? aw_queue[0] : '0;
  assign w_head = w_known ? w_queue[0] : '0;
  assign order_head = order_known ? order[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      order.delete();
      data_open    <= 1'b0;
      response_due <= 1'b0;
    end else begin
      if (port_aw && aw_known) void'(aw_queue.pop_front());
      if (take) aw_queue.push_back('{addr: aw_addr[granted], len: aw_len[granted]});
      if (port_w && w_known) void'(w_queue.pop_front());
      if (client_w) begin
        w_queue.push_back('{data: w_data[w_client], strb: w_strb[w_client],
                          last: w_last[w_client]});
      end
      if (response_due && order_known) void'(order.pop_front());
      if (take) order.push_back(granted);

      if (take) begin
        data_open   <= 1'b1;
        data_client <= granted;
      end else if (client_w && w_last[w_client]) begin
        data_open <= 1'b0;
      end
      response_due  <= bvalid && bready;
      response_code <= bresp;
    end
  end

  one_grant :
  assert property ($onehot0(aw_ready) && (aw_ready & ~aw_valid) == '0)
  else $error("write grants %b for requests %b", aw_ready, aw_valid);

  aw_in_grant_order :
  assert property (port_aw |-> aw_known && awid == '0 && awaddr == aw_head.addr
      && awlen == aw_head.len)
  else $error("AW %h len %0d, expected grant %h len %0d", awaddr, awlen, aw_head.addr, aw_head.len);

  w_to_data_owner :
  assert property (w_ready != '0 |-> data_open && w_ready == 4'(1 << data_client))
  else $error("w_ready %b with data owner %0d open %b", w_ready, data_client, data_open);

  w_in_order :
  assert property (port_w |-> w_known && wdata == w_head.data && wstrb == w_head.strb
      && wlast == w_head.last)
  else $error("W beat out of order or without a client beat");

  b_to_issuer :
  assert property (response_due |-> order_known && b_valid == 4'(1 << order_head)
      && b_resp[order_head] == response_code)
  else $error("B routed to %b, oldest burst of client %0d", b_valid, order_head);

  b_only_after_response :
  assert property (!response_due |-> b_valid == '0)
  else $error("b_valid %b without a response", b_valid);

endmodule
