// Reset of the units under proof, released a step ahead of the harness reset.
module unit_reset (
    input  logic clk_i,
    input  logic rst_ni,  // harness reset, low in steps 0 and 1
    output logic unit_rst_no
);

  // Every unit holds its registers in reset for one edge after its own reset
  // rises, so the units see reset rise at step 1 and, like the harness, leave
  // it at step 2.
  logic first_q = 1'b1;  // formal start only
  logic released_q = 1'b0;  // formal start only

  always_ff @(posedge clk_i) begin
    first_q    <= 1'b0;
    released_q <= !first_q;
  end

  assign unit_rst_no = !first_q;

  always_comb begin
    assume (rst_ni == released_q);
  end

endmodule
