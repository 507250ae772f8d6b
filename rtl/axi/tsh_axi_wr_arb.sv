module tsh_axi_wr_arb
  import tsh_pkg::*;
#(
    parameter int unsigned ORDER_DEPTH = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic                                   m_axi_awvalid,
    input  logic                                   m_axi_awready,
    output logic                 [AXI_ID_BITS-1:0] m_axi_awid,
    output addr_t                                  m_axi_awaddr,
    output axi_len_t                               m_axi_awlen,
    output logic                 [            2:0] m_axi_awsize,
    output logic                 [            1:0] m_axi_awburst,
    output logic                                   m_axi_awlock,
    output logic                 [            3:0] m_axi_awcache,
    output logic                 [            2:0] m_axi_awprot,
    output logic                 [            3:0] m_axi_awqos,
    output logic                                   m_axi_wvalid,
    input  logic                                   m_axi_wready,
    output axi_data_t                              m_axi_wdata,
    output axi_strb_t                              m_axi_wstrb,
    output logic                                   m_axi_wlast,
    input  logic                                   m_axi_bvalid,
    output logic                                   m_axi_bready,
    // verilator lint_off UNUSEDSIGNAL
    // every write is issued on id 0, so the response id carries nothing
    input  logic                 [AXI_ID_BITS-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 [            1:0] m_axi_bresp,
           tsh_axi_wr_if.arbiter                   wr_tile,
           tsh_axi_wr_if.arbiter                   wr_vec,
           tsh_axi_wr_if.arbiter                   wr_dec,
           tsh_axi_wr_if.arbiter                   wr_spec
);

  localparam int unsigned CLIENTS = 4;

  typedef enum logic [1:0] {
    CLIENT_TILE = 2'd0,
    CLIENT_VEC  = 2'd1,
    CLIENT_DEC  = 2'd2,
    CLIENT_SPEC = 2'd3
  } client_e;

  typedef struct packed {
    addr_t addr;
    axi_len_t len;
  } aw_beat_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic last;
  } w_beat_t;

  // client requests in client order
  logic     [CLIENTS-1:0] request;
  addr_t                  request_addr[CLIENTS];
  axi_len_t               request_len [CLIENTS];
  logic     [CLIENTS-1:0] data_valid;
  w_beat_t                data_beat   [CLIENTS];

  assign request = {wr_spec.aw_valid, wr_dec.aw_valid, wr_vec.aw_valid, wr_tile.aw_valid};
  assign request_addr = '{wr_tile.aw_addr, wr_vec.aw_addr, wr_dec.aw_addr, wr_spec.aw_addr};
  assign request_len = '{wr_tile.aw_len, wr_vec.aw_len, wr_dec.aw_len, wr_spec.aw_len};
  assign data_valid = {wr_spec.w_valid, wr_dec.w_valid, wr_vec.w_valid, wr_tile.w_valid};
  assign data_beat = '{
          '{wr_tile.w_data, wr_tile.w_strb, wr_tile.w_last},
          '{wr_vec.w_data, wr_vec.w_strb, wr_vec.w_last},
          '{wr_dec.w_data, wr_dec.w_strb, wr_dec.w_last},
          '{wr_spec.w_data, wr_spec.w_strb, wr_spec.w_last}
      };

  // data channel owner
  logic    w_active;
  client_e w_owner;
  logic    w_skid_ready;
  logic    w_push;
  logic    w_finish;
  w_beat_t w_in;
  w_beat_t w_out;

  assign w_in     = data_beat[w_owner];
  assign w_push   = w_active && data_valid[w_owner] && w_skid_ready;
  assign w_finish = w_push && w_in.last;

  // arbitration
  logic                  aw_skid_ready;
  logic                  order_full;
  logic                  enable;
  logic    [        1:0] pixel_grant;
  logic    [        1:0] other_grant;
  logic    [CLIENTS-1:0] grant;
  client_e               granted;
  logic                  take;

  // handover on the last beat
  assign enable = aw_skid_ready && !order_full && (!w_active || w_finish);

  tsh_axi_grant u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .pixel_request(request[CLIENT_VEC:CLIENT_TILE]),
      .other_request(request[CLIENT_SPEC:CLIENT_DEC]),
      .pixel_enable (enable),
      .other_enable (enable),
      .pixel_grant  (pixel_grant),
      .other_grant  (other_grant)
  );

  assign grant = {other_grant, pixel_grant};
  assign take  = |grant;

  always_comb begin
    unique case (1'b1)
      grant[CLIENT_VEC]:  granted = CLIENT_VEC;
      grant[CLIENT_DEC]:  granted = CLIENT_DEC;
      grant[CLIENT_SPEC]: granted = CLIENT_SPEC;
      default:            granted = CLIENT_TILE;
    endcase
  end

  assign wr_tile.aw_ready = grant[CLIENT_TILE];
  assign wr_vec.aw_ready  = grant[CLIENT_VEC];
  assign wr_dec.aw_ready  = grant[CLIENT_DEC];
  assign wr_spec.aw_ready = grant[CLIENT_SPEC];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_active <= 1'b0;
      w_owner  <= CLIENT_TILE;
    end else if (take) begin
      w_active <= 1'b1;
      w_owner  <= granted;
    end else if (w_finish) begin
      w_active <= 1'b0;
    end
  end

  assign wr_tile.w_ready = w_active && w_owner == CLIENT_TILE && w_skid_ready;
  assign wr_vec.w_ready  = w_active && w_owner == CLIENT_VEC && w_skid_ready;
  assign wr_dec.w_ready  = w_active && w_owner == CLIENT_DEC && w_skid_ready;
  assign wr_spec.w_ready = w_active && w_owner == CLIENT_SPEC && w_skid_ready;

  // address channel
  aw_beat_t aw_in;
  aw_beat_t aw_out;

  assign aw_in = '{addr: request_addr[granted], len: request_len[granted]};

  tsh_skid #(
      .WIDTH($bits(aw_beat_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (aw_skid_ready),
      .in_data  (aw_in),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = aw_out.addr;
  assign m_axi_awlen   = aw_out.len;
  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot  = '0;
  assign m_axi_awqos   = '0;

  tsh_skid #(
      .WIDTH($bits(w_beat_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (w_skid_ready),
      .in_data  (w_in),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // responses return in burst order
  logic          response_valid;
  logic    [1:0] response_resp;
  logic          order_empty;
  logic          response_known;
  client_e       response_owner;
  logic    [1:0] order_head;

  assign m_axi_bready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
    end else begin
      response_valid <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      response_resp <= m_axi_bresp;
    end
  end

  // stray responses are dropped
  assign response_known = response_valid && !order_empty;
  assign response_owner = client_e'(order_head);

  tsh_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(2)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (take),
      .push_data(granted),
      .full     (order_full),
      .pop      (response_known),
      .pop_data (order_head),
      .empty    (order_empty),
      // verilator lint_off PINCONNECTEMPTY
      // full and empty only
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign wr_tile.b_valid = response_known && response_owner == CLIENT_TILE;
  assign wr_vec.b_valid  = response_known && response_owner == CLIENT_VEC;
  assign wr_dec.b_valid  = response_known && response_owner == CLIENT_DEC;
  assign wr_spec.b_valid = response_known && response_owner == CLIENT_SPEC;

  assign wr_tile.b_resp  = response_resp;
  assign wr_vec.b_resp   = response_resp;
  assign wr_dec.b_resp   = response_resp;
  assign wr_spec.b_resp  = response_resp;

endmodule
