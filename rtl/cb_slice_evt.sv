// Events and status of one slice, gathered for the register block.
module cb_slice_evt
  import cb_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      hit_i,
    input  pid_t                                      hit_pid_i,
    input  logic                                      miss_i,
    input  pid_t                                      miss_pid_i,
    input  logic                                      wback_i,
    input  pid_t                                      wback_pid_i,
    input  logic             [NumParts-1:0]           stall_quota_i,
    input  logic             [NumParts-1:0]           stall_hazard_i,
    input  logic             [NumParts-1:0]           stall_token_i,
    input  logic             [NumParts-1:0]           stall_rand_i,
    input  logic                                      sae_i,
    input  logic                                      rekey_done_i,
    input  logic                                      tag_ecc_corr_i,
    input  logic                                      data_ecc_corr_i,
    input  logic                                      mshr_ecc_corr_i,
    input  logic                                      data_ecc_uncorr_i,
    input  logic                                      mshr_ecc_uncorr_i,
    input  logic             [         1:0]           mem_err_i,  // write, read
    input  cb_err_evt_t                               tag_err_i,
    input  cb_err_evt_t                               data_err_i,
    input  cb_err_evt_t                               mshr_err_i,
    input  logic                                      tag_init_done_i,
    input  logic                                      data_init_done_i,
    input  logic                                      rekey_busy_i,
    input  logic                                      maint_busy_i,
    input  logic                                      maint_wb_idle_i,
    input  logic             [NumParts-1:0][OccW-1:0] occ_i,
    output cb_slice_evt_t                             evt_o,
    output cb_slice_status_t                          status_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // EVENTS
  // Errors of one cycle are logged tag first, then data, then MSHR. The
  // partition-queue stalls are the crossbar's and are added at the top.
  always_comb begin
    evt_o              = '0;
    evt_o.hit          = hit_i;
    evt_o.hit_pid      = hit_pid_i;
    evt_o.miss         = miss_i;
    evt_o.miss_pid     = miss_pid_i;
    evt_o.wback        = wback_i;
    evt_o.wback_pid    = wback_pid_i;
    evt_o.stall_quota  = stall_quota_i;
    evt_o.stall_hazard = stall_hazard_i;
    evt_o.stall_token  = stall_token_i;
    evt_o.stall_rand   = stall_rand_i;
    evt_o.sae          = sae_i;
    evt_o.rekey_done   = rekey_done_i;
    evt_o.ecc_corr     = {2'b00, mshr_ecc_corr_i, data_ecc_corr_i, tag_ecc_corr_i};
    evt_o.ecc_uncorr   = tag_err_i.valid || data_ecc_uncorr_i || mshr_ecc_uncorr_i;
    evt_o.mem_err      = mem_err_i;
    evt_o.err          = tag_err_i.valid ? tag_err_i : (data_err_i.valid ? data_err_i : mshr_err_i);
  end

  // STATUS
  always_comb begin
    status_o            = '0;
    status_o.init_done  = tag_init_done_i && data_init_done_i;
    status_o.rekey_busy = rekey_busy_i;
    status_o.maint      = '{busy: maint_busy_i, wb_idle: maint_wb_idle_i};
    status_o.occ        = occ_i;
  end

  // ASSERTIONS
  one_error_source_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      evt_o.err.valid |-> tag_err_i.valid || data_err_i.valid || mshr_err_i.valid);

endmodule
