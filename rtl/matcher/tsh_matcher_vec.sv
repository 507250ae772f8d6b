module tsh_matcher_vec
  import tsh_pkg::*;
  import tsh_matcher_pkg::*;
#(
    parameter int unsigned MAX_LINE_WIDTH = 1920
) (
    input logic clk,
    input logic rst_n,

    // row load by parity
    input  logic             fetch_valid,
    input  block_row_t       fetch_row,
    input  addr_t            fetch_base,
    input  block_col_t       fetch_last_col,
    output logic             fetch_ready,
    output logic       [1:0] slot_idle,

    input  logic       read_en,
    input  logic       read_slot,
    input  block_col_t read_col,
    output temporal_t  read_data,

    tsh_axi_rd_if.client vec_rd,
    output logic aux_read_error
);

  localparam int unsigned MAX_BLOCK_COLS = MAX_LINE_WIDTH / BLOCK_WIDTH;
  localparam int unsigned LANE_BITS = $clog2(RECORD_LANES);
  localparam int unsigned ROW_WORDS = (MAX_BLOCK_COLS + RECORD_LANES - 1) / RECORD_LANES;
  localparam int unsigned STORE_DEPTH = 2 * ROW_WORDS;
  localparam int unsigned STORE_ADDR_BITS = $clog2(STORE_DEPTH);
  localparam int unsigned WORD_BITS = BLOCK_COL_BITS - LANE_BITS;
  localparam int unsigned BURST_BEAT_BITS = $clog2(AXI_MAX_BURST);
  localparam int unsigned ROW_BEAT_BITS = WORD_BITS + 1;
  localparam int unsigned BURST_BYTES = AXI_MAX_BURST * AXI_BEAT_BYTES;
  localparam int unsigned RECORD_BITS = $bits(vec_record_t);
  localparam int unsigned STORED_Y_BITS = $clog2(MV_Y_LIMIT + 1) + 1;

  // The vertical component is stored clamped in 7 bits, so the confidence bit keeps the store
  // at 4,080 bits in the default build, below the size that the RAM wrapper maps to a macro.
  typedef struct packed {
    logic usable;
    logic confident;
    logic signed [STORED_Y_BITS-1:0] y;
    logic signed [MV_BITS-1:0] x;
  } stored_t;

  localparam int unsigned STORE_WIDTH = RECORD_LANES * $bits(stored_t);

  typedef logic [STORE_ADDR_BITS-1:0] store_addr_t;
  typedef logic [WORD_BITS-1:0] word_t;
  typedef logic [ROW_BEAT_BITS-1:0] row_beats_t;
  typedef logic [BURST_BEAT_BITS-1:0] burst_beat_t;

  function automatic store_addr_t store_address(input logic slot, input word_t word);
    return STORE_ADDR_BITS'(32'(word) + (slot ? ROW_WORDS : 0));
  endfunction

  // a row goes out as at most two bursts of 16, so no burst crosses a 4 KiB boundary
  logic [1:0] first_pending;
  logic [1:0] second_pending;
  row_beats_t beats_left[2];
  row_beats_t row_beats[2];
  addr_t row_addr[2];
  burst_beat_t beat_count[2][2];

  assign fetch_ready = slot_idle[fetch_row[0]];

  for (genvar slot = 0; slot < 2; slot++) begin : g_idle
    assign slot_idle[slot] = !first_pending[slot] && !second_pending[slot] &&
        beats_left[slot] == '0;
  end

  // address issue
  logic issue;
  logic issue_slot;
  logic issue_second;

  always_comb begin
    issue = 1'b0;
    issue_slot = 1'b0;
    issue_second = 1'b0;
    for (int slot = 1; slot >= 0; slot--) begin
      if (first_pending[slot] || second_pending[slot]) begin
        issue = 1'b1;
        issue_slot = 1'(slot);
        issue_second = !first_pending[slot];
      end
    end
    if (vec_rd.ar_valid && !vec_rd.ar_ready) begin
      issue = 1'b0;
    end
  end

  logic fetch_take;
  assign fetch_take = fetch_valid && fetch_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pending   <= '0;
      second_pending  <= '0;
      vec_rd.ar_valid <= 1'b0;
    end else begin
      if (vec_rd.ar_ready) begin
        vec_rd.ar_valid <= 1'b0;
      end
      if (issue) begin
        vec_rd.ar_valid <= 1'b1;
        if (issue_second) begin
          second_pending[issue_slot] <= 1'b0;
        end else begin
          first_pending[issue_slot] <= 1'b0;
        end
      end
      if (fetch_take) begin
        first_pending[fetch_row[0]] <= 1'b1;
        second_pending[fetch_row[0]] <= fetch_last_col >= block_col_t'(AXI_MAX_BURST * RECORD_LANES);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_take) begin
      row_addr[fetch_row[0]]  <= fetch_base + (addr_t'(fetch_row) << $clog2(VEC_ROW_BYTES));
      row_beats[fetch_row[0]] <= row_beats_t'(fetch_last_col >> LANE_BITS) + 1'b1;
    end
    if (issue) begin
      vec_rd.ar_tag <= rd_tag_t'({issue_slot, issue_second});
      if (issue_second) begin
        vec_rd.ar_addr <= row_addr[issue_slot] + addr_t'(BURST_BYTES);
        vec_rd.ar_len  <= axi_len_t'(row_beats[issue_slot]) - axi_len_t'(AXI_MAX_BURST + 1);
      end else begin
        vec_rd.ar_addr <= row_addr[issue_slot];
        vec_rd.ar_len  <= (row_beats[issue_slot] > row_beats_t'(AXI_MAX_BURST)) ?
            axi_len_t'(AXI_MAX_BURST - 1) : axi_len_t'(row_beats[issue_slot]) - 1'b1;
      end
    end
  end

  // beats into the store
  logic beat_slot;
  logic beat_second;
  logic beat_error;
  word_t beat_word;
  logic [STORE_WIDTH-1:0] beat_lanes;

  assign beat_slot   = vec_rd.r_tag[1];
  assign beat_second = vec_rd.r_tag[0];
  assign beat_error  = vec_rd.r_resp != AXI_RESP_OKAY;
  assign beat_word   = {beat_second, beat_count[beat_slot][beat_second]};

  always_comb begin
    for (int lane = 0; lane < RECORD_LANES; lane++) begin
      // error and reserved bits unused
      /* verilator lint_off UNUSEDSIGNAL */
      vec_record_t record;
      /* verilator lint_on UNUSEDSIGNAL */
      mv_t mv;
      stored_t entry;
      record = vec_rd.r_data[lane*RECORD_BITS+:RECORD_BITS];
      mv = clamp_mv(record.mv);
      entry.x = mv.x;
      entry.y = STORED_Y_BITS'(mv.y);
      entry.usable = record.valid && !beat_error;
      entry.confident = record.confidence >= 8'(CONFIDENT);
      beat_lanes[lane*$bits(stored_t)+:$bits(stored_t)] = entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        beats_left[slot] <= '0;
        beat_count[slot][0] <= '0;
        beat_count[slot][1] <= '0;
      end
      aux_read_error <= 1'b0;
    end else begin
      aux_read_error <= vec_rd.r_valid && beat_error;
      for (int slot = 0; slot < 2; slot++) begin
        if (fetch_take && fetch_row[0] == 1'(slot)) begin
          beats_left[slot] <= row_beats_t'(fetch_last_col >> LANE_BITS) + 1'b1;
        end else if (vec_rd.r_valid && beat_slot == 1'(slot)) begin
          beats_left[slot] <= beats_left[slot] - 1'b1;
        end
      end
      if (vec_rd.r_valid) begin
        beat_count[beat_slot][beat_second] <= vec_rd.r_last ? '0 :
            beat_count[beat_slot][beat_second] + 1'b1;
      end
    end
  end

  // upper tag bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  rd_tag_t unused_tag;
  assign unused_tag = vec_rd.r_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // record store
  logic [STORE_WIDTH-1:0] store_rdata;
  logic [  LANE_BITS-1:0] read_lane;

  tsh_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_WIDTH)
  ) u_store (
      .clk  (clk),
      .re   (read_en),
      .raddr(store_address(read_slot, word_t'(read_col >> LANE_BITS))),
      .rdata(store_rdata),
      .we   (vec_rd.r_valid),
      .waddr(store_address(beat_slot, beat_word)),
      .wdata(beat_lanes)
  );

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_lane <= read_col[LANE_BITS-1:0];
    end
  end

  stored_t read_entry;

  assign read_entry = stored_t'(store_rdata[read_lane*$bits(stored_t)+:$bits(stored_t)]);
  assign read_data = '{
          usable: read_entry.usable,
          confident: read_entry.confident,
          mv: '{x: read_entry.x, y: MV_BITS'(read_entry.y)}
      };

endmodule
