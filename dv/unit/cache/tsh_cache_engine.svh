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
      if (port == PORT_MATCH) block.searched = 1'b1;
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
    end
  endtask

  task automatic run_plan();
    plan = planner.blocks;
    planner.blocks.delete();
    admitted = 0;
    fork
      admit_blocks();
      lookup_blocks(LUMA);
      lookup_blocks(CHROMA);
      read_blocks(PORT_MATCH);
      read_blocks(PORT_MC);
      read_blocks(PORT_CHROMA);
      retire_blocks();
    join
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
