module tsh_cache_tags_formal
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter bit          CHROMA  = 1'b1,
    parameter int unsigned SETS    = 2,
    parameter int unsigned WAYS    = 16,
    parameter int unsigned HISTORY = 2,
    parameter int unsigned PROBES  = 4
) (
    input logic clk,
    input logic rst_n,

    input logic   invalidate,
    input count_t oldest_count,
    input logic   skip_all,
    input logic   forced_valid,
    input pin_t   forced_block,
    input reach_t reach,

    input logic                step_valid,
    input step_t               step,
    input pin_t                step_block,
    input logic                step_empty,
    input logic                step_last,
    input logic  [HISTORY-1:0] seen_valid,
    input box_t  [HISTORY-1:0] seen_box,

    input error_entry_t [ERROR_ENTRIES-1:0] error_entries,

    input logic grant,
    input logic mshr_one,
    input logic mshr_two,

    input logic       complete,
    input set_index_t complete_set,
    input way_index_t complete_way,
    input logic       complete_errored,

    input line_t [PROBES-1:0] probe_line
);

  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned WAY_BITS = $clog2(WAYS);
  localparam int unsigned ROWS = (!CHROMA || SET_BITS >= 4) ? 2 : 1;
  localparam int unsigned SLOTS = step_columns(CHROMA) * ROWS;

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;

  // reset in the first clock
  logic first;

  initial first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  logic                    step_take;
  logic                    done;
  logic                    abort;
  logic                    forced;
  pin_t                    forced_seen;
  logic                    busy;
  logic                    want;
  logic                    alloc;
  logic                    alloc_pair;
  line_t                   alloc_line;
  set_index_t              alloc_set;
  way_index_t              alloc_way;
  set_index_t              alloc_partner_set;
  way_index_t              alloc_partner_way;
  logic       [PROBES-1:0] probe_hit;
  way_index_t [PROBES-1:0] probe_way;
  logic       [PROBES-1:0] probe_pending;
  logic       [PROBES-1:0] probe_errored;

  tsh_cache_tags #(
      .CHROMA (CHROMA),
      .SETS   (SETS),
      .WAYS   (WAYS),
      .HISTORY(HISTORY),
      .PROBES (PROBES)
  ) u_tags (
      .clk              (clk),
      .rst_n            (rst_n),
      .invalidate       (invalidate),
      .oldest_count     (oldest_count),
      .skip_all         (skip_all),
      .forced_valid     (forced_valid),
      .forced_block     (forced_block),
      .reach            (reach),
      .step_valid       (step_valid),
      .step             (step),
      .step_block       (step_block),
      .step_empty       (step_empty),
      .step_last        (step_last),
      .seen_valid       (seen_valid),
      .seen_box         (seen_box),
      .step_take        (step_take),
      .done             (done),
      .abort            (abort),
      .forced           (forced),
      .forced_seen      (forced_seen),
      .busy             (busy),
      .error_entries    (error_entries),
      .want             (want),
      .grant            (grant),
      .mshr_one         (mshr_one),
      .mshr_two         (mshr_two),
      .alloc            (alloc),
      .alloc_pair       (alloc_pair),
      .alloc_line       (alloc_line),
      .alloc_set        (alloc_set),
      .alloc_way        (alloc_way),
      .alloc_partner_set(alloc_partner_set),
      .alloc_partner_way(alloc_partner_way),
      .complete         (complete),
      .complete_set     (complete_set),
      .complete_way     (complete_way),
      .complete_errored (complete_errored),
      .probe_line       (probe_line),
      .probe_hit        (probe_hit),
      .probe_way        (probe_way),
      .probe_pending    (probe_pending),
      .probe_errored    (probe_errored)
  );

  // lines allocated since the last rotation, and fills still owed to them
  logic [SETS-1:0][WAYS-1:0] allocated;
  logic [SETS-1:0][WAYS-1:0] owed;
  logic [SETS-1:0][WAYS-1:0] taken;
  logic [SETS-1:0][WAYS-1:0] landed;

  always_comb begin
    taken  = '0;
    landed = '0;
    if (alloc) taken[set_t'(alloc_set)][way_t'(alloc_way)] = 1'b1;
    if (alloc_pair) taken[set_t'(alloc_partner_set)][way_t'(alloc_partner_way)] = 1'b1;
    if (complete) landed[set_t'(complete_set)][way_t'(complete_way)] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      allocated <= '0;
      owed      <= '0;
    end else begin
      allocated <= allocated | taken;
      owed      <= (owed & ~landed) | taken;
    end
  end

  // the fill path completes only a line whose fill it was given
  always_comb begin
    if (rst_n) assume (!complete || owed[set_t'(complete_set)][way_t'(complete_way)]);
  end

  // the walker starts every step on an even column, and on an even row where
  // a step has two rows
  function automatic logic aligned(line_t base);
    return !base.tc[0] && (ROWS == 1 || !base.hr[0]);
  endfunction

  always_comb begin
    if (rst_n && step_valid) assume (aligned(step.base));
  end

  // clocks since a rotation with no step taken and no fill landed
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= invalidate || (settled && !step_valid && !complete);
    end
  end

  logic rotated;

  always_ff @(posedge clk) rotated <= rst_n && invalidate;

  // line state seen from the harness
  logic [SETS-1:0][WAYS-1:0] live;
  logic [SETS-1:0][WAYS-1:0] held;

  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar way = 0; way < WAYS; way++) begin : g_way
      assign live[set][way] = u_tags.state[set][way] != LINE_INVALID;
      assign held[set][way] = u_tags.pinned[set][way];
    end
  end

  // properties
  always_comb begin
    if (rst_n) begin
      rotation_clears_lines : assert (!rotated || (live == '0 && held == '0));
      nothing_after_rotation : assert (!settled || (live == '0 && held == '0));
      live_line_allocated : assert ((live & ~allocated) == '0);
      pinned_line_allocated : assert ((held & ~allocated) == '0);
    end
  end

  // Lemmas that make the properties inductive. They tie the lookup pipeline
  // to the lines allocated since the rotation.
  logic write_outside;
  logic hit_outside;

  always_comb begin
    write_outside = 1'b0;
    hit_outside   = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (u_tags.write_valid[k] && !allocated[u_tags.write_set[k]][u_tags.write_way[k]]) begin
        write_outside = 1'b1;
      end
      if (u_tags.decide_valid && u_tags.decide_hit[k] &&
          !allocated[u_tags.set_of_slot[k]][u_tags.decide_way[k]]) begin
        hit_outside = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      settled_pipeline_empty :
      assert (!settled || (!u_tags.decide_valid && u_tags.write_valid == '0));
      decide_aligned : assert (!u_tags.decide_valid || aligned(u_tags.decide_base));
      write_aligned : assert (u_tags.write_valid == '0 || aligned(u_tags.write_base));
      owed_allocated : assert ((owed & ~allocated) == '0);
      write_to_allocated : assert (!write_outside);
      hit_on_allocated : assert (!hit_outside);
    end
  end

  // a rotation that clears valid, pending and pinned lines
  logic any_valid;
  logic any_pending;

  always_comb begin
    any_valid   = 1'b0;
    any_pending = 1'b0;
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        if (u_tags.state[set][way] == LINE_VALID) any_valid = 1'b1;
        if (u_tags.state[set][way] == LINE_PENDING) any_pending = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      rotation_of_live_lines : cover (invalidate && any_valid && any_pending && held != '0);
    end
  end

endmodule
