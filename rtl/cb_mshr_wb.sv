// Writeback buffer for lines that belong to no miss: SAE victims and maintenance.
module cb_mshr_wb
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input logic clk_i,
    input logic rst_ni,
    // reservation for installs in flight
    output logic free_any_o,
    output wb_id_t free_id_o,
    input logic reserve_i,
    input wb_id_t reserve_id_i,
    input logic reserve_maint_i,  // the reservation is a maintenance op's
    // maintenance op that left K without D work
    input logic release_i,
    input wb_id_t release_id_i,
    output logic maint_idle_o,  // no maintenance entry in use
    // install at K: the reserved entry either takes an SAE victim or is released
    input logic resolve_i,
    input wb_id_t resolve_id_i,
    input logic resolve_sae_i,
    input line_addr_t resolve_line_i,
    // victim data from the data unit
    // verilator lint_off UNUSEDSIGNAL
    input cb_victim_t victim_i,  // MSHR fields belong to the other kinds
    // verilator lint_on UNUSEDSIGNAL
    // address match for lookups at K0
    input line_addr_t match_line_i,
    output logic match_o,
    output wb_id_t match_id_o,
    output logic [MaxWb-1:0] busy_o,
    // memory write
    output logic wr_valid_o,
    output cb_mem_wr_t wr_o,
    output logic wr_maint_o,  // the entry sent is a maintenance writeback
    input logic wr_take_i,
    // verilator lint_off UNUSEDSIGNAL
    input cb_mem_bret_t bret_i,  // errors are logged by the MSHR file
    // verilator lint_on UNUSEDSIGNAL
    output logic poison_o,  // a victim with an uncorrectable word was written back
    output line_addr_t poison_line_o,
    output line_addr_t b_line_o,  // line of the entry a B answers
    // check bits of the line memory took, one cycle after the take
    output logic sent_corr_o,
    output logic sent_uncorr_o,
    output line_addr_t sent_line_o
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned Entries = Cfg.NumWb;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned WordW = DataW / WordsPerLine;
  localparam int unsigned WordCodeW = WordW + secded_check_width(WordW);
  localparam int unsigned LineCodeW = WordCodeW * WordsPerLine;

  typedef enum logic [2:0] {
    WbFree     = 3'd0,
    WbReserved = 3'd1,
    WbWaitData = 3'd2,
    WbSend     = 3'd3,
    WbWaitB    = 3'd4
  } wb_state_e;

  wb_state_e [Entries-1:0] state_q;
  logic [Entries-1:0] maint_q;
  line_addr_t [Entries-1:0] line_q;
  pid_t [Entries-1:0] pid_q;

  logic takes_victim;

  assign takes_victim = victim_i.valid && (victim_i.kind == VictimSae || victim_i.kind == VictimMaint);

  // FREE ENTRY
  always_comb begin
    free_any_o = 1'b0;
    free_id_o  = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (state_q[i] == WbFree) begin
        free_any_o = 1'b1;
        free_id_o  = wb_id_t'(i);
      end
    end
  end

  // MATCH
  always_comb begin
    match_o = 1'b0;
    match_id_o = '0;
    busy_o = '0;
    for (int i = 0; i < Entries; i++) begin
      busy_o[i] = state_q[i] != WbFree;
      if ((state_q[i] == WbWaitData || state_q[i] == WbSend || state_q[i] == WbWaitB) &&
          line_q[i] == match_line_i) begin
        match_o = 1'b1;
        match_id_o = wb_id_t'(i);
      end
    end
  end

  // SEND
  // The arbiter picks an entry into a register while the RAM reads its line,
  // and the register offers the line until memory takes it. The picked entry
  // is read again in every cycle it waits, because a macro need not hold its
  // read data.
  logic [Entries-1:0] send_req;
  logic [Entries-1:0] send_gnt;
  logic [IdxW-1:0] send_idx;
  logic send_any;
  logic pick_load;
  logic pick_q;
  logic [IdxW-1:0] pick_idx_q;
  logic [Entries-1:0] pick_vec_q;  // one-hot of the pick
  line_t send_data;
  line_words_t send_corr;
  line_words_t send_bad;

  for (genvar i = 0; i < Entries; i++) begin : gen_send_req
    assign send_req[i] = state_q[i] == WbSend && !pick_vec_q[i];
  end

  assign pick_load = !pick_q || wr_take_i;

  cb_rr_arb #(
      .N(Entries)
  ) u_send_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (send_req),
      .take_i   (pick_load),
      .gnt_o    (send_gnt),
      .gnt_idx_o(send_idx),
      .valid_o  (send_any)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pick_q     <= 1'b0;
      pick_vec_q <= '0;
    end else if (pick_load) begin
      pick_q     <= send_any;
      pick_vec_q <= send_gnt;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) pick_idx_q <= send_idx;
  end

  always_comb begin
    wr_o = '0;
    wr_o.valid = pick_q;
    wr_o.id = MemIdWbBase + MemIdW'(pick_idx_q);
    wr_o.line = line_q[pick_idx_q];
    wr_o.pid = pid_q[pick_idx_q];
    wr_o.regulated = 1'b0;
    wr_o.data = send_data;
    wr_o.strb = '1;
  end
  assign wr_valid_o = pick_q;
  assign wr_maint_o = maint_q[pick_idx_q];

  // CHECK BITS
  logic ram_we;
  logic ram_re;
  logic [IdxW-1:0] ram_raddr;
  logic [LineCodeW-1:0] ram_wdata;
  logic [LineCodeW-1:0] ram_rdata;

  assign ram_we = takes_victim && victim_i.dirty;
  assign ram_re = pick_load ? send_any : 1'b1;
  assign ram_raddr = pick_load ? send_idx : pick_idx_q;

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_word
    cb_secded_enc #(
        .DataWidth(WordW)
    ) u_enc (
        .data_i(victim_i.data[w*WordW+:WordW]),
        .code_o(ram_wdata[w*WordCodeW+:WordCodeW])
    );

    cb_secded_dec #(
        .DataWidth(WordW)
    ) u_dec (
        .code_i         (ram_rdata[w*WordCodeW+:WordCodeW]),
        .data_o         (send_data[w*WordW+:WordW]),
        .corrected_o    (send_corr[w]),
        .uncorrectable_o(send_bad[w])
    );
  end

  cb_ram_1r1w #(
      .Depth(Entries),
      .Width(LineCodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (ram_we),
      .waddr_i(victim_i.wb),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Registered at the take, to keep the decoder out of the counter and log paths
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sent_corr_o   <= 1'b0;
      sent_uncorr_o <= 1'b0;
    end else begin
      sent_corr_o   <= wr_take_i && (|send_corr);
      sent_uncorr_o <= wr_take_i && (|send_bad);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take_i) sent_line_o <= line_q[pick_idx_q];
  end

  always_comb begin
    maint_idle_o = 1'b1;
    for (int i = 0; i < Entries; i++) begin
      if (maint_q[i] && state_q[i] != WbFree) maint_idle_o = 1'b0;
    end
  end

  // STATE
  logic b_here;
  logic [IdxW-1:0] b_idx;

  assign b_here = bret_i.valid && (bret_i.id >= MemIdWbBase) &&
      (bret_i.id < MemIdWbBase + MemIdW'(Entries));
  assign b_idx = $clog2(Entries)'(bret_i.id - MemIdWbBase);
  assign b_line_o = line_q[b_idx];

  // Entry indices are cut to the entries built. A reduced buffer has fewer
  // entries than an ID can name, and before reset the ID inputs and their
  // enables can hold any value.
  logic [IdxW-1:0] reserve_idx;
  logic [IdxW-1:0] resolve_idx;
  logic [IdxW-1:0] release_idx;
  logic [IdxW-1:0] victim_idx;

  assign reserve_idx = IdxW'(reserve_id_i);
  assign resolve_idx = IdxW'(resolve_id_i);
  assign release_idx = IdxW'(release_id_i);
  assign victim_idx  = IdxW'(victim_i.wb);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= '{default: WbFree};
      maint_q  <= '0;
      poison_o <= 1'b0;
    end else begin
      poison_o <= 1'b0;
      if (reserve_i) begin
        state_q[reserve_idx] <= WbReserved;
        maint_q[reserve_idx] <= reserve_maint_i;
      end
      if (resolve_i) state_q[resolve_idx] <= resolve_sae_i ? WbWaitData : WbFree;
      if (release_i) state_q[release_idx] <= WbFree;
      if (takes_victim) begin
        state_q[victim_idx] <= victim_i.dirty ? WbSend : WbFree;
        poison_o <= victim_i.dirty && victim_i.uncorr;
      end
      if (wr_take_i) state_q[pick_idx_q] <= WbWaitB;
      if (b_here) state_q[b_idx] <= WbFree;
    end
  end

  always_ff @(posedge clk_i) begin
    if (resolve_i && resolve_sae_i) line_q[resolve_idx] <= resolve_line_i;
    if (takes_victim) pid_q[victim_idx] <= victim_i.pid;
    // A maintenance victim learns its address from the tag it read
    if (victim_i.valid && victim_i.kind == VictimMaint) line_q[victim_idx] <= victim_i.line;
    if (victim_i.valid && victim_i.kind == VictimSae) poison_line_o <= line_q[victim_idx];
    if (victim_i.valid && victim_i.kind == VictimMaint) poison_line_o <= victim_i.line;
  end

  // ASSERTIONS
  ids_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      (!reserve_i || 32'(reserve_id_i) < Entries) && (!resolve_i || 32'(resolve_id_i) < Entries) &&
      (!release_i || 32'(release_id_i) < Entries) &&
      (!victim_i.valid || victim_i.kind == VictimMiss || 32'(victim_i.wb) < Entries));

  reserve_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      reserve_i |-> state_q[reserve_id_i] == WbFree);

  resolve_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      resolve_i |-> state_q[resolve_id_i] == WbReserved);

  victim_waited_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      victim_i.valid && victim_i.kind == VictimSae |-> state_q[victim_i.wb] == WbWaitData);

  maint_victim_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      victim_i.valid && victim_i.kind == VictimMaint |->
        state_q[victim_i.wb] == WbReserved && maint_q[victim_i.wb]);

  release_reserved_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      release_i |-> state_q[release_id_i] == WbReserved && maint_q[release_id_i]);

  b_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) b_here |-> state_q[b_idx] == WbWaitB);

  take_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) wr_take_i |-> pick_q);

  pick_vector_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pick_vec_q == (pick_q ? (Entries'(1) << pick_idx_q) : '0));

  pick_sending_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) pick_q |-> state_q[pick_idx_q] == WbSend);

  victim_not_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ram_we && ram_re |-> victim_i.wb != ram_raddr);

endmodule
