// Stages T1 and T2 of the tag pipeline: bank read data into corrected entries.
module cb_tag_decode
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays,
    localparam int unsigned Banks = Cfg.TagBanks,
    localparam int unsigned Groups = 2,
    localparam int unsigned CodeWidth = $bits(
        cb_tag_entry_t
    ) + secded_check_width(
        $bits(cb_tag_entry_t)
    )
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic                                                                hold_back_i,
    input  cb_pipe_t                                                            head_i,
    input  set_t          [NumSkews-1:0]                                        head_set_i,
    input  logic                                                                go_i,
    input  logic                                                                read_i,
    input  logic                                                                early_read_i,
    input  logic          [  Groups-1:0][NumSkews-1:0]                          probe_en_i,
    input  set_t          [  Groups-1:0][NumSkews-1:0]                          probe_set_i,
    input  logic                                                                split_i,
    input  logic          [NumSkews-1:0][   Banks-1:0][Ways-1:0][CodeWidth-1:0] rdata_i,
    output cb_pipe_t                                                            t1_o,
    output cb_pipe_t                                                            t2_o,
    output logic                                                                t2_read_o,
    output cb_tag_entry_t [  Groups-1:0][NumSkews-1:0][Ways-1:0]                t2_entry_o,
    output logic          [  Groups-1:0][NumSkews-1:0][Ways-1:0]                t2_uncorr_o,
    output set_t          [  Groups-1:0][NumSkews-1:0]                          t2_set_o,
    output logic                                                                t2_corr_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned EntryWidth = $bits(cb_tag_entry_t);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned GroupOld = 0;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [BankWidth-1:0] bank_of(set_t set);
    return set[BankWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // T1
  cb_pipe_t t1_q;
  logic t1_read_q;
  logic [Groups-1:0][NumSkews-1:0] t1_en_q;
  set_t [Groups-1:0][NumSkews-1:0] t1_set_q;
  logic t1_split_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t1_q       <= '0;
      t1_read_q  <= 1'b0;
      t1_en_q    <= '0;
      t1_set_q   <= '0;
      t1_split_q <= 1'b0;
    end else if (!hold_back_i) begin
      t1_q       <= head_i;
      t1_q.valid <= go_i;
      t1_q.idx   <= head_set_i;
      t1_read_q  <= read_i;
      t1_en_q    <= read_i ? probe_en_i : '0;
      t1_set_q   <= probe_set_i;
      t1_split_q <= split_i;
    end
  end

  assign t1_o = t1_q;

  // Old-set codes of a split read, taken in the cycle after their read
  // The banks of the early read are kept in a register, so the capture does
  // not wait for the head's select and sets.
  logic pre_fresh_q;
  logic [NumSkews-1:0][BankWidth-1:0] pre_bank_q;
  logic [NumSkews-1:0][Ways-1:0][CodeWidth-1:0] pre_code_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pre_fresh_q <= 1'b0;
      pre_bank_q  <= '0;
    end else begin
      pre_fresh_q <= early_read_i;
      if (early_read_i) begin
        for (int unsigned skew = 0; skew < NumSkews; skew++) begin
          pre_bank_q[skew] <= bank_of(probe_set_i[GroupOld][skew]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pre_fresh_q) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        pre_code_q[skew] <= rdata_i[skew][pre_bank_q[skew]];
      end
    end
  end

  // DECODE
  // The RAM outputs are fresh only in the first cycle of T1. An invalidation
  // may read a bank while T1 is frozen, so the decoded sets are saved in that
  // first cycle and used until T1 advances.
  logic t1_fresh_q;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0][CodeWidth-1:0] t1_code;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_live_entry;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_live_corr;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_live_uncorr;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_saved_entry_q;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_saved_uncorr_q;
  logic t1_saved_corr_q;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_entry;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t1_uncorr;
  logic t1_corr;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t1_fresh_q <= 1'b0;
    end else begin
      t1_fresh_q <= !hold_back_i && read_i;
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        if (!t1_en_q[group][skew]) begin
          t1_code[group][skew] = '0;
        end else if (group == GroupOld && t1_split_q) begin
          t1_code[group][skew] = pre_code_q[skew];
        end else begin
          t1_code[group][skew] = t1_fresh_q ? rdata_i[skew][bank_of(t1_set_q[group][skew])] : '0;
        end
      end
    end
  end

  for (genvar group = 0; group < Groups; group++) begin : g_decode_group
    for (genvar skew = 0; skew < NumSkews; skew++) begin : g_decode
      for (genvar way = 0; way < Ways; way++) begin : g_way
        cb_secded_dec #(
            .DataWidth(EntryWidth)
        ) u_dec (
            .code_i         (t1_code[group][skew][way]),
            .data_o         (t1_live_entry[group][skew][way]),
            .corrected_o    (t1_live_corr[group][skew][way]),
            .uncorrectable_o(t1_live_uncorr[group][skew][way])
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t1_saved_entry_q  <= '0;
      t1_saved_uncorr_q <= '0;
      t1_saved_corr_q   <= 1'b0;
    end else if (t1_fresh_q && hold_back_i) begin
      t1_saved_entry_q  <= t1_live_entry;
      t1_saved_uncorr_q <= t1_live_uncorr;
      t1_saved_corr_q   <= |t1_live_corr;
    end
  end

  assign t1_entry  = t1_fresh_q ? t1_live_entry : t1_saved_entry_q;
  assign t1_uncorr = t1_fresh_q ? t1_live_uncorr : t1_saved_uncorr_q;
  assign t1_corr   = t1_fresh_q ? (|t1_live_corr) : t1_saved_corr_q;

  // T2
  cb_pipe_t t2_q;
  logic t2_read_q;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_entry_q;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_uncorr_q;
  set_t [Groups-1:0][NumSkews-1:0] t2_set_q;
  logic t2_corr_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t2_q        <= '0;
      t2_read_q   <= 1'b0;
      t2_entry_q  <= '0;
      t2_uncorr_q <= '0;
      t2_set_q    <= '0;
      t2_corr_q   <= 1'b0;
    end else if (!hold_back_i) begin
      t2_q      <= t1_q;
      t2_read_q <= t1_read_q;
      t2_corr_q <= t1_read_q && t1_corr;
      t2_set_q  <= t1_set_q;
      if (t1_read_q) begin
        t2_entry_q  <= t1_entry;
        t2_uncorr_q <= t1_uncorr;
      end
    end
  end

  assign t2_o        = t2_q;
  assign t2_read_o   = t2_read_q;
  assign t2_entry_o  = t2_entry_q;
  assign t2_uncorr_o = t2_uncorr_q;
  assign t2_set_o    = t2_set_q;
  assign t2_corr_o   = t2_corr_q;

  // ASSERTIONS
  fresh_read_in_t1_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) t1_fresh_q |-> t1_read_q && t1_q.valid);

  saved_read_after_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) t1_read_q && !t1_fresh_q |-> $past(
      hold_back_i
  ));

  read_only_when_advancing_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) read_i |-> go_i);

endmodule
