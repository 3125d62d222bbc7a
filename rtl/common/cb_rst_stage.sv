// One registered stage of an already synchronized reset.
module cb_rst_stage (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= 1'b1;
    end
  end

  assign rst_no = stage_q;

  // ASSERTIONS
  // Checked from the edge after, because a reset held low from time zero
  // gives the flop no reset edge and clears it only at the first clock edge.
  held_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |=> !rst_no);

  one_cycle_release_a :
  assert property (@(posedge clk_i) rst_ni && $past(rst_ni) |-> rst_no);

endmodule
