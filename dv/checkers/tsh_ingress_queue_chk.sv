module tsh_ingress_queue_chk
  import tsh_pkg::*;
#(
    parameter  int unsigned SAMPLE_DEPTH      = 128,
    localparam int unsigned SAMPLE_COUNT_BITS = $clog2(SAMPLE_DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              sample_push,
    input axi_data_t                         sample_data,
    input logic                              sample_pop,
    input axi_data_t                         sample_head,
    input logic                              sample_empty,
    input logic      [SAMPLE_COUNT_BITS-1:0] sample_count,
    input logic      [SAMPLE_COUNT_BITS-1:0] stored,
    input logic                              read_pending,
    input logic                              ram_read,
    input logic                              room,
    input logic                              start_room,
    input logic                              started,
    input logic                              started_slot,
    input logic                              started_end,
    input logic                              retire,
    input logic                              retired_slot,
    input logic                              retired_end,
    input logic                              slot_parity,
    input logic      [                  3:0] owed_0,
    input logic      [                  3:0] owed_1,
    input logic      [                  3:0] owed_ends
);

  localparam int unsigned MODEL_DEPTH = SAMPLE_DEPTH + 4;
  localparam int unsigned HOLD_EVENTS = 3;
  localparam int unsigned MODEL_COUNT_BITS = $clog2(MODEL_DEPTH + 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // occupancy
  count_within_depth :
  assert property (32'(sample_count) <= SAMPLE_DEPTH)
  else $error("%0d decimated luma beats queued, depth %0d", sample_count, SAMPLE_DEPTH);

  no_push_into_full_ram :
  assert property (sample_push |-> 32'(stored) < SAMPLE_DEPTH || ram_read)
  else $error("decimated luma beat pushed into a full sample RAM");

  no_read_of_empty_ram :
  assert property (ram_read |-> stored != '0)
  else $error("sample RAM read while empty");

  count_is_ram_and_stage :
  assert property (32'(sample_count) >= 32'(stored) + 32'(read_pending))
  else $error("sample count %0d below the %0d beats in the RAM", sample_count, stored);

  room_follows_count :
  assert property (##1 room == ($past(
      32'(sample_count)
  ) <= SAMPLE_DEPTH - 2 && 32'(owed_0) + 32'(owed_1) + 32'(owed_ends) < HOLD_EVENTS))
  else $error("room disagrees with the sample count or the owed events");

  // events owed to the correlation, counted again here
  logic [3:0] model_owed [2];
  logic [3:0] model_ends;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_owed[0] <= '0;
      model_owed[1] <= '0;
      model_ends <= '0;
    end else begin
      model_ends <= model_ends + 4'(started && started_end) - 4'(retire && retired_end);
      for (int s = 0; s < 2; s++) begin
        model_owed[s] <= model_owed[s] + 4'(started && !started_end && started_slot == 1'(s)) -
            4'(retire && !retired_end && retired_slot == 1'(s));
      end
    end
  end

  owed_matches_model :
  assert property (owed_0 == model_owed[0] && owed_1 == model_owed[1] && owed_ends == model_ends)
  else
    $error(
        "owed events %0d and %0d, counted %0d and %0d", owed_0, owed_1, model_owed[0], model_owed[1]
    );

  owed_within_bound :
  assert property (32'(owed_0) + 32'(owed_1) + 32'(owed_ends) <= HOLD_EVENTS + 1)
  else $error("%0d events owed to the correlation", 32'(owed_0) + 32'(owed_1) + 32'(owed_ends));

  retire_of_owed :
  assert property (retire |-> (retired_end ? owed_ends : retired_slot ? owed_1 : owed_0) != '0)
  else $error("retire for a slot that owes no event");

  start_room_follows_slot :
  assert property (start_room == ((slot_parity ? owed_1 : owed_0) == '0))
  else $error("start room disagrees with the owed events of the next slot");

  // reference queue, so that every beat leaves once and in order
  logic      [MODEL_COUNT_BITS-1:0] model_count;
  axi_data_t                        model_head;

  tsh_ref_queue #(
      .DEPTH(MODEL_DEPTH),
      .WIDTH(AXI_DATA_BITS)
  ) u_model (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sample_push),
      .push_data(sample_data),
      .pop      (sample_pop),
      .count    (model_count),
      .head     (model_head)
  );

  count_matches_model :
  assert property (32'(sample_count) == 32'(model_count))
  else $error("sample count %0d, %0d beats pushed and not popped", sample_count, model_count);

  pop_matches_model :
  assert property (sample_pop |-> !sample_empty && model_count != '0 && sample_head == model_head)
  else $error("decimated luma beat lost, repeated or reordered");

  // stall depth
  queue_half_full :
  cover property (32'(sample_count) > SAMPLE_DEPTH / 2);

  queue_at_room_limit :
  cover property (!room);

  events_at_hold :
  cover property (32'(owed_0) + 32'(owed_1) == HOLD_EVENTS);

  start_held_for_slot :
  cover property (!start_room);

endmodule
