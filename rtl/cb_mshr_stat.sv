// Statistics, check-bit counts and error events of the MSHRs of one slice.
module cb_mshr_stat
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Entries = Cfg.NumMshr,
    localparam int unsigned IdxW = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // entries
    input  pid_t        [Entries-1:0]    pid_i,
    input  line_addr_t  [Entries-1:0]    line_i,
    input  mshr_kind_e  [Entries-1:0]    kind_i,
    input  line_idx_t   [Entries-1:0]    dline_i,
    input  mshr_vic_e   [Entries-1:0]    vic_i,
    input  line_addr_t  [Entries-1:0]    vic_line_i,
    input  logic        [Entries-1:0]    vic_poison_i,
    // lines leaving the buffers
    // Only the install's action, first cycle and data line are used.
    // verilator lint_off UNUSEDSIGNAL
    input  cb_pipe_t                     k_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         d1_first_i,
    input  line_words_t                  d1_bad_i,
    input  logic                         d1_corr_i,
    input  logic                         ans_bad_i,
    input  logic                         ans_corr_i,
    input  logic        [   IdxW-1:0]    ans_idx_i,
    input  logic                         wr_take_i,
    input  logic                         wr_victim_i,
    input  logic        [   IdxW-1:0]    wr_idx_i,
    input  logic                         mw_bad_i,
    input  logic                         mw_corr_i,
    // writeback buffer
    input  logic                         wb_wr_take_i,
    input  pid_t                         wb_wr_pid_i,
    input  logic                         wb_wr_maint_i,
    input  logic                         wb_poison_i,
    input  line_addr_t                   wb_b_line_i,
    input  logic                         wb_sent_corr_i,
    input  logic                         wb_sent_uncorr_i,
    // The low bits of a line go to the error log, and the read data is not used.
    // verilator lint_off UNUSEDSIGNAL
    input  line_addr_t                   wb_poison_line_i,
    input  line_addr_t                   wb_sent_line_i,
    input  cb_mem_rret_t                 mem_rret_i,
    // verilator lint_on UNUSEDSIGNAL
    // memory returns
    input  cb_mem_bret_t                 mem_bret_i,
    // outputs
    output logic                         wback_o,
    output pid_t                         wback_pid_o,
    output logic        [        1:0]    mem_err_o,  // write, read
    output logic                         ecc_corr_o,
    output logic                         ecc_uncorr_o,
    output cb_err_evt_t                  err_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // MEMORY RETURNS
  logic r_here;
  logic b_here;
  logic [IdxW-1:0] r_idx;
  logic [IdxW-1:0] b_idx;
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t b_line;  // low bits go to the error log
  line_addr_t [Entries-1:0] entry_b_line;  // the line each entry's B answers
  // verilator lint_on UNUSEDSIGNAL

  assign r_here = mem_rret_i.valid && (mem_rret_i.id < MemIdW'(Entries));
  assign b_here = mem_bret_i.valid && (mem_bret_i.id < MemIdW'(Entries));
  assign r_idx = IdxW'(mem_rret_i.id);
  assign b_idx = IdxW'(mem_bret_i.id);

  for (genvar i = 0; i < Entries; i++) begin : gen_b_line
    assign entry_b_line[i] = (vic_i[i] == VicWaitB) ? vic_line_i[i] : line_i[i];
  end

  assign b_line = b_here ? entry_b_line[b_idx] : wb_b_line_i;

  // CHECK BITS
  // Counted where a line leaves the buffers
  logic install_new;
  logic install_bad;
  logic sent_bad;

  assign install_new = k_i.valid && k_i.act == ActInstall && d1_first_i;
  assign install_bad = install_new && (|d1_bad_i);
  assign sent_bad = wr_take_i && ((wr_victim_i && vic_poison_i[wr_idx_i]) || mw_bad_i);
  assign ecc_corr_o = (install_new && d1_corr_i) || ans_corr_i || (wr_take_i && mw_corr_i) ||
      wb_sent_corr_i;
  assign ecc_uncorr_o = install_bad || ans_bad_i || (wr_take_i && mw_bad_i) || wb_sent_uncorr_i;

  // STATISTICS
  assign wback_o = (wr_take_i && wr_victim_i) || (wb_wr_take_i && wb_wr_maint_i);
  assign wback_pid_o = wb_wr_take_i ? wb_wr_pid_i : pid_i[wr_idx_i];
  assign mem_err_o = {mem_bret_i.valid && mem_bret_i.resp != RespOkay,
                      mem_rret_i.valid && mem_rret_i.resp != RespOkay};

  // ERROR EVENTS
  // The event leaves through a register, so the memory's answer does not run
  // through the entry select into the error log in the cycle it arrives.
  cb_err_evt_t err;

  always_comb begin
    err = '0;
    if (r_here && mem_rret_i.resp != RespOkay) begin
      err = '{valid: 1'b1, kind: ErrMemRead, where: line_i[r_idx][31:0]};
    end else if (mem_bret_i.valid && mem_bret_i.resp != RespOkay) begin
      err = '{valid: 1'b1, kind: ErrMemWrite, where: b_line[31:0]};
    end else if (wb_poison_i) begin
      err = '{valid: 1'b1, kind: ErrPoisonWb, where: wb_poison_line_i[31:0]};
    end else if (wb_sent_uncorr_i) begin
      err = '{valid: 1'b1, kind: ErrPoisonWb, where: wb_sent_line_i[31:0]};
    end else if (sent_bad) begin
      err = '{
          valid: 1'b1,
          kind: ErrPoisonWb,
          where: wr_victim_i ? vic_line_i[wr_idx_i][31:0] : line_i[wr_idx_i][31:0]
      };
    end else if (install_bad) begin
      err = '{valid: 1'b1, kind: ErrData, where: 32'(k_i.op.dline)};
    end else if (ans_bad_i) begin
      err = '{
          valid: 1'b1,
          kind: ErrData,
          where: (kind_i[ans_idx_i] == KindThru) ? '0 : 32'(dline_i[ans_idx_i])
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      err_o <= '0;
    end else begin
      err_o <= err;
    end
  end

endmodule
