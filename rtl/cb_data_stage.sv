// Stage registers D1 to D3, the registered cluster map and the init walk of the data banks.
module cb_data_stage
  import cb_pkg::*;
  import cb_data_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned LineBits = $clog2(Cfg.LinesPerCluster)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           hold_back_i,
    output logic                           advance_o,    // the stages move at the next edge
    input  cb_pipe_t                       k_i,
    input  cb_part_cfg_t [   NumParts-1:0] part_cfg_i,
    output cb_pipe_t                       d1_o,
    output cb_pipe_t                       d2_o,
    output cb_pipe_t                       d3_o,
    output d3_flags_t                      d3_flags_o,
    output logic         [MaxClusters-1:0] owned_o,
    output pid_t         [MaxClusters-1:0] owner_o,
    output logic                           init_done_o,
    output logic         [   LineBits-1:0] walk_o        // line the init walk clears
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Clusters = Cfg.Clusters;
  localparam int unsigned Lines = Cfg.LinesPerCluster;

  // STAGES
  logic advance;

  assign advance   = !hold_back_i;
  assign advance_o = advance;

  cb_pipe_t d1_q;
  cb_pipe_t d2_q;
  cb_pipe_t d3_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      d1_q <= '0;
      d2_q <= '0;
      d3_q <= '0;
    end else if (advance) begin
      d1_q <= k_i;
      d2_q <= d1_q;
      d3_q <= d2_q;
    end
  end

  assign d1_o       = d1_q;
  assign d2_o       = d2_q;
  assign d3_o       = d3_q;
  assign d3_flags_o = decode_d3(d3_q);

  // CLUSTER MAP
  logic [MaxClusters-1:0] owned_q;
  pid_t [MaxClusters-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owned_q <= '0;
      owner_q <= '0;
    end else begin
      for (int unsigned c = 0; c < MaxClusters; c++) begin
        owned_q[c] <= 1'b0;
        owner_q[c] <= '0;
        for (int unsigned p = 0; p < NumParts; p++) begin
          if (part_cfg_i[p].clusters[c] && c < Clusters) begin
            owned_q[c] <= 1'b1;
            owner_q[c] <= pid_t'(p);
          end
        end
      end
    end
  end

  assign owned_o = owned_q;
  assign owner_o = owner_q;

  // INIT WALK
  logic                init_done_q;
  logic [LineBits-1:0] walk_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      walk_q      <= '0;
    end else if (!init_done_q) begin
      walk_q <= walk_q + 1'b1;
      if (walk_q == LineBits'(Lines - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;
  assign walk_o      = walk_q;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  no_op_during_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !init_done_q |-> !k_i.valid);
  // verilator lint_on SYNCASYNCNET

endmodule
