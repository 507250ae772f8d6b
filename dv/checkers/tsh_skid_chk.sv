module tsh_skid_chk #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // input side
  input_held_until_ready :
  assert property (in_valid && !in_ready |=> in_valid && $stable(in_data))
  else $error("input dropped or changed before it was taken");

  // output side
  output_held_until_ready :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("output dropped or changed before it was taken");

  skid_only_behind_output :
  assert property (!in_ready |-> out_valid)
  else $error("second entry held while the output is empty");

  // reference of the two entries, so that every word leaves once and in order
  logic [WIDTH-1:0] model[2];
  logic [1:0] model_count;
  logic in_fire;
  logic out_fire;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
    end else begin
      case ({
        in_fire, out_fire
      })
        2'b10: begin
          model[model_count[0]] <= in_data;
          model_count <= model_count + 1'b1;
        end
        2'b01: begin
          model[0] <= model[1];
          model_count <= model_count - 1'b1;
        end
        2'b11: begin
          if (model_count == 2'd1) begin
            model[0] <= in_data;
          end else begin
            model[0] <= model[1];
            model[1] <= in_data;
          end
        end
        default: ;
      endcase
    end
  end

  entries_within_two :
  assert property (model_count <= 2'd2)
  else $error("more than two words held");

  valid_while_held :
  assert property (out_valid == (model_count != '0))
  else $error("out_valid %0b with %0d words held", out_valid, model_count);

  output_is_oldest :
  assert property (out_valid |-> out_data == model[0])
  else $error("output differs from the oldest word taken");

endmodule
