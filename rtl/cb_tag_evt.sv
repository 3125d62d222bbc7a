// Tag events: SAEs, uncorrectable tags and corrections, from registers.
module cb_tag_evt
  import cb_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               hold_back_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only valid, kind and SAE flag are read.
    input  cb_pipe_t           t3_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic               t3_corr_i,
    input  logic               t3_err_i,
    input  logic        [31:0] t3_where_i,
    input  logic               reloc_sae_i,  // a relocation SAE leaves K
    input  logic               tinv_corr_i,
    output logic               sae_o,
    output cb_err_evt_t        err_o,
    output logic               ecc_corr_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // COUNTS
  // An uncorrectable entry met by an invalidation is answered with uncorr and
  // reported by the requester, so err_o carries one event per op.
  // Corrections met by invalidations are owed when a lookup correction takes
  // the cycle. An install's SAE counts as it leaves T3, a relocation's only
  // once K has kept it, and when both fall in one cycle the second is owed.
  logic t3_advance;
  logic install_sae;
  logic [2:0] corr_owed_q;
  logic [3:0] corr_total;
  logic corr_now;
  logic [1:0] sae_owed_q;
  logic [2:0] sae_total;
  logic sae_now;

  assign t3_advance = t3_i.valid && !hold_back_i;
  assign install_sae = t3_advance && t3_i.sae && t3_i.op.kind == OpInstall;
  assign sae_total = 3'(sae_owed_q) + 3'(install_sae) + 3'(reloc_sae_i);
  assign sae_now = sae_total != '0;
  assign corr_total = 4'(corr_owed_q) + 4'(t3_advance && t3_corr_i) + 4'(tinv_corr_i);
  assign corr_now = corr_total != '0;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      corr_owed_q <= '0;
      sae_owed_q  <= '0;
    end else begin
      corr_owed_q <= (corr_total > 4'd8) ? 3'd7 : 3'(corr_total - 4'(corr_now));
      sae_owed_q  <= (sae_total > 3'd4) ? 2'd3 : 2'(sae_total - 3'(sae_now));
    end
  end

  // OUTPUTS
  // The walker, the register block and the interrupt logic act on these, so
  // they leave from flops and never carry hold_back in the same cycle.
  logic sae_q;
  cb_err_evt_t err_q;
  logic ecc_corr_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sae_q      <= 1'b0;
      err_q      <= '0;
      ecc_corr_q <= 1'b0;
    end else begin
      sae_q      <= sae_now;
      err_q      <= '{valid: t3_advance && t3_err_i, kind: ErrTag, where: t3_where_i};
      ecc_corr_q <= corr_now;
    end
  end

  assign sae_o = sae_q;
  assign err_o = err_q;
  assign ecc_corr_o = ecc_corr_q;

  // ASSERTIONS
  known_events_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) !$isunknown(
      {sae_o, err_o.valid, ecc_corr_o}
  ));

endmodule
