  // block stream

  cache_block plan[$];
  block_planner planner;
  int admitted = 0;
  int engine_window = 12;
  int admit_gap_percent = 10;
  int lookup_gap_percent = 10;
  int read_gap_percent = 20;

  // With pipeline order set, the search of a block starts once the prefetch of search_lag blocks
  // after it is done, its chroma lookups follow its search, and its mc reads start once the chroma
  // lookups of mc_lag blocks after it are done. Each wait also ends after BLOCK_CLOCKS per block
  // of lag, because a set full of pins could otherwise hold the later lookups back for ever.
  localparam int BLOCK_CLOCKS = 40;
  bit pipeline_order = 1'b0;
  int search_lag = PREFETCH_BLOCKS;
  int mc_lag = 3;

  function automatic bit lookups_finished(input int count);
    for (int index = 0; index < count; index++) begin
      if (!plan[index].luma_done || !plan[index].chroma_done) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic admit_blocks();
    for (int index = 0; index < plan.size(); index++) begin
      cache_block block;
      block = plan[index];
      // The matcher asks for the next frame only once it has made every lookup of this one.
      if (block.frame != current_frame) begin
        while (!abort && !lookups_finished(index)) @(posedge clk);
        if (abort) return;
        rotate_to(block.frame);
      end
      while (!abort && block.id - oldest_id >= engine_window) @(posedge clk);
      if (abort) return;
      if (random_percent(admit_gap_percent)) wait_clocks(random_range(1, 8));
      next_id  = block.id + 1;
      admitted = index + 1;
    end
  endtask

  task automatic lookup_blocks(input int group);
    for (int index = 0; index < plan.size(); index++) begin
      cache_block block;
      while (!abort && index >= admitted) @(posedge clk);
      if (abort) return;
      block = plan[index];

      // chroma is looked up at the decision, after the prefetch of the same block
      while (!abort && group == CHROMA && !block.luma_done) @(posedge clk);
      while (!abort && group == CHROMA && pipeline_order && !block.searched) @(posedge clk);
      if (abort) return;
      if (group == LUMA) begin
        longint ticket;
        ticket = 0;
        foreach (block.luma[k]) begin
          if (random_percent(lookup_gap_percent)) wait_clocks(random_range(1, 6));
          ticket = lookup_post(LUMA, block.id, block.luma[k]);
        end
        lookup_wait(LUMA, ticket);
        if (abort) return;
        block.luma_done  = 1'b1;
        luma_looked_up++;
        block.luma_cycle = cycle;
      end else begin
        longint ticket;
        ticket = 0;
        foreach (block.chroma[k]) begin
          if (random_percent(lookup_gap_percent)) wait_clocks(random_range(1, 6));
          ticket = lookup_post(CHROMA, block.id, block.chroma[k]);
        end
        lookup_wait(CHROMA, ticket);
        if (abort) return;
        block.chroma_done  = 1'b1;
        chroma_looked_up++;
        block.chroma_cycle = cycle;
      end
    end
  endtask

  // the last block of the same frame at most lag blocks after index
  function automatic int lag_block(input int index, input int lag);
    int last;
    last = index;
    while (last + 1 < plan.size() && last + 1 <= index + lag &&
           plan[last + 1].frame == plan[index].frame)
    last++;
    return last;
  endfunction

  function automatic bit reads_may_start(input int port, input int index);
    cache_block block;
    block = plan[index];
    if (index >= admitted) return 1'b0;
    if (port_group(port) == LUMA ? !block.luma_done : !block.chroma_done) return 1'b0;
    if (!pipeline_order) return 1'b1;
    if (port == PORT_MATCH) begin
      return plan[lag_block(index, search_lag)].luma_done ||
          cycle >= block.luma_cycle + search_lag * BLOCK_CLOCKS;
    end
    return plan[lag_block(
        index, mc_lag
    )].chroma_done || cycle >= block.chroma_cycle + mc_lag * BLOCK_CLOCKS;
  endfunction

  task automatic read_blocks(input int port);
    for (int index = 0; index < plan.size(); index++) begin
      cache_block block;
      block = plan[index];
      while (!abort && !reads_may_start(port, index)) @(posedge clk);
      if (abort) return;
      foreach (block.reads[k]) begin
        if (block.reads[k].port != port) continue;
        if (random_percent(read_gap_percent)) wait_clocks(random_range(1, 4));
        read(port, block.id, block.reads[k].x, block.reads[k].y);
        if (abort) return;
      end
      if (port == PORT_MATCH) begin
        block.searched = 1'b1;
        searched_blocks++;
      end
    end
  endtask

  function automatic bit block_complete(input cache_block block);
    int issued;
    issued = reads_issued.exists(block.id) ? reads_issued[block.id] : 0;
    return block.luma_done && block.chroma_done && issued == block.reads.size() && reads_answered(
        block.id, block.id
    );
  endfunction

  task automatic retire_blocks();
    for (int index = 0; index < plan.size(); index++) begin
      cache_block block;
      block = plan[index];
      while (!abort && !(index < admitted && block_complete(block))) @(posedge clk);
      if (abort) return;
      if (block.hold > 0) wait_clocks(block.hold);
      retire_to(block.id + 1);
      retired = index + 1;
    end
  endtask

  // clocks by cause

  typedef enum int {
    CAUSE_LUMA_LOOKUP,
    CAUSE_LUMA_FULL_SET,
    CAUSE_CHROMA_LOOKUP,
    CAUSE_CHROMA_FULL_SET,
    CAUSE_GRANT,
    CAUSE_FILL_LINES,
    CAUSE_MSHRS,
    CAUSE_LUMA_FILL,
    CAUSE_LUMA_FILL_QUEUED,
    CAUSE_CHROMA_FILL,
    CAUSE_CHROMA_FILL_QUEUED,
    CAUSE_SEARCH,
    CAUSE_MC_FETCH,
    CAUSE_WINDOW,
    CAUSE_OTHER,
    CAUSES
  } cause_e;

  localparam string CAUSE_NAMES[CAUSES] = '{
      "luma lookup",
      "luma full set",
      "chroma lookup",
      "chroma full set",
      "other group allocating",
      "no fill line",
      "no mshr",
      "luma fill",
      "luma fill behind the read limit",
      "chroma fill",
      "chroma fill behind the read limit",
      "search reads",
      "mc reads",
      "block window",
      "other"
  };

  int retired = 0;
  bit plan_running = 1'b0;
  longint cause_clocks[CAUSES];

  function automatic bit reads_queued();
    return !dut.u_mshr.fifo_empty && int'(dut.u_mshr.in_flight) >= READ_LIMIT;
  endfunction

  // the state of one group's lookup pipeline
  function automatic cause_e lookup_cause(input int group);
    logic stall;
    logic no_victim;
    logic want;
    logic grant;
    if (!lookup_busy[group]) return admitted < plan.size() ? CAUSE_WINDOW : CAUSE_OTHER;
    if (group == LUMA) begin
      stall = dut.u_luma_tags.decide_stall;
      no_victim = dut.u_luma_tags.no_victim;
      want = dut.u_luma_tags.want;
      grant = dut.u_luma_tags.grant;
    end else begin
      stall = dut.u_chroma_tags.decide_stall;
      no_victim = dut.u_chroma_tags.no_victim;
      want = dut.u_chroma_tags.want;
      grant = dut.u_chroma_tags.grant;
    end
    if (stall && no_victim) return group == LUMA ? CAUSE_LUMA_FULL_SET : CAUSE_CHROMA_FULL_SET;
    if (stall && want && !grant) return CAUSE_GRANT;
    if (stall && want && !dut.u_mshr.mshr_one) begin
      return (dut.u_mshr.line_free == '0) ? CAUSE_FILL_LINES : CAUSE_MSHRS;
    end
    return group == LUMA ? CAUSE_LUMA_LOOKUP : CAUSE_CHROMA_LOOKUP;
  endfunction

  function automatic bit luma_port_waits();
    return dut.u_luma_port.bank_valid && dut.u_luma_port.pending && !dut.u_luma_port.bank_short;
  endfunction

  function automatic bit chroma_port_waits();
    return dut.u_chroma_port.bank_valid && dut.u_chroma_port.pending &&
        !dut.u_chroma_port.bank_short;
  endfunction

  function automatic cause_e luma_fill_cause();
    return reads_queued() ? CAUSE_LUMA_FILL_QUEUED : CAUSE_LUMA_FILL;
  endfunction

  function automatic cause_e chroma_fill_cause();
    return reads_queued() ? CAUSE_CHROMA_FILL_QUEUED : CAUSE_CHROMA_FILL;
  endfunction

  // Each clock is charged to the step that the oldest block waits for, followed through the lag
  // of the search and the mc reads to the later block whose lookups it waits on.
  function automatic cause_e block_cause(input int index, input int depth);
    cache_block block;
    if (index >= plan.size()) return CAUSE_OTHER;
    if (index >= admitted) return CAUSE_WINDOW;
    block = plan[index];
    if (!block.luma_done) return lookup_cause(LUMA);
    if (!block.searched) begin
      if (!reads_may_start(PORT_MATCH, index)) return lookup_cause(LUMA);
      return luma_port_waits() ? luma_fill_cause() : CAUSE_SEARCH;
    end
    if (!block.chroma_done) return lookup_cause(CHROMA);
    if (!reads_may_start(PORT_MC, index) || !reads_may_start(PORT_CHROMA, index)) begin
      for (int later = index + 1; later <= lag_block(index, mc_lag); later++) begin
        if (!plan[later].chroma_done && depth < 2) return block_cause(later, depth + 1);
      end
      return CAUSE_OTHER;
    end
    if (chroma_port_waits()) return chroma_fill_cause();
    if (luma_port_waits()) return luma_fill_cause();
    return CAUSE_MC_FETCH;
  endfunction

  // blocks looked up ahead of the search and of the mc reads, and reads in flight
  int luma_looked_up = 0;
  int chroma_looked_up = 0;
  int searched_blocks = 0;
  longint luma_lead_sum = 0;
  longint chroma_lead_sum = 0;
  longint in_flight_sum = 0;
  longint queued_sum = 0;
  longint sampled_clocks = 0;
  longint busy_lines_sum = 0;
  longint allocated_lines = 0;
  longint issued_reads = 0;
  longint read_time_sum = 0;
  longint ar_cycle[int];

  always @(posedge clk) begin
    if (plan_running && !abort) begin
      cause_clocks[block_cause(retired, 0)]++;
      luma_lead_sum += longint'(luma_looked_up - searched_blocks);
      chroma_lead_sum += longint'(chroma_looked_up - retired);
      in_flight_sum += longint'(tags_busy.size());
      queued_sum += longint'(!dut.u_mshr.fifo_empty && !fill.ar_valid);
      busy_lines_sum += longint'($countones(dut.u_mshr.line_busy));
      if (dut.u_mshr.take) allocated_lines += dut.u_mshr.take_pair ? 2 : 1;
      if (fill.ar_valid && fill.ar_ready) begin
        issued_reads++;
        ar_cycle[int'(fill.ar_tag)] = cycle;
      end
      if (fill.r_valid && fill.r_last && ar_cycle.exists(int'(fill.r_tag))) begin
        read_time_sum += cycle - ar_cycle[int'(fill.r_tag)];
      end
      sampled_clocks++;
    end
  end

  // age of the luma lines that a read waits for, from their allocation
  longint luma_alloc_cycle[int];
  longint wait_starts = 0;
  longint wait_young = 0;
  longint wait_age_sum = 0;
  longint wait_lookup_lag_sum = 0;
  bit luma_waiting = 1'b0;

  always @(posedge clk) begin
    if (plan_running && !abort) begin
      if (dut.u_luma_tags.alloc) begin
        luma_alloc_cycle[int'(dut.u_luma_tags.alloc_set) * 64 + int'(dut.u_luma_tags.alloc_way)] =
            cycle;
      end
      if (dut.u_luma_tags.alloc_pair) begin
        luma_alloc_cycle[int'(dut.u_luma_tags.alloc_partner_set) * 64 +
                         int'(dut.u_luma_tags.alloc_partner_way)] = cycle;
      end
      if (luma_port_waits() && !luma_waiting) begin
        for (int k = 0; k < 6; k++) begin
          int key;
          if (!dut.u_luma_port.bank_wait[k]) continue;
          key = int'(dut.u_luma_port.bank_set[k]) * 64 + int'(dut.u_luma_port.bank_way[k]);
          if (!luma_alloc_cycle.exists(key)) continue;
          wait_starts++;
          wait_age_sum += cycle - luma_alloc_cycle[key];
          if (cycle - luma_alloc_cycle[key] < 100) wait_young++;
        end
      end
      luma_waiting = luma_port_waits();
    end
  end

  function automatic string wait_summary();
    return $sformatf(
        "%0d luma waits, the waited line allocated %.1f clocks before on average, %0d of them less than 100 clocks before",
        wait_starts, real'(wait_age_sum) / real'(wait_starts == 0 ? 1 : wait_starts), wait_young);
  endfunction

  function automatic string lead_summary();
    real clocks;
    clocks = sampled_clocks == 0 ? 1.0 : real'(sampled_clocks);
    return $sformatf(
        "luma lookups %.1f blocks ahead of the search, chroma lookups %.1f ahead of retirement, %.2f reads in flight, requests held by the read limit in %.2f of the clocks, a line holds its fill line %.1f clocks, a read %.1f clocks from ar to rlast",
        real'(luma_lead_sum) / clocks, real'(chroma_lead_sum) / clocks,
        real'(in_flight_sum) / clocks, real'(queued_sum) / clocks,
        real'(busy_lines_sum) / real'(allocated_lines == 0 ? 1 : allocated_lines),
        real'(read_time_sum) / real'(issued_reads == 0 ? 1 : issued_reads));
  endfunction

  function automatic string cause_breakdown(input longint blocks);
    string text;
    longint total;
    text  = "";
    total = 0;
    for (int cause = 0; cause < CAUSES; cause++) begin
      total += cause_clocks[cause];
      if (cause_clocks[cause] == 0) continue;
      if (text.len() != 0) text = {text, ", "};
      text = {
        text, $sformatf("%s %.1f", CAUSE_NAMES[cause], real'(cause_clocks[cause]) / real'(blocks))
      };
    end
    return $sformatf("%s, total %.1f", text, real'(total) / real'(blocks));
  endfunction

  task automatic run_plan();
    plan = planner.blocks;
    planner.blocks.delete();
    admitted = 0;
    retired = 0;
    luma_looked_up = 0;
    chroma_looked_up = 0;
    searched_blocks = 0;
    luma_lead_sum = 0;
    chroma_lead_sum = 0;
    in_flight_sum = 0;
    queued_sum = 0;
    sampled_clocks = 0;
    busy_lines_sum = 0;
    allocated_lines = 0;
    issued_reads = 0;
    read_time_sum = 0;
    foreach (cause_clocks[cause]) cause_clocks[cause] = 0;
    plan_running = 1'b1;
    fork
      admit_blocks();
      lookup_blocks(LUMA);
      lookup_blocks(CHROMA);
      read_blocks(PORT_MATCH);
      read_blocks(PORT_MC);
      read_blocks(PORT_CHROMA);
      retire_blocks();
    join
    plan_running = 1'b0;
    plan.delete();
  endtask

  function automatic void start_plan();
    if (planner == null) planner = new(CACHE_KB);
    planner.blocks.delete();
    planner.next_id = next_id;
  endfunction

  function automatic void plan_rows(input int frame_index, input int row_first, input int rows,
                                    input int style);
    planner.plan_rows(frames[frame_index], frame_index, row_first, rows, style);
  endfunction

  // whole tile planes in error, few enough that the table never overflows
  function automatic void plan_errors(input int frame_index, input int row_first, input int rows,
                                      input int planes);
    frame_t frame;
    frame = frames[frame_index];
    frame_errors[frame_index] = {};
    for (int k = 0; k < planes; k++) begin
      error_range_t range;
      int tx;
      int ty;
      tx = random_range(0, frame.width / BLOCK_WIDTH - 1);
      ty = clamp(random_range(row_first - 2, row_first + rows + 1), 0,
                 frame.height / BLOCK_HEIGHT - 1);
      range.lo = slot_address(frame, random_range(0, 1), tx, ty);
      range.hi = range.lo + TILE_PLANE_BYTES;
      range.resp = random_percent(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      frame_errors[frame_index].push_back(range);
    end
  endfunction
