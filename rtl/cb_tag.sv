// Skewed tag store of one slice, pipeline stages T1 to T3.
module cb_tag
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    issue_valid_i,  // an op enters C1
    input  cb_pipe_t                c11_i,
    output logic                    credit_o,
    input  logic                    hold_back_i,
    output cb_pipe_t                t3_o,
    input  logic         [WayW-1:0] rsv_ways_i,
    input  logic                    epoch_i,
    input  logic                    rekey_mode_i,
    input  logic                    sys_avail_i,
    input  rand_t                   sys_draw_i,
    output logic                    sys_pop_o,
    input  logic                    rand_switch_i,
    // invalidation: answered two cycles after the request, in any cycle
    input  cb_tinv_req_t            tinv_req_i,
    output cb_tinv_rsp_t            tinv_rsp_o,
    output logic                    init_done_o,
    output logic                    sae_o,
    output cb_err_evt_t             err_o,
    output logic                    ecc_corr_o,
    // rekey
    input  cb_pipe_t                k_i,
    output cb_walk_rsp_t            walk_rsp_o,
    output logic                    empty_o         // no op in the front buffer or T1 to T3
);

  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Banks = Cfg.TagBanks;
  localparam int unsigned Groups = 2;
  localparam int unsigned Probes = Groups * NumSkews;
  localparam int unsigned CodeWidth = $bits(
      cb_tag_entry_t
  ) + secded_check_width(
      $bits(cb_tag_entry_t)
  );
  localparam int unsigned CandWidth = $clog2(NumSkews * Ways + 1);
  localparam int unsigned WbufDepth = 32;
  localparam int unsigned WbufCountWidth = $clog2(WbufDepth + 1);

  // FRONT BUFFER
  // The conflict formed by the probes stops the buffer's pop in the same
  // cycle. The buffer sits inside this unit so that no stop crosses a unit
  // border.
  cb_pipe_t head;
  logic stop;
  logic buf_empty;

  cb_front_buf #(
      .Cfg(Cfg)
  ) u_front_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .issue_valid_i(issue_valid_i),
      .c11_i        (c11_i),
      .head_o       (head),
      .stop_i       (stop),
      .hold_back_i  (hold_back_i),
      .credit_o     (credit_o),
      .empty_o      (buf_empty)
  );

  // BANKS
  localparam int unsigned Rows = Sets / Banks;
  localparam int unsigned RowWidth = $clog2(Rows);

  logic init_busy;
  logic rekey_mode;
  logic epoch;
  logic [NumSkews-1:0][Banks-1:0][Ways-1:0][CodeWidth-1:0] bank_rdata;
  logic tinv_read;
  logic wbuf_head_valid;
  cb_tag_loc_t wbuf_head_loc;
  logic wbuf_pop;
  logic [CodeWidth-1:0] write_code;
  logic bank_try;
  logic bank_access;
  logic [Groups-1:0][NumSkews-1:0] probe_read;
  set_t [Groups-1:0][NumSkews-1:0] probe_set;

  cb_tag_init #(
      .Rows(Rows)
  ) u_init (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .busy_o      (init_busy),
      .done_o      (init_done_o),
      .rekey_mode_i(rekey_mode_i),
      .epoch_i     (epoch_i),
      .rekey_mode_o(rekey_mode),
      .epoch_o     (epoch)
  );

  for (genvar skew = 0; skew < NumSkews; skew++) begin : g_skew
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic req;
      logic we;
      logic [Ways-1:0] way_en;
      logic [RowWidth-1:0] row;
      logic [CodeWidth-1:0] wdata;

      cb_tag_port #(
          .Cfg (Cfg),
          .Skew(skew),
          .Bank(bank)
      ) u_port (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .tinv_read_i  (tinv_read),
          .tinv_loc_i   (tinv_req_i.loc),
          .head_valid_i (wbuf_head_valid),
          .head_loc_i   (wbuf_head_loc),
          .wbuf_pop_i   (wbuf_pop),
          .bank_try_i   (bank_try),
          .bank_access_i(bank_access),
          .probe_read_i ({probe_read[1][skew], probe_read[0][skew]}),
          .probe_set_i  ({probe_set[1][skew], probe_set[0][skew]}),
          .write_code_i (write_code),
          .req_o        (req),
          .we_o         (we),
          .way_en_o     (way_en),
          .row_o        (row),
          .wdata_o      (wdata)
      );

      cb_tag_bank #(
          .Depth    (Rows),
          .Ways     (Ways),
          .CodeWidth(CodeWidth)
      ) u_bank (
          .clk_i   (clk_i),
          .req_i   (req),
          .we_i    (we),
          .way_en_i(way_en),
          .row_i   (row),
          .wdata_i (wdata),
          .rdata_o (bank_rdata[skew][bank])
      );
    end
  end


  // INVALIDATION
  logic tinv_pending;
  cb_tag_loc_t tinv_pending_loc;
  logic tinv_write;
  logic tinv_corr;
  logic wbuf_find_hit;
  cb_tag_entry_t wbuf_find_entry;

  cb_tag_inv #(
      .Cfg(Cfg)
  ) u_inv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_busy_i  (init_busy),
      .tinv_req_i   (tinv_req_i),
      .tinv_rsp_o   (tinv_rsp_o),
      .read_o       (tinv_read),
      .pending_o    (tinv_pending),
      .pending_loc_o(tinv_pending_loc),
      .write_o      (tinv_write),
      .corr_o       (tinv_corr),
      .rdata_i      (bank_rdata),
      .find_hit_i   (wbuf_find_hit),
      .find_entry_i (wbuf_find_entry)
  );

  // POSTED WRITES
  cb_pipe_t t3;
  logic t3_epoch;
  logic reloc_sae;
  logic [WbufCountWidth-1:0] wbuf_count;
  logic [Groups-1:0][NumSkews-1:0] probe_skew;
  logic [Groups-1:0][NumSkews-1:0] wbuf_probe_hit;

  cb_tag_post #(
      .Depth (WbufDepth),
      .Probes(Probes),
      .Banks (Banks)
  ) u_post (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hold_back_i    (hold_back_i),
      .init_busy_i    (init_busy),
      .epoch_i        (epoch),
      .tinv_read_i    (tinv_read),
      .tinv_read_loc_i(tinv_req_i.loc),
      .tinv_write_i   (tinv_write),
      .tinv_loc_i     (tinv_pending_loc),
      .find_hit_o     (wbuf_find_hit),
      .find_entry_o   (wbuf_find_entry),
      .k_i            (k_i),
      .reloc_sae_o    (reloc_sae),
      .t3_i           (t3),
      .t3_epoch_i     (t3_epoch),
      .head_valid_o   (wbuf_head_valid),
      .head_loc_o     (wbuf_head_loc),
      .pop_o          (wbuf_pop),
      .count_o        (wbuf_count),
      .write_code_o   (write_code),
      .probe_skew_i   (probe_skew),
      .probe_set_i    (probe_set),
      .probe_hit_o    (wbuf_probe_hit)
  );

  // PROBES AND CONFLICT
  cb_pipe_t t1;
  cb_pipe_t t2;
  set_t [NumSkews-1:0] head_set;
  logic [Groups-1:0][NumSkews-1:0] probe_en;
  logic split;
  logic early_read;
  logic head_go;
  logic head_read;
  logic draw_short;

  cb_tag_probe #(
      .Cfg      (Cfg),
      .WbufDepth(WbufDepth)
  ) u_probe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_i            (head),
      .hold_back_i       (hold_back_i),
      .rekey_mode_i      (rekey_mode),
      .init_busy_i       (init_busy),
      .t1_i              (t1),
      .t2_i              (t2),
      .t3_i              (t3),
      .tinv_read_i       (tinv_read),
      .tinv_read_loc_i   (tinv_req_i.loc),
      .tinv_pending_i    (tinv_pending),
      .tinv_pending_loc_i(tinv_pending_loc),
      .wbuf_pop_i        (wbuf_pop),
      .wbuf_head_loc_i   (wbuf_head_loc),
      .wbuf_count_i      (wbuf_count),
      .wbuf_probe_hit_i  (wbuf_probe_hit),
      .draw_short_i      (draw_short),
      .head_set_o        (head_set),
      .probe_en_o        (probe_en),
      .probe_set_o       (probe_set),
      .probe_skew_o      (probe_skew),
      .probe_read_o      (probe_read),
      .split_o           (split),
      .early_read_o      (early_read),
      .bank_try_o        (bank_try),
      .bank_access_o     (bank_access),
      .go_o              (head_go),
      .read_o            (head_read),
      .stop_o            (stop)
  );

  // T1 AND T2
  logic t2_read;
  cb_tag_entry_t [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_entry;
  logic [Groups-1:0][NumSkews-1:0][Ways-1:0] t2_uncorr;
  set_t [Groups-1:0][NumSkews-1:0] t2_set;
  logic t2_corr;

  cb_tag_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hold_back_i (hold_back_i),
      .head_i      (head),
      .head_set_i  (head_set),
      .go_i        (head_go),
      .read_i      (head_read),
      .early_read_i(early_read),
      .probe_en_i  (probe_en),
      .probe_set_i (probe_set),
      .split_i     (split),
      .rdata_i     (bank_rdata),
      .t1_o        (t1),
      .t2_o        (t2),
      .t2_read_o   (t2_read),
      .t2_entry_o  (t2_entry),
      .t2_uncorr_o (t2_uncorr),
      .t2_set_o    (t2_set),
      .t2_corr_o   (t2_corr)
  );

  // SAE DRAWS AND WAYS IN USE
  logic [WayW:0] usable;
  logic [Ways-1:0] usable_mask;
  logic [CandWidth-1:0] candidate;
  logic t2_install;
  logic draw_pop;

  cb_tag_victim #(
      .Cfg(Cfg)
  ) u_victim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hold_back_i  (hold_back_i),
      .sys_avail_i  (sys_avail_i),
      .sys_draw_i   (sys_draw_i),
      .sys_pop_o    (sys_pop_o),
      .rand_switch_i(rand_switch_i),
      .head_i       (head),
      .head_take_i  (head_go),
      .t1_i         (t1),
      .t2_i         (t2),
      .draw_pop_i   (draw_pop),
      .draw_short_o (draw_short),
      .rsv_ways_i   (rsv_ways_i),
      .usable_o     (usable),
      .usable_mask_o(usable_mask),
      .candidate_o  (candidate)
  );

  // T3
  logic t3_corr;
  logic t3_err;
  logic [31:0] t3_where;

  cb_tag_pick #(
      .Cfg(Cfg)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hold_back_i  (hold_back_i),
      .epoch_i      (epoch),
      .rekey_mode_i (rekey_mode),
      .t2_i         (t2),
      .t2_read_i    (t2_read),
      .t2_entry_i   (t2_entry),
      .t2_uncorr_i  (t2_uncorr),
      .t2_set_i     (t2_set),
      .t2_corr_i    (t2_corr),
      .usable_i     (usable),
      .usable_mask_i(usable_mask),
      .candidate_i  (candidate),
      .t2_install_o (t2_install),
      .draw_pop_o   (draw_pop),
      .t3_o         (t3),
      .t3_epoch_o   (t3_epoch),
      .t3_corr_o    (t3_corr),
      .t3_err_o     (t3_err),
      .t3_where_o   (t3_where),
      .walk_rsp_o   (walk_rsp_o),
      .buf_empty_i  (buf_empty),
      .t1_valid_i   (t1.valid),
      .empty_o      (empty_o)
  );

  assign t3_o = t3;

  // EVENTS
  cb_tag_evt u_evt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_back_i(hold_back_i),
      .t3_i       (t3),
      .t3_corr_i  (t3_corr),
      .t3_err_i   (t3_err),
      .t3_where_i (t3_where),
      .reloc_sae_i(reloc_sae),
      .tinv_corr_i(tinv_corr),
      .sae_o      (sae_o),
      .err_o      (err_o),
      .ecc_corr_o (ecc_corr_o)
  );

  // ASSERTIONS
  localparam bit PowerOfTwo = (1 << $clog2(Banks)) == Banks && (1 << $clog2(Sets)) == Sets;

  if (Banks < 2 || !PowerOfTwo) begin : g_size_check
    $error("cb_tag needs power-of-two set and bank counts and at least two banks");
  end

  install_reads_with_t2_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      t2_install |-> t2.valid && t2.op.kind == OpInstall);

  stop_reaches_nothing_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_go |-> !stop && !hold_back_i);

  known_outputs_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {credit_o, t3_o.valid, tinv_rsp_o.valid}
  ));

endmodule
