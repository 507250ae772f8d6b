module tsh_stats_hist
  import tsh_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned LEVEL_BITS  = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned ENTRIES    = HIST_LUMA_BINS * HIST_DIFF_BINS,
    localparam int unsigned INDEX_BITS = $clog2(ENTRIES),
    localparam int unsigned COUNT_BITS = 16
) (
    input logic clk,
    input logic rst_n,

    tsh_job_if.monitor final_jobs,
    tsh_lut_if.reader  lut,

    input  logic [INDEX_BITS-1:0] hist_index,
    output logic [COUNT_BITS-1:0] hist_count,

    output logic [LEVEL_BITS-1:0] backlog,

    output ctx_tag_t end_tag,
    input  logic     end_ready,
    input  logic     end_publish,
    output logic     end_taken
);

  localparam int unsigned LUT_SHIFT = SAMPLE_BITS - $clog2(NOISE_LUT_ENTRIES);
  localparam int unsigned LUMA_BIN_SHIFT = SAMPLE_BITS - $clog2(HIST_LUMA_BINS);
  localparam int unsigned DIFF_BIN_SHIFT = 9;
  localparam int unsigned DIFF_BITS = $clog2(HIST_DIFF_BINS);
  localparam int unsigned FLAT_BITS = NOISE_SIGMA_BITS + 5;
  localparam logic [3:0] FULL_ROW = 4'(BLOCK_HEIGHT);
  localparam int unsigned LEVEL_WIDTH = SAD_BITS - DIFF_BIN_SHIFT;
  localparam logic [LEVEL_WIDTH-1:0] DIFF_LAST = LEVEL_WIDTH'(HIST_DIFF_BINS - 1);
  localparam int unsigned EXCESS_BITS = SAD_BITS + 1;
  localparam int unsigned MARGIN_BITS = NOISE_SIGMA_BITS + 3;

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  typedef struct packed {
    logic     hit;
    logic     frame_end;
    ctx_tag_t tag;
    index_t   index;
  } entry_t;

  // sigma by luma level
  assign lut.tag   = final_jobs.record.tag;
  assign lut.index = final_jobs.record.mean_luma[SAMPLE_BITS-1:LUT_SHIFT];

  // difference bin
  logic [LEVEL_WIDTH-1:0] diff_level;
  logic [  DIFF_BITS-1:0] diff_bin;

  assign diff_level = final_jobs.record.zero_sad[SAD_BITS-1:DIFF_BIN_SHIFT];
  assign diff_bin = (diff_level > DIFF_LAST) ? DIFF_BITS'(HIST_DIFF_BINS - 1) :
      diff_level[DIFF_BITS-1:0];

  logic [EXCESS_BITS-1:0] zero_excess;
  logic seen_valid;
  logic seen_end;
  logic seen_still;
  logic signed [EXCESS_BITS-1:0] seen_excess;
  ctx_tag_t seen_tag;
  index_t seen_index;
  logic [15:0] seen_activity;

  assign zero_excess = EXCESS_BITS'(final_jobs.record.zero_sad) -
      EXCESS_BITS'(final_jobs.record.sad);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid    <= 1'b0;
      seen_end      <= 1'b0;
      seen_still    <= 1'b0;
      seen_excess   <= '0;
      seen_tag      <= '0;
      seen_index    <= '0;
      seen_activity <= '0;
    end else begin
      seen_valid <= final_jobs.valid && final_jobs.ready;
      seen_end <= final_jobs.frame_end;
      seen_still <= final_jobs.mode == MODE_FILTER && final_jobs.record.zero_sad_valid &&
          final_jobs.lines == FULL_ROW;
      seen_excess <= zero_excess;
      seen_tag <= final_jobs.record.tag;
      seen_index <= {final_jobs.record.mean_luma[SAMPLE_BITS-1:LUMA_BIN_SHIFT], diff_bin};
      seen_activity <= final_jobs.record.activity;
    end
  end

  // counter queue
  logic [FLAT_BITS-1:0] flat_limit;
  logic [MARGIN_BITS-1:0] still_margin;
  logic signed [EXCESS_BITS-1:0] still_limit;
  logic hit;
  entry_t push_entry;
  logic push;

  assign flat_limit = {1'b0, lut.sigma, 4'b0000} + {2'b00, lut.sigma, 3'b000};
  assign still_margin = {1'b0, lut.sigma, 2'b00} + MARGIN_BITS'(lut.sigma);
  assign still_limit = EXCESS_BITS'(still_margin);
  assign hit = seen_valid && seen_still && FLAT_BITS'(seen_activity) <= flat_limit &&
      seen_excess <= still_limit;
  assign push = hit || (seen_valid && seen_end);
  assign push_entry = '{
          hit: hit,
          frame_end: seen_valid && seen_end,
          tag: seen_tag,
          index: seen_index
      };

  entry_t head;
  logic queue_empty;
  logic pop;
  logic [LEVEL_BITS-1:0] queue_count;
  // full for checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  tsh_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_entry),
      .full     (queue_full),
      .pop      (pop),
      .pop_data (head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign backlog = queue_count + LEVEL_BITS'(seen_valid);

  // a newly asked entry takes the ram read port and a queued increment waits, because
  // prdata has no wait state
  logic   published;
  logic   served;
  logic   fetch;
  logic   issue;
  logic   update_valid;
  index_t update_index;
  logic   end_waiting;
  logic   swap;

  assign issue = !queue_empty && head.hit && !served && !fetch;
  assign end_waiting = !queue_empty && head.frame_end && (!head.hit || served);
  assign end_tag = head.tag;
  assign end_taken = end_waiting && !update_valid && end_ready;
  assign swap = end_taken && end_publish;
  assign pop = (issue && !head.frame_end) || end_taken;

  // working counters
  logic [1:0][ENTRIES-1:0] touched;
  logic read_enable;
  logic [INDEX_BITS:0] read_address;
  count_t read_data;
  logic last_valid;
  index_t last_index;
  count_t last_value;
  count_t current;
  count_t incremented;
  logic apb_bank;

  assign apb_bank = published ^ swap;
  assign read_enable = issue || fetch;
  assign read_address = fetch ? {apb_bank, hist_index} : {!published, head.index};

  // the previous clock's write is not yet visible to a read
  always_comb begin
    if (last_valid && last_index == update_index) begin
      current = last_value;
    end else if (touched[!published][update_index]) begin
      current = read_data;
    end else begin
      current = '0;
    end
    incremented = (&current) ? current : current + 1'b1;
  end

  tsh_ram_1r1w #(
      .DEPTH(2 * ENTRIES),
      .WIDTH(COUNT_BITS)
  ) u_counts (
      .clk  (clk),
      .re   (read_enable),
      .raddr(read_address),
      .rdata(read_data),
      .we   (update_valid),
      .waddr({!published, update_index}),
      .wdata(incremented)
  );

  // published register entry
  logic   fetched;
  index_t fetched_index;
  logic   fetched_touched;
  count_t fetched_value;
  logic   held_valid;
  index_t held_index;
  count_t held_value;
  logic   known;
  count_t known_value;
  logic   shown_from_ram;
  count_t shown_value;

  assign fetched_value = fetched_touched ? read_data : '0;
  assign known = !swap && ((fetched && fetched_index == hist_index) ||
      (held_valid && held_index == hist_index));
  assign known_value = (fetched && fetched_index == hist_index) ? fetched_value : held_value;
  assign fetch = !known;
  assign hist_count = shown_from_ram ? fetched_value : shown_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      published       <= 1'b0;
      served          <= 1'b0;
      touched         <= '0;
      update_valid    <= 1'b0;
      update_index    <= '0;
      last_valid      <= 1'b0;
      last_index      <= '0;
      last_value      <= '0;
      fetched         <= 1'b0;
      fetched_index   <= '0;
      fetched_touched <= 1'b0;
      held_valid      <= 1'b0;
      held_index      <= '0;
      held_value      <= '0;
      shown_from_ram  <= 1'b0;
      shown_value     <= '0;
    end else begin
      update_valid <= issue;
      if (issue) begin
        update_index <= head.index;
      end
      last_valid <= update_valid;
      if (update_valid) begin
        last_index <= update_index;
        last_value <= incremented;
        touched[!published][update_index] <= 1'b1;
      end

      if (issue && head.frame_end) begin
        served <= 1'b1;
      end else if (end_taken) begin
        served <= 1'b0;
      end

      // the old published copy becomes the working copy and reads as zero
      if (swap) begin
        published <= !published;
        touched[published] <= '0;
      end

      fetched <= fetch;
      if (fetch) begin
        fetched_index   <= hist_index;
        fetched_touched <= touched[apb_bank][hist_index];
      end
      if (swap) begin
        held_valid <= 1'b0;
      end else if (fetched) begin
        held_valid <= 1'b1;
        held_index <= fetched_index;
        held_value <= fetched_value;
      end
      shown_from_ram <= fetch;
      if (!fetch) begin
        shown_value <= known_value;
      end
    end
  end

endmodule
