// D2 selection and check of the bank reads, and the results held for D3.
module cb_data_read
  import cb_pkg::*;
  import cb_data_pkg::*;
#(
    parameter  cb_cfg_t     Cfg       = CbCfgFull,
    localparam int unsigned Clusters  = Cfg.Clusters,
    localparam int unsigned WordW     = DataW / WordsPerLine,
    localparam int unsigned WordCodeW = WordW + secded_check_width(WordW),
    localparam int unsigned LineCodeW = WordCodeW * WordsPerLine,
    localparam int unsigned RptrW     = $bits(cb_rptr_t),
    localparam int unsigned RptrCodeW = RptrW + secded_check_width(RptrW)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       advance_i,
    // Only the lines and decode fields of the ops are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                                   d2_i,
    input  cb_pipe_t                                   d3_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [    Clusters-1:0][LineCodeW-1:0] data_rdata_i,
    input  logic     [    Clusters-1:0][RptrCodeW-1:0] rptr_rdata_i,
    input  logic     [    Clusters-1:0]                rptr_read_i,        // D1 pointer reads by bank
    input  logic                                       write_data_i,       // D3 writes, forwarded
    input  logic                                       write_main_rptr_i,
    input  logic                                       write_sae_rptr_i,
    input  line_t                                      write_value_i,
    input  logic     [WordsPerLine-1:0]                poison_i,
    input  cb_rptr_t                                   main_rptr_i,
    output cb_rptr_t                                   d2_rptr_o,          // D2 pointer after check
    output logic                                       d2_rptr_bad_o,
    output line_t                                      d3_data_o,
    output logic     [WordsPerLine-1:0]                d3_bad_o,
    output logic                                       d3_data_corr_o,
    output cb_rptr_t                                   d3_rptr_o,
    output logic                                       d3_rptr_bad_o,
    output logic                                       d3_rptr_corr_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  typedef logic [ClusterW-1:0] cluster_t;

  // BANK SELECT
  // Banks that were not read feed zeros, which keeps their stale output out
  // of the decoders.
  cluster_t                  d2_cluster;
  line_idx_t                 d2_line;
  logic                      d2_reads_data;
  logic                      d2_reads_rptr;
  logic      [LineCodeW-1:0] d2_code;
  logic      [RptrCodeW-1:0] d2_rptr_code;

  assign d2_line       = read_line(d2_i);
  assign d2_cluster    = cluster_of(d2_line);
  assign d2_reads_data = reads_data(d2_i) && 32'(d2_cluster) < Clusters;
  assign d2_code       = d2_reads_data ? data_rdata_i[d2_cluster] : '0;

  // The pointer is selected by the one-hot bank reads of D1, registered with
  // the op, because the pointer check feeds the bank hold of the next cycle.
  logic [Clusters-1:0] rptr_bank_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rptr_bank_q <= '0;
    end else if (advance_i) begin
      rptr_bank_q <= rptr_read_i;
    end
  end

  always_comb begin
    d2_rptr_code = '0;
    for (int unsigned c = 0; c < Clusters; c++) begin
      d2_rptr_code |= rptr_bank_q[c] ? rptr_rdata_i[c] : '0;
    end
  end

  assign d2_reads_rptr = |rptr_bank_q;

  // CHECK AND FORWARD
  logic                        fwd_data;
  logic                        fwd_main_rptr;
  logic                        fwd_sae_rptr;
  line_t                       data_next;
  logic     [WordsPerLine-1:0] bad_next;
  logic                        data_corr_next;
  logic                        rptr_bad_next;
  logic                        rptr_corr_next;
  cb_rptr_t                    rptr_next;

  assign fwd_data      = write_data_i && main_line(d3_i) == d2_line;
  assign fwd_main_rptr = write_main_rptr_i && main_line(d3_i) == d2_line;
  assign fwd_sae_rptr  = write_sae_rptr_i && d3_i.sae_dline == d2_line;

  cb_data_check u_check (
      .data_code_i     (d2_code),
      .rptr_code_i     (d2_rptr_code),
      .reads_data_i    (d2_reads_data),
      .reads_rptr_i    (d2_reads_rptr),
      .fwd_data_i      (fwd_data),
      .fwd_value_i     (write_value_i),
      .fwd_poison_i    (poison_i),
      .fwd_rptr_i      (fwd_main_rptr || fwd_sae_rptr),
      .fwd_rptr_value_i(fwd_main_rptr ? main_rptr_i : '0),
      .data_o          (data_next),
      .bad_o           (bad_next),
      .data_corr_o     (data_corr_next),
      .rptr_o          (rptr_next),
      .rptr_bad_o      (rptr_bad_next),
      .rptr_corr_o     (rptr_corr_next)
  );

  assign d2_rptr_o     = rptr_next;
  assign d2_rptr_bad_o = rptr_bad_next;

  // D3 RESULTS
  line_t                       data_q;
  logic     [WordsPerLine-1:0] bad_q;
  logic                        data_corr_q;
  cb_rptr_t                    rptr_q;
  logic                        rptr_bad_q;
  logic                        rptr_corr_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      bad_q       <= '0;
      data_corr_q <= 1'b0;
      rptr_q      <= '0;
      rptr_bad_q  <= 1'b0;
      rptr_corr_q <= 1'b0;
    end else if (advance_i) begin
      bad_q       <= bad_next;
      data_corr_q <= data_corr_next;
      rptr_q      <= rptr_next;
      rptr_bad_q  <= rptr_bad_next;
      rptr_corr_q <= rptr_corr_next;
    end
  end

  // The line itself is not reset; the read flags qualify it.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      data_q <= data_next;
    end
  end

  assign d3_data_o      = data_q;
  assign d3_bad_o       = bad_q;
  assign d3_data_corr_o = data_corr_q;
  assign d3_rptr_o      = rptr_q;
  assign d3_rptr_bad_o  = rptr_bad_q;
  assign d3_rptr_corr_o = rptr_corr_q;

  // ASSERTIONS
  // verilator lint_off SYNCASYNCNET
  // The reset in disable iff looks like a synchronous use to the linter, so that warning is
  // off for the assertions only.
  for (genvar c = 0; c < Clusters; c++) begin : g_bank_check
    d2_rptr_bank_a :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        rptr_bank_q[c] == (reads_rptr(d2_i) && d2_cluster == cluster_t'(c)));
  end
  // verilator lint_on SYNCASYNCNET

endmodule
