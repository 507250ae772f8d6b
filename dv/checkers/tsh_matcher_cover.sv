module tsh_matcher_cover
  import tsh_pkg::*;
  import tsh_search_pkg::*;
#(
    parameter int unsigned SLOTS     = 2,
    parameter int unsigned SLOT_BITS = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           accept,
    input logic      [     SLOT_BITS-1:0] accept_slot,
    input logic      [MAX_CANDIDATES-1:0] accept_keep,
    input logic      [         SLOTS-1:0] finish,
    input logic      [         SLOTS-1:0] better,
    input logic                           result_valid,
    input logic      [     SLOT_BITS-1:0] result_slot,
    input eval_tag_t                      result_tag,
    input cost_t                          result_cost,
    input sad_t                           result_sad,
    input cost_t                          best_cost,
    input sad_t                           best_sad,
    input logic                           respond,
    input mv_t                            respond_mv
);

  localparam int unsigned ZERO = 0;
  localparam int unsigned TEMPORAL = 1;
  localparam int unsigned FIRST_PEAK = 2;
  localparam int unsigned SIDE_PEAK = FIRST_PEAK + PEAKS_PER_WINDOW;

  typedef logic [CANDIDATE_BITS-1:0] index_t;

  // best candidate of each slot when its candidate phase ends
  index_t best_index[SLOTS];
  logic [SLOTS-1:0] evaluated;
  logic [1:0] phases_done[SLOTS];
  logic [SLOTS-1:0] chosen;
  index_t chosen_index[SLOTS];
  logic [SLOTS-1:0] chose_zero;
  logic [SLOTS-1:0] chose_temporal;
  logic [SLOTS-1:0] chose_window_peak;
  logic [SLOTS-1:0] chose_neighbour_peak;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      chosen[s] = finish[s] && phases_done[s] == '0 && (evaluated[s] || better[s]);
      chosen_index[s] = better[s] ? result_tag.index : best_index[s];
      chose_zero[s] = chosen[s] && chosen_index[s] == index_t'(ZERO);
      chose_temporal[s] = chosen[s] && chosen_index[s] == index_t'(TEMPORAL);
      chose_window_peak[s] = chosen[s] && chosen_index[s] >= index_t'(FIRST_PEAK) &&
          chosen_index[s] < index_t'(SIDE_PEAK);
      chose_neighbour_peak[s] = chosen[s] && chosen_index[s] >= index_t'(SIDE_PEAK);
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || (accept && accept_slot == SLOT_BITS'(s))) begin
        evaluated[s]   <= 1'b0;
        phases_done[s] <= '0;
      end else begin
        if (finish[s] && phases_done[s] != '1) begin
          phases_done[s] <= phases_done[s] + 1'b1;
        end
        if (better[s] && result_tag.phase == SEARCH_CANDIDATES) begin
          evaluated[s]  <= 1'b1;
          best_index[s] <= result_tag.index;
        end
      end
    end
  end

  // candidate kinds chosen as the best
  best_zero :
  cover property (@(posedge clk) disable iff (!rst_n) |chose_zero);

  best_temporal :
  cover property (@(posedge clk) disable iff (!rst_n) |chose_temporal);

  best_window_peak :
  cover property (@(posedge clk) disable iff (!rst_n) |chose_window_peak);

  best_neighbour_peak :
  cover property (@(posedge clk) disable iff (!rst_n) |chose_neighbour_peak);

  eight_candidates :
  cover property (@(posedge clk) disable iff (!rst_n) accept && &accept_keep);

  // refinement steps
  half_step_horizontal :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && better[result_slot] && result_tag.phase == SEARCH_HORIZONTAL);

  half_step_vertical :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && better[result_slot] && result_tag.phase == SEARCH_VERTICAL);

  // The first result of a block meets the reset cost of all ones, so it is left out.
  penalty_changes_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
      result_valid && best_cost != '1 && ((result_cost < best_cost) != (result_sad < best_sad)));

  vector_at_range_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
      respond && (respond_mv.x == MV_BITS'(MV_X_LIMIT) || respond_mv.x == MV_BITS'(-MV_X_LIMIT)
      || respond_mv.y == MV_BITS'(MV_Y_LIMIT) || respond_mv.y == MV_BITS'(-MV_Y_LIMIT)));

endmodule
