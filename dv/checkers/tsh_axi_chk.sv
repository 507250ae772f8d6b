module tsh_axi_chk #(
    parameter int MAX_OUTSTANDING_READS = 24
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              awvalid,
    input logic                              awready,
    input logic [  tsh_pkg::AXI_ID_BITS-1:0] awid,
    input logic [tsh_pkg::AXI_ADDR_BITS-1:0] awaddr,
    input logic [ tsh_pkg::AXI_LEN_BITS-1:0] awlen,
    input logic [                       2:0] awsize,
    input logic [                       1:0] awburst,
    input logic                              awlock,
    input logic [                       3:0] awcache,
    input logic [                       2:0] awprot,
    input logic [                       3:0] awqos,
    input logic                              wvalid,
    input logic                              wready,
    input logic [tsh_pkg::AXI_DATA_BITS-1:0] wdata,
    input logic [tsh_pkg::AXI_STRB_BITS-1:0] wstrb,
    input logic                              wlast,
    input logic                              bvalid,
    input logic                              bready,
    input logic [  tsh_pkg::AXI_ID_BITS-1:0] bid,
    input logic [                       1:0] bresp,
    input logic                              arvalid,
    input logic                              arready,
    input logic [  tsh_pkg::AXI_ID_BITS-1:0] arid,
    input logic [tsh_pkg::AXI_ADDR_BITS-1:0] araddr,
    input logic [ tsh_pkg::AXI_LEN_BITS-1:0] arlen,
    input logic [                       2:0] arsize,
    input logic [                       1:0] arburst,
    input logic                              arlock,
    input logic [                       3:0] arcache,
    input logic [                       2:0] arprot,
    input logic [                       3:0] arqos,
    input logic                              rvalid,
    input logic                              rready,
    input logic [  tsh_pkg::AXI_ID_BITS-1:0] rid,
    input logic [tsh_pkg::AXI_DATA_BITS-1:0] rdata,
    input logic [                       1:0] rresp,
    input logic                              rlast
);
  import tsh_pkg::*;

  localparam int unsigned IDS = 1 << AXI_ID_BITS;
  localparam int unsigned LOG_BITS = 6;
  localparam int unsigned LOG_DEPTH = 1 << LOG_BITS;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned COUNT_BITS = 32;

  typedef logic [COUNT_BITS-1:0] count_t;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // write bursts, numbered in issue order on both channels
  count_t aw_count;
  count_t w_count;
  count_t b_count;
  logic [AXI_LEN_BITS-1:0] w_beat;
  logic [AXI_LEN_BITS-1:0] aw_len_log[LOG_DEPTH];
  logic [AXI_LEN_BITS-1:0] w_len_log[LOG_DEPTH];

  logic aw_known;
  logic aw_now;
  logic w_ahead;
  logic [AXI_LEN_BITS-1:0] w_expected_len;
  logic [AXI_LEN_BITS-1:0] aw_expected_len;
  count_t writes_done;

  assign aw_known = aw_count > w_count;
  assign aw_now = aw_fire && aw_count == w_count;
  assign w_ahead = w_count > aw_count;
  assign w_expected_len = aw_known ? aw_len_log[w_count[LOG_BITS-1:0]] : awlen;
  assign aw_expected_len = w_len_log[aw_count[LOG_BITS-1:0]];
  assign writes_done = (aw_count < w_count) ? aw_count : w_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      w_beat   <= '0;
    end else begin
      if (aw_fire) begin
        aw_len_log[aw_count[LOG_BITS-1:0]] <= awlen;
        aw_count <= aw_count + 1'b1;
      end
      if (w_fire) begin
        if (wlast) begin
          w_len_log[w_count[LOG_BITS-1:0]] <= w_beat;
          w_count <= w_count + 1'b1;
          w_beat <= '0;
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      if (b_fire) b_count <= b_count + 1'b1;
    end
  end

  // reads in flight by ID
  logic [IDS-1:0] read_busy;
  logic [AXI_LEN_BITS-1:0] read_len[IDS];
  logic [AXI_LEN_BITS-1:0] read_beat[IDS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy <= '0;
    end else begin
      if (r_fire && rlast) read_busy[rid] <= 1'b0;
      if (r_fire) read_beat[rid] <= read_beat[rid] + 1'b1;
      if (ar_fire) begin
        read_busy[arid] <= 1'b1;
        read_len[arid]  <= arlen;
        read_beat[arid] <= '0;
      end
    end
  end

  logic out_of_reset;

  always_ff @(posedge clk) out_of_reset <= rst_n;

  // handshakes hold
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("axi: AW payload changed or valid dropped before awready");

  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("axi: W payload changed or valid dropped before wready");

  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("axi: AR payload changed or valid dropped before arready");

  b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("axi: B payload changed or valid dropped before bready");

  r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("axi: R payload changed or valid dropped before rready");

  // known values
  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, arvalid, bready, rready}
  ))
  else $error("axi: unknown valid or ready from the block");

  aw_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else $error("axi: unknown AW payload");

  w_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown(
      {wdata, wstrb, wlast}
  ))
  else $error("axi: unknown W payload");

  ar_known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else $error("axi: unknown AR payload");

  // burst shape
  aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awsize == AXI_SIZE_BEAT &&
      awburst == AXI_BURST_INCR && awlen < AXI_MAX_BURST && awaddr[4:0] == '0 &&
      {1'b0, awaddr[11:0]} + 13'((awlen + 1) * AXI_BEAT_BYTES) <= 13'(PAGE_BYTES))
  else $error("axi: AW burst addr %h len %0d size %0d burst %0d", awaddr, awlen, awsize, awburst);

  ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> arsize == AXI_SIZE_BEAT &&
      arburst == AXI_BURST_INCR && arlen < AXI_MAX_READ_BURST && araddr[4:0] == '0 &&
      {1'b0, araddr[11:0]} + 13'((arlen + 1) * AXI_BEAT_BYTES) <= 13'(PAGE_BYTES))
  else $error("axi: AR burst addr %h len %0d size %0d burst %0d", araddr, arlen, arsize, arburst);

  aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awid == '0 && !awlock &&
      awcache == '0 && awprot == '0 && awqos == '0)
  else $error("axi: AW id %0d or attributes not zero", awid);

  ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !arlock && arcache == '0 &&
      arprot == '0 && arqos == '0 && int'(arid) < MAX_OUTSTANDING_READS)
  else $error("axi: AR id %0d out of range or attributes not zero", arid);

  // write data against its address
  w_last_known :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && (aw_known || aw_now) |->
      wlast == (w_beat == w_expected_len) && w_beat <= w_expected_len)
  else $error("axi: W beat %0d wlast %0d, burst has %0d beats", w_beat, wlast, w_expected_len + 1);

  w_length :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_beat < AXI_MAX_BURST)
  else $error("axi: W burst longer than %0d beats", AXI_MAX_BURST);

  aw_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && w_ahead |->
      awlen == aw_expected_len)
  else $error("axi: AW len %0d for a W burst of %0d beats", awlen, aw_expected_len + 1);

  aw_during_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && aw_count == w_count |->
      w_beat <= awlen)
  else $error("axi: AW len %0d after %0d W beats of its burst", awlen, w_beat);

  write_log_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count - b_count < LOG_DEPTH && w_count - b_count < LOG_DEPTH)
  else $error("axi: more than %0d writes outstanding for the checker", LOG_DEPTH);

  // responses
  b_matches :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_done > b_count &&
      bid == '0)
  else $error("axi: B id %0d without a completed write burst", bid);

  ar_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_busy[arid] ||
      (r_fire && rlast && rid == arid))
  else $error("axi: read ID %0d reused while outstanding", arid);

  r_matches :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> read_busy[rid])
  else $error("axi: R beat for ID %0d with no read outstanding", rid);

  r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && read_busy[rid] |->
      rlast == (read_beat[rid] == read_len[rid]))
  else
    $error(
        "axi: R ID %0d beat %0d rlast %0d of %0d", rid, read_beat[rid], rlast, read_len[rid] + 1
    );

  ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> rready && bready)
  else $error("axi: rready or bready low");

  // reset state
  reset_idle :
  assert property (@(posedge clk) !rst_n |=> !awvalid && !wvalid && !arvalid)
  else $error("axi: valid asserted in the clock after reset");

endmodule
