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
  held_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  one_cycle_release_a :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 1));

  release_follows_a :
  assert property (@(posedge clk_i) rst_ni && $past(rst_ni, 1) |-> rst_no);

endmodule
