module tsh_axi_arb_chk
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING_READS = 24
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    // memory port
    input logic                                                          arvalid,
    input logic                                                          arready,
    input logic [                    AXI_ID_BITS-1:0]                    arid,
    input logic [                  AXI_ADDR_BITS-1:0]                    araddr,
    input logic [                   AXI_LEN_BITS-1:0]                    arlen,
    input logic                                                          rvalid,
    input logic                                                          rready,
    input logic [                    AXI_ID_BITS-1:0]                    rid,
    input logic                                                          rlast,
    input logic                                                          awvalid,
    input logic                                                          awready,
    input logic [                  AXI_ADDR_BITS-1:0]                    awaddr,
    input logic [                   AXI_LEN_BITS-1:0]                    awlen,
    input logic                                                          wvalid,
    input logic                                                          wready,
    input logic                                                          wlast,
    input logic                                                          bvalid,
    input logic                                                          bready,
    // read clients: cache, vec, spec, dec
    input logic [                                3:0]                    ar_valid,
    input logic [                                3:0]                    ar_ready,
    input logic [                                3:0][  RD_TAG_BITS-1:0] ar_tag,
    input logic [                                3:0][AXI_ADDR_BITS-1:0] ar_addr,
    input logic [                                3:0][ AXI_LEN_BITS-1:0] ar_len,
    input logic [                                3:0]                    r_valid,
    input logic [                                3:0]                    r_last,
    input logic [                                3:0][  RD_TAG_BITS-1:0] r_tag,
    // write clients: tile, vec, dec, spec
    input logic [                                3:0]                    aw_valid,
    input logic [                                3:0]                    aw_ready,
    input logic [                                3:0][AXI_ADDR_BITS-1:0] aw_addr,
    input logic [                                3:0][ AXI_LEN_BITS-1:0] aw_len,
    input logic [                                3:0]                    w_valid,
    input logic [                                3:0]                    w_ready,
    input logic [                                3:0]                    w_last,
    input logic [                                3:0]                    b_valid,
    // id pool of the read side
    input logic [          MAX_OUTSTANDING_READS-1:0]                    busy,
    input logic [$clog2(MAX_OUTSTANDING_READS+1)-1:0]                    pixel_count
);

  localparam int unsigned IDS = MAX_OUTSTANDING_READS;
  localparam int unsigned ID_SPACE = 1 << AXI_ID_BITS;
  localparam int unsigned PIXEL_LIMIT = IDS - NONPIXEL_READ_IDS;
  localparam int unsigned QUEUE_BITS = 6;
  localparam int unsigned QUEUE_DEPTH = 1 << QUEUE_BITS;

  typedef logic [QUEUE_BITS-1:0] slot_t;
  typedef logic [QUEUE_BITS:0] fill_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // $past is taken only once a clock out of reset has been sampled
  logic running;

  always_ff @(posedge clk) running <= rst_n;

  logic [3:0] ar_take;
  logic [3:0] aw_take;
  logic [3:0] w_take;

  assign ar_take = ar_valid & ar_ready;
  assign aw_take = aw_valid & aw_ready;
  assign w_take  = w_valid & w_ready;

  // reads granted but not yet on the port, in grant order
  logic [1:0] grant_client[QUEUE_DEPTH];
  logic [RD_TAG_BITS-1:0] grant_tag[QUEUE_DEPTH];
  logic [AXI_ADDR_BITS-1:0] grant_addr[QUEUE_DEPTH];
  logic [AXI_LEN_BITS-1:0] grant_len[QUEUE_DEPTH];
  slot_t grant_head;
  slot_t grant_tail;
  fill_t grant_fill;

  // reads on the port by id
  logic [ID_SPACE-1:0] issued;
  logic [1:0] issuer[ID_SPACE];
  logic [RD_TAG_BITS-1:0] issuer_tag[ID_SPACE];

  // beat taken from the port last clock
  logic beat_owned;
  logic [1:0] beat_client;
  logic [RD_TAG_BITS-1:0] beat_tag;
  logic beat_last;
  logic release_seen;

  logic [1:0] ar_client;

  always_comb begin
    ar_client = 2'd0;
    for (int client = 3; client >= 0; client--) begin
      if (ar_take[client]) ar_client = 2'(client);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_head   <= '0;
      grant_tail   <= '0;
      grant_fill   <= '0;
      issued       <= '0;
      beat_owned   <= 1'b0;
      release_seen <= 1'b0;
    end else begin
      if (|ar_take) begin
        grant_client[grant_tail] <= ar_client;
        grant_tag[grant_tail]    <= ar_tag[ar_client];
        grant_addr[grant_tail]   <= ar_addr[ar_client];
        grant_len[grant_tail]    <= ar_len[ar_client];
        grant_tail               <= grant_tail + 1'b1;
      end
      if (arvalid && arready) begin
        issued[arid]     <= 1'b1;
        issuer[arid]     <= grant_client[grant_head];
        issuer_tag[arid] <= grant_tag[grant_head];
        grant_head       <= grant_head + 1'b1;
      end
      grant_fill   <= grant_fill + fill_t'(|ar_take) - fill_t'(arvalid && arready);

      beat_owned   <= rvalid && rready && issued[rid];
      beat_client  <= issuer[rid];
      beat_tag     <= issuer_tag[rid];
      beat_last    <= rlast;
      release_seen <= rvalid && rready && rlast && issued[rid];
      if (rvalid && rready && rlast) begin
        issued[rid] <= 1'b0;
      end
    end
  end

  // read ids
  one_read_grant :
  assert property ($onehot0(ar_take))
  else $error("arb: two read clients granted in one clock");

  grant_held_until_port :
  assert property (grant_fill <= 2)
  else $error("arb: more reads granted than the address slice holds");

  ar_as_granted :
  assert property (arvalid && arready |-> grant_fill != 0 && araddr == grant_addr[grant_head] &&
      arlen == grant_len[grant_head])
  else $error("arb: read address on the port differs from the oldest granted request");

  id_in_pool :
  assert property (arvalid |-> 32'(arid) < IDS)
  else $error("arb: read id %0d outside the pool", arid);

  id_not_outstanding :
  assert property (arvalid && arready |-> !issued[arid])
  else $error("arb: read id %0d issued while outstanding", arid);

  r_id_outstanding :
  assert property (rvalid |-> issued[rid])
  else $error("arb: read data for id %0d with no read outstanding", rid);

  // read routing
  r_to_issuer :
  assert property (beat_owned |-> r_valid == 4'(1 << beat_client))
  else $error("arb: read beat routed to %b, issued by client %0d", r_valid, beat_client);

  r_tag_of_issuer :
  assert property (beat_owned |-> r_tag[beat_client] == beat_tag && r_last[beat_client] == beat_last)
  else $error("arb: read beat tag or last differs from the issuing request");

  r_only_from_port :
  assert property (!beat_owned |-> r_valid == '0)
  else $error("arb: read beat delivered without a beat owned on the port");

  // each rlast frees exactly one id
  busy_count :
  assert property (running |-> $countones(
      busy
  ) == $past(
      $countones(busy)
  ) + int'($past(
      |ar_take
  )) - int'($past(
      release_seen
  )))
  else $error("arb: id pool count does not follow grants and last beats");

  // pixel-class reads counted from the client grants and their last beats
  int pixel_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pixel_held <= 0;
    end else begin
      pixel_held <= pixel_held + int'(|ar_take[1:0]) - int'(release_seen && beat_client <= 2'd1);
    end
  end

  pixel_count_agrees :
  assert property (int'(pixel_count) == pixel_held)
  else $error("arb: pixel class count %0d, %0d pixel reads held", pixel_count, pixel_held);

  pixel_within_limit :
  assert property (pixel_held <= int'(PIXEL_LIMIT))
  else $error("arb: pixel class holds %0d ids", pixel_held);

  pool_holds_port_reads :
  assert property ((issued[IDS-1:0] & ~busy) == '0)
  else $error("arb: an id on the port is free in the pool");

  // waiting limits
  int unsigned rd_pixel_passes;
  int unsigned rd_peer_passes  [4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pixel_passes <= 0;
      for (int client = 0; client < 4; client++) rd_peer_passes[client] <= 0;
    end else begin
      if (|ar_take[3:2] || !(|ar_valid[3:2])) begin
        rd_pixel_passes <= 0;
      end else if (|ar_take[1:0]) begin
        rd_pixel_passes <= rd_pixel_passes + 1;
      end
      for (int client = 0; client < 4; client++) begin
        if (ar_take[client] || !ar_valid[client]) begin
          rd_peer_passes[client] <= 0;
        end else if (ar_take[client^1]) begin
          rd_peer_passes[client] <= rd_peer_passes[client] + 1;
        end
      end
    end
  end

  rd_other_within_limit :
  assert property (rd_pixel_passes <= ARB_WAIT_LIMIT)
  else $error("arb: read of the other class passed over %0d times", rd_pixel_passes);

  rd_class_alternates :
  assert property (rd_peer_passes[0] <= 1 && rd_peer_passes[1] <= 1 &&
      rd_peer_passes[2] <= 1 && rd_peer_passes[3] <= 1)
  else $error("arb: read client passed over twice by its class peer");

  // bursts granted, in order, for the data channel and the responses
  logic [1:0] burst_client[QUEUE_DEPTH];
  logic [AXI_LEN_BITS-1:0] burst_len[QUEUE_DEPTH];
  logic [AXI_ADDR_BITS-1:0] burst_addr[QUEUE_DEPTH];
  slot_t w_head;
  slot_t port_head;
  slot_t aw_head;
  slot_t b_head;
  slot_t burst_tail;
  fill_t w_fill;
  fill_t port_fill;
  fill_t b_fill;
  logic [AXI_LEN_BITS-1:0] w_beat;
  logic [AXI_LEN_BITS-1:0] port_beat;
  logic [1:0] aw_client;
  logic response_owned;
  logic [1:0] response_client;

  always_comb begin
    aw_client = 2'd0;
    for (int client = 3; client >= 0; client--) begin
      if (aw_take[client]) aw_client = 2'(client);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_head         <= '0;
      port_head      <= '0;
      aw_head        <= '0;
      b_head         <= '0;
      burst_tail     <= '0;
      w_fill         <= '0;
      port_fill      <= '0;
      b_fill         <= '0;
      w_beat         <= '0;
      port_beat      <= '0;
      response_owned <= 1'b0;
    end else begin
      if (|aw_take) begin
        burst_client[burst_tail] <= aw_client;
        burst_len[burst_tail]    <= aw_len[aw_client];
        burst_addr[burst_tail]   <= aw_addr[aw_client];
        burst_tail               <= burst_tail + 1'b1;
      end
      if (|w_take) begin
        w_beat <= w_last[burst_client[w_head]] ? '0 : w_beat + 1'b1;
        if (w_last[burst_client[w_head]]) w_head <= w_head + 1'b1;
      end
      if (awvalid && awready) aw_head <= aw_head + 1'b1;
      if (wvalid && wready) begin
        port_beat <= wlast ? '0 : port_beat + 1'b1;
        if (wlast) port_head <= port_head + 1'b1;
      end
      w_fill <= w_fill + fill_t'(|aw_take) - fill_t'(|(w_take & w_last));
      port_fill <= port_fill + fill_t'(|aw_take) - fill_t'(wvalid && wready && wlast);
      response_owned <= bvalid && bready && b_fill != 0;
      response_client <= burst_client[b_head];
      if (bvalid && bready && b_fill != 0) b_head <= b_head + 1'b1;
      b_fill <= b_fill + fill_t'(|aw_take) - fill_t'(bvalid && bready && b_fill != 0);
    end
  end

  // write data follows its own address
  one_write_grant :
  assert property ($onehot0(aw_take))
  else $error("arb: two write clients granted in one clock");

  one_data_owner :
  assert property ($onehot0(w_ready))
  else $error("arb: write data open to two clients");

  burst_at_a_time :
  assert property (w_fill <= 1)
  else $error("arb: a burst granted before the previous burst's data was taken");

  w_from_granted_client :
  assert property (|w_take |-> w_fill != 0 && w_take == 4'(1 << burst_client[w_head]))
  else $error("arb: write data taken from a client without a granted burst");

  w_last_on_length :
  assert property (|w_take |-> w_last[burst_client[w_head]] == (w_beat == burst_len[w_head]))
  else $error("arb: client burst length differs from its address");

  port_w_after_grant :
  assert property (wvalid |-> port_fill != 0)
  else $error("arb: write data on the port for no granted burst");

  port_w_length :
  assert property (wvalid |-> wlast == (port_beat == burst_len[port_head]))
  else $error("arb: write burst on the port differs from its address length");

  port_aw_length :
  assert property (awvalid && awready |->
      awlen == burst_len[aw_head] && awaddr == burst_addr[aw_head])
  else $error("arb: write address on the port out of grant order");

  // write responses
  b_for_burst :
  assert property (bvalid |-> b_fill != 0)
  else $error("arb: write response with no burst outstanding");

  b_in_order :
  assert property (response_owned |-> b_valid == 4'(1 << response_client))
  else $error("arb: write response routed to %b, burst of client %0d", b_valid, response_client);

  b_only_from_port :
  assert property (!response_owned |-> b_valid == '0)
  else $error("arb: write response delivered without one on the port");

  // write waiting limits
  int unsigned wr_pixel_passes;
  int unsigned wr_peer_passes  [4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pixel_passes <= 0;
      for (int client = 0; client < 4; client++) wr_peer_passes[client] <= 0;
    end else begin
      if (|aw_take[3:2] || !(|aw_valid[3:2])) begin
        wr_pixel_passes <= 0;
      end else if (|aw_take[1:0]) begin
        wr_pixel_passes <= wr_pixel_passes + 1;
      end
      for (int client = 0; client < 4; client++) begin
        if (aw_take[client] || !aw_valid[client]) begin
          wr_peer_passes[client] <= 0;
        end else if (aw_take[client^1]) begin
          wr_peer_passes[client] <= wr_peer_passes[client] + 1;
        end
      end
    end
  end

  wr_other_within_limit :
  assert property (wr_pixel_passes <= ARB_WAIT_LIMIT)
  else $error("arb: write of the other class passed over %0d times", wr_pixel_passes);

  wr_class_alternates :
  assert property (wr_peer_passes[0] <= 1 && wr_peer_passes[1] <= 1 &&
      wr_peer_passes[2] <= 1 && wr_peer_passes[3] <= 1)
  else $error("arb: write client passed over twice by its class peer");

  responses_accepted :
  assert property (rready && bready)
  else $error("arb: rready or bready low");

endmodule
