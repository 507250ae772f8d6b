  // common steps

  localparam longint BASE_A = 40'h12_3400_0000;
  localparam longint BASE_B = 40'h05_6780_0000;
  localparam longint BASE_C = 40'h00_4000_0000;

  function automatic void require(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  function automatic int new_frame(input longint base, input int width, input int height);
    int index;
    index = add_frame(base, width, height, random_word());
    responder.frames.delete();
    for (int k = 0; k < frames.size(); k++) begin
      bit newer;
      newer = 1'b1;
      for (int later = k + 1; later < frames.size(); later++) begin
        if (frames[later].base == frames[k].base) newer = 1'b0;
      end
      if (newer) responder.frames.push_back(frames[k]);
    end
    return index;
  endfunction

  task automatic skip_blocks(input int count);
    next_id += count;
    retire_to(next_id);
  endtask

  task automatic skip_to_seq(input int seq);
    skip_blocks((seq - next_id) & 8'hff);
  endtask

  // Sets abort so that every waiting task returns, then ends the test.
  task automatic give_up(input string message);
    fail(message);
    abort = 1'b1;
    wait_clocks(4);
    finish_test();
  endtask

  function automatic int find_windows(input int group, input int target_set, input int wanted,
                                      input int hr_first, input bit check_counts, ref bit used[int],
                                      ref int counts[int], ref int xs[$], ref int ys[$]);
    int found;
    found = xs.size();
    if (search_windows(
            frame_now(),
            CACHE_KB,
            group,
            target_set,
            wanted,
            hr_first,
            check_counts,
            used,
            counts,
            xs,
            ys
        ) != wanted) begin
      testbench_fault($sformatf("no windows for %0d lines in set %0d", wanted, target_set));
    end
    return xs.size() - found;
  endfunction

  function automatic int group_port(input int group, input int index);
    if (group == CHROMA) return PORT_CHROMA;
    return (index % 2 == 0) ? PORT_MATCH : PORT_MC;
  endfunction

  function automatic int target_line(input int group, input int target_set, input int x,
                                     input int y);
    int lines[$];
    read_lines(group, frame_now(), x, y, lines);
    foreach (lines[k]) if (key_set(lines[k], CACHE_KB) == target_set) return lines[k];
    return -1;
  endfunction

  task automatic read_windows(input int group, input int id, input int xs[$], input int ys[$]);
    foreach (xs[k]) read(group_port(group, k), id, xs[k], ys[k]);
    wait_reads();
  endtask

  task automatic lookup_windows(input int group, input int id, input int xs[$], input int ys[$]);
    foreach (xs[k]) lookup(group, id, window(xs[k], ys[k]));
  endtask

  // Lines of one read window that land in one set. In the smaller chroma groups both half-tile
  // rows of a window share a set.
  function automatic int window_gain(input int group);
    return (group == CHROMA && group_sets(CHROMA, CACHE_KB) / 2 <= 4) ? 2 : 1;
  endfunction

  // until the responder has taken no new read for 50 clocks
  task automatic wait_settled();
    longint seen;
    longint since;
    seen  = responder.accepted;
    since = cycle;
    while (cycle - since < 50 && !abort) begin
      @(posedge clk);
      if (responder.accepted != seen) begin
        seen  = responder.accepted;
        since = cycle;
      end
    end
  endtask

  function automatic string group_name(input int group);
    return (group == LUMA) ? "luma" : "chroma";
  endfunction

  // regions partly and wholly outside the frame on every side

  task automatic edge_case(input int group, input int id, input int x, input int y);
    bit done_flag;
    done_flag = 1'b0;
    fork
      begin
        lookup(group, id, window(x, y));
        done_flag = 1'b1;
      end
      begin
        for (int k = 0; k < 2000 && !done_flag; k++) @(posedge clk);
        if (!done_flag) begin
          give_up($sformatf(
                  "%s lookup of block %0d at (%0d, %0d) 20 x 5 never completed",
                  group_name(
                      group
                  ),
                  id,
                  x,
                  y
                  ));
        end
      end
    join
    read(group_port(group, x), id, x, y);
  endtask

  task automatic test_edges();
    edges_of(1280, 720);
  endtask

  // the last tile column and half-tile row of the largest frame
  task automatic test_edges_wide();
    edges_of(4096, 4096);
  endtask

  task automatic edges_of(input int frame_width, input int frame_height);
    int frame_index;
    int width;
    int height;
    int xs[5];
    int ys[5];
    int block;
    frame_index = new_frame(BASE_A, frame_width, frame_height);
    width = frames[frame_index].width;
    height = frames[frame_index].height;
    rotate_to(frame_index);
    xs = '{-60, -9, 600, width - 11, width + 40};
    ys = '{-30, -2, 300, height - 3, height + 12};
    for (int group = LUMA; group <= CHROMA; group++) begin
      for (int row = 0; row < 5; row++) begin
        for (int column = 0; column < 5; column++) begin
          block = next_id++;
          edge_case(group, block, xs[column], ys[row]);
          wait_reads();
          retire_to(block + 1);
        end
      end
    end
  endtask

  // random traffic over three frames

  task automatic test_random();
    int first;
    int second;
    int third;
    first  = new_frame(BASE_A, 1920, 1080);
    second = new_frame(BASE_B, 1920, 1080);
    third  = new_frame(BASE_C, 1920, 136);
    start_plan();
    plan_rows(first, 0, 2, STYLE_RANDOM);
    plan_rows(second, 66, 2, STYLE_RANDOM);
    plan_rows(third, 15, 2, STYLE_RANDOM);
    plan_errors(first, 0, 2, 5);
    plan_errors(second, 66, 2, 5);
    plan_errors(third, 15, 2, 5);
    responder.latency_min = 1;
    responder.latency_max = 300;
    responder.ar_ready_percent = 70;
    responder.beat_percent = 80;
    run_plan();
    require(errored_lines_total > 0, "no fill returned an error");
    require(planner.reads_dropped == 0, $sformatf(
            "%0d planned reads left their lookups", planner.reads_dropped));
  endtask

  // every way of a set pinned by the oldest block

  task automatic set_full(input int group);
    bit used[int];
    int counts[int];
    int xs[$];
    int ys[$];
    int stall_x[$];
    int stall_y[$];
    int ways;
    int target;
    int stall_line;
    int block;
    bit pinned_done;
    bit stall_done;
    ways   = group_ways(group, CACHE_KB);
    target = random_range(0, group_sets(group, CACHE_KB) - 1);
    void'(find_windows(group, target, ways, 20, 1'b1, used, counts, xs, ys));
    void'(find_windows(
        group, target, ways + window_gain(group), 20, 1'b0, used, counts, stall_x, stall_y
    ));
    stall_line = target_line(group, target, stall_x[0], stall_y[0]);
    block = next_id;
    next_id += 2;
    responder.latency_min = 200;
    responder.latency_max = 300;
    pinned_done = 1'b0;
    stall_done = 1'b0;
    fork
      begin
        lookup_windows(group, block, xs, ys);
        pinned_done = 1'b1;
        lookup(group, block + 1, window(stall_x[0], stall_y[0]));
        stall_done = 1'b1;
      end
      begin
        while (!pinned_done && !abort) @(posedge clk);
        wait_fills();
        wait_clocks(1000);
        require(
            !stall_done, $sformatf(
            "%s lookup completed while every way of set %0d was pinned", group_name(group), target
            ));
        read_windows(group, block, xs, ys);
        require(
            !stall_done, $sformatf(
            "%s lookup completed while every way of set %0d was pinned", group_name(group), target
            ));
        require(!fetches.exists(stall_line), $sformatf(
                "%s was fetched while every way of its set was pinned", key_name(stall_line)));
        retire_to(block + 1);
        for (int k = 0; k < 2000 && !stall_done; k++) @(posedge clk);
        if (!stall_done) begin
          give_up($sformatf(
                  "%s lookup still stalled 2000 clocks after the pinning block retired",
                  group_name(
                      group
                  )
                  ));
        end
      end
    join
    read(group_port(group, 0), block + 1, stall_x[0], stall_y[0]);
    wait_reads();
    retire_to(block + 2);
  endtask

  task automatic test_set_full();
    rotate_to(new_frame(BASE_A, 1920, 1080));
    set_full(LUMA);
    set_full(CHROMA);
  endtask

  // every read ID and every MSHR in use

  task automatic test_mshr_full();
    int block;
    int tiles;
    bit lookups_done_flag;
    int reads_peak;
    int lines_peak;
    longint six_before;
    longint fills_before;
    rotate_to(new_frame(BASE_A, 1920, 1080));
    tiles = 2 * MAX_OUTSTANDING_READS;

    // single lines, one three-beat read each
    block = next_id++;
    responder.hold = 1'b1;
    reads_in_flight_max = 0;
    lines_in_flight_max = 0;
    lookups_done_flag = 1'b0;
    fork
      begin
        for (int k = 0; k < tiles; k++) lookup(LUMA, block, rect(BLOCK_WIDTH * k, 80, 16, 4));
        lookups_done_flag = 1'b1;
      end
      begin
        for (int k = 0; k < 5000 && tags_busy.size() < READ_LIMIT; k++) @(posedge clk);
        wait_clocks(500);
        reads_peak = reads_in_flight_max;
        lines_peak = lines_in_flight_max;
        require(reads_peak == READ_LIMIT, $sformatf(
                "%0d reads in flight with fills held, the limit is %0d", reads_peak, READ_LIMIT));
        require(!lookups_done_flag, $sformatf(
                "%0d misses completed with every fill held, more than the MSHRs", tiles));
        $display("measure mshr single lines: %0d reads, %0d lines in flight, a further request %s",
                 reads_peak, lines_peak, fill.ar_valid ? "waiting" : "held back by the cache");
        responder.hold = 1'b0;
        responder.release_all();
      end
    join
    wait_fills();

    // read them back through windows that add the lower halves
    block = next_id++;
    for (int k = 0; k < tiles; k += 2) lookup(LUMA, block, window(BLOCK_WIDTH * k, 80));
    for (int k = 0; k < tiles; k += 2) read(PORT_MATCH, block, BLOCK_WIDTH * k, 80);
    wait_reads();
    retire_to(block + 1);

    // whole tiles in a row, read in runs of whole tiles with one MSHR per line
    block = next_id++;
    responder.hold = 1'b1;
    reads_in_flight_max = 0;
    lines_in_flight_max = 0;
    six_before = split_tile_fills;
    fills_before = fills_total;
    lookups_done_flag = 1'b0;
    fork
      begin
        for (int k = 0; k < tiles; k++) lookup(LUMA, block, rect(BLOCK_WIDTH * k, 160, 16, 8));
        lookups_done_flag = 1'b1;
      end
      begin
        longint last_change;
        int seen;
        seen = -1;
        last_change = cycle;
        while (cycle - last_change < 500) begin
          @(posedge clk);
          if (lines_in_flight_max != seen) begin
            seen = lines_in_flight_max;
            last_change = cycle;
          end
        end
        lines_peak = lines_in_flight_max;
        reads_peak = reads_in_flight_max;
        require(lines_peak >= READ_LIMIT, $sformatf(
                "%0d lines in flight with whole-tile fills held", lines_peak));
        require(split_tile_fills == six_before, $sformatf(
                "%0d of %0d reads of whole-tile misses split a tile",
                split_tile_fills - six_before,
                fills_total - fills_before
                ));
        require(!lookups_done_flag, "whole-tile misses completed with every fill held");
        $display("measure mshr whole tiles: %0d reads, %0d lines in flight", reads_peak,
                 lines_peak);
        responder.hold = 1'b0;
        responder.release_all();
      end
    join
    for (int k = 0; k < tiles - 1; k++) read(PORT_MC, block, BLOCK_WIDTH * k + 2, 162);
    wait_reads();
    retire_to(block + 1);
  endtask

  // runs of lines: a line's MSHR taken again while later beats of its read arrive (m3), a
  // valid line inside a run (m4) and every MSHR busy with runs (m5)

  task automatic test_m3(input int group);
    int block;
    int columns;
    longint multi_before;
    rotate_to(new_frame(BASE_A, 1920, 1080));
    columns = 2 * MAX_OUTSTANDING_READS;
    multi_before = fill_lines - fills_total;
    responder.latency_min = 20;
    responder.latency_max = 60;
    responder.beat_percent = 25;
    block = next_id++;
    for (int k = 0; k < columns; k += 2) lookup(group, block, window(BLOCK_WIDTH * k, 48));
    for (int k = 0; k < columns; k += 2) begin
      read(group_port(group, k / 2), block, BLOCK_WIDTH * k, 48);
    end
    wait_reads();
    retire_to(block + 1);
    require(fill_lines - fills_total > multi_before, "no read carried more than one line");
  endtask

  task automatic test_m4(input int group);
    int block;
    int middle;
    longint fills_before;
    rotate_to(new_frame(BASE_A, 1920, 1080));
    block = next_id++;
    lookup(group, block, rect(2 * BLOCK_WIDTH, 52, BLOCK_WIDTH, HALF_TILE_ROWS));
    wait_fills();
    middle = line_key(group, 13, 2);
    require(fetches.exists(middle) && fetches[middle] == 1, $sformatf(
            "%s was not fetched alone", key_name(middle)));
    fills_before = fills_total;
    lookup(group, block, rect(2 * BLOCK_WIDTH, 48, 2 * BLOCK_WIDTH, BLOCK_HEIGHT));
    wait_fills();
    require(fetches[middle] == 1, $sformatf(
            "%s was fetched again inside a run", key_name(middle)));
    require(fills_total - fills_before == 2, $sformatf(
            "%0d reads for the lines on either side of a valid line, expected 2",
            fills_total - fills_before));
    read(group_port(group, 0), block, 2 * BLOCK_WIDTH, 48);
    read(group_port(group, 1), block, 2 * BLOCK_WIDTH + 12, 51);
    wait_reads();
    retire_to(block + 1);
  endtask

  task automatic test_m5(input int group);
    int block;
    int columns;
    bit lookups_done_flag;
    rotate_to(new_frame(BASE_A, 1920, 1080));
    // one tile row of one block, no more lines in a set than it has ways
    columns = group_ways(group, CACHE_KB) * group_sets(group, CACHE_KB) / 2;
    if (columns > 4 * MAX_OUTSTANDING_READS) columns = 4 * MAX_OUTSTANDING_READS;
    if (columns > 112) columns = 112;
    responder.latency_min = 1;
    responder.latency_max = 200;
    responder.beat_percent = 70;
    block = next_id++;
    responder.hold = 1'b1;
    lines_in_flight_max = 0;
    lookups_done_flag = 1'b0;
    fork
      begin
        for (int k = 0; k < columns; k += 4) begin
          lookup(group, block, rect(BLOCK_WIDTH * k, 96, 4 * BLOCK_WIDTH, BLOCK_HEIGHT));
        end
        lookups_done_flag = 1'b1;
      end
      begin
        wait_clocks(600);
        require(!lookups_done_flag, "run misses completed with every fill held");
        require(lines_in_flight_max >= READ_LIMIT, $sformatf(
                "%0d lines in flight with every fill held, fewer than the %0d reads",
                lines_in_flight_max, READ_LIMIT));
        responder.hold = 1'b0;
        responder.release_all();
      end
    join
    for (int k = 0; k < columns - 1; k++) begin
      read(group_port(group, k), block, BLOCK_WIDTH * k + 3, 97);
    end
    wait_reads();
    retire_to(block + 1);
  endtask

  // rotation with fills in flight, a new base and then the old base with new content

  task automatic test_rotation();
    int first;
    int second;
    int third;
    first = new_frame(BASE_A, 1920, 1080);
    responder.latency_min = 100;
    responder.latency_max = 300;
    start_plan();
    plan_rows(first, 0, 1, STYLE_ROTATION);
    run_plan();
    second = new_frame(BASE_B, 960, 544);
    start_plan();
    plan_rows(second, 0, 2, STYLE_ROTATION);
    run_plan();
    require(fills_at_request > 0, "no fill was in flight at the second rotation request");
    third = new_frame(BASE_A, 1920, 1080);
    start_plan();
    plan_rows(third, 0, 1, STYLE_ROTATION);
    run_plan();
    require(fills_at_request > 0, "no fill was in flight at the third rotation request");
    $display("measure rotation: %0d rotations, fills in flight at the last request %0d", rotations,
             fills_at_request);
  endtask

  // M1: a later block raises the pin of a chroma line, which then outlives the earlier block

  task automatic m1(input int group);
    bit used[int];
    int counts[int];
    int line_x[$];
    int line_y[$];
    int xs[$];
    int ys[$];
    int stall_x[$];
    int stall_y[$];
    int target;
    int line;
    int block;
    bit filled;
    bit stall_done;
    int ways;
    ways = group_ways(group, CACHE_KB);
    skip_to_seq(255);
    block = next_id;
    next_id += 3;
    target = random_range(0, group_sets(group, CACHE_KB) - 1);
    void'(find_windows(group, target, window_gain(group), 30, 1'b1, used, counts, line_x, line_y));
    line = target_line(group, target, line_x[0], line_y[0]);
    void'(find_windows(group, target, ways, 30, 1'b1, used, counts, xs, ys));
    void'(find_windows(
        group, target, ways + window_gain(group), 30, 1'b0, used, counts, stall_x, stall_y
    ));
    lookup(group, block, window(line_x[0], line_y[0]));
    lookup(group, block + 1, window(line_x[0], line_y[0]));
    read(group_port(group, 0), block, line_x[0], line_y[0]);
    wait_reads();
    retire_to(block + 1);
    filled = 1'b0;
    stall_done = 1'b0;
    fork
      begin
        lookup_windows(group, block + 2, xs, ys);
        filled = 1'b1;
        lookup(group, block + 2, window(stall_x[0], stall_y[0]));
        stall_done = 1'b1;
      end
      begin
        while (!filled && !abort) @(posedge clk);
        wait_fills();
        wait_clocks(500);
        require(!stall_done, $sformatf(
                "M1 %s: set %0d took a line of block %0d although its line was pinned by block %0d",
                group_name(
                    group
                ),
                target,
                block + 2,
                block + 1
                ));
        read(group_port(group, 1), block + 1, line_x[0], line_y[0]);
        wait_reads();
        require(fetches.exists(line) && fetches[line] == 1, $sformatf(
                "M1 %s: %s was fetched %0d times",
                group_name(
                    group
                ),
                key_name(
                    line
                ),
                fetches.exists(
                    line
                ) ? fetches[line] : 0
                ));
        retire_to(block + 2);
        for (int k = 0; k < 2000 && !stall_done; k++) @(posedge clk);
        if (!stall_done)
          give_up($sformatf("M1 %s: lookup still stalled after the retirement", group_name(group)));
      end
    join
    read_windows(group, block + 2, xs, ys);
    retire_to(block + 3);
  endtask

  // M2: block n + 1 fills every way of the set of block n's line, after block n's lookup

  task automatic m2(input int group);
    bit used[int];
    int counts[int];
    int line_x[$];
    int line_y[$];
    int xs[$];
    int ys[$];
    int target;
    int block;
    int ways;
    bit later_done;
    ways  = group_ways(group, CACHE_KB);
    block = next_id;
    next_id += 2;
    target = random_range(0, group_sets(group, CACHE_KB) - 1);
    void'(find_windows(group, target, window_gain(group), 40, 1'b1, used, counts, line_x, line_y));
    void'(find_windows(group, target, ways + window_gain(group), 40, 1'b0, used, counts, xs, ys));
    lookup(group, block, window(line_x[0], line_y[0]));
    later_done = 1'b0;
    fork
      begin
        lookup_windows(group, block + 1, xs, ys);
        later_done = 1'b1;
      end
      begin
        wait_clocks(600);
        require(!later_done, $sformatf(
                "M2 %s: block %0d filled set %0d past block %0d's pinned line",
                group_name(
                    group
                ),
                block + 1,
                target,
                block
                ));
        read(group_port(group, 0), block, line_x[0], line_y[0]);
        wait_reads();
        retire_to(block + 1);
        for (int k = 0; k < 3000 && !later_done; k++) @(posedge clk);
        if (!later_done)
          give_up($sformatf(
                  "M2 %s: block %0d never completed its lookups", group_name(group), block + 1));
      end
    join
    read_windows(group, block + 1, xs, ys);
    retire_to(block + 2);
  endtask

  // P1: back-to-back misses to one set with two ways free

  task automatic p1(input int group, input bit lapsed);
    bit used[int];
    int counts[int];
    int xs[$];
    int ys[$];
    int pair_x[$];
    int pair_y[$];
    int pair_lines[$];
    int target;
    int block;
    int ways;
    int kept;
    longint ticket;
    ways   = group_ways(group, CACHE_KB);
    target = random_range(0, group_sets(group, CACHE_KB) - 1);
    void'(find_windows(group, target, ways, 12, 1'b1, used, counts, xs, ys));
    if (lapsed) begin
      block = next_id++;
      lookup_windows(group, block, xs, ys);
      read_windows(group, block, xs, ys);
      retire_to(block + 1);
    end
    void'(find_windows(group, target, ways + 2, 12, 1'b0, used, counts, pair_x, pair_y));
    foreach (pair_x[k]) begin
      int lines[$];
      read_lines(group, frame_now(), pair_x[k], pair_y[k], lines);
      foreach (lines[j]) if (key_set(lines[j], CACHE_KB) == target) pair_lines.push_back(lines[j]);
    end
    kept  = (ways - 2) / window_gain(group);
    block = next_id;
    next_id += 2;
    for (int k = 0; k < kept; k++) lookup(group, block, window(xs[k], ys[k]));
    wait_fills();
    foreach (pair_x[k]) begin
      ticket =
          lookup_post(group, (lapsed && k > 0) ? block + 1 : block, window(pair_x[k], pair_y[k]));
    end
    lookup_wait(group, ticket);
    wait_fills();
    foreach (pair_lines[k]) begin
      require(fetches.exists(pair_lines[k]) && fetches[pair_lines[k]] == 1, $sformatf(
              "P1 %s: %s fetched %0d times",
              group_name(
                  group
              ),
              key_name(
                  pair_lines[k]
              ),
              fetches.exists(
                  pair_lines[k]
              ) ? fetches[pair_lines[k]] : 0
              ));
    end
    foreach (pair_x[k]) begin
      read(group_port(group, k), (lapsed && k > 0) ? block + 1 : block, pair_x[k], pair_y[k]);
    end
    for (int k = 0; k < kept; k++) read(group_port(group, k), block, xs[k], ys[k]);
    wait_reads();
    retire_to(block + 2);
  endtask

  task automatic test_p1();
    rotate_to(new_frame(BASE_A, 1920, 1080));
    p1(LUMA, 1'b0);
    p1(CHROMA, 1'b0);
    rotate_to(new_frame(BASE_B, 1920, 1080));
    p1(LUMA, 1'b1);
    p1(CHROMA, 1'b1);
  endtask

  // P2: a lookup that finds its line pending as the fill completes

  task automatic test_p2();
    rotate_to(new_frame(BASE_A, 1920, 1080));
    for (int group = LUMA; group <= CHROMA; group++) begin
      for (int delay = 0; delay < 24; delay++) begin
        int block;
        int x;
        int y;
        int lines [$];
        x = BLOCK_WIDTH * (4 * (delay % 28));
        y = HALF_TILE_ROWS * (2 * (delay / 28) + 30 + 4 * group);
        block = next_id;
        next_id += 2;
        responder.hold = 1'b1;
        lookup(group, block, window(x, y));
        read_lines(group, frame_now(), x, y, lines);
        while (in_flight.size() < lines.size() && !abort) @(posedge clk);
        wait_clocks(4);
        responder.hold = 1'b0;
        responder.release_all();
        wait_clocks(delay);
        lookup(group, block + 1, window(x, y));
        read(group_port(group, delay), block + 1, x, y);
        read(group_port(group, delay + 1), block, x, y);
        wait_reads();
        read(group_port(group, delay), block + 1, x, y);
        wait_reads();
        retire_to(block + 2);
      end
    end
  endtask

  // P3: a read the clock after RLAST while rows of the fill wait for busy banks

  bit stream_stop;
  bit stream_insert;
  int insert_x;
  int insert_y;

  // reads of one window back to back, with one read of another window slipped in on request
  task automatic stream_reads(input int port, input int id, input int x, input int y);
    while (!stream_stop && !abort) begin
      if (stream_insert) begin
        stream_insert = 1'b0;
        read(port, id, insert_x, insert_y);
      end else begin
        read(port, id, x, y);
      end
    end
  endtask

  task automatic test_p3();
    rotate_to(new_frame(BASE_A, 1920, 1080));
    for (int group = LUMA; group <= CHROMA; group++) begin
      for (int hold = 0; hold < 12; hold++) begin
        int block;
        int tc;
        int hr;
        int x;
        int y;
        int busy_x;
        int lines  [$];
        tc = 6 * hold + 1;
        hr = 2 * (20 + group * 4);
        x = BLOCK_WIDTH * tc;
        y = HALF_TILE_ROWS * hr;
        busy_x = BLOCK_WIDTH * (tc + 2) + 5;
        block = next_id++;
        lookup(group, block, window(busy_x, y));
        read(group_port(group, 0), block, busy_x, y);
        wait_reads();
        responder.hold = 1'b1;
        lookup(group, block, window(x, y));
        read_lines(group, frame_now(), x, y, lines);
        while (in_flight.size() < lines.size() && !abort) @(posedge clk);
        stream_stop   = 1'b0;
        stream_insert = 1'b0;
        fork
          stream_reads(group == LUMA ? PORT_MC : PORT_CHROMA, block, busy_x, y);
          begin
            wait_clocks(6);
            responder.interleave = 1'b0;
            responder.release_all();
            while (in_flight.size() != 0 && !abort) @(posedge clk);
            if (group == LUMA) begin
              fork
                read(PORT_MATCH, block, x, y);
                begin
                  wait_clocks(hold);
                  stream_stop = 1'b1;
                end
              join
            end else begin
              insert_x = x;
              insert_y = y;
              stream_insert = 1'b1;
              while (stream_insert && !abort) @(posedge clk);
              wait_clocks(hold);
              stream_stop = 1'b1;
            end
          end
        join
        wait_reads();
        responder.hold = 1'b0;
        responder.interleave = 1'b1;
        retire_to(block + 1);
      end
    end
  endtask

  // P4: reads on every clock over the banks of fills arriving beat after beat

  task automatic test_p4();
    int windows;
    rotate_to(new_frame(BASE_A, 1920, 1080));
    windows = READ_LIMIT / 4;
    if (windows < 1) windows = 1;
    for (int group = LUMA; group <= CHROMA; group++) begin
      int block;
      int y;
      int busy_x;
      longint stalls_before;
      longint stalls;
      y = HALF_TILE_ROWS * (2 * (10 + 6 * group));
      busy_x = BLOCK_WIDTH * 2 + 5;
      block = next_id++;
      lookup(group, block, window(busy_x, y));
      read(group_port(group, 0), block, busy_x, y);
      wait_reads();
      responder.hold = 1'b1;
      for (int k = 0; k < windows; k++) lookup(group, block, window(BLOCK_WIDTH * (6 + 4 * k), y));
      wait_settled();
      stream_stop   = 1'b0;
      stream_insert = 1'b0;
      stalls_before = port_stalls[PORT_MATCH] + port_stalls[PORT_MC] + port_stalls[PORT_CHROMA];
      fork
        if (group == LUMA) begin
          fork
            stream_reads(PORT_MC, block, busy_x, y);
            stream_reads(PORT_MATCH, block, busy_x, y);
          join
        end else begin
          stream_reads(PORT_CHROMA, block, busy_x, y);
        end
        begin
          wait_clocks(8);
          responder.latency_min = 1;
          responder.latency_max = 1;
          responder.interleave = 1'b0;
          responder.hold = 1'b0;
          responder.release_all();
          wait_fills();
          wait_clocks(50);
          stream_stop = 1'b1;
        end
      join
      stalls = port_stalls[PORT_MATCH] + port_stalls[PORT_MC] + port_stalls[PORT_CHROMA] -
          stalls_before;
      wait_reads();
      $display("measure P4 %s: %0d read clocks held off during the fill burst", group_name(group),
               stalls);
      require(stalls > 0, $sformatf(
              "P4 %s: no read was held off while fills arrived every clock", group_name(group)));
      for (int k = 0; k < windows; k++) begin
        read(group_port(group, k), block, BLOCK_WIDTH * (6 + 4 * k), y);
      end
      wait_reads();
      responder.interleave  = 1'b1;
      responder.latency_max = 300;
      retire_to(block + 1);
    end
  endtask

  // error table: 16 errored lines, a 17th, pass-through, clearing and a clean refetch

  task automatic test_error_table();
    int first;
    int block;
    int tile_row;
    int tile_columns[9];
    int clean_x;
    int clean_y;
    bit used[int];
    int counts[int];
    int xs[$];
    int ys[$];
    int errored_key;
    int refetch_x;
    int refetch_y;
    error_range_t range;

    first = new_frame(BASE_A, 1920, 1080);
    tile_row = 20;
    frame_errors[first] = {};
    for (int k = 0; k < 9; k++) begin
      tile_columns[k] = 4 * k + 1;
      range.lo = slot_address(frames[first], LUMA, tile_columns[k], tile_row);
      range.hi = range.lo + TILE_PLANE_BYTES;
      range.resp = (k % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      frame_errors[first].push_back(range);
    end
    rotate_to(first);
    block = next_id++;

    // sixteen errored lines, then a clean read still reports clean
    for (int k = 0; k < 8; k++) begin
      lookup(LUMA, block, window(BLOCK_WIDTH * tile_columns[k], BLOCK_HEIGHT * tile_row + 2));
      read(PORT_MATCH, block, BLOCK_WIDTH * tile_columns[k], BLOCK_HEIGHT * tile_row + 2);
    end
    clean_x = BLOCK_WIDTH * (tile_columns[0] + 1);
    clean_y = BLOCK_HEIGHT * tile_row + 2;
    lookup(LUMA, block, window(clean_x, clean_y));
    wait_reads();
    require(errored_count == 16, $sformatf(
            "%0d errored lines after the first sixteen", errored_count));
    read(PORT_MC, block, clean_x, clean_y);
    wait_reads();

    // the 17th errored line sets pass-through for the rest of the frame
    lookup(LUMA, block, window(BLOCK_WIDTH * tile_columns[8], BLOCK_HEIGHT * tile_row - 1));
    read(PORT_MATCH, block, BLOCK_WIDTH * tile_columns[8], BLOCK_HEIGHT * tile_row - 1);
    wait_reads();
    require(errored_count == 17, $sformatf("%0d errored lines after the 17th", errored_count));
    overflow_from  = cycle;
    ar_frozen_from = cycle;
    read(PORT_MC, block, clean_x, clean_y);
    lookup(LUMA, block, window(960, 400));
    read(PORT_MATCH, block, 960, 400);
    lookup(CHROMA, block, window(480, 200));
    read(PORT_CHROMA, block, 480, 200);
    wait_reads();
    wait_clocks(4);
    require(rotate.error_table_full, "error_table_full low after the 17th errored line");
    retire_to(block + 1);

    // rotation clears the table and pass-through
    rotate_to(new_frame(BASE_B, 1920, 1080));
    require(!rotate.error_table_full, "error_table_full still high after rotation");
    block = next_id++;
    lookup(LUMA, block, window(clean_x, clean_y));
    lookup(LUMA, block, window(BLOCK_WIDTH * tile_columns[2], BLOCK_HEIGHT * tile_row + 2));
    read(PORT_MATCH, block, clean_x, clean_y);
    read(PORT_MC, block, BLOCK_WIDTH * tile_columns[2], BLOCK_HEIGHT * tile_row + 2);
    wait_reads();
    retire_to(block + 1);

    // an address that errors once stays errored after eviction and a clean refetch
    first = new_frame(BASE_A, 1920, 1080);
    refetch_x = BLOCK_WIDTH * 50;
    refetch_y = BLOCK_HEIGHT * 30 - 1;
    range.lo = slot_address(frames[first], LUMA, 50, 30);
    range.hi = range.lo + TILE_PLANE_BYTES;
    range.resp = AXI_RESP_SLVERR;
    frame_errors[first] = {};
    frame_errors[first].push_back(range);
    rotate_to(first);
    block = next_id++;
    lookup(LUMA, block, window(refetch_x, refetch_y));
    read(PORT_MATCH, block, refetch_x, refetch_y);
    wait_reads();
    retire_to(block + 1);
    responder.errors.delete();
    errored_key = line_key(LUMA, 60, 50);
    require(errored.exists(errored_key), "the refetch line did not return an error");
    void'(find_windows(
        LUMA,
        key_set(
            errored_key, CACHE_KB
        ),
        group_ways(
            LUMA, CACHE_KB
        ),
        80,
        1'b1,
        used,
        counts,
        xs,
        ys
    ));
    block = next_id++;
    lookup_windows(LUMA, block, xs, ys);
    read_windows(LUMA, block, xs, ys);
    retire_to(block + 1);
    block = next_id++;
    lookup(LUMA, block, window(refetch_x, refetch_y));
    read(PORT_MC, block, refetch_x, refetch_y);
    wait_reads();
    $display("measure error table: errored line fetched %0d times in its frame", fetches.exists(
             errored_key) ? fetches[errored_key] : 0);
    retire_to(block + 1);

    // and the next frame fetches it clean
    rotate_to(new_frame(BASE_A, 1920, 1080));
    block = next_id++;
    lookup(LUMA, block, window(refetch_x, refetch_y));
    read(PORT_MATCH, block, refetch_x, refetch_y);
    wait_reads();
    retire_to(block + 1);
  endtask

  // full load: reads offered on every clock of both luma ports

  localparam real FULL_LOAD_CLOCKS = 41.0;

  task automatic test_full_load();
    int first;
    longint start_cycle;
    longint clocks;
    longint beats_before;
    longint reads_before[PORTS];
    longint stalls_before[PORTS];
    longint busy_before[2];
    longint blocks;
    real frame_size;
    first = new_frame(BASE_A, 1920, 1080);
    start_plan();
    planner.retire_hold_percent = 0;
    plan_rows(first, 40, 4, STYLE_FULL_LOAD);
    blocks = planner.blocks.size();
    engine_window = 16;
    pipeline_order = 1'b1;

    // other depths of the client pipeline, for measurement only
    void'($value$plusargs("SEARCH_LAG=%d", search_lag));
    void'($value$plusargs("MC_LAG=%d", mc_lag));
    void'($value$plusargs("WINDOW=%d", engine_window));
    admit_gap_percent = 0;
    lookup_gap_percent = 0;
    read_gap_percent = 0;
    responder.latency_min = 128;
    responder.latency_max = 128;
    responder.ar_ready_percent = 100;
    responder.beat_percent = 100;
    if ($value$plusargs("LATENCY=%d", responder.latency_min)) begin
      responder.latency_max = responder.latency_min;
    end
    rotate_to(first);
    start_cycle  = cycle;
    beats_before = fill_beats;
    for (int port = 0; port < PORTS; port++) begin
      reads_before[port]  = port_reads[port];
      stalls_before[port] = port_stalls[port];
    end
    busy_before = lookup_busy_clocks;
    run_plan();
    clocks = cycle - start_cycle;
    frame_size = real'(blocks) * BLOCK_WIDTH * BLOCK_HEIGHT * 3.0;
    $display("measure full load: %0d blocks in %0d clocks, %.1f clocks per block", blocks, clocks,
             real'(clocks) / real'(blocks));
    $display(
        "measure full load: luma reads per clock %.3f (match %.3f, mc %.3f), chroma %.3f",
        real'(port_reads[PORT_MATCH] + port_reads[PORT_MC] - reads_before[PORT_MATCH] - reads_before[PORT_MC]) / real'(clocks),
        real'(port_reads[PORT_MATCH] - reads_before[PORT_MATCH]) / real'(clocks),
        real'(port_reads[PORT_MC] - reads_before[PORT_MC]) / real'(clocks),
        real'(port_reads[PORT_CHROMA] - reads_before[PORT_CHROMA]) / real'(clocks));
    $display("measure full load: stalled read clocks match %0d, mc %0d, chroma %0d",
             port_stalls[PORT_MATCH] - stalls_before[PORT_MATCH],
             port_stalls[PORT_MC] - stalls_before[PORT_MC],
             port_stalls[PORT_CHROMA] - stalls_before[PORT_CHROMA]);
    $display(
        "measure full load: fill beats per clock %.3f, traffic %.2f times the frame size, lookup stall clocks luma %0d chroma %0d",
        real'(fill_beats - beats_before) / real'(clocks),
        real'(fill_beats - beats_before) * AXI_BEAT_BYTES / frame_size, lookup_stall_clocks[LUMA],
        lookup_stall_clocks[CHROMA]);
    $display("measure full load: lookup clocks per block luma %.1f, chroma %.1f",
             real'(lookup_busy_clocks[LUMA] - busy_before[LUMA]) / real'(blocks),
             real'(lookup_busy_clocks[CHROMA] - busy_before[CHROMA]) / real'(blocks));
    $display("measure full load: clocks per block by cause: %s", cause_breakdown(blocks));
    $display("measure full load: %s", lead_summary());
    $display("measure full load: %s", wait_summary());

    // the 1080p480 block rate is required at 24 reads and more
    if (MAX_OUTSTANDING_READS >= 24 && real'(clocks) > FULL_LOAD_CLOCKS * real'(blocks)) begin
      fail($sformatf("full load at %.1f clocks per block, above %.0f", real'(clocks) / real'(blocks),
                     FULL_LOAD_CLOCKS));
    end
  endtask

  // a read held in the tag stage behind a read on a pending line, whose own lines land first

  task automatic held_probe(input int group);
    int block;
    int first_reads;
    int read_x[2];
    int read_y[2];
    region_t regions[2];
    bit finished;
    block = next_id++;
    if (group == LUMA) begin
      read_x = '{BLOCK_WIDTH * 20 + 5, BLOCK_WIDTH * 40 + 5};
      read_y = '{BLOCK_HEIGHT * 25 + 1, BLOCK_HEIGHT * 25 + 1};
      foreach (regions[k]) regions[k] = window(read_x[k], read_y[k]);
    end else begin
      // one chroma read over two half-tile rows, each looked up on its own
      read_x = '{BLOCK_WIDTH * 30 + 4, BLOCK_WIDTH * 30 + 4};
      read_y = '{HALF_TILE_ROWS * 61 + 2, HALF_TILE_ROWS * 61 + 2};
      regions[0] = rect(read_x[0], HALF_TILE_ROWS * 61, REGION_WIDTH, HALF_TILE_ROWS);
      regions[1] = rect(read_x[0], HALF_TILE_ROWS * 62, REGION_WIDTH, HALF_TILE_ROWS);
    end
    responder.hold = 1'b1;
    lookup(group, block, regions[0]);
    wait_settled();
    first_reads = responder.reads.size();
    lookup(group, block, regions[1]);
    wait_settled();
    require(first_reads > 0 && responder.reads.size() > first_reads, $sformatf(
            "%s lookups of the held probe did not both miss", group_name(group)));
    finished = 1'b0;
    fork
      begin
        if (group == LUMA) begin
          read(PORT_MC, block, read_x[0], read_y[0]);
          read(PORT_MATCH, block, read_x[1], read_y[1]);
        end else begin
          read(PORT_CHROMA, block, read_x[0], read_y[0]);
        end
        wait_reads();
        finished = 1'b1;
      end
      begin
        wait_clocks(12);
        for (int k = first_reads; k < responder.reads.size(); k++) begin
          responder.reads[k].released = 1'b1;
          if (responder.reads[k].ready_cycle < responder.cycle) begin
            responder.reads[k].ready_cycle = responder.cycle;
          end
        end
        while (responder.reads.size() > first_reads && !abort) @(posedge clk);
        wait_clocks(20);
        require(!finished, $sformatf("%s read returned before its first lines landed",
                                     group_name(group)));
        responder.release_all();
        for (int k = 0; k < 3000 && !finished; k++) @(posedge clk);
        if (!finished) give_up("a read held behind a read on a pending line never responded");
      end
    join
    responder.hold = 1'b0;
    retire_to(block + 1);
  endtask

  task automatic test_held_probe();
    rotate_to(new_frame(BASE_A, 1920, 1080));
    held_probe(LUMA);
    held_probe(CHROMA);
  endtask

  // a read waiting on a line whose fill returns SLVERR reports the error

  task automatic test_wait_error();
    int first;
    int tile_row;
    int tile_column[2];
    error_range_t range;
    first = new_frame(BASE_A, 1920, 1080);
    tile_row = 30;
    tile_column = '{25, 45};
    frame_errors[first] = {};
    for (int group = LUMA; group <= CHROMA; group++) begin
      range.lo = slot_address(frames[first], group, tile_column[group], tile_row);
      range.hi = range.lo + TILE_PLANE_BYTES;
      range.resp = AXI_RESP_SLVERR;
      frame_errors[first].push_back(range);
    end
    rotate_to(first);
    for (int group = LUMA; group <= CHROMA; group++) begin
      int block;
      int x;
      int y;
      longint errored_before;
      block = next_id++;
      x = BLOCK_WIDTH * tile_column[group] + 2;
      y = BLOCK_HEIGHT * tile_row + 2;
      responder.hold = 1'b1;
      lookup(group, block, window(x, y));
      wait_settled();
      errored_before = reads_errored;
      read(group_port(group, 0), block, x, y);
      wait_clocks(12);
      require(responses_taken != reads_posted, $sformatf(
              "%s read did not wait for its pending lines", group_name(group)));
      responder.release_all();
      wait_reads();
      require(reads_errored == errored_before + 1, $sformatf(
              "%s read that waited on an errored fill returned clean", group_name(group)));
      responder.hold = 1'b0;
      retire_to(block + 1);
    end
  endtask

  // block numbers: an 8-bit wrap onto lapsed pins, and a rotation after a long run of blocks
  // without lookups

  function automatic void window_outside(input int target, ref bit used[int], output int x,
                                         output int y);
    frame_t frame;
    frame = frame_now();
    for (int hr = 100; hr < frame.height / HALF_TILE_ROWS - 1; hr++) begin
      for (int tc = 0; tc < frame.width / BLOCK_WIDTH - 1; tc++) begin
        int lines[$];
        bit fits;
        read_lines(LUMA, frame, BLOCK_WIDTH * tc, HALF_TILE_ROWS * hr, lines);
        fits = 1'b1;
        foreach (lines[k]) begin
          if (used.exists(lines[k]) || key_set(lines[k], CACHE_KB) == target) fits = 1'b0;
        end
        if (fits) begin
          x = BLOCK_WIDTH * tc;
          y = HALF_TILE_ROWS * hr;
          return;
        end
      end
    end
    testbench_fault("no window outside the target set");
  endfunction

  task automatic full_set_stalls(input int target, input int xs[$], input int ys[$],
                                 input int stall_x, input int stall_y);
    int block;
    bit done_flag;
    block = next_id;
    next_id += 2;
    lookup_windows(LUMA, block, xs, ys);
    done_flag = 1'b0;
    fork
      begin
        lookup(LUMA, block + 1, window(stall_x, stall_y));
        done_flag = 1'b1;
      end
      begin
        wait_fills();
        wait_clocks(500);
        require(!done_flag, $sformatf(
                "a lookup took a way of set %0d pinned by block %0d", target, block));
        read_windows(LUMA, block, xs, ys);
        retire_to(block + 1);
        for (int k = 0; k < 2000 && !done_flag; k++) @(posedge clk);
        if (!done_flag) give_up("lookup still stalled after the pinning block retired");
      end
    join
    read(PORT_MC, block + 1, stall_x, stall_y);
    wait_reads();
    retire_to(block + 2);
  endtask

  task automatic test_block_numbers();
    bit used[int];
    int counts[int];
    int xs[$];
    int ys[$];
    int more_x[$];
    int more_y[$];
    int stall_x[$];
    int stall_y[$];
    int filler_x;
    int filler_y;
    int target;
    int block;
    int ways;
    bit done_flag;
    rotate_to(new_frame(BASE_A, 1920, 1080));
    ways   = group_ways(LUMA, CACHE_KB);
    target = random_range(0, group_sets(LUMA, CACHE_KB) - 1);
    void'(find_windows(LUMA, target, ways, 10, 1'b1, used, counts, xs, ys));
    counts.delete();
    void'(find_windows(LUMA, target, ways, 10, 1'b1, used, counts, more_x, more_y));
    window_outside(target, used, filler_x, filler_y);

    // block n pins a full set, every later block looks up elsewhere, and block n + 256
    // carries the same 8-bit number as block n
    block = next_id++;
    lookup_windows(LUMA, block, xs, ys);
    read_windows(LUMA, block, xs, ys);
    retire_to(block + 1);
    for (int k = 1; k < 256; k++) begin
      block = next_id++;
      lookup(LUMA, block, window(filler_x, filler_y));
      if (k % 16 == 0) begin
        read(PORT_MATCH, block, filler_x, filler_y);
        wait_reads();
      end
      retire_to(block + 1);
    end
    block = next_id++;
    done_flag = 1'b0;
    fork
      begin
        lookup_windows(LUMA, block, more_x, more_y);
        done_flag = 1'b1;
      end
      begin
        for (int k = 0; k < 3000 && !done_flag; k++) @(posedge clk);
        if (!done_flag) give_up("lookups stalled on lines whose pins lapsed 256 blocks earlier");
      end
    join
    read_windows(LUMA, block, more_x, more_y);
    retire_to(block + 1);

    // a full set stays pinned by its block within the frame
    counts.delete();
    counts[target] = ways;
    void'(find_windows(LUMA, target, ways + 1, 10, 1'b0, used, counts, stall_x, stall_y));
    full_set_stalls(target, xs, ys, stall_x[0], stall_y[0]);

    // 200 blocks that pass without lookups, as in a restarted frame, then the next frame
    skip_blocks(200);
    rotate_to(new_frame(BASE_B, 1920, 1080));
    full_set_stalls(target, xs, ys, stall_x[0], stall_y[0]);
  endtask

  // reset in the middle of random traffic

  task automatic test_reset_traffic();
    int first;
    int second;
    first = new_frame(BASE_A, 1920, 1080);
    start_plan();
    plan_rows(first, 10, 2, STYLE_RANDOM);
    responder.latency_max = 300;
    fork
      run_plan();
      begin
        wait_clocks(4000);
        abort = 1'b1;
      end
    join
    wait_clocks(2);
    plan.delete();
    reset_cache(random_range(0, 255));
    abort  = 1'b0;
    second = new_frame(BASE_B, 1920, 1080);
    start_plan();
    plan_rows(second, 10, 2, STYLE_RANDOM);
    plan_errors(second, 10, 2, 4);
    run_plan();
  endtask

  task automatic run_test(input string name);
    case (name)
      "random": test_random();
      "edges": test_edges();
      "edges_wide": test_edges_wide();
      "set_full": test_set_full();
      "mshr_full": test_mshr_full();
      "rotation": test_rotation();
      "m1": begin
        rotate_to(new_frame(BASE_A, 1920, 1080));
        m1(CHROMA);
        m1(LUMA);
      end
      "m2": begin
        rotate_to(new_frame(BASE_A, 1920, 1080));
        m2(CHROMA);
        m2(LUMA);
      end
      "m3": begin
        test_m3(LUMA);
        test_m3(CHROMA);
      end
      "m4": begin
        test_m4(LUMA);
        test_m4(CHROMA);
      end
      "m5": begin
        test_m5(LUMA);
        test_m5(CHROMA);
      end
      "p1": test_p1();
      "p2": test_p2();
      "p3": test_p3();
      "p4": test_p4();
      "error_table": test_error_table();
      "full_load": test_full_load();
      "block_numbers": test_block_numbers();
      "reset_traffic": test_reset_traffic();
      "held_probe": test_held_probe();
      "wait_error": test_wait_error();
      default: begin
        $display("FAIL %s: no such test", name);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  task automatic finish_test();
    if (read_error_pulses < errored_reads_total || read_error_pulses > errored_lines_total) begin
      fail($sformatf(
           "%0d ref_read_error pulses for %0d errored fills and %0d errored lines",
           read_error_pulses,
           errored_reads_total,
           errored_lines_total
           ));
    end
    if (reads_checked == 0) fail("no read response was checked");
    $display(
        "measure %s: %0d lookups, %0d reads checked (%0d errored, %0d compared), %0d fills (%0d six-beat), %0d rotations, %0d clocks",
        test_name, lookups_done, reads_checked, reads_errored, data_compared, fills_total,
        six_beat_fills, rotations, cycle);
    $display(
        "measure %s: %0d fill lines, %.2f lines per fill, %0d fills with a whole tile, %0d with more than one tile",
        test_name, fill_lines, real'(fill_lines) / real'((fills_total > 0) ? fills_total : 1),
        whole_tile_fills, multi_tile_fills);
    $display("measure %s: at most %0d reads and %0d lines in flight, %0d error pulses", test_name,
             reads_in_flight_max, lines_in_flight_max, read_error_pulses);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  endtask
