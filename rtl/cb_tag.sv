// Skewed tag store of one slice, pipeline stages T1 to T3.
module cb_tag
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  cb_pipe_t                c11_i,
    input  logic                    hold_back_i,
    output logic                    hold_front_o,
    output cb_pipe_t                t3_o,
    input  logic         [WayW-1:0] rsv_ways_i,
    input  logic                    epoch_i,
    input  logic                    rekey_mode_i,
    input  logic                    sys_avail_i,
    input  rand_t                   sys_draw_i,
    output logic                    sys_pop_o,
    // invalidation: answered two cycles after the request, in any cycle
    input  cb_tinv_req_t            tinv_req_i,
    output cb_tinv_rsp_t            tinv_rsp_o,
    output logic                    init_done_o,
    output logic                    sae_o,
    output cb_err_evt_t             err_o,
    output logic                    ecc_corr_o
);

  // SIZES
  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned SetIndexWidth = $clog2(Sets);
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned EntryWidth = $bits(cb_tag_entry_t);
  localparam int unsigned CheckWidth = secded_check_width(EntryWidth);
  localparam int unsigned CodeWidth = EntryWidth + CheckWidth;
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam set_t SetMask = set_t'(Sets - 1);

  // After the front holds, each op already in T1 to D3 can still post one write
  // (its install, or its invalidation), as can every invalidation waiting in
  // cb_data and the two in this unit. The front therefore holds while fewer
  // free entries remain than that bound.
  localparam int unsigned OpsPastFront = 7;
  localparam int unsigned TinvBacklog = 4;  // invalidations cb_data may hold back
  localparam int unsigned TinvStages = 2;
  localparam int unsigned WbufDepth = 24;
  localparam int unsigned WbufHoldLevel = WbufDepth - OpsPastFront - TinvBacklog - TinvStages;
  localparam int unsigned WbufCountWidth = $clog2(WbufDepth + 1);

  // Three draws cover installs in C11, T1 and T2. The fourth entry keeps the
  // FIFO's count assertion from comparing against a constant.
  localparam int unsigned DrawDepth = 4;
  localparam int unsigned DrawCountWidth = $clog2(DrawDepth + 1);

  function automatic logic [RowWidth-1:0] row_of(set_t set);
    return RowWidth'(set >> BankWidth);
  endfunction

  function automatic logic reads_tags(op_kind_e kind);
    return kind inside {OpRead, OpWrite, OpStash, OpInstall, OpMaintAddr};
  endfunction

  function automatic logic declares(logic valid, op_kind_e kind, set_t stage_set, set_t set);
    return valid && kind == OpInstall && stage_set == set;
  endfunction

  function automatic logic [31:0] tag_where(cb_tag_loc_t loc);
    return {15'b0, loc.skew, loc.set, loc.way};
  endfunction

  // PIPELINE REGISTERS
  cb_pipe_t t1_q;
  logic t1_read_q;
  cb_pipe_t t2_q;
  logic t2_read_q;
  cb_tag_entry_t [NumSkews-1:0][Ways-1:0] t2_entry_q;
  logic [NumSkews-1:0][Ways-1:0] t2_uncorr_q;
  logic t2_corr_q;
  cb_pipe_t t3_q;
  logic t3_epoch_q;
  logic t3_corr_q;
  logic t3_err_q;
  logic [31:0] t3_where_q;

  // BANK PORTS
  logic [NumSkews-1:0][Banks-1:0] bank_req;
  logic [NumSkews-1:0][Banks-1:0] bank_we;
  logic [NumSkews-1:0][Banks-1:0][Ways-1:0] bank_way_en;
  logic [NumSkews-1:0][Banks-1:0][RowWidth-1:0] bank_row;
  logic [NumSkews-1:0][Banks-1:0][Ways-1:0][CodeWidth-1:0] bank_rdata;
  logic [CodeWidth-1:0] write_code;

  // INIT WALK
  logic init_busy_q;
  logic [RowWidth-1:0] init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_row_q  <= '0;
    end else if (init_busy_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == RowWidth'(Rows - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_busy_q;

  // INVALIDATION READ
  logic tinv_read;
  cb_tinv_req_t tinv_q;

  assign tinv_read = tinv_req_i.valid && !init_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tinv_q <= '0;
    end else begin
      tinv_q.valid <= tinv_read;
      if (tinv_read) begin
        tinv_q.loc       <= tinv_req_i.loc;
        tinv_q.line      <= tinv_req_i.line;
        tinv_q.force_inv  <= tinv_req_i.force_inv;
        tinv_q.check_addr <= tinv_req_i.check_addr;
        tinv_q.addr       <= tinv_req_i.addr;
        tinv_q.keep       <= tinv_req_i.keep;
      end
    end
  end

  // WRITE BUFFER
  logic [1:0] wbuf_push;
  cb_tag_loc_t [1:0] wbuf_push_loc;
  cb_tag_entry_t [1:0] wbuf_push_entry;
  logic wbuf_pop;
  logic wbuf_head_valid;
  cb_tag_loc_t wbuf_head_loc;
  cb_tag_entry_t wbuf_head_entry;
  logic [WbufCountWidth-1:0] wbuf_count;
  logic wbuf_find_hit;
  cb_tag_entry_t wbuf_find_entry;
  set_t [NumSkews-1:0] c11_set;
  logic [NumSkews-1:0] wbuf_probe_hit;

  cb_tag_wbuf #(
      .Depth(WbufDepth)
  ) u_wbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (wbuf_push),
      .push_loc_i  (wbuf_push_loc),
      .push_entry_i(wbuf_push_entry),
      .pop_i       (wbuf_pop),
      .head_valid_o(wbuf_head_valid),
      .head_loc_o  (wbuf_head_loc),
      .head_entry_o(wbuf_head_entry),
      .count_o     (wbuf_count),
      .find_loc_i  (tinv_q.loc),
      .find_hit_o  (wbuf_find_hit),
      .find_entry_o(wbuf_find_entry),
      .probe_set_i (c11_set),
      .probe_hit_o (wbuf_probe_hit)
  );

  // The head retires unless an invalidation reads its bank this cycle.
  assign wbuf_pop = wbuf_head_valid && !(tinv_read && tinv_req_i.loc.skew == wbuf_head_loc.skew &&
      tinv_req_i.loc.set[BankWidth-1:0] == wbuf_head_loc.set[BankWidth-1:0]);

  cb_secded_enc #(
      .DataWidth(EntryWidth)
  ) u_write_enc (
      .data_i(init_busy_q ? '0 : wbuf_head_entry),
      .code_o(write_code)
  );

  // INVALIDATION CHECK
  // A posted write to the same location is newer than the RAM, so it is used
  // instead. Writes posted in the same cycle as this one come after it.
  logic [CodeWidth-1:0] tinv_code;
  cb_tag_entry_t tinv_ram_entry;
  logic tinv_ram_corr;
  logic tinv_ram_uncorr;
  cb_tag_entry_t tinv_entry;
  logic tinv_uncorr;
  logic tinv_corr;
  logic tinv_match;
  logic tinv_write;
  cb_tinv_rsp_t tinv_rsp_q;
  logic tinv_corr_q;

  // Decoder inputs are held at zero while unused, which also keeps unknown RAM
  // outputs out of simulation before the first read.
  always_comb begin
    tinv_code = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (tinv_q.valid && tinv_q.loc.way == WayW'(way)) begin
        tinv_code = bank_rdata[tinv_q.loc.skew][tinv_q.loc.set[BankWidth-1:0]][way];
      end
    end
  end

  cb_secded_dec #(
      .DataWidth(EntryWidth)
  ) u_tinv_dec (
      .code_i         (tinv_code),
      .data_o         (tinv_ram_entry),
      .corrected_o    (tinv_ram_corr),
      .uncorrectable_o(tinv_ram_uncorr)
  );

  assign tinv_entry = wbuf_find_hit ? wbuf_find_entry : tinv_ram_entry;
  assign tinv_uncorr = !wbuf_find_hit && tinv_ram_uncorr;
  assign tinv_corr = !wbuf_find_hit && tinv_ram_corr;
  assign tinv_match = !tinv_uncorr && tinv_entry.valid && tinv_entry.fwd == tinv_q.line &&
      (!tinv_q.check_addr || tinv_entry.line == tinv_q.addr);
  assign tinv_write  = tinv_q.valid && !tinv_q.keep &&
      (tinv_uncorr || (tinv_entry.valid && (tinv_match || tinv_q.force_inv)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tinv_rsp_q  <= '0;
      tinv_corr_q <= 1'b0;
    end else begin
      tinv_rsp_q.valid <= tinv_q.valid;
      tinv_corr_q      <= tinv_q.valid && tinv_corr;
      if (tinv_q.valid) begin
        tinv_rsp_q.entry  <= tinv_entry;
        tinv_rsp_q.uncorr <= tinv_uncorr;
        tinv_rsp_q.match  <= tinv_match;
      end
    end
  end

  assign tinv_rsp_o = tinv_rsp_q;

  // POSTED WRITES
  // Lane 0 takes invalidations, lane 1 installs leaving T3.
  assign wbuf_push[0] = tinv_write;
  assign wbuf_push_loc[0] = tinv_q.loc;
  assign wbuf_push_entry[0] = '0;

  assign wbuf_push[1] = t3_q.valid && t3_q.ins_valid && !hold_back_i;
  assign wbuf_push_loc[1] = t3_q.ins_loc;
  assign wbuf_push_entry[1] = '{
          valid: 1'b1,
          epoch: t3_epoch_q,
          line: t3_q.op.line,
          fwd: t3_q.op.dline
      };

  // SYSTEM DRAWS
  logic draw_full;
  logic draw_empty;
  logic draw_pop;
  rand_t draw_head;
  logic [DrawCountWidth-1:0] draw_count;

  assign sys_pop_o = sys_avail_i && !draw_full;

  cb_fifo #(
      .T    (rand_t),
      .Depth(DrawDepth)
  ) u_draws (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (sys_pop_o),
      .data_i (sys_draw_i),
      .full_o (draw_full),
      .pop_i  (draw_pop),
      .data_o (draw_head),
      .empty_o(draw_empty),
      .count_o(draw_count)
  );

  // FRONT STALL
  logic c11_reads;
  logic c11_install;
  logic [NumSkews-1:0] bank_busy;
  logic [NumSkews-1:0] declared;
  logic [NumSkews-1:0] tinv_pending;
  logic [DrawCountWidth-1:0] installs_ahead;
  logic draw_short;
  logic read_stall;
  logic front_stall;
  logic c11_go;
  logic c11_read;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      c11_set[skew] = c11_i.idx[skew] & SetMask;
    end
  end

  assign c11_reads   = c11_i.valid && reads_tags(c11_i.op.kind);
  assign c11_install = c11_i.valid && c11_i.op.kind == OpInstall;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      bank_busy[skew] = (tinv_read && tinv_req_i.loc.skew == skew[0] &&
          tinv_req_i.loc.set[BankWidth-1:0] == c11_set[skew][BankWidth-1:0]) ||
          (wbuf_pop && wbuf_head_loc.skew == skew[0] &&
          wbuf_head_loc.set[BankWidth-1:0] == c11_set[skew][BankWidth-1:0]);
      declared[skew] = declares(t1_q.valid, t1_q.op.kind, t1_q.idx[skew], c11_set[skew]) ||
          declares(t2_q.valid, t2_q.op.kind, t2_q.idx[skew], c11_set[skew]) ||
          declares(t3_q.valid, t3_q.op.kind, t3_q.idx[skew], c11_set[skew]);
      tinv_pending[skew] = tinv_q.valid && tinv_q.loc.skew == skew[0] &&
          tinv_q.loc.set == c11_set[skew];
    end
  end

  // Each install in T1 or T2 may still take one prefetched draw at its SAE.
  assign installs_ahead = DrawCountWidth'(t1_q.valid && t1_q.op.kind == OpInstall) +
      DrawCountWidth'(t2_q.valid && t2_q.op.kind == OpInstall);
  assign draw_short = c11_install && (draw_count <= installs_ahead);

  assign read_stall = c11_reads && ((|bank_busy) || (|declared) || (|wbuf_probe_hit) ||
      (|tinv_pending) || draw_short);
  assign front_stall = init_busy_q || (wbuf_count >= WbufCountWidth'(WbufHoldLevel)) || read_stall;
  assign hold_front_o = hold_back_i || front_stall;

  assign c11_go = c11_i.valid && !hold_back_i && !front_stall;
  assign c11_read = c11_go && c11_reads;

  // BANKS
  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_skew
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic tinv_here;
      logic drain_here;
      logic read_here;

      assign tinv_here = tinv_read && tinv_req_i.loc.skew == 1'(skew) &&
          tinv_req_i.loc.set[BankWidth-1:0] == BankWidth'(bank);
      assign drain_here = wbuf_pop && wbuf_head_loc.skew == 1'(skew) &&
          wbuf_head_loc.set[BankWidth-1:0] == BankWidth'(bank);
      assign read_here = c11_read && c11_set[skew][BankWidth-1:0] == BankWidth'(bank);

      // Priority: init walk, invalidation read, posted write, lookup read
      always_comb begin
        bank_req[skew][bank]    = 1'b0;
        bank_we[skew][bank]     = 1'b0;
        bank_way_en[skew][bank] = '0;
        bank_row[skew][bank]    = row_of(c11_set[skew]);
        if (init_busy_q) begin
          bank_req[skew][bank]    = 1'b1;
          bank_we[skew][bank]     = 1'b1;
          bank_way_en[skew][bank] = '1;
          bank_row[skew][bank]    = init_row_q;
        end else if (tinv_here) begin
          bank_req[skew][bank]    = 1'b1;
          bank_way_en[skew][bank] = Ways'(1) << tinv_req_i.loc.way;
          bank_row[skew][bank]    = row_of(tinv_req_i.loc.set);
        end else if (drain_here) begin
          bank_req[skew][bank]    = 1'b1;
          bank_we[skew][bank]     = 1'b1;
          bank_way_en[skew][bank] = Ways'(1) << wbuf_head_loc.way;
          bank_row[skew][bank]    = row_of(wbuf_head_loc.set);
        end else if (read_here) begin
          bank_req[skew][bank]    = 1'b1;
          bank_way_en[skew][bank] = '1;
        end
      end

      cb_tag_bank #(
          .Depth    (Rows),
          .Ways     (Ways),
          .CodeWidth(CodeWidth)
      ) u_bank (
          .clk_i   (clk_i),
          .req_i   (bank_req[skew][bank]),
          .we_i    (bank_we[skew][bank]),
          .way_en_i(bank_way_en[skew][bank]),
          .row_i   (bank_row[skew][bank]),
          .wdata_i (write_code),
          .rdata_o (bank_rdata[skew][bank])
      );

      access_names_ways_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_req[skew][bank] |-> bank_way_en[skew][bank] != '0);

      write_one_or_all_ways_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          bank_req[skew][bank] && bank_we[skew][bank] |->
          $onehot(
          bank_way_en[skew][bank]
      ) || (&bank_way_en[skew][bank]));

      one_access_per_bank_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
          {tinv_here, drain_here, read_here}
      ) && !(init_busy_q && (tinv_here || read_here)));
    end
  end

  // T1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q      <= '0;
      t1_read_q <= 1'b0;
    end else if (!hold_back_i) begin
      t1_q       <= c11_i;
      t1_q.valid <= c11_go;
      t1_q.idx   <= c11_set;
      t1_read_q  <= c11_read;
    end
  end

  // T2: DECODE
  // The RAM outputs are fresh only in the first cycle of T1. An invalidation
  // may read a bank while T1 is frozen, so the decoded sets are saved in that
  // first cycle and used until T1 advances.
  logic t1_fresh_q;
  logic [NumSkews-1:0][Ways-1:0][CodeWidth-1:0] t1_code;
  cb_tag_entry_t [NumSkews-1:0][Ways-1:0] t1_live_entry;
  logic [NumSkews-1:0][Ways-1:0] t1_live_corr;
  logic [NumSkews-1:0][Ways-1:0] t1_live_uncorr;
  cb_tag_entry_t [NumSkews-1:0][Ways-1:0] t1_saved_entry_q;
  logic [NumSkews-1:0][Ways-1:0] t1_saved_uncorr_q;
  logic t1_saved_corr_q;
  cb_tag_entry_t [NumSkews-1:0][Ways-1:0] t1_entry;
  logic [NumSkews-1:0][Ways-1:0] t1_uncorr;
  logic t1_corr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_fresh_q <= 1'b0;
    end else begin
      t1_fresh_q <= !hold_back_i && c11_read;
    end
  end

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      t1_code[skew] = t1_fresh_q ? bank_rdata[skew][t1_q.idx[skew][BankWidth-1:0]] : '0;
    end
  end

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_decode
    for (genvar way = 0; way < Ways; way++) begin : g_way
      cb_secded_dec #(
          .DataWidth(EntryWidth)
      ) u_dec (
          .code_i         (t1_code[skew][way]),
          .data_o         (t1_live_entry[skew][way]),
          .corrected_o    (t1_live_corr[skew][way]),
          .uncorrectable_o(t1_live_uncorr[skew][way])
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_q        <= '0;
      t2_read_q   <= 1'b0;
      t2_entry_q  <= '0;
      t2_uncorr_q <= '0;
      t2_corr_q   <= 1'b0;
    end else if (!hold_back_i) begin
      t2_q      <= t1_q;
      t2_read_q <= t1_read_q;
      t2_corr_q <= t1_read_q && t1_corr;
      if (t1_read_q) begin
        t2_entry_q  <= t1_entry;
        t2_uncorr_q <= t1_uncorr;
      end
    end
  end

  // T3: SELECT
  logic [NumSkews-1:0][Ways-1:0] sel_match;
  logic sel_hit;
  logic sel_hit_skew;
  way_t sel_hit_way;
  line_idx_t sel_hit_line;
  logic sel_ins_skew;
  way_t sel_ins_way;
  logic sel_sae;
  line_addr_t sel_sae_line;
  line_idx_t sel_sae_dline;
  logic t2_install;

  // The tie bit is gated because a bubble's payload is not reset and may be
  // unknown, which would reach the placement check.
  cb_tag_sel #(
      .BaseWays   (Cfg.BaseWays),
      .ReserveWays(Cfg.ReserveWays)
  ) u_sel (
      .entry_i    (t2_entry_q),
      .uncorr_i   (t2_uncorr_q),
      .line_i     (t2_q.op.line),
      .epoch_i    (epoch_i),
      .rsv_ways_i (rsv_ways_i),
      .tie_i      (t2_install && t2_q.op.tie),
      .draw_i     (draw_head),
      .match_o    (sel_match),
      .hit_o      (sel_hit),
      .hit_skew_o (sel_hit_skew),
      .hit_way_o  (sel_hit_way),
      .hit_line_o (sel_hit_line),
      .ins_skew_o (sel_ins_skew),
      .ins_way_o  (sel_ins_way),
      .sae_o      (sel_sae),
      .sae_line_o (sel_sae_line),
      .sae_dline_o(sel_sae_dline)
  );

  assign t2_install = t2_read_q && t2_q.op.kind == OpInstall;
  assign draw_pop   = t2_install && sel_sae && !hold_back_i;

  cb_pipe_t t3_d;
  cb_tag_loc_t t2_err_loc;

  always_comb begin
    t3_d            = t2_q;
    t3_d.hit        = 1'b0;
    t3_d.hit_loc    = '0;
    t3_d.hit_line   = '0;
    t3_d.tag_uncorr = 1'b0;
    t3_d.ins_valid  = 1'b0;
    t3_d.ins_loc    = '0;
    t3_d.sae        = 1'b0;
    t3_d.sae_loc    = '0;
    t3_d.sae_line   = '0;
    t3_d.sae_dline  = '0;
    if (t2_read_q) begin
      t3_d.tag_uncorr = |t2_uncorr_q;
    end
    if (t2_read_q && sel_hit) begin
      t3_d.hit      = 1'b1;
      t3_d.hit_loc  = '{skew: sel_hit_skew, set: t2_q.idx[sel_hit_skew], way: sel_hit_way};
      t3_d.hit_line = sel_hit_line;
    end
    if (t2_install) begin
      t3_d.ins_valid = 1'b1;
      t3_d.ins_loc   = '{skew: sel_ins_skew, set: t2_q.idx[sel_ins_skew], way: sel_ins_way};
      if (sel_sae) begin
        t3_d.sae       = 1'b1;
        t3_d.sae_loc   = t3_d.ins_loc;
        t3_d.sae_line  = sel_sae_line;
        t3_d.sae_dline = sel_sae_dline;
      end
    end
  end

  // First uncorrectable entry, skew 0 and low ways first
  always_comb begin
    t2_err_loc = '0;
    for (int skew = NumSkews - 1; skew >= 0; skew--) begin
      for (int way = Ways - 1; way >= 0; way--) begin
        if (t2_uncorr_q[skew][way]) begin
          t2_err_loc = '{skew: skew[0], set: t2_q.idx[skew], way: WayW'(way)};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_q       <= '0;
      t3_epoch_q <= 1'b0;
      t3_corr_q  <= 1'b0;
      t3_err_q   <= 1'b0;
      t3_where_q <= '0;
    end else if (!hold_back_i) begin
      t3_q       <= t3_d;
      t3_epoch_q <= epoch_i;
      t3_corr_q  <= t2_corr_q;
      t3_err_q   <= t2_read_q && (|t2_uncorr_q);
      t3_where_q <= tag_where(t2_err_loc);
    end
  end

  assign t3_o = t3_q;

  // EVENTS
  // An uncorrectable entry met by an invalidation is answered with uncorr and
  // reported by the requester, so err_o carries one event per op. Corrections
  // met by invalidations are owed when a lookup correction takes the cycle.
  logic t3_advance;
  logic [2:0] corr_owed_q;
  logic [3:0] corr_total;

  assign t3_advance = t3_q.valid && !hold_back_i;
  assign sae_o = t3_advance && t3_q.sae;

  assign err_o = '{valid: t3_advance && t3_err_q, kind: ErrTag, where: t3_where_q};

  assign corr_total = 4'(corr_owed_q) + 4'(t3_advance && t3_corr_q) + 4'(tinv_corr_q);
  assign ecc_corr_o = (corr_total != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_owed_q <= '0;
    end else begin
      corr_owed_q <= (corr_total > 4'd8) ? 3'd7 : 3'(corr_total - 4'(ecc_corr_o));
    end
  end

  // ASSERTIONS
  if (Banks < 2 || (1 << BankWidth) != Banks || Rows < 2 || (1 << SetIndexWidth) != Sets)
  begin : g_size_check
    $error("cb_tag needs a power-of-two set count and at least two banks of two rows");
  end

  back_hold_reaches_front_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_back_i |-> hold_front_o);

  front_held_during_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_q |-> hold_front_o);

  tinv_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tinv_req_i.valid |-> init_done_o);

  tinv_location_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tinv_req_i.valid |-> 32'(tinv_req_i.loc.way) < Ways && (tinv_req_i.loc.set & ~SetMask) == '0);

  tinv_answer_latency_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tinv_read |-> ##2 tinv_rsp_o.valid);

  // Dual-epoch probing during a rekey is not built.
  no_rekey_mode_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rekey_mode_i);

  hit_in_one_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_read_q |-> $onehot0(sel_match));

  install_line_absent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t2_install |-> !sel_hit);

  install_into_free_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_install && !sel_sae |->
      !t2_entry_q[sel_ins_skew][WayIndexWidth'(sel_ins_way)].valid ||
      t2_uncorr_q[sel_ins_skew][WayIndexWidth'(sel_ins_way)]);

  sae_victim_usable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_install && sel_sae |-> 32'(sel_ins_way) < Cfg.BaseWays +
      ((32'(rsv_ways_i) < Cfg.ReserveWays) ? 32'(rsv_ways_i) : Cfg.ReserveWays));

  sae_has_draw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) draw_pop |-> !draw_empty);

  sys_pop_when_available_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sys_pop_o |-> sys_avail_i);

  fresh_read_in_t1_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_fresh_q |-> t1_read_q && t1_q.valid);

  saved_read_after_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) t1_read_q && !t1_fresh_q |-> $past(
      hold_back_i
  ));

  read_after_posted_writes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      c11_read |-> !(|wbuf_probe_hit) && !(|tinv_pending) && !(|declared));

  install_leaves_with_placement_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t3_q.valid && t3_q.op.kind == OpInstall |-> t3_q.ins_valid);

  known_outputs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {hold_front_o, t3_o.valid, sae_o, err_o.valid, ecc_corr_o, tinv_rsp_o.valid}
  ));

endmodule
