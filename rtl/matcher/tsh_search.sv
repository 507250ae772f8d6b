module tsh_search
  import tsh_pkg::*;
  import tsh_search_pkg::*;
#(
    parameter int unsigned SLOTS       = 2,
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    tsh_search_if.engine search,
    tsh_cache_read_if.client read
);

  localparam int unsigned SLOT_BITS = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned OUTSTANDING_BITS = $clog2(MAX_CANDIDATES + 1);
  localparam int unsigned EVALUATION_BITS = $clog2(MAX_EVALUATIONS + 1);
  localparam int unsigned QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [OUTSTANDING_BITS-1:0] outstanding_t;
  typedef logic [EVALUATION_BITS-1:0] evaluations_t;

  localparam slot_t LAST_SLOT = slot_t'(SLOTS - 1);

  typedef struct packed {
    search_phase_e phase;
    list_mask_t    pending;
    outstanding_t  outstanding;
  } slot_control_t;

  typedef struct packed {
    block_seq_t               seq;
    coord_t                   x;
    coord_t                   y;
    lambda_t                  lambda;
    mv_t                      predictor;
    mv_t [MAX_CANDIDATES-1:0] list;
    mv_t                      best;
    cost_t                    best_cost;
    sad_t                     best_sad;
    sad_t                     zero_sad;
    logic                     zero_sad_valid;
    cost_t                    center_cost;
    cost_t [STEPS-1:0]        step_cost;
    sad_t                     center_sad;
    cost_t                    step_min;
    sad_t                     step_min_sad;
    sad_t                     step_max_sad;
    sad_t                     integer_sad;
    logic                     half_moved;
    best_place_e              place;
    logic                     error;
    evaluations_t             evaluations;
  } slot_data_t;

  // evaluation waiting for its reads
  typedef struct packed {
    slot_t     slot;
    mv_t       mv;
    eval_tag_t tag;
  } queue_entry_t;

  slot_control_t control     [SLOTS];
  slot_data_t    data        [SLOTS];
  block_luma_t   luma        [SLOTS];
  lambda_t       lambda      [SLOTS];
  mv_t           predictor   [SLOTS];
  slot_t         alloc_slot;
  slot_t         retire_slot;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      lambda[s]    = data[s].lambda;
      predictor[s] = data[s].predictor;
    end
  end

  // requests and results
  logic accept;
  logic respond;

  assign search.req_ready = control[alloc_slot].phase == SEARCH_IDLE;
  assign accept = search.req_valid && search.req_ready;

  assign search.rsp_valid = control[retire_slot].phase == SEARCH_DONE;
  assign search.rsp_seq = data[retire_slot].seq;
  assign search.rsp_mv = data[retire_slot].best;
  assign search.rsp_cost = data[retire_slot].best_cost;
  assign search.rsp_sad = data[retire_slot].best_sad;
  assign search.rsp_reference = data[retire_slot].half_moved ? data[retire_slot].integer_sad :
      (data[retire_slot].center_cost > data[retire_slot].step_min) ?
      data[retire_slot].center_sad : data[retire_slot].step_min_sad;
  assign search.rsp_step_sad = data[retire_slot].step_max_sad;
  assign search.rsp_zero_sad = (data[retire_slot].best == '0) ? data[retire_slot].best_sad :
      data[retire_slot].zero_sad;
  assign search.rsp_zero_valid = data[retire_slot].best == '0 || data[retire_slot].zero_sad_valid;
  assign search.rsp_error = data[retire_slot].error;
  assign search.rsp_evaluations = data[retire_slot].evaluations;
  assign respond = search.rsp_valid && search.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_slot  <= '0;
      retire_slot <= '0;
    end else begin
      if (accept) begin
        alloc_slot <= (alloc_slot == LAST_SLOT) ? '0 : alloc_slot + 1'b1;
      end
      if (respond) begin
        retire_slot <= (retire_slot == LAST_SLOT) ? '0 : retire_slot + 1'b1;
      end
    end
  end

  // next evaluation of each slot
  logic        [SLOTS-1:0] offer_valid;
  list_index_t             offer_index [SLOTS];
  mv_t                     offer_mv    [SLOTS];
  coord_t                  offer_x     [SLOTS];
  coord_t                  offer_y     [SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      offer_valid[s] = |control[s].pending;
      offer_index[s] = '0;
      for (int k = MAX_CANDIDATES - 1; k >= 0; k--) begin
        if (control[s].pending[k]) begin
          offer_index[s] = list_index_t'(k);
        end
      end
      offer_mv[s] = data[s].list[offer_index[s]];
      offer_x[s]  = data[s].x + (coord_t'($signed(offer_mv[s].x)) >>> 1);
      offer_y[s]  = data[s].y + (coord_t'($signed(offer_mv[s].y)) >>> 1);
    end
  end

  // oldest block first
  logic  issue_valid;
  slot_t issue_slot;

  always_comb begin
    issue_valid = 1'b0;
    issue_slot  = retire_slot;
    for (int k = 0; k < SLOTS; k++) begin
      int s;
      s = int'(retire_slot) + k;
      if (s >= SLOTS) begin
        s = s - SLOTS;
      end
      if (!issue_valid && offer_valid[s]) begin
        issue_valid = 1'b1;
        issue_slot  = slot_t'(s);
      end
    end
  end

  // both reads of an evaluation go back to back, so one toggle tells the responses apart
  logic                                read_second;
  logic                                port_free;
  logic                                second_go;
  logic                                load;
  logic                                queue_full;
  // only full flag used
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                queue_empty;
  logic         [QUEUE_COUNT_BITS-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  queue_entry_t                        queue_push;
  queue_entry_t                        queue_head;
  logic                                response_second;
  logic                                queue_pop;

  assign second_go = read.req_valid && read.req_ready && !read_second;
  assign port_free = !read.req_valid || (read.req_ready && read_second);
  assign load = port_free && issue_valid && !queue_full;

  assign queue_push = '{
          slot: issue_slot,
          mv: offer_mv[issue_slot],
          tag: '{phase: control[issue_slot].phase, index: offer_index[issue_slot]}
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read.req_valid <= 1'b0;
      read_second    <= 1'b0;
    end else if (second_go) begin
      read_second <= 1'b1;
    end else if (port_free) begin
      read.req_valid <= load;
      read_second    <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (second_go) begin
      read.req_y <= read.req_y + coord_t'(REGION_HEIGHT);
    end else if (load) begin
      read.req_seq <= data[issue_slot].seq;
      read.req_x   <= offer_x[issue_slot];
      read.req_y   <= offer_y[issue_slot];
    end
  end

  assign queue_pop = read.rsp_valid && response_second;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_second <= 1'b0;
    end else if (read.rsp_valid) begin
      response_second <= !response_second;
    end
  end

  tsh_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(queue_entry_t))
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (load),
      .push_data(queue_push),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // sad datapath
  logic      result_valid;
  slot_t     result_slot;
  mv_t       result_mv;
  eval_tag_t result_tag;
  sad_t      result_sad;
  cost_t     result_cost;
  logic      result_error;

  tsh_search_sad #(
      .SLOTS(SLOTS)
  ) u_sad (
      .clk          (clk),
      .rst_n        (rst_n),
      .sample_valid (read.rsp_valid),
      .sample_second(response_second),
      .sample_data  (read.rsp_data),
      .sample_error (read.rsp_error),
      .sample_slot  (queue_head.slot),
      .sample_mv    (queue_head.mv),
      .sample_tag   (queue_head.tag),
      .luma         (luma),
      .lambda       (lambda),
      .predictor    (predictor),
      .result_valid (result_valid),
      .result_slot  (result_slot),
      .result_mv    (result_mv),
      .result_tag   (result_tag),
      .result_sad   (result_sad),
      .result_cost  (result_cost),
      .result_error (result_error)
  );

  // decisions
  logic         [SLOTS-1:0] result_here;
  logic         [SLOTS-1:0] better;
  logic         [SLOTS-1:0] finish;
  mv_t                      next_best       [SLOTS];
  outstanding_t             next_outstanding[SLOTS];
  list_mask_t               next_pending    [SLOTS];
  step_t        [STEPS-1:0] integer_steps   [SLOTS];
  step_t                    half_step       [SLOTS];
  logic         [ AXES-1:0] convex          [SLOTS];
  logic         [ AXES-1:0] minus_lower     [SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic load_here;
      load_here = load && issue_slot == slot_t'(s);
      result_here[s] = result_valid && result_slot == slot_t'(s);
      better[s] = result_here[s] && result_cost < data[s].best_cost;
      next_best[s] = better[s] ? result_mv : data[s].best;

      next_outstanding[s] = control[s].outstanding + outstanding_t'(load_here) -
          outstanding_t'(result_here[s]);
      next_pending[s] = control[s].pending;
      if (load_here) begin
        next_pending[s][offer_index[s]] = 1'b0;
      end
      finish[s] = control[s].phase inside {SEARCH_CANDIDATES, SEARCH_INTEGER,
          SEARCH_HORIZONTAL, SEARCH_VERTICAL} && control[s].pending == '0 &&
          next_outstanding[s] == '0;

      integer_steps[s][STEP_LEFT] = step_from(next_best[s], -INTEGER_STEP, 0);
      integer_steps[s][STEP_RIGHT] = step_from(next_best[s], INTEGER_STEP, 0);
      integer_steps[s][STEP_UP] = step_from(next_best[s], 0, -INTEGER_STEP);
      integer_steps[s][STEP_DOWN] = step_from(next_best[s], 0, INTEGER_STEP);
    end
  end

  // cost shape around c, with the flags written beside the cost because a skipped horizontal
  // half step ends its phase in the next clock
  step_index_t result_step;
  logic        result_axis;
  logic        result_positive;
  cost_t       partner_cost;
  cost_t       minus_cost;
  cost_t       plus_cost;
  logic        shape_convex;
  logic        shape_minus_lower;

  assign result_step = result_tag.index[1:0];
  assign result_axis = result_step[1];
  assign result_positive = result_step[0];
  assign partner_cost = data[result_slot].step_cost[{result_axis, !result_positive}];
  assign minus_cost = result_positive ? partner_cost : result_cost;
  assign plus_cost = result_positive ? result_cost : partner_cost;
  assign shape_convex = cost_sum_t'(minus_cost) + cost_sum_t'(plus_cost) >
      {data[result_slot].center_cost, 1'b0};
  assign shape_minus_lower = minus_cost < plus_cost;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (result_here[s] && result_tag.phase == SEARCH_INTEGER) begin
        convex[s][result_axis]      <= shape_convex;
        minus_lower[s][result_axis] <= shape_minus_lower;
      end
    end
  end

  // half step, formed from both vectors to keep the direction logic off the cost compare
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      int unsigned axis;
      best_place_e taken_place;
      logic kept_minus;
      logic taken_minus;
      wide_component_t kept_offset;
      wide_component_t taken_offset;
      step_t kept_step;
      step_t taken_step;

      axis = (control[s].phase == SEARCH_INTEGER) ? AXIS_X : AXIS_Y;
      taken_place = (result_tag.phase == SEARCH_INTEGER) ? place_of_step(result_step) :
          data[s].place;
      kept_minus = toward_minus(data[s].place, axis, convex[s][axis], minus_lower[s][axis]);
      taken_minus = toward_minus(taken_place, axis, convex[s][axis], minus_lower[s][axis]);
      kept_offset = kept_minus ? -HALF_STEP : HALF_STEP;
      taken_offset = taken_minus ? -HALF_STEP : HALF_STEP;

      if (axis == AXIS_X) begin
        kept_step  = step_from(data[s].best, kept_offset, 0);
        taken_step = step_from(result_mv, taken_offset, 0);
      end else begin
        kept_step  = step_from(data[s].best, 0, kept_offset);
        taken_step = step_from(result_mv, 0, taken_offset);
      end
      half_step[s] = better[s] ? taken_step : kept_step;
    end
  end

  // slot control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        control[s] <= '{phase: SEARCH_IDLE, pending: '0, outstanding: '0};
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        control[s].pending     <= next_pending[s];
        control[s].outstanding <= next_outstanding[s];
        if (accept && alloc_slot == slot_t'(s)) begin
          control[s].phase   <= SEARCH_CANDIDATES;
          control[s].pending <= search.req_keep;
        end else if (respond && retire_slot == slot_t'(s)) begin
          control[s].phase <= SEARCH_IDLE;
        end else if (finish[s]) begin
          unique case (control[s].phase)
            SEARCH_CANDIDATES: begin
              control[s].phase <= SEARCH_INTEGER;
              for (int k = 0; k < STEPS; k++) begin
                control[s].pending[k] <= integer_steps[s][k].in_range;
              end
            end
            SEARCH_INTEGER: begin
              control[s].phase <= SEARCH_HORIZONTAL;
              control[s].pending[0] <= half_step[s].in_range;
            end
            SEARCH_HORIZONTAL: begin
              control[s].phase <= SEARCH_VERTICAL;
              control[s].pending[0] <= half_step[s].in_range;
            end
            default: control[s].phase <= SEARCH_DONE;
          endcase
        end
      end
    end
  end

  // slot data
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (accept && alloc_slot == slot_t'(s)) begin
        luma[s]                <= search.req_luma;
        data[s].seq            <= search.req_seq;
        data[s].x              <= search.req_x;
        data[s].y              <= search.req_y;
        data[s].lambda         <= search.req_lambda;
        data[s].predictor      <= search.req_predictor;
        data[s].list           <= search.req_candidates;
        data[s].best           <= '0;
        data[s].best_cost      <= '1;
        data[s].best_sad       <= '0;
        data[s].zero_sad       <= '0;
        data[s].zero_sad_valid <= 1'b0;
        data[s].half_moved     <= 1'b0;
        data[s].error          <= 1'b0;
        data[s].evaluations    <= '0;
      end else begin
        if (load && issue_slot == slot_t'(s)) begin
          data[s].evaluations <= data[s].evaluations + 1'b1;
        end

        if (result_here[s]) begin
          data[s].error <= data[s].error || result_error;
          if (better[s]) begin
            data[s].best      <= result_mv;
            data[s].best_cost <= result_cost;
            data[s].best_sad  <= result_sad;
          end
          if (result_tag.phase == SEARCH_CANDIDATES && result_mv == '0) begin
            data[s].zero_sad <= result_sad;
            data[s].zero_sad_valid <= 1'b1;
          end
          if (better[s] && result_tag.phase inside {SEARCH_HORIZONTAL, SEARCH_VERTICAL}) begin
            data[s].half_moved <= 1'b1;
          end
          if (result_tag.phase == SEARCH_INTEGER) begin
            data[s].step_cost[result_step] <= result_cost;
            if (result_cost < data[s].step_min) begin
              data[s].step_min     <= result_cost;
              data[s].step_min_sad <= result_sad;
            end
            if (result_sad > data[s].step_max_sad) begin
              data[s].step_max_sad <= result_sad;
            end
            if (better[s]) begin
              data[s].place <= place_of_step(result_step);
            end
          end
        end

        // a skipped integer step keeps the cost 2^20 - 1, above any evaluation
        if (finish[s]) begin
          if (control[s].phase == SEARCH_CANDIDATES) begin
            data[s].center_cost  <= better[s] ? result_cost : data[s].best_cost;
            data[s].center_sad   <= better[s] ? result_sad : data[s].best_sad;
            data[s].step_cost    <= '1;
            data[s].step_min     <= '1;
            data[s].step_max_sad <= '0;
            data[s].place        <= AT_CENTER;
            for (int k = 0; k < STEPS; k++) begin
              data[s].list[k] <= integer_steps[s][k].mv;
            end
          end else begin
            data[s].list[0] <= half_step[s].mv;
          end
          if (control[s].phase == SEARCH_INTEGER) begin
            data[s].integer_sad <= better[s] ? result_sad : data[s].best_sad;
          end
        end
      end
    end
  end

endmodule
