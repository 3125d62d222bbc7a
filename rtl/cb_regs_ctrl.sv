// Configuration, keys and command registers of the register block.
module cb_regs_ctrl
  import cb_pkg::*;
#(
    parameter cb_cfg_t Cfg = CbCfgFull,
    localparam int unsigned KeyWords = KeyW / ApbDataW
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  cb_slice_status_t [  NumSlices-1:0]                  status_i,
    // accepted writes
    input  logic             [   ApbDataW-1:0]                  wdata_i,
    input  logic                                                wr_ctrl_i,
    input  logic                                                wr_share_i,
    input  logic                                                wr_key_next_i,
    input  logic                                                wr_rand_key_i,
    input  logic             [            1:0]                  key_word_i,
    input  logic                                                wr_maint_cmd_i,
    input  logic                                                wr_maint_lo_i,
    input  logic                                                wr_maint_hi_i,
    input  logic                                                wr_part_cfg_i,
    input  pid_t                                                cfg_pid_i,
    input  logic             [            2:0]                  cfg_reg_i,
    input  logic             [MaxClusters-1:0]                  cluster_add_i,
    // read back and write checks
    output logic             [       WayW-1:0]                  rsv_ways_o,
    output logic             [     ShareW-1:0]                  rekey_share_o,
    output logic             [   ApbDataW-1:0]                  maint_cmd_o,
    output logic             [   ApbDataW-1:0]                  maint_addr_lo_o,
    output logic             [   ApbDataW-1:0]                  maint_addr_hi_o,
    output logic                                                maint_active_o,
    output logic                                                maint_done_o,
    output logic                                                rekey_busy_o,
    output logic             [MaxClusters-1:0]                  owned_o,
    output logic             [MaxClusters-1:0]                  drain_o,
    output logic             [   NumParts-1:0][MaxClusters-1:0] part_clusters_o,
    output logic             [   NumParts-1:0][    WeightW-1:0] weight_o,
    output logic             [   NumParts-1:0][ MshrCountW-1:0] mshr_min_o,
    output logic             [   NumParts-1:0][ MshrCountW-1:0] mshr_max_o,
    output logic             [   NumParts-1:0][     TokenW-1:0] rd_tokens_o,
    output logic             [   NumParts-1:0][     TokenW-1:0] wr_tokens_o,
    // slices
    output cb_cfg_regs_t                                        cfg_o,
    output cb_maint_cmd_t                                       maint_o
);

  localparam logic [2:0] CfgClustersLo = 3'd0;
  localparam logic [2:0] CfgClustersHi = 3'd1;
  localparam logic [2:0] CfgWeight = 3'd2;
  localparam logic [2:0] CfgMshr = 3'd3;
  localparam logic [2:0] CfgTokens = 3'd4;

  localparam int unsigned CtrlRekeyBit = 0;
  localparam int unsigned CtrlRsvLsb = 8;
  localparam int unsigned MshrMaxLsb = 16;
  localparam int unsigned WrTokensLsb = 16;
  localparam int unsigned MaintScopeLsb = 4;
  localparam int unsigned MaintPidLsb = 8;
  localparam int unsigned MaintClusterLsb = 16;
  localparam int unsigned MaintNewPidLsb = 24;
  localparam int unsigned MaintNewNoneBit = 28;

  localparam logic [MshrCountW-1:0] BuiltMshrs = MshrCountW'(Cfg.NumMshr);
  localparam logic [WayW-1:0] BuiltRsvWays = WayW'(Cfg.ReserveWays);

  localparam int unsigned GuardCycles = 2;
  localparam int unsigned GuardW = 2;

  logic [WayW-1:0] rsv_ways_q;
  logic [ShareW-1:0] rekey_share_q;
  logic [KeyWords-1:0][ApbDataW-1:0] key_next_q;
  logic [KeyWords-2:0][ApbDataW-1:0] rand_stage_q;  // words 0..2 wait for word 3
  key_t rand_key_q;
  logic rand_key_load_q;
  logic rekey_start_q;
  logic [ApbDataW-1:0] maint_cmd_q;
  logic [ApbDataW-1:0] maint_addr_lo_q;
  logic [ApbDataW-1:0] maint_addr_hi_q;
  logic maint_start_q;
  logic maint_active_q;
  logic [GuardW-1:0] maint_age_q;
  logic rekey_local_q;
  logic [GuardW-1:0] rekey_age_q;
  logic [MaxClusters-1:0] owned_q;
  pid_t [MaxClusters-1:0] owner_q;
  logic [MaxClusters-1:0] drain_q;
  logic [NumParts-1:0][WeightW-1:0] weight_q;
  logic [NumParts-1:0][MshrCountW-1:0] mshr_min_q;
  logic [NumParts-1:0][MshrCountW-1:0] mshr_max_q;
  logic [NumParts-1:0][TokenW-1:0] rd_tokens_q;
  logic [NumParts-1:0][TokenW-1:0] wr_tokens_q;

  // CLUSTER MAP
  logic [NumParts-1:0][MaxClusters-1:0] part_clusters;

  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      for (int unsigned c = 0; c < MaxClusters; c++) begin
        part_clusters[p][c] = owned_q[c] && (owner_q[c] == pid_t'(p));
      end
    end
  end

  // STATUS
  logic slices_rekey_busy;
  logic slices_maint_busy;

  always_comb begin
    slices_rekey_busy = 1'b0;
    slices_maint_busy = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slices_rekey_busy |= status_i[s].rekey_busy;
      slices_maint_busy |= status_i[s].maint.busy || !status_i[s].maint.wb_idle;
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_ways_q <= BuiltRsvWays;
      rekey_share_q <= ShareW'(2);
    end else begin
      if (wr_ctrl_i) begin
        rsv_ways_q <= wdata_i[CtrlRsvLsb+:WayW];
      end
      if (wr_share_i) begin
        rekey_share_q <= wdata_i[ShareW-1:0];
      end
    end
  end

  // KEYS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_next_q <= '0;
      rand_stage_q <= '0;
      rand_key_q <= '0;
      rand_key_load_q <= 1'b0;
    end else begin
      rand_key_load_q <= 1'b0;
      if (wr_key_next_i) begin
        key_next_q[key_word_i] <= wdata_i;
      end
      if (wr_rand_key_i) begin
        if (key_word_i == 2'(KeyWords - 1)) begin
          rand_key_q <= {wdata_i, rand_stage_q};
          rand_key_load_q <= 1'b1;
        end else begin
          rand_stage_q[key_word_i] <= wdata_i;
        end
      end
    end
  end

  // REKEY START
  // The slices raise rekey_busy in the cycle after the start pulse, so the
  // local flag covers those cycles before the slices' busy bits are trusted.
  logic rekey_go;

  assign rekey_go = wr_ctrl_i && wdata_i[CtrlRekeyBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rekey_start_q <= 1'b0;
      rekey_local_q <= 1'b0;
      rekey_age_q   <= '0;
    end else begin
      rekey_start_q <= rekey_go;
      if (rekey_go) begin
        rekey_local_q <= 1'b1;
        rekey_age_q   <= '0;
      end else if (rekey_local_q) begin
        if (rekey_age_q != GuardW'(GuardCycles)) begin
          rekey_age_q <= rekey_age_q + GuardW'(1);
        end else if (!slices_rekey_busy) begin
          rekey_local_q <= 1'b0;
        end
      end
    end
  end

  // MAINTENANCE
  logic maint_done;
  logic maint_reassign;
  logic [ClusterW-1:0] maint_cluster;
  logic [ClusterW-1:0] new_cluster;

  assign maint_reassign = maint_op_e'(maint_cmd_q[1:0]) == MaintReassign;
  assign maint_cluster = maint_cmd_q[MaintClusterLsb+:ClusterW];
  assign maint_done = maint_active_q && (maint_age_q == GuardW'(GuardCycles)) && !slices_maint_busy;
  assign new_cluster = wdata_i[MaintClusterLsb+:ClusterW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q <= '0;
      maint_addr_lo_q <= '0;
      maint_addr_hi_q <= '0;
      maint_start_q <= 1'b0;
      maint_active_q <= 1'b0;
      maint_age_q <= '0;
    end else begin
      maint_start_q <= wr_maint_cmd_i;
      if (wr_maint_lo_i) begin
        maint_addr_lo_q <= {wdata_i[31:LineOffW], LineOffW'(0)};
      end
      if (wr_maint_hi_i) begin
        maint_addr_hi_q <= {16'd0, wdata_i[15:0]};
      end
      if (wr_maint_cmd_i) begin
        maint_cmd_q <= wdata_i & 32'h1F3F_0F33;
        maint_active_q <= 1'b1;
        maint_age_q <= '0;
      end else if (maint_done) begin
        maint_active_q <= 1'b0;
      end else if (maint_active_q && (maint_age_q != GuardW'(GuardCycles))) begin
        maint_age_q <= maint_age_q + GuardW'(1);
      end
    end
  end

  // OWNER MAP AND DRAINING
  // A REASSIGN changes the map in the same edge that clears the draining bit
  // the slices see, so the cluster never reopens to its old owner.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      owner_q <= '0;
      drain_q <= '0;
    end else begin
      if (wr_maint_cmd_i && (maint_op_e'(wdata_i[1:0]) == MaintReassign)) begin
        drain_q[new_cluster] <= 1'b1;
      end
      if (maint_done && maint_reassign) begin
        drain_q <= '0;
        owned_q[maint_cluster] <= !maint_cmd_q[MaintNewNoneBit];
        owner_q[maint_cluster] <= maint_cmd_q[MaintNewPidLsb+:PidW];
      end
      if (wr_part_cfg_i && ((cfg_reg_i == CfgClustersLo) || (cfg_reg_i == CfgClustersHi))) begin
        for (int unsigned c = 0; c < MaxClusters; c++) begin
          if (cluster_add_i[c]) begin
            owned_q[c] <= 1'b1;
            owner_q[c] <= cfg_pid_i;
          end
        end
      end
    end
  end

  // PARTITION CONFIGURATION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumParts; p++) begin
        weight_q[p] <= WeightW'(1);
        mshr_min_q[p] <= '0;
        mshr_max_q[p] <= BuiltMshrs;
        rd_tokens_q[p] <= '0;
        wr_tokens_q[p] <= '0;
      end
    end else if (wr_part_cfg_i) begin
      unique case (cfg_reg_i)
        CfgWeight: weight_q[cfg_pid_i] <= wdata_i[WeightW-1:0];
        CfgMshr: begin
          mshr_min_q[cfg_pid_i] <= wdata_i[MshrCountW-1:0];
          mshr_max_q[cfg_pid_i] <= wdata_i[MshrMaxLsb+:MshrCountW];
        end
        CfgTokens: begin
          rd_tokens_q[cfg_pid_i] <= wdata_i[TokenW-1:0];
          wr_tokens_q[cfg_pid_i] <= wdata_i[WrTokensLsb+:TokenW];
        end
        default:   ;
      endcase
    end
  end

  // OUTPUTS
  always_comb begin
    for (int unsigned p = 0; p < NumParts; p++) begin
      cfg_o.part[p].clusters = part_clusters[p];
      cfg_o.part[p].weight = weight_q[p];
      cfg_o.part[p].mshr_min = mshr_min_q[p];
      cfg_o.part[p].mshr_max = mshr_max_q[p];
      cfg_o.part[p].rd_tokens = rd_tokens_q[p];
      cfg_o.part[p].wr_tokens = wr_tokens_q[p];
    end
    cfg_o.rand_key = rand_key_q;
    cfg_o.rand_key_load = rand_key_load_q;
    cfg_o.key_next = key_next_q;
    cfg_o.rekey_start = rekey_start_q;
    cfg_o.rekey_share = rekey_share_q;
    cfg_o.rsv_ways = rsv_ways_q;
    cfg_o.draining = drain_q;
  end

  assign maint_o.start   = maint_start_q;
  assign maint_o.op      = maint_op_e'(maint_cmd_q[1:0]);
  assign maint_o.scope   = maint_scope_e'(maint_cmd_q[MaintScopeLsb+:2]);
  assign maint_o.pid     = maint_cmd_q[MaintPidLsb+:PidW];
  assign maint_o.line    = {maint_addr_hi_q[15:0], maint_addr_lo_q[31:LineOffW]};
  assign maint_o.cluster = maint_cluster;
  assign maint_o.new_pid = maint_cmd_q[MaintNewPidLsb+:PidW];

  assign rsv_ways_o      = rsv_ways_q;
  assign rekey_share_o   = rekey_share_q;
  assign maint_cmd_o     = maint_cmd_q;
  assign maint_addr_lo_o = maint_addr_lo_q;
  assign maint_addr_hi_o = maint_addr_hi_q;
  assign maint_active_o  = maint_active_q;
  assign maint_done_o    = maint_done;
  assign rekey_busy_o    = rekey_local_q || slices_rekey_busy;
  assign owned_o         = owned_q;
  assign drain_o         = drain_q;
  assign part_clusters_o = part_clusters;
  assign weight_o        = weight_q;
  assign mshr_min_o      = mshr_min_q;
  assign mshr_max_o      = mshr_max_q;
  assign rd_tokens_o     = rd_tokens_q;
  assign wr_tokens_o     = wr_tokens_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [MaxClusters-1:0] BuiltClusters =
      (Cfg.Clusters >= MaxClusters) ? '1 : MaxClusters'((65'd1 << Cfg.Clusters) - 65'd1);
  localparam int unsigned MinSumW = MshrCountW + PidW;

  function automatic logic [MinSumW-1:0] mshr_min_sum_all();
    logic [MinSumW-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < NumParts; p++) begin
      total += MinSumW'(mshr_min_q[p]);
      if (mshr_min_q[p] > mshr_max_q[p]) total = '1;
    end
    return total;
  endfunction

  rekey_start_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o.rekey_start |=> !cfg_o.rekey_start);

  maint_start_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_maint_cmd_i |-> !maint_active_q);

  drain_one_cluster :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drain_q));

  drain_only_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|drain_q) |-> maint_active_q);

  owned_clusters_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (owned_q & ~BuiltClusters) == '0);

  mshr_bounds_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mshr_min_sum_all() <= MinSumW'(BuiltMshrs));
`endif

endmodule
