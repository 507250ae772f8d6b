package tsh_cache_tb_pkg;
  import tsh_pkg::*;

  localparam int LUMA = 0;
  localparam int CHROMA = 1;

  localparam int PORT_MATCH = 0;
  localparam int PORT_MC = 1;
  localparam int PORT_CHROMA = 2;
  localparam int PORTS = 3;

  localparam int LINE_WAYS_LUMA = 16;
  localparam int LINE_BEATS = HALF_TILE_BEATS;
  localparam int MAX_READ_LINES = 8;
  localparam int OPEN_READ_CLOCKS = 32;
  localparam int SLOT_BITS = BLOCK_WIDTH * BLOCK_HEIGHT * SAMPLE_BITS;

  typedef struct {
    int x;
    int y;
    int width;
    int height;
  } region_t;

  typedef struct {
    int port;
    int x;
    int y;
  } read_t;

  // a reference frame as it sits in the memory model
  typedef struct {
    longint base;
    int width;
    int height;
    int pitch_log2;
    int unsigned key;
  } frame_t;

  typedef struct {
    longint lo;
    longint hi;
    logic [1:0] resp;
  } error_range_t;

  // one block of the stream, with its lookups and reads
  class cache_block;
    int id;
    int frame;
    int x0;
    int y0;
    region_t luma[$];
    region_t chroma[$];
    read_t reads[$];
    bit luma_done;
    bit chroma_done;
    bit searched;
    longint luma_cycle;
    longint chroma_cycle;
    int hold;
  endclass

  function automatic int port_group(input int port);
    return (port == PORT_CHROMA) ? CHROMA : LUMA;
  endfunction

  // random stream, seeded per test
  class random_stream;
    logic [63:0] state = 64'h5eed_cafe_0000_0001;

    function void seed(input longint value);
      state = 64'h9e37_79b9_7f4a_7c15 ^ value;
      if (state == 0) state = 1;
      repeat (4) void'(tsh_unit_rand_pkg::draw(state));
    endfunction

    function int unsigned word();
      logic [63:0] value;
      value = tsh_unit_rand_pkg::draw(state);
      return value[63:32];
    endfunction

    // uniform in [lo, hi]
    function int range(input int lo, input int hi);
      if (hi <= lo) return lo;
      return lo + int'(word() % unsigned'(hi - lo + 1));
    endfunction

    function bit percent(input int value);
      return range(0, 99) < value;
    endfunction
  endclass

  random_stream random_source;

  function automatic void seed_random(input longint seed);
    random_source = new();
    random_source.seed(seed);
  endfunction

  function automatic int unsigned random_word();
    return random_source.word();
  endfunction

  function automatic int random_range(input int lo, input int hi);
    return random_source.range(lo, hi);
  endfunction

  function automatic bit random_percent(input int percent);
    return random_source.percent(percent);
  endfunction

  // Geometry of the two groups. The pure functions carry a pragma that keeps them out of line,
  // because inlined and unrolled at every call they make the build several minutes longer.
  function automatic int group_ways(input int group, input int cache_kb);
    /*verilator no_inline_task*/
    if (group == LUMA) return LINE_WAYS_LUMA;
    return (cache_kb >= 64) ? 8 : 16;
  endfunction

  function automatic int group_lines(input int group, input int cache_kb);
    /*verilator no_inline_task*/
    return (group == LUMA) ? 8 * cache_kb : 2 * cache_kb;
  endfunction

  function automatic int group_sets(input int group, input int cache_kb);
    /*verilator no_inline_task*/
    return group_lines(group, cache_kb) / group_ways(group, cache_kb);
  endfunction

  function automatic int line_set(input int group, input int cache_kb, input int hr, input int tc);
    /*verilator no_inline_task*/
    int sets;
    sets = group_sets(group, cache_kb);
    if (group == LUMA) begin
      return (2 * (hr % 2) + (tc % 2)) * (sets / 4) + ((tc / 2 + 4 * (hr / 2)) % (sets / 4));
    end
    return (tc % 2) * (sets / 2) + ((tc / 2 + 4 * hr) % (sets / 2));
  endfunction

  // line keys: group, half-tile row and tile column in one number
  function automatic int line_key(input int group, input int hr, input int tc);
    return (group << 28) | (hr << 12) | tc;
  endfunction

  function automatic int key_group(input int key);
    return key >> 28;
  endfunction

  function automatic int key_row(input int key);
    return (key >> 12) & 16'hffff;
  endfunction

  function automatic int key_column(input int key);
    return key & 12'hfff;
  endfunction

  // the line index places after key along its tile row, upper half before lower half
  function automatic int run_key(input int key, input int index);
    int hr;
    int position;
    hr = key_row(key);
    position = 2 * key_column(key) + hr % 2 + index;
    return line_key(key_group(key), 2 * (hr / 2) + position % 2, position / 2);
  endfunction

  function automatic string key_name(input int key);
    return $sformatf(
        "%s line (tc %0d, hr %0d)",
        key_group(
            key
        ) == LUMA ? "luma" : "chroma",
        key_column(
            key
        ),
        key_row(
            key
        )
    );
  endfunction

  function automatic int key_set(input int key, input int cache_kb);
    /*verilator no_inline_task*/
    return line_set(key_group(key), cache_kb, key_row(key), key_column(key));
  endfunction

  function automatic int clamp(input int value, input int lo, input int hi);
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  // floor division by a power of two for signed values
  function automatic int floor_shift(input int value, input int bits);
    return value >>> bits;
  endfunction

  function automatic int pitch_log2_of(input int width);
    int tiles;
    int bits;
    tiles = width / BLOCK_WIDTH;
    bits  = 0;
    while ((1 << bits) < tiles) bits++;
    return bits;
  endfunction

  // reference picture, a hash of position so that nothing has to be stored
  function automatic int unsigned mix(input int unsigned value);
    value ^= value >> 16;
    value *= 32'h7feb_352d;
    value ^= value >> 15;
    value *= 32'h846c_a68b;
    value ^= value >> 16;
    return value;
  endfunction

  function automatic logic [11:0] pixel(input int unsigned key, input int group, input int x,
                                        input int y);
    int unsigned value;
    value = mix(key + mix((unsigned'(group) << 26) | (unsigned'(y) << 13) | unsigned'(x)));
    return value[11:0];
  endfunction

  // column clamping that keeps the Cb/Cr parity
  function automatic int chroma_column(input int x, input int width);
    if (x < 0) return x & 1;
    if (x >= width) return width - 2 + (x & 1);
    return x;
  endfunction

  function automatic int sample_column(input int group, input int x, input int width);
    return (group == LUMA) ? clamp(x, 0, width - 1) : chroma_column(x, width);
  endfunction

  function automatic logic [REGION_BITS-1:0] expected_read(input frame_t frame, input int group,
                                                           input int x, input int y);
    /*verilator no_inline_task*/
    logic [REGION_BITS-1:0] data;
    for (int r = 0; r < REGION_HEIGHT; r++) begin
      for (int c = 0; c < REGION_WIDTH; c++) begin
        data[SAMPLE_BITS*(REGION_WIDTH*r+c)+:SAMPLE_BITS] = pixel(
            frame.key,
            group,
            sample_column(
                group, x + c, frame.width
            ),
            clamp(
                y + r, 0, frame.height - 1)
        );
      end
    end
    return data;
  endfunction

  // lines under a rectangle after clamping to the frame
  function automatic void rectangle_lines(input int group, input frame_t frame, input int x,
                                          input int y, input int width, input int height,
                                          ref int lines[$]);
    /*verilator no_inline_task*/
    int column_first;
    int column_last;
    int row_first;
    int row_last;
    lines.delete();
    column_first = clamp(x, 0, frame.width - 1) / BLOCK_WIDTH;
    column_last = clamp(x + width - 1, 0, frame.width - 1) / BLOCK_WIDTH;
    row_first = clamp(y, 0, frame.height - 1) / HALF_TILE_ROWS;
    row_last = clamp(y + height - 1, 0, frame.height - 1) / HALF_TILE_ROWS;
    for (int hr = row_first; hr <= row_last; hr++) begin
      for (int tc = column_first; tc <= column_last; tc++) lines.push_back(line_key(group, hr, tc));
    end
  endfunction

  function automatic void region_lines(input int group, input frame_t frame, input region_t region,
                                       ref int lines[$]);
    /*verilator no_inline_task*/
    rectangle_lines(group, frame, region.x, region.y, region.width, region.height, lines);
  endfunction

  function automatic void read_lines(input int group, input frame_t frame, input int x, input int y,
                                     ref int lines[$]);
    /*verilator no_inline_task*/
    rectangle_lines(group, frame, x, y, REGION_WIDTH, REGION_HEIGHT, lines);
  endfunction

  // memory layout of the reference tiles
  function automatic longint slot_address(input frame_t frame, input int group, input int tx,
                                          input int ty);
    return frame.base + (longint'(ty) << (9 + frame.pitch_log2)) + longint'(tx / TILE_PAGE_TILES) * TILE_PAGE_BYTES +
        longint'(group) * TILE_CHROMA_OFFSET + longint'(tx % TILE_PAGE_TILES) * TILE_PLANE_BYTES;
  endfunction

  function automatic longint frame_bytes(input frame_t frame);
    return longint'(frame.height / BLOCK_HEIGHT) << (9 + frame.pitch_log2);
  endfunction

  function automatic bit frame_holds(input frame_t frame, input longint addr);
    return addr >= frame.base && addr < frame.base + frame_bytes(frame);
  endfunction

  // The beat covers bytes 32 * beat to 32 * beat + 31 of the plane. Beats from 6 on lie in the
  // unwritten end of a page, and read as a pattern of the address.
  function automatic logic [AXI_DATA_BITS-1:0] slot_beat(
      input frame_t frame, input int group, input int tx, input int ty, input int beat);
    /*verilator no_inline_task*/
    logic [SLOT_BITS-1:0] slot;
    logic [AXI_DATA_BITS-1:0] data;
    if (beat >= TILE_BEATS) begin
      for (int word = 0; word < AXI_DATA_BITS / 32; word++) begin
        data[32*word+:32] = mix(frame.key ^ mix(unsigned'(tx * 4096 + ty) + word));
      end
      return data;
    end
    for (int r = 0; r < BLOCK_HEIGHT; r++) begin
      for (int c = 0; c < BLOCK_WIDTH; c++) begin
        slot[SAMPLE_BITS*(BLOCK_WIDTH*r+c)+:SAMPLE_BITS] =
            pixel(frame.key, group, BLOCK_WIDTH * tx + c, BLOCK_HEIGHT * ty + r);
      end
    end
    return slot[AXI_DATA_BITS*beat+:AXI_DATA_BITS];
  endfunction

  // where a read address lands: tile, plane and beat within the slot
  function automatic bit decode_address(input frame_t frame, input longint addr, output int group,
                                        output int tx, output int ty, output int beat);
    /*verilator no_inline_task*/
    longint offset;
    longint in_row;
    longint in_page;
    group = 0;
    tx = 0;
    ty = 0;
    beat = 0;
    if (!frame_holds(frame, addr)) return 1'b0;
    offset = addr - frame.base;
    ty = int'(offset >> (9 + frame.pitch_log2));
    in_row = offset & ((longint'(1) << (9 + frame.pitch_log2)) - 1);
    group = int'((in_row % TILE_PAGE_BYTES) / TILE_CHROMA_OFFSET);
    in_page = in_row % TILE_CHROMA_OFFSET;
    tx = int'(in_row / TILE_PAGE_BYTES) * TILE_PAGE_TILES;
    if (in_page < TILE_PAGE_TILES * TILE_PLANE_BYTES) begin
      tx += int'(in_page / TILE_PLANE_BYTES);
      beat = int'((in_page % TILE_PLANE_BYTES) / AXI_BEAT_BYTES);
    end else begin
      tx += TILE_PAGE_TILES - 1;
      beat = TILE_BEATS + int'((in_page - TILE_PAGE_TILES * TILE_PLANE_BYTES) / AXI_BEAT_BYTES);
    end
    return tx < frame.width / BLOCK_WIDTH && (in_row % AXI_BEAT_BYTES) == 0;
  endfunction

  // Read windows whose lines are all new and that put lines into target_set, until it holds
  // wanted lines. Returns how many it holds.
  function automatic int search_windows(input frame_t frame, input int cache_kb, input int group,
                                        input int target_set, input int wanted, input int hr_first,
                                        input bit check_counts, ref bit used[int],
                                        ref int counts[int], ref int xs[$], ref int ys[$]);
    /*verilator no_inline_task*/
    int ways;
    int have;
    ways = group_ways(group, cache_kb);
    have = counts.exists(target_set) ? counts[target_set] : 0;
    for (int hr = hr_first; hr < frame.height / HALF_TILE_ROWS - 1 && have < wanted; hr++) begin
      for (int tc = 0; tc < frame.width / BLOCK_WIDTH - 1 && have < wanted; tc++) begin
        int lines[$];
        int local_counts[int];
        bit fits;
        int gain;
        local_counts.delete();
        read_lines(group, frame, BLOCK_WIDTH * tc, HALF_TILE_ROWS * hr, lines);
        fits = 1'b1;
        gain = 0;
        foreach (lines[k]) begin
          int set;
          if (used.exists(lines[k])) fits = 1'b0;
          set = key_set(lines[k], cache_kb);
          local_counts[set] = (local_counts.exists(set) ? local_counts[set] : 0) + 1;
          if (set == target_set) gain++;
        end
        if (!fits || gain == 0 || have + gain > wanted) continue;
        if (check_counts) begin
          foreach (local_counts[set]) begin
            if ((counts.exists(set) ? counts[set] : 0) + local_counts[set] > ways) fits = 1'b0;
          end
          if (!fits) continue;
        end
        foreach (lines[k]) used[lines[k]] = 1'b1;
        foreach (local_counts[set]) begin
          counts[set] = (counts.exists(set) ? counts[set] : 0) + local_counts[set];
        end
        xs.push_back(BLOCK_WIDTH * tc);
        ys.push_back(HALF_TILE_ROWS * hr);
        have += gain;
      end
    end
    return have;
  endfunction

  localparam int STYLE_RANDOM = 0;
  localparam int STYLE_FULL_LOAD = 1;
  localparam int STYLE_ROTATION = 2;

  // width in blocks of a moving object in the full-load sequence
  localparam int OBJECT_COLUMNS = 12;

  function automatic region_t rect(input int x, input int y, input int width, input int height);
    /*verilator no_inline_task*/
    region_t region;
    region.x = x;
    region.y = y;
    region.width = width;
    region.height = height;
    return region;
  endfunction

  // the region of a read, used as a lookup that pins exactly the read's lines
  function automatic region_t window(input int x, input int y);
    return rect(x, y, REGION_WIDTH, REGION_HEIGHT);
  endfunction

  // Plans blocks as the matcher would send them. Class methods are not inlined, which keeps the
  // generated code and the build time small.
  class block_planner;
    int cache_kb;
    int next_id;
    cache_block blocks[$];
    int pass_percent = 3;
    int no_read_percent = 6;
    int fallback_percent = 12;
    int retire_hold_percent = 10;
    int reads_dropped = 0;

    function new(input int kb);
      cache_kb = kb;
    endfunction



    function bit clip(input region_t region, input int x_lo, input int x_hi, input int y_lo,
                      input int y_hi, output region_t clipped);
      int x1;
      int x2;
      int y1;
      int y2;
      x1 = (region.x > x_lo) ? region.x : x_lo;
      x2 = (region.x + region.width < x_hi) ? region.x + region.width : x_hi;
      y1 = (region.y > y_lo) ? region.y : y_lo;
      y2 = (region.y + region.height < y_hi) ? region.y + region.height : y_hi;
      clipped = rect(x1, y1, (x2 - x1 > 127) ? 127 : x2 - x1, (y2 - y1 > 31) ? 31 : y2 - y1);
      return x2 > x1 && y2 > y1;
    endfunction

    // Regions are kept inside the reach of vectors in range, which is the area over which the
    // associativity bound counts lines.
    function void add_luma_region(input cache_block block, input region_t region);
      region_t clipped;
      if (clip(region, block.x0 - 48, block.x0 + 68, block.y0 - 24, block.y0 + 34, clipped)) begin
        block.luma.push_back(clipped);
      end
    endfunction

    function void add_chroma_region(input cache_block block, input region_t region);
      region_t clipped;
      if (clip(region, block.x0 - 50, block.x0 + 68, block.y0 - 24, block.y0 + 34, clipped)) begin
        block.chroma.push_back(clipped);
      end
    endfunction

    function void add_read(input cache_block block, input int port, input int x, input int y);
      read_t entry;
      entry.port = port;
      entry.x = x;
      entry.y = y;
      block.reads.push_back(entry);
    endfunction

    function int clamp_x(input int vx);
      return clamp(vx, -MV_X_LIMIT, MV_X_LIMIT);
    endfunction

    function int clamp_y(input int vy);
      return clamp(vy, -MV_Y_LIMIT, MV_Y_LIMIT);
    endfunction

    // drop the regions that would put more lines of one block into a set than it has ways
    function void fit_ways(input cache_block block, input int group, input frame_t frame);
      int counts[int];
      bit lines_seen[int];
      region_t regions[$];
      region_t kept[$];
      regions = (group == LUMA) ? block.luma : block.chroma;
      foreach (regions[k]) begin
        int lines[$];
        int local_counts[int];
        bit fits;
        local_counts.delete();
        region_lines(group, frame, regions[k], lines);
        foreach (lines[j]) begin
          int set;
          if (lines_seen.exists(lines[j])) continue;
          set = key_set(lines[j], cache_kb);
          local_counts[set] = (local_counts.exists(set) ? local_counts[set] : 0) + 1;
        end
        fits = 1'b1;
        foreach (local_counts[set]) begin
          if ((counts.exists(
                  set
              ) ? counts[set] : 0) + local_counts[set] > group_ways(
                  group, cache_kb
              ))
            fits = 1'b0;
        end
        if (!fits) continue;
        foreach (local_counts[set]) begin
          counts[set] = (counts.exists(set) ? counts[set] : 0) + local_counts[set];
        end
        foreach (lines[j]) lines_seen[lines[j]] = 1'b1;
        kept.push_back(regions[k]);
      end
      if (group == LUMA) block.luma = kept;
      else block.chroma = kept;
    endfunction

    function bit read_inside(input cache_block block, input read_t entry, input frame_t frame);
      bit lines_of_block[int];
      int lines[$];
      int group;
      group = port_group(entry.port);
      if (group == LUMA) begin
        foreach (block.luma[k]) begin
          region_lines(LUMA, frame, block.luma[k], lines);
          foreach (lines[j]) lines_of_block[lines[j]] = 1'b1;
        end
      end else begin
        foreach (block.chroma[k]) begin
          region_lines(CHROMA, frame, block.chroma[k], lines);
          foreach (lines[j]) lines_of_block[lines[j]] = 1'b1;
        end
      end
      read_lines(group, frame, entry.x, entry.y, lines);
      foreach (lines[j]) if (!lines_of_block.exists(lines[j])) return 1'b0;
      return 1'b1;
    endfunction

    // Blocks in raster order over block rows row_first and on, with candidates from a pan, a
    // few moving objects, the previous row and random vectors, as the matcher would send them.
    function void plan_rows(input frame_t frame, input int frame_index, input int row_first,
                            input int rows, input int style);
      int columns;
      int pan_x;
      int pan_y;
      int object_x[4];
      int object_y[4];
      int object_column[4];
      int above_x[];
      int above_y[];
      columns = frame.width / BLOCK_WIDTH;
      above_x = new[columns];
      above_y = new[columns];
      pan_x   = random_range(-MV_X_LIMIT, MV_X_LIMIT);
      pan_y   = random_range(-MV_Y_LIMIT, MV_Y_LIMIT);
      if (style == STYLE_FULL_LOAD) begin
        pan_x = random_range(-16, 16);
        pan_y = random_range(-8, 8);
      end
      for (int k = 0; k < 4; k++) begin
        object_x[k] = random_range(-MV_X_LIMIT, MV_X_LIMIT);
        object_y[k] = random_range(-MV_Y_LIMIT, MV_Y_LIMIT);
        object_column[k] = random_range(0, columns - OBJECT_COLUMNS);
      end
      foreach (above_x[k]) begin
        above_x[k] = pan_x;
        above_y[k] = pan_y;
      end
      for (int by = row_first; by < row_first + rows; by++) begin
        for (int bx = 0; bx < columns; bx++) begin
          cache_block block;
          int candidate_x[$];
          int candidate_y[$];
          int best;
          int best_x;
          int best_y;
          int final_x;
          int final_y;
          int seam_x;
          int seam_y;
          bit fallback;
          bit no_reads;
          read_t kept[$];

          candidate_x.delete();
          candidate_y.delete();
          kept.delete();
          block = new();
          block.id = next_id++;
          block.frame = frame_index;
          block.x0 = BLOCK_WIDTH * bx;
          block.y0 = BLOCK_HEIGHT * by;
          block.hold = random_percent(retire_hold_percent) ? random_range(1, 40) : 0;
          blocks.push_back(block);
          if (style != STYLE_FULL_LOAD && random_percent(pass_percent)) begin
            block.luma_done   = 1'b1;
            block.chroma_done = 1'b1;
            continue;
          end
          fallback = random_percent(fallback_percent);
          no_reads = style != STYLE_FULL_LOAD && random_percent(no_read_percent);
          if (style == STYLE_ROTATION && by == row_first + rows - 1 && bx >= columns - 8) begin
            no_reads = 1'b1;
          end

          // candidates
          if (style == STYLE_FULL_LOAD) begin
            int motion_x;
            int motion_y;
            motion_x = pan_x;
            motion_y = pan_y;
            for (int k = 0; k < 4; k++) begin
              if (bx >= object_column[k] && bx < object_column[k] + OBJECT_COLUMNS) begin
                motion_x = object_x[k];
                motion_y = object_y[k];
              end
            end
            candidate_x.push_back(clamp_x(motion_x + random_range(-1, 1)));
            candidate_y.push_back(clamp_y(motion_y + random_range(-1, 1)));
            candidate_x.push_back(clamp_x(pan_x + random_range(-1, 1)));
            candidate_y.push_back(clamp_y(pan_y + random_range(-1, 1)));
            candidate_x.push_back(clamp_x(above_x[bx] + random_range(-1, 1)));
            candidate_y.push_back(clamp_y(above_y[bx] + random_range(-1, 1)));
            if (fallback) begin
              candidate_x.push_back(0);
              candidate_y.push_back(0);
            end
            best = 0;
          end else begin
            candidate_x.push_back(0);
            candidate_y.push_back(0);
            candidate_x.push_back(clamp_x(pan_x + random_range(-4, 4)));
            candidate_y.push_back(clamp_y(pan_y + random_range(-2, 2)));
            candidate_x.push_back(clamp_x(above_x[bx] + random_range(-3, 3)));
            candidate_y.push_back(clamp_y(above_y[bx] + random_range(-3, 3)));
            repeat (random_range(
                0, 2
            )) begin
              candidate_x.push_back(random_range(-MV_X_LIMIT, MV_X_LIMIT));
              candidate_y.push_back(random_range(-MV_Y_LIMIT, MV_Y_LIMIT));
            end
            best = random_range(0, candidate_x.size() - 1);
          end
          best_x  = candidate_x[best];
          best_y  = candidate_y[best];
          final_x = clamp_x(best_x + random_range(-3, 3));
          final_y = clamp_y(best_y + random_range(-3, 3));
          seam_x  = above_x[bx];
          seam_y  = above_y[bx];

          // luma footprint, with two pixels of refinement around each candidate
          foreach (candidate_x[k]) begin
            add_luma_region(block, rect(
                            block.x0 + floor_shift(
                                candidate_x[k], 1
                            ) - 2,
                            block.y0 + floor_shift(
                                candidate_y[k], 1
                            ) - 2,
                            24,
                            14
                            ));
          end
          add_luma_region(
              block, rect(
              block.x0 + floor_shift(seam_x, 1), block.y0 + floor_shift(seam_y, 1), 20, 5));

          // sad reads at every candidate and the refinement steps around the best one
          foreach (candidate_x[k]) begin
            for (int r = 0; r < 2; r++) begin
              add_read(block, PORT_MATCH, block.x0 + floor_shift(candidate_x[k], 1),
                       block.y0 + floor_shift(candidate_y[k], 1) + 5 * r);
            end
          end
          for (int step = 0; step < 6; step++) begin
            int vx;
            int vy;
            vx = best_x;
            vy = best_y;
            case (step)
              0: vx = best_x - 2;
              1: vx = best_x + 2;
              2: vy = best_y - 2;
              3: vy = best_y + 2;
              4: vx = final_x;
              default: begin
                vx = final_x;
                vy = final_y;
              end
            endcase
            vx = clamp_x(vx);
            vy = clamp_y(vy);
            for (int r = 0; r < 2; r++) begin
              add_read(block, PORT_MATCH, block.x0 + floor_shift(vx, 1), block.y0 + floor_shift(
                       vy, 1) + 5 * r);
            end
          end

          // mc reads at the final vector, the seam and, for a fallback block, the zero vector
          for (int r = 0; r < 2; r++) begin
            add_read(block, PORT_MC, block.x0 + floor_shift(final_x, 1), block.y0 + floor_shift(
                     final_y, 1) + 5 * r);
          end
          add_read(block, PORT_MC, block.x0 + floor_shift(seam_x, 1), block.y0 + floor_shift(
                   seam_y, 1));
          if (fallback) begin
            add_read(block, PORT_MC, block.x0, block.y0);
            add_read(block, PORT_MC, block.x0, block.y0 + 5);
          end

          // chroma at the decision
          add_chroma_region(
              block, rect(
              block.x0 + 2 * floor_shift(seam_x, 2) - 2, block.y0 + floor_shift(seam_y, 1), 22, 5));
          add_chroma_region(
              block, rect(
              block.x0 + 2 * floor_shift(final_x, 2) - 2, block.y0 + floor_shift(final_y, 1), 22, 10
              ));
          if (fallback) add_chroma_region(block, rect(block.x0 - 2, block.y0, 22, 10));
          for (int r = 0; r < 2; r++) begin
            add_read(block, PORT_CHROMA, block.x0 + 2 * floor_shift(final_x, 2),
                     block.y0 + floor_shift(final_y, 1) + 5 * r);
          end
          add_read(block, PORT_CHROMA, block.x0 + 2 * floor_shift(seam_x, 2),
                   block.y0 + floor_shift(seam_y, 1));
          if (fallback) begin
            add_read(block, PORT_CHROMA, block.x0, block.y0);
            add_read(block, PORT_CHROMA, block.x0, block.y0 + 5);
          end

          fit_ways(block, LUMA, frame);
          fit_ways(block, CHROMA, frame);
          foreach (block.reads[k]) begin
            if (read_inside(block, block.reads[k], frame)) kept.push_back(block.reads[k]);
            else reads_dropped++;
          end
          block.reads = kept;
          if (no_reads) block.reads.delete();
          above_x[bx] = final_x;
          above_y[bx] = final_y;
        end
      end
    endfunction
  endclass

endpackage
