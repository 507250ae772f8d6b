module tsh_ctrl_chk
  import tsh_pkg::*;
  import tsh_ctrl_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic       [         11:0] paddr,
    input logic       [         31:0] pwdata,
    input logic       [          3:0] pstrb,
    input logic                       pready,
    input logic       [         31:0] prdata,
    input logic                       pslverr,
    input logic                       irq,
    input logic                       start,
    input logic                       input_error,
    input shadow_t                    shadow,
    input logic                       full,
    input ctx_tag_t                   start_tag,
    input frame_ctx_t                 next,
    input frame_ctx_t                 ctx            [CTX_DEPTH],
    input logic       [CTX_DEPTH-1:0] live,
    input logic                       retire,
    input ctx_tag_t                   retire_tag,
    input events_t                    events,
    input logic       [          8:0] error_flags,
    input logic       [ IRQ_BITS-1:0] irq_status,
    input logic       [ IRQ_BITS-1:0] irq_enable,
    input logic                       restart_pending,
    input logic       [          2:0] frames
);

  logic [7:0] hist_index;

  assign hist_index = u_regs.hist_index;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic bit mapped(logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    if (addr <= REG_SCENE) return 1'b1;
    if (addr >= REG_STATUS && addr <= REG_PEAK_LATE) return 1'b1;
    if (addr >= REG_REF_BASE0_LO && addr <= REG_VEC_BASE_HI) return 1'b1;
    if (addr >= REG_NOISE_LUT && addr < REG_HIST + 12'h400) return 1'b1;
    return 1'b0;
  endfunction

  // $past is taken only once a clock out of reset has been sampled
  logic running;

  always_ff @(posedge clk) running <= rst_n;

  logic access;
  logic write_error;
  logic write_irq_status;
  logic write_restart;
  logic [8:0] error_set;
  logic [8:0] error_clear;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  assign access = psel && penable;
  assign write_error = access && pwrite && paddr == REG_ERROR;
  assign write_irq_status = access && pwrite && paddr == REG_IRQ_STATUS;
  assign write_restart = access && pwrite && paddr == REG_CTRL && pstrb[0] && pwdata[CTRL_RESTART];

  assign error_set = {
    events.error_table_full,
    events.peak_late,
    events.write_error,
    events.aux_read_error,
    events.ref_read_error,
    events.long_frame,
    events.short_frame,
    events.long_line,
    events.short_line
  };
  assign error_clear = write_error ?
      9'({pstrb[1] ? pwdata[15:8] : 8'd0, pstrb[0] ? pwdata[7:0] : 8'd0}) : '0;
  assign irq_set = {events.scene_cut, |error_set[8:4], |error_set[3:0], events.frame_done};
  assign irq_clear = (write_irq_status && pstrb[0]) ? pwdata[IRQ_BITS-1:0] : '0;

  // apb response
  apb_no_wait :
  assert property (pready)
  else $error("ctrl: pready low");

  apb_error_decode :
  assert property (access |-> pslverr == !mapped(paddr))
  else $error("ctrl: pslverr %0d at 0x%03h", pslverr, paddr);

  apb_error_only_in_access :
  assert property (!access |-> !pslverr)
  else $error("ctrl: pslverr outside an access phase");

  apb_error_reads_zero :
  assert property (access && !pwrite && pslverr |-> prdata == '0)
  else $error("ctrl: errored read returned 0x%08h", prdata);

  apb_id_value :
  assert property (access && !pwrite && paddr == REG_ID |-> prdata == ID_VALUE)
  else $error("ctrl: ID read 0x%08h", prdata);

  apb_setup_first :
  assert property (running && access |-> $past(psel && !penable))
  else $error("ctrl: access phase without a setup phase");

  // commit
  no_start_while_full :
  assert property (start |-> !full)
  else $error("ctrl: start of frame accepted while every context is live");

  full_when_all_live :
  assert property (full == &live)
  else $error("ctrl: full %0d with live %b", full, live);

  // previous clock, for the ring checks
  logic committed;
  ctx_tag_t committed_tag;
  frame_ctx_t committed_next;
  frame_ctx_t previous_ctx[CTX_DEPTH];

  always_ff @(posedge clk) begin
    committed      <= start && rst_n;
    committed_tag  <= start_tag;
    committed_next <= next;
    previous_ctx   <= ctx;
  end

  commit_writes_next :
  assert property (committed |-> ctx[committed_tag] == committed_next && live[committed_tag])
  else $error("ctrl: committed context differs from next");

  start_tag_advances :
  assert property (running |-> start_tag == $past(start_tag) + ctx_tag_t'($past(start)))
  else $error("ctrl: start tag moved without a commit");

  next_number_follows :
  assert property (start |=> next.number == $past(next.number) + 1'b1)
  else $error("ctrl: frame number did not advance at the commit");

  retire_only_live :
  assert property (retire |-> live[retire_tag])
  else $error("ctrl: retire of context %0d that is not live", retire_tag);

  // full is taken from one live bit, which holds only while frames retire in order
  retire_oldest :
  assert property (retire |-> retire_tag == start_tag - ctx_tag_t'($countones(live)))
  else $error("ctrl: retire of context %0d before an older frame", retire_tag);

  // reference of the restart rule and the buffer rotation
  logic model_first;
  logic model_en;
  dim_t model_width;
  dim_t model_height;
  logic [1:0] model_index;
  logic model_parity;
  logic model_written;
  addr_t model_ref;
  addr_t model_dec;
  addr_t model_spec;
  addr_t model_vec;
  logic expect_restart;
  addr_t expect_ref;
  addr_t expect_dec;
  addr_t expect_spec;
  addr_t expect_vec;

  function automatic addr_t base_address(base_t base);
    return {base, BASE_ALIGN_BITS'(0)};
  endfunction

  always_comb begin
    expect_restart = model_first || shadow.restart || (shadow.en && !model_en) ||
        shadow.width != model_width || shadow.height != model_height || input_error;
    expect_ref = base_address(shadow.base[model_index]);
    expect_dec = base_address(shadow.base[BASE_DEC]) + (model_parity ? DEC_SLOT_BYTES : '0);
    expect_spec = base_address(shadow.base[BASE_SPEC]) + (model_parity ? SPEC_SLOT_BYTES : '0);
    expect_vec = base_address(shadow.base[BASE_VEC]) + (model_parity ? VEC_SLOT_BYTES : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_first   <= 1'b1;
      model_en      <= 1'b0;
      model_width   <= '0;
      model_height  <= '0;
      model_index   <= '0;
      model_parity  <= 1'b0;
      model_written <= 1'b0;
      model_ref     <= '0;
      model_dec     <= '0;
      model_spec    <= '0;
      model_vec     <= '0;
    end else begin
      if (start) begin
        model_first  <= 1'b0;
        model_en     <= shadow.en;
        model_width  <= shadow.width;
        model_height <= shadow.height;
        if (shadow.en) begin
          model_index   <= (model_index == 2'd2) ? 2'd0 : model_index + 1'b1;
          model_parity  <= !model_parity;
          model_written <= 1'b1;
          model_ref     <= expect_ref;
          model_dec     <= expect_dec;
          model_spec    <= expect_spec;
          model_vec     <= expect_vec;
        end
      end
    end
  end

  commit_restart :
  assert property (start |-> next.restart == expect_restart)
  else $error("ctrl: frame committed with restart %0b, expected %0b", next.restart, expect_restart);

  commit_fields :
  assert property (start |-> next.en == shadow.en && next.bypass == shadow.bypass &&
      next.width == shadow.width && next.height == shadow.height)
  else $error("ctrl: committed EN, BYPASS or format differs from the shadow copy");

  commit_write_addresses :
  assert property (start |-> next.ref_wr_index == model_index && next.ref_wr_base == expect_ref &&
      next.dec_wr_base == expect_dec && next.spec_wr_base == expect_spec &&
      next.vec_wr_base == expect_vec)
  else $error("ctrl: write buffer or slot of the committed frame is wrong");

  commit_read_addresses :
  assert property (start && model_written |->
      next.ref_rd_index == ((model_index == 2'd0) ? 2'd2 : model_index - 1'b1) &&
      next.ref_rd_base == model_ref && next.dec_rd_base == model_dec &&
      next.spec_rd_base == model_spec && next.vec_rd_base == model_vec)
  else $error("ctrl: read buffer or slot is not where the last frame with EN set wrote");

  live_count :
  assert property (running |-> $countones(
      live
  ) == $past(
      $countones(live)
  ) + int'($past(
      start
  )) - int'($past(
      retire
  )))
  else $error("ctrl: live count does not follow commits and retires");

  frames_reported :
  assert property (frames == 3'($countones(live)))
  else $error("ctrl: STATUS FRAMES %0d with live %b", frames, live);

  restart_consumed :
  assert property (start && !write_restart |=> !restart_pending)
  else $error("ctrl: RESTART still pending after the commit");

  restart_kept :
  assert property (write_restart |=> restart_pending)
  else $error("ctrl: RESTART request lost");

  for (genvar entry = 0; entry < CTX_DEPTH; entry++) begin : g_entry
    commit_only_at_start :
    assert property (running && !(committed && committed_tag == ctx_tag_t'(entry)) |->
        ctx[entry] == previous_ctx[entry])
    else $error("ctrl: context %0d changed without a commit", entry);

    live_only_at_start :
    assert property (running && $rose(
        live[entry]
    ) |-> $past(
        start && start_tag == ctx_tag_t'(entry)
    ))
    else $error("ctrl: context %0d became live without a commit", entry);
  end

  // sticky status, set wins over a clear in the same clock
  error_w1c :
  assert property (running |-> error_flags == (($past(
      error_flags
  ) & ~$past(
      error_clear
  )) | $past(
      error_set
  )))
  else $error("ctrl: ERROR 0x%03h does not follow its sets and clears", error_flags);

  irq_status_w1c :
  assert property (running |-> irq_status == (($past(
      irq_status
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_set
  )))
  else $error("ctrl: IRQ_STATUS 0x%01h does not follow its sets and clears", irq_status);

  irq_line :
  assert property (irq == |(irq_status & irq_enable))
  else $error("ctrl: irq %0d with status %b and enable %b", irq, irq_status, irq_enable);

  // the histogram index moves only in the setup phase of a HIST read
  logic hist_setup;

  assign hist_setup = psel && !penable && !pwrite && paddr[1:0] == 2'b00 &&
      paddr >= REG_HIST && paddr < REG_HIST + 12'h400;

  hist_index_decode :
  assert property (hist_setup |-> hist_index == 8'((paddr - REG_HIST) >> 2))
  else $error("ctrl: hist_index %0d at 0x%03h", hist_index, paddr);

  hist_index_held :
  assert property (running && !hist_setup |-> hist_index == $past(hist_index))
  else $error("ctrl: hist_index moved outside a HIST read");

  // Noise lut by tag. The checker keeps the table of every frame committed
  // with EN set and not restarted, and checks the reads of the two newest.
  localparam int unsigned LUT_PORTS = 3;

  noise_lut_t lut_copy[CTX_DEPTH];
  ctx_tag_t holder_new;
  ctx_tag_t holder_old;
  logic [1:0] holders;
  logic take;
  logic [LUT_PORTS-1:0] lut_check;
  sigma_t lut_expect[LUT_PORTS];

  assign take = start && shadow.en && !next.restart;

  function automatic bit holds_bank(ctx_tag_t tag);
    return (holders != 2'd0 && tag == holder_new) || (holders == 2'd2 && tag == holder_old);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      holders   <= '0;
      lut_check <= '0;
    end else begin
      if (take) begin
        lut_copy[start_tag] <= u_regs.lut;
        holder_new <= start_tag;
        holder_old <= holder_new;
        holders <= (holders == 2'd2) ? 2'd2 : holders + 1'b1;
      end
      for (int port = 0; port < LUT_PORTS; port++) begin
        lut_check[port]  <= holds_bank(u_ctx.read_tag[port]) && live[u_ctx.read_tag[port]];
        lut_expect[port] <= lut_copy[u_ctx.read_tag[port]][u_ctx.read_index[port]];
      end
    end
  end

  for (genvar port = 0; port < LUT_PORTS; port++) begin : g_lut_port
    lut_read :
    assert property (lut_check[port] |-> u_ctx.read_sigma[port] == lut_expect[port])
    else
      $error(
          "ctrl: lut port %0d returned 0x%03h, committed 0x%03h",
          port,
          u_ctx.read_sigma[port],
          lut_expect[port]
      );
  end

  lut_bank_by_commit :
  assert property (take && holders != 2'd0 && start_tag != holder_new |=>
      u_ctx.tag_bank[holder_new] != u_ctx.tag_bank[holder_old])
  else $error("ctrl: the two newest frames with a lut share a bank");

  irq_known :
  assert property (!$isunknown({irq, pready, pslverr, full, live}))
  else $error("ctrl: unknown control output");

endmodule
