module tsh_corr_chk
  import tsh_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              row_ready,
    input logic                              frame_end,
    input logic      [WINDOW_COUNT_BITS-1:0] row_columns,
    input logic                              dec_ar_valid,
    input logic                              dec_ar_ready,
    input addr_t                             dec_ar_addr,
    input axi_len_t                          dec_ar_len,
    input addr_t                             dec_window,
    input logic                              spec_ar_valid,
    input logic                              spec_ar_ready,
    input addr_t                             spec_ar_addr,
    input axi_len_t                          spec_ar_len,
    input addr_t                             spec_read_window,
    input logic                              aw_valid,
    input logic                              aw_ready,
    input addr_t                             aw_addr,
    input axi_len_t                          aw_len,
    input addr_t                             spec_write_window,
    input logic                              w_valid,
    input logic                              w_ready,
    input axi_data_t                         w_data,
    input logic                              w_last,
    input logic                              req_valid,
    input ctx_tag_t                          req_tag,
    input logic      [WINDOW_INDEX_BITS-1:0] req_window,
    input logic                              rsp_valid,
    input logic                              rsp_ready,
    input logic                              claim,
    input logic                              claim_bank,
    input logic                              table_write,
    input logic                              table_owned,
    input logic                              table_bank,
    input logic      [WINDOW_INDEX_BITS-1:0] table_window,
    input logic      [                  1:0] bank_live,
    input ctx_tag_t                          bank_tag_0,
    input ctx_tag_t                          bank_tag_1,
    input logic                              product_stage_re,
    input logic                              product_stage_we,
    input logic                              load_we,
    input logic                              write_re,
    input logic                              error_pop,
    input logic                              dec_error_empty,
    input logic                              load_error_empty,
    input logic                              dec_error_push,
    input logic                              dec_error_full,
    input logic                              load_error_push,
    input logic                              load_error_full,
    input events_t                           events,
    input logic                              event_push,
    input logic                              event_full,
    input logic      [                  2:0] event_count,
    input logic      [                  2:0] retire_count,
    input logic                              retire,
    input logic                              dispatch,
    input logic                              dispatch_bank,
    input logic                              fit_done,
    input logic                              fit_bank,
    input logic                              write_empty,
    input logic                              b_valid
);

  localparam int unsigned WINDOWS = 2 ** WINDOW_INDEX_BITS;
  localparam int unsigned PAGE_BITS = 12;
  localparam int unsigned EVENT_DEPTH = 6;
  localparam int unsigned OWED_MAX = 4;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic     [WINDOWS-1:0] written               [2];
  logic                   answer_expected;
  logic                   answer_ready_expected;
  ctx_tag_t               wanted;
  logic                   wanted_bank;
  logic                   wanted_match;
  events_t                event_mask;

  function automatic logic in_window(addr_t addr, axi_len_t len, addr_t base, int unsigned bytes);
    addr_t offset;
    addr_t last;
    offset = addr - base;
    last   = addr + addr_t'((int'(len) + 1) * AXI_BEAT_BYTES) - 1'b1;
    return addr >= base && offset < addr_t'(bytes) && last - base < addr_t'(bytes) &&
        addr[AXI_ADDR_BITS-1:PAGE_BITS] == last[AXI_ADDR_BITS-1:PAGE_BITS];
  endfunction

  // shadow of the entries each bank holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written[0] <= '0;
      written[1] <= '0;
    end else begin
      if (table_write && table_owned) begin
        written[table_bank][table_window] <= 1'b1;
      end
      if (claim) begin
        written[claim_bank] <= '0;
      end
    end
  end

  assign wanted = req_tag - 1'b1;
  assign wanted_bank = bank_live[1] && bank_tag_1 == wanted;
  assign wanted_match = bank_live[wanted_bank] && (wanted_bank ? bank_tag_1 : bank_tag_0) == wanted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_expected <= 1'b0;
      answer_ready_expected <= 1'b0;
    end else begin
      answer_expected <= req_valid;
      answer_ready_expected <= wanted_match && written[wanted_bank][req_window];
    end
  end

  // events held, jobs in flight and SPEC writes open, counted again here
  logic [3:0] held;
  logic [2:0] flight[2];
  logic [4:0] open_writes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      flight[0] <= '0;
      flight[1] <= '0;
      open_writes <= '0;
    end else begin
      held <= held + 4'(event_push) - 4'(retire);
      for (int b = 0; b < 2; b++) begin
        flight[b] <= flight[b] + 3'(dispatch && dispatch_bank == 1'(b)) -
            3'(fit_done && fit_bank == 1'(b));
      end
      open_writes <= open_writes + 5'(aw_valid && aw_ready) - 5'(b_valid);
    end
  end

  event_queue_room :
  assert property (!(event_push && event_full))
  else $error("window event pushed into a full queue");

  events_held_match :
  assert property (32'(held) == 32'(event_count) + 32'(retire_count) + 32'(retire))
  else
    $error(
        "%0d events taken and not retired, %0d queued and %0d waiting to retire",
        held,
        event_count,
        32'(retire_count) + 32'(retire)
    );

  events_within_bound :
  assert property (32'(held) <= OWED_MAX)
  else $error("%0d window events held", held);

  claim_bank_idle :
  assert property (claim |-> flight[claim_bank] == '0 && write_empty && open_writes == '0)
  else
    $error(
        "table bank %0d claimed with %0d jobs of its frame in flight",
        claim_bank,
        flight[claim_bank]
    );

  table_write_owned :
  assert property (table_write |-> table_owned)
  else $error("table entry of window %0d dropped", table_window);

  // window events
  event_kinds :
  assert property (!(row_ready && frame_end))
  else $error("window row and frame end in one clock");

  event_columns :
  assert property (row_ready |-> row_columns != '0 && row_columns <= WINDOW_COUNT_BITS'(32))
  else $error("window row with %0d columns", row_columns);

  // reads and writes stay inside their window and never cross 4 KiB
  dec_inside :
  assert property (dec_ar_valid |-> dec_ar_len == axi_len_t'(7) && in_window(
      dec_ar_addr, dec_ar_len, dec_window, DEC_WINDOW_BYTES
  ))
  else $error("DEC read %h outside window %h", dec_ar_addr, dec_window);

  spec_read_inside :
  assert property (spec_ar_valid |-> spec_ar_len == axi_len_t'(AXI_MAX_BURST - 1) && in_window(
      spec_ar_addr, spec_ar_len, spec_read_window, SPEC_WINDOW_BYTES
  ))
  else $error("SPEC read %h outside window %h", spec_ar_addr, spec_read_window);

  spec_write_inside :
  assert property (aw_valid |-> aw_len == axi_len_t'(AXI_MAX_BURST - 1) && in_window(
      aw_addr, aw_len, spec_write_window, SPEC_WINDOW_BYTES
  ))
  else $error("SPEC write %h outside window %h", aw_addr, spec_write_window);

  // held requests
  dec_held :
  assert property (dec_ar_valid && !dec_ar_ready |=> dec_ar_valid && $stable(dec_ar_addr))
  else $error("DEC read request withdrawn");

  spec_read_held :
  assert property (spec_ar_valid && !spec_ar_ready |=> spec_ar_valid && $stable(spec_ar_addr))
  else $error("SPEC read request withdrawn");

  spec_write_held :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr))
  else $error("SPEC write address withdrawn");

  spec_data_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable({w_data, w_last}))
  else $error("SPEC write data withdrawn");

  // peak table
  answer_timing :
  assert property (rsp_valid == answer_expected)
  else $error("peak response not one clock after its request");

  answer_only_written :
  assert property (rsp_valid && rsp_ready |-> answer_ready_expected)
  else $error("peak table answered ready for a window it does not hold");

  bank_claims_differ :
  assert property (bank_live == 2'b11 |-> bank_tag_0 != bank_tag_1)
  else $error("both table banks hold one frame");

  // staging words and window queues
  staging_one_reader :
  assert property (!(product_stage_re && write_re))
  else $error("product and write-out read the staging words in one clock");

  staging_one_writer :
  assert property (!(product_stage_we && load_we))
  else $error("product and load write the staging words in one clock");

  window_errors_present :
  assert property (error_pop |-> !dec_error_empty && !load_error_empty)
  else $error("window finished before its reads did");

  window_errors_room :
  assert property (!(dec_error_push && dec_error_full) && !(load_error_push && load_error_full))
  else $error("window error queue overflow");

  // events
  always_comb begin
    event_mask = '0;
    event_mask.aux_read_error = 1'b1;
    event_mask.write_error = 1'b1;
  end

  events_own_fields :
  assert property ((events & ~event_mask) == '0)
  else $error("correlation drives an event it does not own");

endmodule
