// A free input of a proof that keeps the value the solver gave it at the first cycle.
module held_value #(
    parameter type T = logic
) (
    input logic clk_i,
    input T     value_i
);

  logic first_q = 1'b1;  // formal start only
  T     value_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    value_q <= value_i;
  end

  always_comb begin
    if (!first_q) assume (value_i == value_q);
  end

endmodule
