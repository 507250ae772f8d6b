package tsh_search_pkg;

  import tsh_pkg::*;

  // where a block's search stands
  typedef enum logic [2:0] {
    SEARCH_IDLE,
    SEARCH_CANDIDATES,
    SEARCH_INTEGER,
    SEARCH_HORIZONTAL,
    SEARCH_VERTICAL,
    SEARCH_DONE
  } search_phase_e;

  // integer steps, negative first
  localparam int unsigned STEPS = 4;
  localparam int unsigned STEP_LEFT = 0;
  localparam int unsigned STEP_RIGHT = 1;
  localparam int unsigned STEP_UP = 2;
  localparam int unsigned STEP_DOWN = 3;

  typedef logic [$clog2(STEPS)-1:0] step_index_t;

  // half step axes
  localparam int unsigned AXES = 2;
  localparam int unsigned AXIS_X = 0;
  localparam int unsigned AXIS_Y = 1;

  // best integer step
  typedef enum logic [2:0] {
    AT_CENTER,
    AT_LEFT,
    AT_RIGHT,
    AT_UP,
    AT_DOWN
  } best_place_e;

  // datapath widths
  localparam int unsigned HALF_ROWS = BLOCK_HEIGHT / 2;
  localparam int unsigned HALF_PIXELS = BLOCK_WIDTH * HALF_ROWS;
  localparam int unsigned HALF_LUMA_BITS = HALF_PIXELS * SAMPLE_BITS;
  localparam int unsigned DISTANCE_BITS = MV_BITS + 1;
  localparam int unsigned LAMBDA_BITS = 8;
  localparam int unsigned PENALTY_BITS = LAMBDA_BITS + DISTANCE_BITS;

  typedef logic [CANDIDATE_BITS-1:0] list_index_t;
  typedef logic [MAX_CANDIDATES-1:0] list_mask_t;
  typedef logic [DISTANCE_BITS-1:0] distance_t;
  typedef logic [PENALTY_BITS-1:0] penalty_t;
  typedef logic [LAMBDA_BITS-1:0] lambda_t;
  typedef logic [COST_BITS:0] cost_sum_t;

  // evaluation step and entry
  typedef struct packed {
    search_phase_e phase;
    list_index_t   index;
  } eval_tag_t;

  // moved vector and range check
  typedef logic signed [MV_BITS:0] wide_component_t;

  localparam wide_component_t X_LIMIT = wide_component_t'(MV_X_LIMIT);
  localparam wide_component_t Y_LIMIT = wide_component_t'(MV_Y_LIMIT);
  localparam wide_component_t INTEGER_STEP = 2;
  localparam wide_component_t HALF_STEP = 1;

  typedef struct packed {
    logic in_range;
    mv_t  mv;
  } step_t;

  function automatic step_t step_from(input mv_t center, input wide_component_t dx,
                                      input wide_component_t dy);
    wide_component_t x;
    wide_component_t y;
    step_t result;
    x = wide_component_t'($signed(center.x)) + dx;
    y = wide_component_t'($signed(center.y)) + dy;
    result.in_range = x >= -X_LIMIT && x <= X_LIMIT && y >= -Y_LIMIT && y <= Y_LIMIT;
    result.mv.x = x[MV_BITS-1:0];
    result.mv.y = y[MV_BITS-1:0];
    return result;
  endfunction

  function automatic best_place_e place_of_step(input step_index_t index);
    best_place_e result;
    unique case (index)
      step_index_t'(STEP_LEFT): result = AT_LEFT;
      step_index_t'(STEP_RIGHT): result = AT_RIGHT;
      step_index_t'(STEP_UP): result = AT_UP;
      default: result = AT_DOWN;
    endcase
    return result;
  endfunction

  // both off-center slope tests reduce to L + R > 2K
  function automatic logic toward_minus(input best_place_e place, input int unsigned axis,
                                        input logic convex, input logic minus_lower);
    best_place_e minus_place;
    best_place_e plus_place;
    logic result;
    minus_place = (axis == AXIS_X) ? AT_LEFT : AT_UP;
    plus_place  = (axis == AXIS_X) ? AT_RIGHT : AT_DOWN;
    if (place == plus_place) begin
      result = convex;
    end else if (place == minus_place) begin
      result = !convex;
    end else begin
      result = minus_lower;
    end
    return result;
  endfunction

endpackage
