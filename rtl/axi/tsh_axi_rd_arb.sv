module tsh_axi_rd_arb
  import tsh_pkg::*;
#(
    parameter int unsigned MAX_OUTSTANDING_READS = 24
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic                                   m_axi_arvalid,
    input  logic                                   m_axi_arready,
    output logic                 [AXI_ID_BITS-1:0] m_axi_arid,
    output addr_t                                  m_axi_araddr,
    output axi_len_t                               m_axi_arlen,
    output logic                 [            2:0] m_axi_arsize,
    output logic                 [            1:0] m_axi_arburst,
    output logic                                   m_axi_arlock,
    output logic                 [            3:0] m_axi_arcache,
    output logic                 [            2:0] m_axi_arprot,
    output logic                 [            3:0] m_axi_arqos,
    input  logic                                   m_axi_rvalid,
    output logic                                   m_axi_rready,
    input  logic                 [AXI_ID_BITS-1:0] m_axi_rid,
    input  axi_data_t                              m_axi_rdata,
    input  logic                 [            1:0] m_axi_rresp,
    input  logic                                   m_axi_rlast,
           tsh_axi_rd_if.arbiter                   rd_cache,
           tsh_axi_rd_if.arbiter                   rd_vec,
           tsh_axi_rd_if.arbiter                   rd_spec,
           tsh_axi_rd_if.arbiter                   rd_dec
);

  localparam int unsigned IDS = MAX_OUTSTANDING_READS;
  localparam int unsigned ID_INDEX_BITS = $clog2(IDS);
  localparam int unsigned TREE_LEAVES = 1 << ID_INDEX_BITS;
  localparam int unsigned COUNT_BITS = $clog2(IDS + 1);
  localparam int unsigned PIXEL_LIMIT = IDS - NONPIXEL_READ_IDS;
  localparam int unsigned CLIENTS = 4;

  typedef logic [ID_INDEX_BITS-1:0] id_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef enum logic [1:0] {
    CLIENT_CACHE = 2'd0,
    CLIENT_VEC   = 2'd1,
    CLIENT_SPEC  = 2'd2,
    CLIENT_DEC   = 2'd3
  } client_e;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    addr_t addr;
    axi_len_t len;
  } ar_beat_t;

  // client requests in client order
  logic     [CLIENTS-1:0] request;
  addr_t                  request_addr[CLIENTS];
  axi_len_t               request_len [CLIENTS];
  rd_tag_t                request_tag [CLIENTS];
  logic     [CLIENTS-1:0] grant;

  assign request = {rd_dec.ar_valid, rd_spec.ar_valid, rd_vec.ar_valid, rd_cache.ar_valid};
  assign request_addr = '{rd_cache.ar_addr, rd_vec.ar_addr, rd_spec.ar_addr, rd_dec.ar_addr};
  assign request_len = '{rd_cache.ar_len, rd_vec.ar_len, rd_spec.ar_len, rd_dec.ar_len};
  assign request_tag = '{rd_cache.ar_tag, rd_vec.ar_tag, rd_spec.ar_tag, rd_dec.ar_tag};

  assign rd_cache.ar_ready = grant[CLIENT_CACHE];
  assign rd_vec.ar_ready = grant[CLIENT_VEC];
  assign rd_spec.ar_ready = grant[CLIENT_SPEC];
  assign rd_dec.ar_ready = grant[CLIENT_DEC];

  // id pool
  logic    [IDS-1:0] busy;
  count_t            pixel_count;
  client_e           owner       [              IDS];
  rd_tag_t           owner_tag   [              IDS];
  logic              any_free;
  id_t               free_id;

  // lowest free id by tree
  logic              node_free   [1:2*TREE_LEAVES-1];
  id_t               node_id     [1:2*TREE_LEAVES-1];

  for (genvar leaf = 0; leaf < TREE_LEAVES; leaf++) begin : g_leaf
    if (leaf < IDS) begin : g_id
      assign node_free[TREE_LEAVES+leaf] = !busy[leaf];
    end else begin : g_pad
      assign node_free[TREE_LEAVES+leaf] = 1'b0;
    end
    assign node_id[TREE_LEAVES+leaf] = id_t'(leaf);
  end

  for (genvar node = 1; node < TREE_LEAVES; node++) begin : g_node
    assign node_free[node] = node_free[2*node] || node_free[2*node+1];
    assign node_id[node]   = node_free[2*node] ? node_id[2*node] : node_id[2*node+1];
  end

  assign any_free = node_free[1];
  assign free_id  = node_id[1];

  // arbitration
  logic          skid_ready;
  logic          pixel_room;
  logic    [1:0] pixel_grant;
  logic    [1:0] other_grant;
  client_e       granted;
  logic          take;

  assign pixel_room = pixel_count < COUNT_BITS'(PIXEL_LIMIT);

  tsh_axi_grant u_grant (
      .clk          (clk),
      .rst_n        (rst_n),
      .pixel_request(request[CLIENT_VEC:CLIENT_CACHE]),
      .other_request(request[CLIENT_DEC:CLIENT_SPEC]),
      .pixel_enable (skid_ready && any_free && pixel_room),
      .other_enable (skid_ready && any_free),
      .pixel_grant  (pixel_grant),
      .other_grant  (other_grant)
  );

  assign grant = {other_grant, pixel_grant};
  assign take  = |grant;

  always_comb begin
    unique case (1'b1)
      grant[CLIENT_VEC]:  granted = CLIENT_VEC;
      grant[CLIENT_SPEC]: granted = CLIENT_SPEC;
      grant[CLIENT_DEC]:  granted = CLIENT_DEC;
      default:            granted = CLIENT_CACHE;
    endcase
  end

  // address channel
  ar_beat_t ar_in;
  ar_beat_t ar_out;

  assign ar_in = '{
          id: AXI_ID_BITS'(free_id),
          addr: request_addr[granted],
          len: request_len[granted]
      };

  tsh_skid #(
      .WIDTH($bits(ar_beat_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_ready (skid_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = ar_out.len;
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;
  assign m_axi_arqos   = '0;

  // registered read data
  logic                        beat_valid;
  logic      [AXI_ID_BITS-1:0] beat_id;
  axi_data_t                   beat_data;
  logic      [            1:0] beat_resp;
  logic                        beat_last;
  logic                        beat_in_pool;
  id_t                         beat_index;
  logic                        beat_known;
  client_e                     beat_owner;
  logic                        release_id;

  assign m_axi_rready = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      beat_id   <= m_axi_rid;
      beat_data <= m_axi_rdata;
      beat_resp <= m_axi_rresp;
      beat_last <= m_axi_rlast;
    end
  end

  if (IDS < (1 << AXI_ID_BITS)) begin : g_id_range
    assign beat_in_pool = beat_id < AXI_ID_BITS'(IDS);
  end else begin : g_id_full
    assign beat_in_pool = 1'b1;
  end

  // stray beats are dropped
  assign beat_index = id_t'(beat_id);
  assign beat_known = beat_valid && beat_in_pool && busy[beat_index];
  assign beat_owner = owner[beat_index];
  assign release_id = beat_known && beat_last;

  // pool state
  logic pixel_take;
  logic pixel_release;

  assign pixel_take    = take && (granted == CLIENT_CACHE || granted == CLIENT_VEC);
  assign pixel_release = release_id && (beat_owner == CLIENT_CACHE || beat_owner == CLIENT_VEC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      pixel_count <= '0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        if (take && free_id == id_t'(id)) begin
          busy[id] <= 1'b1;
        end else if (release_id && beat_index == id_t'(id)) begin
          busy[id] <= 1'b0;
        end
      end
      if (pixel_take && !pixel_release) begin
        pixel_count <= pixel_count + 1'b1;
      end else if (pixel_release && !pixel_take) begin
        pixel_count <= pixel_count - 1'b1;
      end
    end
  end

  // owners valid only while busy
  always_ff @(posedge clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (take && free_id == id_t'(id)) begin
        owner[id]     <= granted;
        owner_tag[id] <= request_tag[granted];
      end
    end
  end

  // read data routing
  logic    [CLIENTS-1:0] deliver;
  rd_tag_t               beat_tag;

  assign beat_tag = owner_tag[beat_index];

  always_comb begin
    deliver = '0;
    deliver[beat_owner] = beat_known;
  end

  assign rd_cache.r_valid = deliver[CLIENT_CACHE];
  assign rd_vec.r_valid = deliver[CLIENT_VEC];
  assign rd_spec.r_valid = deliver[CLIENT_SPEC];
  assign rd_dec.r_valid = deliver[CLIENT_DEC];

  assign rd_cache.r_data = beat_data;
  assign rd_vec.r_data = beat_data;
  assign rd_spec.r_data = beat_data;
  assign rd_dec.r_data = beat_data;

  assign rd_cache.r_resp = beat_resp;
  assign rd_vec.r_resp = beat_resp;
  assign rd_spec.r_resp = beat_resp;
  assign rd_dec.r_resp = beat_resp;

  assign rd_cache.r_last = beat_last;
  assign rd_vec.r_last = beat_last;
  assign rd_spec.r_last = beat_last;
  assign rd_dec.r_last = beat_last;

  assign rd_cache.r_tag = beat_tag;
  assign rd_vec.r_tag = beat_tag;
  assign rd_spec.r_tag = beat_tag;
  assign rd_dec.r_tag = beat_tag;

endmodule
