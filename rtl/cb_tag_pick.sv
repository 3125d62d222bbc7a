// Stage T3 of the tag pipeline: hit, placement, SAE and relocation checks.
module cb_tag_pick
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays,
    localparam int unsigned Groups = 2,
    localparam int unsigned CandWidth = $clog2(NumSkews * Ways + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic hold_back_i,
    input logic epoch_i,
    input logic rekey_mode_i,
    input cb_pipe_t t2_i,
    input logic t2_read_i,
    input cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_entry_i,
    input logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_uncorr_i,
    input set_t [Groups-1:0][NumSkews-1:0] t2_set_i,
    input logic t2_corr_i,
    input logic [WayW:0] usable_i,
    input logic [Ways-1:0] usable_mask_i,
    input logic [CandWidth-1:0] candidate_i,
    output logic t2_install_o,
    output logic draw_pop_o,
    output cb_pipe_t t3_o,
    output logic t3_epoch_o,
    output logic t3_corr_o,
    output logic t3_err_o,
    output logic [31:0] t3_where_o,
    output cb_walk_rsp_t walk_rsp_o,
    input logic buf_empty_i,
    input logic t1_valid_i,
    output logic empty_o  // no op in the buffer or T1 to T3
);

  // RESET
  logic rst_n;

  cb_rst_stage u_rst_stage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  localparam int unsigned GroupOld = 0;
  localparam int unsigned GroupNew = 1;
  localparam int unsigned DeferLevel = Ways - 2;  // 12 of 14 at full size
  localparam int unsigned WayCountWidth = $clog2(Ways + 1);
  localparam int unsigned WayIndexWidth = $clog2(Ways);

  function automatic logic [31:0] tag_where(cb_tag_loc_t loc);
    return {15'b0, loc.skew, loc.set, loc.way};
  endfunction

  // SELECT
  // Tags of the current epoch are found only in old-key sets and tags of the
  // next epoch only in next-key sets, so a set read in both roles never
  // matches twice.
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] sel_match;
  logic [Groups-1:0] sel_hit;
  logic [Groups-1:0] sel_hit_skew;
  way_t [Groups-1:0] sel_hit_way;
  line_idx_t [Groups-1:0] sel_hit_line;
  logic [Groups-1:0] sel_ins_skew;
  way_t [Groups-1:0] sel_ins_way;
  logic [Groups-1:0] sel_sae;
  line_addr_t [Groups-1:0] sel_sae_line;
  line_idx_t [Groups-1:0] sel_sae_dline;
  logic [Groups-1:0] group_epoch;
  logic t2_install;
  logic t2_reloc;
  logic t2_walk;
  logic place_group;

  assign group_epoch[GroupOld] = epoch_i;
  assign group_epoch[GroupNew] = !epoch_i;
  assign t2_install = t2_read_i && t2_i.op.kind == OpInstall;
  assign t2_reloc = t2_read_i && t2_i.op.kind == OpReloc;
  assign t2_walk = t2_read_i && t2_i.op.kind == OpWalk;
  assign place_group = rekey_mode_i;
  assign t2_install_o = t2_install;

  // The tie bit is gated because a bubble's payload is not reset and may be
  // unknown, which would reach the placement check.
  for (genvar group = 0; group < Groups; group++) begin : g_sel
    cb_tag_sel #(
        .BaseWays   (Cfg.BaseWays),
        .ReserveWays(Cfg.ReserveWays)
    ) u_sel (
        .entry_i      (t2_entry_i[group]),
        .uncorr_i     (t2_uncorr_i[group]),
        .line_i       (t2_i.op.line),
        .epoch_i      (group_epoch[group]),
        .usable_i     (usable_i),
        .usable_mask_i(usable_mask_i),
        .tie_i        ((t2_install || t2_reloc) && t2_i.op.tie),
        .victim_i     (candidate_i),
        .match_o      (sel_match[group]),
        .hit_o        (sel_hit[group]),
        .hit_skew_o   (sel_hit_skew[group]),
        .hit_way_o    (sel_hit_way[group]),
        .hit_line_o   (sel_hit_line[group]),
        .ins_skew_o   (sel_ins_skew[group]),
        .ins_way_o    (sel_ins_way[group]),
        .sae_o        (sel_sae[group]),
        .sae_line_o   (sel_sae_line[group]),
        .sae_dline_o  (sel_sae_dline[group])
    );
  end

  assign draw_pop_o = t2_install && sel_sae[place_group] && !hold_back_i;

  // RELOCATION CHECK
  // The old entry must still hold the line the walk-read saw. The move is
  // deferred while both new sets are nearly full, except on the last pass.
  // With both new sets full it stays where it is when its old set is also a
  // new candidate. Otherwise it waits for a later pass, and on the last pass
  // it evicts its own line as an SAE.
  cb_tag_entry_t reloc_old;
  logic reloc_old_uncorr;
  logic reloc_still;
  logic [NumSkews-1:0][WayCountWidth-1:0] new_valid_count;
  logic reloc_full;
  logic reloc_defer;
  logic reloc_in_place;
  logic reloc_move;
  logic reloc_sae;
  cb_tag_loc_t reloc_loc;

  assign reloc_old = t2_entry_i[GroupOld][t2_i.op.tloc.skew][WayIndexWidth'(t2_i.op.tloc.way)];
  assign reloc_old_uncorr =
      t2_uncorr_i[GroupOld][t2_i.op.tloc.skew][WayIndexWidth'(t2_i.op.tloc.way)];
  assign reloc_still = t2_reloc && reloc_old.valid && !reloc_old_uncorr &&
      reloc_old.epoch == epoch_i && reloc_old.line == t2_i.op.line &&
      reloc_old.fwd == t2_i.op.dline;

  always_comb begin
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      new_valid_count[skew] = '0;
      for (int unsigned way = 0; way < Ways; way++) begin
        new_valid_count[skew] += WayCountWidth'(t2_entry_i[GroupNew][skew][way].valid &&
                                                !t2_uncorr_i[GroupNew][skew][way]);
      end
    end
  end

  assign reloc_full = sel_sae[GroupNew];
  assign reloc_in_place = t2_set_i[GroupNew][t2_i.op.tloc.skew] == t2_i.op.tloc.set;
  assign reloc_defer = !t2_i.op.no_defer && ((reloc_full && !reloc_in_place) ||
      (new_valid_count[0] >= WayCountWidth'(DeferLevel) &&
       new_valid_count[1] >= WayCountWidth'(DeferLevel)));
  assign reloc_move = reloc_still && !reloc_defer;
  assign reloc_sae = reloc_move && reloc_full && !reloc_in_place;
  assign reloc_loc = reloc_full ? t2_i.op.tloc : '{
          skew: sel_ins_skew[GroupNew],
          set: t2_set_i[GroupNew][sel_ins_skew[GroupNew]],
          way: sel_ins_way[GroupNew]
      };

  // WALK ANSWER
  // The walker takes the set's current-epoch tags from a register, a cycle
  // after the walk-read leaves T2, so hold_back reaches it only through a flop.
  cb_walk_rsp_t walk_rsp;
  cb_walk_rsp_t walk_data_q;
  logic walk_valid_q;

  always_comb begin
    walk_rsp       = '0;
    walk_rsp.valid = t2_walk && !hold_back_i;
    walk_rsp.skew  = t2_i.op.tloc.skew;
    walk_rsp.set   = t2_i.op.tloc.set;
    for (int unsigned way = 0; way < Ways; way++) begin
      cb_tag_entry_t entry;
      entry = t2_entry_i[GroupOld][t2_i.op.tloc.skew][way];
      walk_rsp.ways[way] = entry.valid && entry.epoch == epoch_i &&
          !t2_uncorr_i[GroupOld][t2_i.op.tloc.skew][way];
      walk_rsp.line[way] = entry.line;
      walk_rsp.fwd[way] = entry.fwd;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q <= 1'b0;
    end else begin
      walk_valid_q <= walk_rsp.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_rsp.valid) walk_data_q <= walk_rsp;
  end

  always_comb begin
    walk_rsp_o       = walk_data_q;
    walk_rsp_o.valid = walk_valid_q;
  end

  // T3
  cb_pipe_t t3_d;
  cb_tag_loc_t t2_err_loc;

  always_comb begin
    t3_d            = t2_i;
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
    if (t2_read_i) begin
      t3_d.tag_uncorr = |t2_uncorr_i;
    end
    if (t2_reloc) begin
      t3_d.hit       = reloc_still;
      t3_d.hit_loc   = t2_i.op.tloc;
      t3_d.hit_line  = t2_i.op.dline;
      t3_d.ins_valid = reloc_move;
      t3_d.ins_loc   = reloc_loc;
      if (reloc_sae) begin
        t3_d.sae       = 1'b1;
        t3_d.sae_loc   = t2_i.op.tloc;
        t3_d.sae_line  = t2_i.op.line;
        t3_d.sae_dline = t2_i.op.dline;
      end
    end else if (t2_read_i && !t2_walk) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        if (sel_hit[group]) begin
          t3_d.hit = 1'b1;
          t3_d.hit_loc = '{
              skew: sel_hit_skew[group],
              set: t2_set_i[group][sel_hit_skew[group]],
              way: sel_hit_way[group]
          };
          t3_d.hit_line = sel_hit_line[group];
        end
      end
    end
    if (t2_install) begin
      t3_d.ins_valid = 1'b1;
      t3_d.ins_loc = '{
          skew: sel_ins_skew[place_group],
          set: t2_set_i[place_group][sel_ins_skew[place_group]],
          way: sel_ins_way[place_group]
      };
      if (sel_sae[place_group]) begin
        t3_d.sae       = 1'b1;
        t3_d.sae_loc   = t3_d.ins_loc;
        t3_d.sae_line  = sel_sae_line[place_group];
        t3_d.sae_dline = sel_sae_dline[place_group];
      end
    end
  end

  // First uncorrectable entry, old sets before new, skew 0 and low ways first
  always_comb begin
    t2_err_loc = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      for (int skew = NumSkews - 1; skew >= 0; skew--) begin
        for (int way = Ways - 1; way >= 0; way--) begin
          if (t2_uncorr_i[group][skew][way]) begin
            t2_err_loc = '{skew: skew[0], set: t2_set_i[group][skew], way: WayW'(way)};
          end
        end
      end
    end
  end

  cb_pipe_t t3_q;
  logic t3_epoch_q;
  logic t3_corr_q;
  logic t3_err_q;
  logic [31:0] t3_where_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      t3_q       <= '0;
      t3_epoch_q <= 1'b0;
      t3_corr_q  <= 1'b0;
      t3_err_q   <= 1'b0;
      t3_where_q <= '0;
    end else if (!hold_back_i) begin
      t3_q       <= t3_d;
      t3_epoch_q <= place_group ? !epoch_i : epoch_i;
      t3_corr_q  <= t2_corr_i;
      t3_err_q   <= t2_read_i && (|t2_uncorr_i);
      t3_where_q <= tag_where(t2_err_loc);
    end
  end

  assign empty_o    = buf_empty_i && !t1_valid_i && !t2_i.valid && !t3_q.valid;
  assign t3_o       = t3_q;
  assign t3_epoch_o = t3_epoch_q;
  assign t3_corr_o  = t3_corr_q;
  assign t3_err_o   = t3_err_q;
  assign t3_where_o = t3_where_q;

  // ASSERTIONS
  hit_in_one_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) t2_read_i |-> $onehot0(sel_match));

  install_line_absent_a :
  assert property (@(posedge clk_i) disable iff (!rst_n) t2_install |-> !(|sel_hit));

  install_into_free_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      t2_install && !sel_sae[place_group] |->
      !t2_entry_i[place_group][sel_ins_skew[place_group]][WayIndexWidth'(sel_ins_way[place_group])].valid ||
      t2_uncorr_i[place_group][sel_ins_skew[place_group]][WayIndexWidth'(sel_ins_way[place_group])]);

  sae_candidate_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      t2_install && sel_sae[place_group] |-> 32'(candidate_i) < 2 * 32'(usable_i));

  sae_victim_usable_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      t2_install && sel_sae[place_group] |-> 32'(sel_ins_way[place_group]) < 32'(usable_i));

  relocation_keeps_its_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      t2_reloc && reloc_still |-> !sel_hit[GroupNew]);

  install_leaves_with_placement_a :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      t3_q.valid && t3_q.op.kind == OpInstall |-> t3_q.ins_valid);

endmodule
