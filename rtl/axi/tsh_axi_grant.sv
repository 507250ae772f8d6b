module tsh_axi_grant
  import tsh_pkg::*;
#(
    parameter int unsigned WAIT_LIMIT = ARB_WAIT_LIMIT
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] pixel_request,
    input  logic [1:0] other_request,
    input  logic       pixel_enable,
    input  logic       other_enable,
    output logic [1:0] pixel_grant,
    output logic [1:0] other_grant
);

  localparam int unsigned WAIT_BITS = $clog2(WAIT_LIMIT + 1);
  localparam logic [WAIT_BITS-1:0] WAIT_FULL = WAIT_BITS'(WAIT_LIMIT);

  logic                 pixel_last;
  logic                 other_last;
  logic [WAIT_BITS-1:0] wait_count;
  logic                 pixel_valid;
  logic                 other_valid;
  logic                 other_turn;
  logic                 pixel_pick;
  logic                 other_pick;

  assign pixel_valid = pixel_enable && |pixel_request;
  assign other_valid = other_enable && |other_request;
  assign other_turn  = other_valid && (!pixel_valid || wait_count == WAIT_FULL);

  // alternate within a class
  assign pixel_pick  = (&pixel_request) ? !pixel_last : pixel_request[1];
  assign other_pick  = (&other_request) ? !other_last : other_request[1];

  always_comb begin
    pixel_grant = '0;
    other_grant = '0;
    if (other_turn) begin
      other_grant[other_pick] = 1'b1;
    end else if (pixel_valid) begin
      pixel_grant[pixel_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pixel_last <= 1'b0;
      other_last <= 1'b0;
      wait_count <= '0;
    end else begin
      if (other_turn) begin
        other_last <= other_pick;
        wait_count <= '0;
      end else if (pixel_valid) begin
        pixel_last <= pixel_pick;
        if (|other_request && wait_count != WAIT_FULL) begin
          wait_count <= wait_count + 1'b1;
        end
      end
    end
  end

endmodule
