module tsh_cache_tags_chk
  import tsh_pkg::*;
  import tsh_cache_pkg::*;
#(
    parameter  bit          CHROMA   = 1'b0,
    parameter  int unsigned SETS     = 32,
    parameter  int unsigned WAYS     = 16,
    parameter  int unsigned SLOTS    = 8,
    localparam int unsigned SET_BITS = $clog2(SETS),
    localparam int unsigned WAY_BITS = $clog2(WAYS),
    localparam int unsigned ROWS     = (!CHROMA || SET_BITS >= 4) ? 2 : 1
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic       invalidate,
    input logic       step_valid,
    input step_t      step,
    input logic       alloc,
    input logic       alloc_pair,
    input set_index_t alloc_set,
    input way_index_t alloc_way,
    input set_index_t alloc_partner_set,
    input way_index_t alloc_partner_way,
    input logic       complete,
    input set_index_t complete_set,
    input way_index_t complete_way,

    // tag entries and lookup pipeline
    input line_state_e [ SETS-1:0][    WAYS-1:0] state,
    input logic        [ SETS-1:0][    WAYS-1:0] pinned,
    input logic                                  decide_valid,
    input line_t                                 decide_base,
    input logic        [SLOTS-1:0]               decide_hit,
    input logic        [SLOTS-1:0][WAY_BITS-1:0] decide_way,
    input logic        [SLOTS-1:0][SET_BITS-1:0] decide_set,
    input logic        [SLOTS-1:0]               write_valid,
    input line_t                                 write_base,
    input logic        [SLOTS-1:0][SET_BITS-1:0] write_set,
    input logic        [SLOTS-1:0][WAY_BITS-1:0] write_way
);

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [WAY_BITS-1:0] way_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic aligned(line_t base);
    return !base.tc[0] && (ROWS == 1 || !base.hr[0]);
  endfunction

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

  // clocks since a rotation with no step taken and no fill landed
  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= invalidate || (settled && !step_valid && !complete);
    end
  end

  logic [SETS-1:0][WAYS-1:0] live;
  logic                      write_outside;
  logic                      hit_outside;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      for (int way = 0; way < WAYS; way++) begin
        live[set][way] = state[set][way] != LINE_INVALID;
      end
    end
    write_outside = 1'b0;
    hit_outside   = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (write_valid[k] && !allocated[write_set[k]][write_way[k]]) write_outside = 1'b1;
      if (decide_valid && decide_hit[k] && !allocated[decide_set[k]][decide_way[k]]) begin
        hit_outside = 1'b1;
      end
    end
  end

  // rules of the walker and the fill path
  step_aligned :
  assert property (step_valid |-> aligned(step.base))
  else $error("cache tags: step at column %0d row %0d is not aligned", step.base.tc, step.base.hr);

  completion_owed :
  assert property (complete |-> owed[set_t'(complete_set)][way_t'(complete_way)])
  else
    $error(
        "cache tags: completion of set %0d way %0d, which has no fill in flight",
        complete_set,
        complete_way
    );

  // no line survives rotation
  rotation_clears_lines :
  assert property (invalidate |=> live == '0 && pinned == '0)
  else $error("cache tags: a line is valid, pending or pinned after the rotation");

  nothing_after_rotation :
  assert property (settled |-> live == '0 && pinned == '0)
  else $error("cache tags: a line became live after the rotation without a lookup or fill");

  live_line_allocated :
  assert property ((live & ~allocated) == '0)
  else $error("cache tags: a valid or pending line was not allocated since the rotation");

  pinned_line_allocated :
  assert property ((pinned & ~allocated) == '0)
  else $error("cache tags: a pinned line was not allocated since the rotation");

  // pipeline invariants behind the proof
  settled_pipeline_empty :
  assert property (settled |-> !decide_valid && write_valid == '0)
  else $error("cache tags: a lookup is in the pipeline right after the rotation");

  owed_allocated :
  assert property ((owed & ~allocated) == '0)
  else $error("cache tags: a fill is owed to a line not allocated since the rotation");

  decide_aligned :
  assert property (decide_valid |-> aligned(decide_base))
  else $error("cache tags: the decide stage holds an unaligned step");

  write_aligned :
  assert property (write_valid != '0 |-> aligned(write_base))
  else $error("cache tags: the tag write stage holds an unaligned step");

  write_to_allocated :
  assert property (!write_outside)
  else $error("cache tags: a tag write lands on a line not allocated since the rotation");

  hit_on_allocated :
  assert property (!hit_outside)
  else $error("cache tags: a hit names a line not allocated since the rotation");

endmodule
