// Reservation traffic at K, the lines given back at D3 and the install's line check.
module cb_data_release
  import cb_pkg::*;
  import cb_data_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        advance_i,
    // Only the lines, MSHRs and decode fields of the ops are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                    k_i,
    input  cb_pipe_t                    d3_i,
    input  d3_flags_t                   d3_flags_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        hit_drops_i,
    input  logic                        sae_rptr_ok_i,
    input  logic                        maint_frees_i,
    input  logic      [MaxClusters-1:0] owned_i,
    input  pid_t      [MaxClusters-1:0] owner_i,
    input  logic      [MaxClusters-1:0] draining_i,
    input  line_idx_t                   k_inst_line_i,  // line of the install at K0
    input  pid_t                        k_inst_pid_i,
    input  mshr_id_t                    k_inst_mshr_i,
    output logic                        line_ok_o,
    // reservations
    output logic                        claim_o,
    output logic                        release_o,
    output mshr_id_t  [            1:0] held_mshr_o,
    output line_idx_t [            1:0] held_line_o,
    input  logic      [            1:0] held_i,
    output line_idx_t [            1:0] busy_line_o,
    input  logic      [            1:0] busy_i,
    input  logic                        fail_free_i,
    input  line_idx_t                   fail_line_i,
    // free lines
    output logic                        take_o,         // a victim alloc leaves K
    output logic      [            2:0] free_o,
    output line_idx_t [            2:0] free_line_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  typedef logic [ClusterW-1:0] cluster_t;

  // RESERVED LINES
  // The first free port serves an SAE victim, a line that maintenance
  // invalidates or the line of a refused hit, which never come from one op.
  line_idx_t d3_free_line;

  assign d3_free_line = (d3_flags_i.maint || d3_flags_i.hit_op) ? main_line(d3_i) : d3_i.sae_dline;
  assign claim_o = advance_i && is_act(k_i, ActAlloc);
  assign release_o = advance_i && k_i.valid && (k_i.op.kind == OpInstall) &&
                     (k_i.act == ActInstall || k_i.act == ActDrop);
  assign held_mshr_o = {k_i.op.mshr, k_inst_mshr_i};
  assign held_line_o = {k_i.op.dline, k_inst_line_i};
  assign busy_line_o = {d3_i.op.dline, d3_free_line};

  // A line taken in this same cycle by the alloc leaving K is no longer held.
  logic     inst_line_stolen;
  cluster_t inst_cluster;

  assign inst_cluster = cluster_of(k_inst_line_i);
  assign inst_line_stolen = is_act(
      k_i, ActAlloc
  ) && k_i.aline == k_inst_line_i && k_i.kmshr != k_inst_mshr_i;
  assign line_ok_o = owned_i[inst_cluster] && owner_i[inst_cluster] == k_inst_pid_i &&
                     !draining_i[inst_cluster] && held_i[0] && !inst_line_stolen;

  // FREE LINES
  // A dropped install whose line was still its own gives the line back, as
  // a draining cluster empties, unless a later claim holds it by D3.
  logic d1_drop_free_q;
  logic d2_drop_free_q;
  logic d3_drop_free_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      d1_drop_free_q <= 1'b0;
      d2_drop_free_q <= 1'b0;
      d3_drop_free_q <= 1'b0;
    end else if (advance_i) begin
      d1_drop_free_q <= drops(k_i) && held_i[1];
      d2_drop_free_q <= d1_drop_free_q;
      d3_drop_free_q <= d2_drop_free_q;
    end
  end

  assign take_o = advance_i && evicts(k_i);
  assign free_o[0] = advance_i &&
      ((d3_flags_i.frees && sae_rptr_ok_i) || maint_frees_i || hit_drops_i) && !busy_i[0];
  assign free_o[1] = advance_i && d3_drop_free_q && !busy_i[1];
  assign free_o[2] = fail_free_i;
  assign free_line_o = {fail_line_i, d3_i.op.dline, d3_free_line};

endmodule
