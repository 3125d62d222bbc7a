// One slice under free traffic, rekeys and maintenance, from a warm start.
module pointers
  import cb_pkg::*;
#(
    parameter int unsigned Clusters = 2,
    parameter int unsigned Reads    = 4,
    parameter int unsigned LineBits = 6,  // low line-address bits that may differ
    parameter int unsigned DataBits = 4,  // low write-data bits that may differ
    parameter int unsigned Reach    = 0,  // see reach_goals
    parameter int unsigned InRekey  = 0,  // 1 or 2: start in the last pass of a rekey
    parameter logic [4:0]  GoalSet  = 5'b11111  // idle start: goals kept, bit n for goal n + 1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // held from the first cycle
    input cb_cfg_regs_t                             settings_i,
    input line_t                                    image_i,
    input logic                                     rand_key_load_i,
    input logic                                     rekey_start_i,
    input cb_maint_cmd_t                            maint_i,
    input logic               [NumPorts-1:0]        lreq_valid_i,
    input cb_lreq_t           [NumPorts-1:0]        lreq_i,
    input line_t              [NumPorts-1:0]        lreq_data_i,
    input logic                                     ar_accept_i,
    input logic                                     aw_accept_i,
    input logic                                     w_accept_i,
    input logic                                     r_answer_i,
    input logic               [$clog2(Reads)-1:0]   r_pick_i,
    input logic                                     b_answer_i,
    input logic               [NumStreams-1:0]      refill_i
);

  localparam cb_cfg_t Cfg = proof_pkg::slice_cfg(Clusters);

  // SETTINGS
  cb_cfg_regs_t settings;
  line_t        image;

  assign settings = settings_i;
  assign image    = image_i;

  held_value #(.T(cb_cfg_regs_t)) u_settings_held (
      .clk_i  (clk_i),
      .value_i(settings_i)
  );

  held_value #(.T(line_t)) u_image_held (
      .clk_i  (clk_i),
      .value_i(image_i)
  );

  cb_cfg_regs_t cfg_regs;

  always_comb begin
    cfg_regs = settings;
    cfg_regs.rand_key_load = rand_key_load_i;
    cfg_regs.rekey_start = rekey_start_i;
    cfg_regs.draining = '0;
  end

  // RESET
  logic unit_rst_n;

  unit_reset u_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .unit_rst_no(unit_rst_n)
  );

  // SLICE
  logic [NumPorts-1:0] lreq_ready;
  cb_slice_status_t    status;
  logic                memory_full;

  // verilator lint_off UNUSEDSIGNAL
  logic                rsp_rd_valid;
  cb_slc_rdrsp_t       rsp_rd;
  logic                rsp_wr_valid;
  cb_slc_wrack_t       rsp_wr;
  cb_commit_t          commit;
  cb_slice_evt_t       evt;
  // verilator lint_on UNUSEDSIGNAL

  slice_copy #(
      .Cfg  (Cfg),
      .Reads(Reads)
  ) u_copy (
      .clk_i         (clk_i),
      .rst_ni        (unit_rst_n),
      .lreq_valid_i  (lreq_valid_i),
      .lreq_i        (lreq_i),
      .lreq_data_i   (lreq_data_i),
      .lreq_ready_o  (lreq_ready),
      .cfg_i         (cfg_regs),
      .rsp_rd_valid_o(rsp_rd_valid),
      .rsp_rd_o      (rsp_rd),
      .rsp_rd_ready_i(1'b1),
      .rsp_wr_valid_o(rsp_wr_valid),
      .rsp_wr_o      (rsp_wr),
      .rsp_wr_ready_i(1'b1),
      .commit_o      (commit),
      .evt_o         (evt),
      .maint_i       (maint_i),
      .status_o      (status),
      .refill_i      (refill_i),
      .image_i       (image),
      .ar_accept_i   (ar_accept_i),
      .aw_accept_i   (aw_accept_i),
      .w_accept_i    (w_accept_i),
      .r_answer_i    (r_answer_i),
      .r_pick_i      (r_pick_i),
      .b_answer_i    (b_answer_i),
      .memory_full_o (memory_full)
  );

  // INPUT CONTRACT
  // Only the low LineBits of an address and the low DataBits of write data are
  // free, which leaves 16 lines that hash here to share 16 tag entries and
  // four data lines. A maintenance command starts only when the engine is
  // idle, and REASSIGN is left out because its map change belongs to the
  // register block.
  logic first_q = 1'b1;  // formal start only

  always_ff @(posedge clk_i) first_q <= 1'b0;

  settings_contract #(
      .Cfg(Cfg)
  ) u_settings (
      .part_cfg_i   (settings.part),
      .rsv_ways_i   (settings.rsv_ways),
      .rekey_share_i(settings.rekey_share)
  );

  request_contract u_requests (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lreq_valid_i(lreq_valid_i),
      .lreq_i      (lreq_i),
      .lreq_data_i (lreq_data_i),
      .lreq_ready_i(lreq_ready)
  );

  always_comb begin
    assume (!maint_i.start || (!status.maint.busy && maint_i.op != MaintReassign));
    assume (32'(maint_i.cluster) < Clusters);
    assume (32'(maint_i.pid) < NumParts);
    assume (!memory_full);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      assume (lreq_i[port].line[LineAddrW-1:LineBits] == '0);
      assume (lreq_data_i[port][DataW-1:DataBits] == '0);
    end
  end

  // START STATE
  // The slice starts at rest with any lines resident that the warm-start
  // taps allow. Every valid tag sits in the set that its epoch's key gives its
  // line, within the addresses that requests may use. Idle, every tag is of
  // epoch 0 under key 0. Inside a rekey, the walker is in its last pass with
  // nothing in flight, tags of the old epoch 0 are only in sets it has yet to
  // read, and tags of the new epoch sit under the next key. The crossbar's
  // refill rotation is at any phase and holds the share that the settings,
  // held since reset, have loaded into it.
  localparam int unsigned Sets = Cfg.TagSets;
  localparam int unsigned Ways = Cfg.BaseWays + Cfg.ReserveWays;
  localparam int unsigned WalkW = $clog2(Sets) + 1;

  cb_tag_entry_t [NumSkews-1:0][Sets-1:0][Ways-1:0] entry;

  assign entry = u_copy.u_slice.u_warm_taps.entry;

  always_comb begin
    if (first_q) begin
      if (InRekey != 0) begin
        assume (u_copy.u_slice.u_rekey.state_q == 3'd4);  // walk
        assume (u_copy.u_slice.u_rekey.pass_q == 2'd2);  // last pass
        assume (!u_copy.u_slice.u_rekey.walk_end_q);
        assume (u_copy.u_slice.u_cipher.key_next_q == u_copy.u_slice.u_rekey.key_q);
        assume (u_copy.u_xbar.u_issue.refill_share_q == settings.rekey_share);
      end
      for (int unsigned skew = 0; skew < NumSkews; skew++) begin
        for (int unsigned set = 0; set < Sets; set++) begin
          for (int unsigned way = 0; way < Ways; way++) begin
            if (entry[skew][set][way].valid) begin
              assume (entry[skew][set][way].line[LineAddrW-1:LineBits] == '0);
              if (!entry[skew][set][way].epoch) begin
                assume (proof_pkg::fold_index('0, entry[skew][set][way].line, skew, Sets) ==
                        set_t'(set));
                if (InRekey != 0) begin
                  assume (WalkW'(skew * Sets + set) >= u_copy.u_slice.u_rekey.walk_q);
                end
              end else begin
                assume (InRekey != 0);
                assume (proof_pkg::fold_index(u_copy.u_slice.u_rekey.key_q,
                                              entry[skew][set][way].line, skew, Sets) ==
                        set_t'(set));
              end
            end
          end
        end
      end
    end
  end

  // The pointer checker is bound into the slice.
  logic quiet;

  assign quiet = u_copy.u_slice.u_pointer_taps.quiet;

  // REACHABILITY
  // Goals are bound to unit ports of the slice: the data stage's D3
  // register, hold and tag invalidation request, and the slice's events. The
  // invalidation of a line leaves cb_data from a register a cycle after D3.
  logic         data_advance;
  cb_pipe_t     d3;
  cb_tinv_req_t tinv;
  logic         resident;
  logic         d3_leaves;
  logic         victim_q;
  logic         maint_q;
  logic         relocated_q;

  assign data_advance = !u_copy.u_slice.u_data.hold_back_i;
  assign d3 = u_copy.u_slice.u_data.d3_o;
  assign tinv = u_copy.u_slice.u_data.tinv_req_o;
  assign resident = status.occ != '0;
  assign d3_leaves = d3.valid && data_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q    <= 1'b0;
      maint_q     <= 1'b0;
      relocated_q <= 1'b0;
    end else begin
      victim_q <= d3_leaves && d3.act == ActAlloc && d3.avictim;
      maint_q  <= d3_leaves && d3.act == ActMaint && d3.op.kind inside {OpMaintAddr, OpMaintLine};
      if (d3_leaves && d3.act == ActReloc) relocated_q <= 1'b1;
    end
  end

  // A rekey that relocated lines before the start holds tags of the new epoch
  logic moved_start;
  logic moved_q = 1'b0;  // formal start only

  always_comb begin
    moved_start = 1'b0;
    for (int unsigned skew = 0; skew < NumSkews; skew++) begin
      for (int unsigned set = 0; set < Sets; set++) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (entry[skew][set][way].valid && entry[skew][set][way].epoch) moved_start = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_q) moved_q <= moved_start;
  end

  // The flip follows a full pass after any relocation, so a relocation in the
  // trace (InRekey 1) and the flip (InRekey 2) are goals of separate tasks.
  if (InRekey != 0) begin : g_rekey_goals
    localparam int unsigned Goals = (InRekey == 1) ? 3 : 1;

    logic [Goals-1:0] goal;

    if (InRekey == 1) begin : g_move
      assign goal[0] = u_copy.u_slice.u_rekey.walk_rsp_i.valid &&
          u_copy.u_slice.u_rekey.walk_rsp_i.ways != '0;
      assign goal[1] = d3_leaves && d3.op.kind == OpReloc;
      assign goal[2] = d3_leaves && d3.act == ActReloc && status.rekey_busy;
    end else begin : g_flip
      assign goal[0] = evt.rekey_done && (relocated_q || moved_q);
    end

    reach_goals #(
        .Goals(Goals),
        .Reach(Reach)
    ) u_reach (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .goal_i(goal)
    );
  end else begin : g_goals
    logic [4:0] goal;

    assign goal[0] = d3_leaves && d3.act == ActInstall;
    assign goal[1] = victim_q && tinv.valid && !tinv.keep;
    assign goal[2] = maint_q && tinv.valid && !tinv.keep;
    assign goal[3] = evt.sae;
    assign goal[4] = quiet && resident;

    reach_goals #(
        .Goals(5),
        .Reach(Reach),
        .Kept (32'(GoalSet))
    ) u_reach (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .goal_i(goal)
    );
  end

endmodule
